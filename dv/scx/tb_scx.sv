// Four-channel testbench of the source-congruent exchange and its streams.
module tb_scx;
  import ldr_pkg::*;

  parameter int unsigned FrameCycles = 512;
  parameter int unsigned NumFrames = 64;

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned RxLag = ReleaseDelay + 1;
  localparam int unsigned VoteSlot = CmdDeliverySlot - 1;
  localparam int unsigned LostCheckSlot = CmdDeliverySlot + 8;
  localparam int unsigned CmdEnd = Cmd2First + Cmd2Slots;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned StartSlot = 300;
  localparam int unsigned WatchdogCycles = (NumFrames + 2) * (FrameCycles + 2) + 1000;

  typedef logic [RecordWords-1:0][PayloadW-1:0] words_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] keep;
    logic             last;
  } stream_word_t;

  typedef struct {
    stream_word_t word;
    int           source;
  } fifo_entry_t;

  typedef enum int {
    FaultNone,
    FaultTwoFaced,
    FaultGreedy,
    FaultGreedyTwoFaced
  } fault_mode_e;

  // CLOCK AND DUTS
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                                                         active;
  logic       [      SlotW-1:0]                                 slot;
  logic       [  FrameNumW-1:0]                                 frame;
  logic                                                         frame_edge;
  logic       [NumChannels-1:0]                                 exclude;
  logic                                                         cluster_run;
  logic                                                         restart;
  logic       [NumChannels-1:0][       IrqW-1:0]                irq_enable;
  logic                                                         m_tready;

  logic       [NumChannels-1:0][   NumLinks-1:0][ PayloadW-1:0] tx_word;
  logic       [NumChannels-1:0]                                 rx_valid;
  slot_kind_e                                                   rx_kind     [NumChannels];
  logic       [NumChannels-1:0][      SlotW-1:0]                rx_slot;
  logic       [NumChannels-1:0][   NumLinks-1:0][ PayloadW-1:0] rx_word;
  logic       [NumChannels-1:0][   NumLinks-1:0]                rx_ok;
  health_t                                                      health      [NumChannels];
  logic       [NumChannels-1:0][   PayloadW-1:0]                report;
  cmd_word_t                                                    command     [NumChannels];
  settings_t                                                    settings    [NumChannels];
  logic       [NumChannels-1:0]                                 agree_valid;
  record_t    [NumChannels-1:0][NumChannels-1:0]                agree_rec;
  logic       [NumChannels-1:0][   NumLinks-1:0]                agree_lost;
  logic       [NumChannels-1:0][NumChannels-1:0][ErrCountW-1:0] drop_count;
  logic       [NumChannels-1:0]                                 deliver;
  logic       [NumChannels-1:0][      DataW-1:0]                s_tdata;
  logic       [NumChannels-1:0][      StrbW-1:0]                s_tkeep;
  logic       [NumChannels-1:0]                                 s_tlast;
  logic       [NumChannels-1:0]                                 s_tvalid;
  logic       [NumChannels-1:0]                                 s_tready;
  logic       [NumChannels-1:0][      DataW-1:0]                m_tdata;
  logic       [NumChannels-1:0][      StrbW-1:0]                m_tkeep;
  logic       [NumChannels-1:0]                                 m_tlast;
  logic       [NumChannels-1:0][      ChanW-1:0]                m_tid;
  logic       [NumChannels-1:0]                                 m_tvalid;
  logic       [NumChannels-1:0][       IrqW-1:0]                irq_req;
  logic       [NumChannels-1:0][       IrqW-1:0]                irq_agreed;
  logic       [NumChannels-1:0]                                 faulty;

  for (genvar c = 0; c < NumChannels; c++) begin : g_dut
    ldr_scx_wrap #(
        .FrameCycles(FrameCycles)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .channel_id_i (ChanW'(c)),
        .active_i     (active),
        .slot_i       (slot),
        .frame_i      (frame),
        .frame_edge_i (frame_edge),
        .running_i    (1'b1),
        .tx_word_o    (tx_word[c]),
        .rx_valid_i   (rx_valid[c]),
        .rx_kind_i    (rx_kind[c]),
        .rx_slot_i    (rx_slot[c]),
        .rx_word_i    (rx_word[c]),
        .rx_ok_i      (rx_ok[c]),
        .health_i     (health[c]),
        .report_i     (report[c]),
        .command_i    (command[c]),
        .exclude_i    (exclude),
        .cluster_run_i(cluster_run),
        .restart_i    (restart),
        .irq_enable_i (irq_enable),
        .own_settings_i(settings[c]),
        .agree_valid_o(agree_valid[c]),
        .agree_rec_o  (agree_rec[c]),
        .agree_lost_o (agree_lost[c]),
        .drop_count_o (drop_count[c]),
        .deliver_o    (deliver[c]),
        .s_tdata_i    (s_tdata[c]),
        .s_tkeep_i    (s_tkeep[c]),
        .s_tlast_i    (s_tlast[c]),
        .s_tvalid_i   (s_tvalid[c]),
        .s_tready_o   (s_tready[c]),
        .m_tdata_o    (m_tdata[c]),
        .m_tkeep_o    (m_tkeep[c]),
        .m_tlast_o    (m_tlast[c]),
        .m_tid_o      (m_tid[c]),
        .m_tvalid_o   (m_tvalid[c]),
        .m_tready_i   (m_tready),
        .irq_req_i    (irq_req[c]),
        .irq_agreed_o (irq_agreed[c])
    );
  end

  ldr_scx_agree_chk u_agree_chk (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .faulty_i     (faulty),
      .agree_valid_i(agree_valid),
      .agree_rec_i  (agree_rec)
  );

  // DROP SATURATION BENCH
  // The four-channel run drops a few hundred words, far from the 16-bit limit of a drop
  // count. A stream block of its own is therefore held full and offered a whole delivery
  // in every cycle until its counts saturate.
  localparam int unsigned DropLimit = 65535;

  logic                                              sat_rst_n;
  logic                                              sat_deliver;
  logic                                              sat_restart;
  logic    [         NumChannels-1:0]                sat_exclude;
  record_t [         NumChannels-1:0]                sat_agreed;
  logic    [         NumChannels-1:0][ErrCountW-1:0] sat_drop_count;
  logic    [StreamWordsPerRecord-1:0]                sat_take_valid;
  logic    [StreamWordsPerRecord-1:0][    DataW-1:0] sat_take_data;
  logic    [StreamWordsPerRecord-1:0][    StrbW-1:0] sat_take_keep;
  logic    [StreamWordsPerRecord-1:0]                sat_take_last;

  ldr_axis_if sat_s_axis ();
  ldr_axis_if sat_m_axis ();

  assign sat_s_axis.tdata = '0;
  assign sat_s_axis.tkeep = '0;
  assign sat_s_axis.tlast = 1'b0;
  assign sat_s_axis.tid = '0;
  assign sat_s_axis.tvalid = 1'b0;
  assign sat_m_axis.tready = 1'b0;

  ldr_scx_stream u_sat_stream (
      .clk_i        (clk),
      .rst_ni       (sat_rst_n),
      .active_i     (1'b1),
      .cluster_run_i(1'b1),
      .restart_i    (sat_restart),
      .take_i       (1'b0),
      .take_valid_o (sat_take_valid),
      .take_data_o  (sat_take_data),
      .take_keep_o  (sat_take_keep),
      .take_last_o  (sat_take_last),
      .deliver_i    (sat_deliver),
      .exclude_i    (sat_exclude),
      .agreed_i     (sat_agreed),
      .drop_count_o (sat_drop_count),
      .s_axis       (sat_s_axis),
      .m_axis       (sat_m_axis)
  );

  initial begin
    sat_rst_n   = 1'b0;
    sat_deliver = 1'b0;
    sat_restart = 1'b0;
    sat_exclude = '0;
    sat_agreed  = '0;
  end

  // Source 3 is excluded, so its words are neither pushed nor counted.
  task automatic run_drop_saturation();
    int unsigned expected[NumChannels];
    int unsigned level;
    int unsigned deliveries;
    int unsigned after_limit;

    @(negedge clk);
    sat_rst_n   = 1'b0;
    sat_exclude = 4'b1000;
    for (int src = 0; src < NumChannels; src++) begin
      sat_agreed[src] = '0;
      sat_agreed[src].valid0 = 1'b1;
      sat_agreed[src].valid1 = 1'b1;
      sat_agreed[src].data0 = DataW'(64'h5A00_0000_0000_0000 + 64'(src));
      sat_agreed[src].data1 = DataW'(64'hA500_0000_0000_0000 + 64'(src));
      expected[src] = 0;
    end
    @(negedge clk);
    sat_rst_n = 1'b1;
    sat_deliver = 1'b1;
    level = 0;
    deliveries = 0;
    after_limit = 0;

    while (after_limit < 3) begin
      int unsigned rank;
      @(negedge clk);
      deliveries++;
      rank = 0;
      for (int j = 0; j < 2 * NumChannels; j++) begin
        if (!sat_exclude[j/2]) begin
          if (rank < FifoDepth - level) begin
            rank++;
          end else if (expected[j/2] < DropLimit) begin
            expected[j/2]++;
          end
        end
      end
      level += rank;
      for (int src = 0; src < NumChannels; src++) begin
        if (32'(sat_drop_count[src]) != expected[src]) begin
          fail($sformatf(
               "delivery %0d: source %0d dropped %0d, expected %0d",
               deliveries,
               src,
               sat_drop_count[src],
               expected[src]
               ));
        end
      end
      if (sat_m_axis.tvalid != (level != 0)) fail("saturation bench: FIFO level");
      if (expected[0] == DropLimit) after_limit++;
    end

    sat_deliver = 1'b0;
    sat_restart = 1'b1;
    @(negedge clk);
    sat_restart = 1'b0;
    if (sat_drop_count != '0 || sat_m_axis.tvalid) begin
      fail("saturation bench: drop counts or FIFO not cleared by a restart");
    end
    $display("drop saturation: %0d deliveries, counts %0d %0d %0d %0d", deliveries, expected[0],
             expected[1], expected[2], expected[3]);
  endtask

  // CHANNEL ARITHMETIC
  function automatic int chan_on(int k, int l);
    return (k + 1 + l) % NumChannels;
  endfunction

  function automatic int link_to(int k, int m);
    return (m - k - 1 + 2 * NumChannels) % NumChannels;
  endfunction

  // Relayed source i on the link from j to m: the channels other than j and m, lower first.
  function automatic int relayed_source(int j, int m, int i);
    int found;
    found = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (c != j && c != m) begin
        if (found == i) return c;
        found++;
      end
    end
    return -1;
  endfunction

  // RECORD LAYOUT
  function automatic words_t pack_record(stream_word_t w0, bit v0, stream_word_t w1, bit v1,
                                         logic [IrqW-1:0] irq, logic [31:0] cmd_word,
                                         logic [31:0] health_word, logic [31:0] report_word,
                                         logic [63:0] settings_word);
    words_t words;
    if (!v0) w0 = '{data: '0, keep: '0, last: 1'b0};
    if (!v1) w1 = '{data: '0, keep: '0, last: 1'b0};
    words[0] = w0.data[31:0];
    words[1] = w0.data[63:32];
    words[2] = w1.data[31:0];
    words[3] = w1.data[63:32];
    words[4] = {4'b0, irq, w1.keep, w0.keep, w1.last, v1, w0.last, v0};
    words[5] = cmd_word;
    words[6] = health_word;
    words[7] = report_word;
    words[8] = settings_word[31:0];
    words[9] = settings_word[63:32];
    return words;
  endfunction

  function automatic words_t dut_words(record_t rec);
    words_t words;
    words[0] = rec.data0[31:0];
    words[1] = rec.data0[63:32];
    words[2] = rec.data1[31:0];
    words[3] = rec.data1[63:32];
    words[4] = {
      rec.spare, rec.irq, rec.keep1, rec.keep0, rec.last1, rec.valid1, rec.last0, rec.valid0
    };
    words[5] = rec.command;
    words[6] = rec.health[31:0];
    words[7] = rec.report;
    words[8] = rec.settings[31:0];
    words[9] = rec.settings[63:32];
    return words;
  endfunction

  function automatic bit word_valid(words_t rec, int w);
    return rec[4][2*w];
  endfunction

  function automatic stream_word_t word_of(words_t rec, int w);
    stream_word_t word;
    word.data = {rec[2*w+1], rec[2*w]};
    word.keep = rec[4][4+8*w+:8];
    word.last = rec[4][2*w+1];
    return word;
  endfunction

  // MODEL STATE
  int unsigned cycle;
  int cur_slot;
  int cur_frame;
  bit in_slack;
  int slack_left;
  bit frame_seen;
  int taint;
  bit untaint;  // the faulty channel is trusted again after this restart
  fault_mode_e mode;
  bit lose;
  int tready_pct;

  logic [31:0] deliv_word[NumChannels][NumLinks][CmdEnd];
  bit deliv_ok[NumChannels][NumLinks][CmdEnd];
  words_t rec_model[NumChannels];
  words_t fab_rec;
  words_t expect_rec[NumChannels][NumChannels];
  stream_word_t mbuf[NumChannels][$];
  fifo_entry_t mfifo[NumChannels][$];
  int mdrop[NumChannels][NumChannels];
  logic [IrqW-1:0] mirq[NumChannels];
  int lost_expect[NumChannels][NumLinks];
  int lost_seen[NumChannels][NumLinks];
  bit offer_live[NumChannels];

  int n_deliveries;
  int n_words_in;
  int n_words_out;
  int n_drops;
  int n_lost;
  int n_excluded;
  int n_irq;
  int n_flushed;
  int n_two_faced;
  int n_checks;

  task automatic fail(string msg);
    $fatal(1, "FAIL tb_scx cycle %0d frame %0d slot %0d: %s", cycle, cur_frame, cur_slot, msg);
  endtask

  function automatic bit checked(int c);
    return c != taint;
  endfunction

  // EXPECTED VOTE
  function automatic logic [31:0] copy_at(int c, int sender, int n);
    int l;
    l = link_to(c, sender);
    return deliv_ok[c][l][n] ? deliv_word[c][l][n] : '0;
  endfunction

  function automatic logic [31:0] expect_relay(int j, int m, int n);
    int off;
    int s;
    off = n - Cmd2First;
    s   = relayed_source(j, m, off / RecordWords);
    return copy_at(j, s, Cmd1First + off % RecordWords);
  endfunction

  task automatic compute_votes();
    for (int c = 0; c < NumChannels; c++) begin
      for (int s = 0; s < NumChannels; s++) begin
        if (s == c) begin
          expect_rec[c][s] = rec_model[c];
          continue;
        end
        for (int w = 0; w < RecordWords; w++) begin
          logic [31:0] copies[3];
          int k;
          copies[0] = copy_at(c, s, Cmd1First + w);
          k = 1;
          for (int j = 0; j < NumChannels; j++) begin
            int other;
            int pos;
            if (j == c || j == s) continue;
            other = 6 - c - s - j;
            pos = (s > other) ? 1 : 0;
            copies[k] = copy_at(c, j, Cmd2First + RecordWords * pos + w);
            k++;
          end
          expect_rec[c][s][w] = (copies[0] & copies[1]) | (copies[0] & copies[2]) |
              (copies[1] & copies[2]);
        end
        if (checked(c) && checked(s) && expect_rec[c][s] != rec_model[s]) begin
          fail($sformatf("model vote of source %0d at channel %0d lost validity", s, c));
        end
      end
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    for (int c = 0; c < NumChannels; c++) begin
      bit expect_tready;
      bit expect_mvalid;
      if (!checked(c)) continue;
      expect_tready = active && cluster_run && mbuf[c].size() < 2;
      if (s_tready[c] !== expect_tready) fail($sformatf("s_axis.tready of channel %0d", c));
      expect_mvalid = active && cluster_run && mfifo[c].size() > 0;
      if (m_tvalid[c] !== expect_mvalid) fail($sformatf("m_axis.tvalid of channel %0d", c));
      if (expect_mvalid) begin
        fifo_entry_t head;
        head = mfifo[c][0];
        if (m_tdata[c] !== head.word.data || m_tkeep[c] !== head.word.keep ||
            m_tlast[c] !== head.word.last || m_tid[c] !== ChanW'(head.source)) begin
          fail($sformatf(
               "m_axis word of channel %0d: %h from %0d, expected %h from %0d",
               c,
               m_tdata[c],
               m_tid[c],
               head.word.data,
               head.source
               ));
        end
      end
      if (irq_agreed[c] !== (cluster_run ? mirq[c] : '0)) begin
        fail($sformatf("irq_agreed_o of channel %0d is %h, expected %h", c, irq_agreed[c], mirq[c]
             ));
      end
      for (int s = 0; s < NumChannels; s++) begin
        if (drop_count[c][s] !== ErrCountW'(mdrop[c][s])) begin
          fail($sformatf(
               "drop count of source %0d at channel %0d is %0d, expected %0d",
               s,
               c,
               drop_count[c][s],
               mdrop[c][s]
               ));
        end
      end
      if (active && cur_slot == CmdDeliverySlot && frame_seen) begin
        if (agree_valid[c] !== 1'b1 || deliver[c] !== 1'b1) begin
          fail($sformatf("no delivery at channel %0d", c));
        end
        for (int s = 0; s < NumChannels; s++) begin
          if (dut_words(agree_rec[c][s]) !== expect_rec[c][s]) begin
            fail($sformatf(
                 "record of source %0d at channel %0d: %h, expected %h",
                 s,
                 c,
                 dut_words(
                     agree_rec[c][s]
                 ),
                 expect_rec[c][s]
                 ));
          end
        end
        n_checks++;
      end else if (agree_valid[c] !== 1'b0 || deliver[c] !== 1'b0) begin
        fail($sformatf("delivery outside the delivery slot at channel %0d", c));
      end
      for (int d = 0; d < NumChannels; d++) begin
        if (checked(
                d
            ) && (m_tvalid[d] !== m_tvalid[c] ||
                  (m_tvalid[c] && (m_tdata[d] !== m_tdata[c] || m_tid[d] !== m_tid[c])))) begin
          fail($sformatf("m_axis of channels %0d and %0d differ", c, d));
        end
      end
      for (int l = 0; l < NumLinks; l++) begin
        if (agree_lost[c][l]) lost_seen[c][l]++;
      end
    end
  endtask

  // MODEL UPDATE
  task automatic new_frame();
    frame_seen = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int n = 0; n < CmdEnd; n++) begin
          deliv_ok[c][l][n]   = 1'b0;
          deliv_word[c][l][n] = '0;
        end
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      stream_word_t words[2];
      bit valid[2];
      bit take;
      valid = '{1'b0, 1'b0};
      words[0] = '{data: '0, keep: '0, last: 1'b0};
      words[1] = words[0];
      if (restart) begin
        if (mfifo[c].size() > 0 && checked(c)) n_flushed++;
        mbuf[c].delete();
        mfifo[c].delete();
        for (int s = 0; s < NumChannels; s++) mdrop[c][s] = 0;
        mirq[c] = '0;
      end
      take = !restart && cluster_run && mfifo[c].size() <= FifoDepth - 8;
      if (take) begin
        for (int i = 0; i < 2 && i < mbuf[c].size(); i++) begin
          words[i] = mbuf[c][i];
          valid[i] = 1'b1;
        end
        mbuf[c].delete();
      end
      rec_model[c] = pack_record(words[0], valid[0], words[1], valid[1], irq_req[c], command[c],
                                 health[c][31:0], report[c], settings[c]);
    end
    begin
      stream_word_t w0;
      stream_word_t w1;
      w0 = '{data: {$urandom, $urandom}, keep: 8'($urandom), last: 1'($urandom)};
      w1 = '{data: {$urandom, $urandom}, keep: 8'($urandom), last: 1'($urandom)};
      fab_rec = pack_record(w0, 1'b1, w1, 1'b1, 8'($urandom), $urandom, $urandom, $urandom,
                            {$urandom, $urandom});
    end
  endtask

  task automatic observe_tx(int n);
    bit round1;
    round1 = n >= Cmd1First && n < Cmd1First + Cmd1Slots;
    for (int j = 0; j < NumChannels; j++) begin
      for (int l = 0; l < NumLinks; l++) begin
        int m;
        int lr;
        logic [31:0] word;
        bit ok;
        m = chan_on(j, l);
        lr = link_to(m, j);
        word = tx_word[j][l];
        if (checked(j)) begin
          logic [31:0] want;
          want = round1 ? rec_model[j][n-Cmd1First] : expect_relay(j, m, n);
          if (word !== want) begin
            fail($sformatf(
                 "channel %0d link %0d sent %h in slot %0d, expected %h", j, l, word, n, want));
          end
        end else begin
          case (mode)
            FaultTwoFaced, FaultGreedyTwoFaced: word = $urandom;
            FaultGreedy: if (round1) word = fab_rec[n-Cmd1First];
            default: ;
          endcase
        end
        ok = 1'b1;
        if (lose && (j == taint || m == taint) && $urandom_range(3) == 0) ok = 1'b0;
        deliv_word[m][lr][n] = word;
        deliv_ok[m][lr][n]   = ok;
        if (!ok) begin
          lost_expect[m][lr]++;
          n_lost++;
        end
      end
    end
  endtask

  task automatic push_delivery(int c, int level_before);
    int rank;
    rank = 0;
    for (int s = 0; s < NumChannels; s++) begin
      for (int w = 0; w < 2; w++) begin
        if (!word_valid(expect_rec[c][s], w)) continue;
        if (exclude[s]) begin
          n_excluded++;
          continue;
        end
        if (rank < FifoDepth - level_before) begin
          mfifo[c].push_back('{word: word_of(expect_rec[c][s], w), source: s});
        end else begin
          if (mdrop[c][s] < 65535) mdrop[c][s]++;
          n_drops++;
        end
        rank++;
      end
    end
  endtask

  task automatic update_model();
    int level_before[NumChannels];
    for (int c = 0; c < NumChannels; c++) level_before[c] = mfifo[c].size();

    if (cur_slot == 0) new_frame();

    if ((cur_slot >= Cmd1First && cur_slot < Cmd1First + Cmd1Slots) ||
        (cur_slot >= Cmd2First && cur_slot < CmdEnd)) begin
      observe_tx(cur_slot);
    end

    for (int c = 0; c < NumChannels; c++) begin
      if (s_tvalid[c] && s_tready[c]) begin
        offer_live[c] = 1'b0;
        if (checked(c)) begin
          n_words_in++;
          if (!(cur_slot == 0 && restart)) begin
            mbuf[c].push_back('{data: s_tdata[c], keep: s_tkeep[c], last: s_tlast[c]});
          end
        end
      end
      if (checked(c) && m_tvalid[c] && m_tready) begin
        void'(mfifo[c].pop_front());
        n_words_out++;
      end
    end

    if (cur_slot == VoteSlot && frame_seen) begin
      compute_votes();
      for (int c = 0; c < NumChannels; c++) begin
        logic [IrqW-1:0] irq;
        irq = '0;
        for (int s = 0; s < NumChannels; s++) begin
          if (!exclude[s]) irq |= expect_rec[c][s][4][27:20] & irq_enable[s];
        end
        mirq[c] = irq;
        if (irq != '0 && cluster_run) n_irq++;
      end
    end

    if (cur_slot == CmdDeliverySlot && frame_seen) begin
      n_deliveries++;
      if (cluster_run) begin
        for (int c = 0; c < NumChannels; c++) push_delivery(c, level_before[c]);
      end
    end

    if (cur_slot == LostCheckSlot) begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int l = 0; l < NumLinks; l++) begin
          if (checked(c) && lost_seen[c][l] != lost_expect[c][l]) begin
            fail($sformatf(
                 "channel %0d link %0d lost %0d copies, expected %0d",
                 c,
                 l,
                 lost_seen[c][l],
                 lost_expect[c][l]
                 ));
          end
          lost_seen[c][l]   = 0;
          lost_expect[c][l] = 0;
        end
      end
    end
  endtask

  // PHASES
  // Frames are numbered from the first frame edge after reset.
  task automatic enter_frame(int f);
    int unsigned pick;
    restart <= 1'b0;
    pick = $urandom_range(NumChannels - 1);
    if (f == 3) begin
      cluster_run <= 1'b1;
    end else if (f == 15) begin
      taint = int'(pick);
      mode  = FaultTwoFaced;
      lose  = 1'b1;
    end else if (f == 26) begin
      tready_pct = 0;
    end else if (f == 29 || f == 53) begin
      restart <= 1'b1;
      cluster_run <= 1'b0;
      untaint = 1'b1;
      mode = FaultNone;
      lose = 1'b0;
      exclude <= '0;
      tready_pct = 60;
    end else if (f == 31 || f == 55) begin
      cluster_run <= 1'b1;
    end else if (f == 33) begin
      taint = int'(pick);
      mode = FaultGreedy;
      tready_pct = 1;
    end else if (f == 43) begin
      exclude <= 4'(1 << taint);
      tready_pct = 60;
    end
    if (f >= 43 && f < 53) mode = f[0] ? FaultGreedyTwoFaced : FaultGreedy;
    if (mode inside {FaultTwoFaced, FaultGreedyTwoFaced}) n_two_faced++;
    for (int s = 0; s < NumChannels; s++) begin
      irq_enable[s] <= ($urandom_range(3) == 0) ? '1 : IrqW'($urandom);
    end
  endtask

  // DRIVE THE NEXT CYCLE
  task automatic drive_next();
    bit edge_next;
    bit active_next;
    edge_next = 1'b0;
    if (in_slack) begin
      slack_left--;
      if (slack_left == 0) begin
        in_slack  = 1'b0;
        cur_slot  = 0;
        edge_next = 1'b1;
      end
    end else if (cur_slot == NumSlots - 1) begin
      slack_left = $urandom_range(2);
      if (slack_left == 0) begin
        cur_slot  = 0;
        edge_next = 1'b1;
      end else begin
        in_slack = 1'b1;
      end
    end else begin
      cur_slot++;
    end
    active_next = !in_slack;

    if (!in_slack && cur_slot == 0) cur_frame++;
    if (edge_next) begin
      enter_frame(cur_frame);
    end else if (active_next) begin
      restart <= 1'b0;
    end
    faulty <= (taint >= 0) ? NumChannels'(1 << taint) : '0;

    active <= active_next;
    slot <= active_next ? SlotW'(cur_slot) : SlotW'($urandom);
    frame <= FrameNumW'(cur_frame);
    frame_edge <= edge_next;

    // command receive, held through slack cycles like the schedule
    if (active_next) begin
      int n;
      n = cur_slot - RxLag;
      for (int c = 0; c < NumChannels; c++) begin
        if (n >= 0 && ((n >= Cmd1First && n < Cmd1First + Cmd1Slots) ||
                       (n >= Cmd2First && n < CmdEnd))) begin
          rx_valid[c] <= 1'b1;
          rx_kind[c]  <= (n < Cmd2First) ? SlotCmd1 : SlotCmd2;
          rx_slot[c]  <= SlotW'(n);
          for (int l = 0; l < NumLinks; l++) begin
            rx_word[c][l] <= deliv_ok[c][l][n] ? deliv_word[c][l][n] : $urandom;
            rx_ok[c][l]   <= deliv_ok[c][l][n];
          end
        end else begin
          rx_valid[c] <= 1'b0;
          rx_kind[c] <= SlotProc;
          rx_slot[c] <= SlotW'(n);
          rx_word[c] <= {$urandom, $urandom, $urandom};
          rx_ok[c] <= NumLinks'($urandom);
        end
      end
    end

    // local fields, interrupt requests and streams
    for (int c = 0; c < NumChannels; c++) begin
      health_t h;
      h = '0;
      h[31:0] = $urandom;
      health[c]  <= h;
      report[c]  <= $urandom;
      command[c] <= cmd_word_t'($urandom);
      settings[c] <= settings_t'({$urandom, $urandom});
      irq_req[c] <= ($urandom_range(3) == 0) ? IrqW'(1 << $urandom_range(IrqW - 1)) : '0;
      if (!offer_live[c] && $urandom_range(99) < 40) begin
        offer_live[c] = 1'b1;
        s_tdata[c] <= {8'(c), 24'($urandom), $urandom};
        s_tkeep[c] <= 8'($urandom);
        s_tlast[c] <= 1'($urandom);
      end
      s_tvalid[c] <= offer_live[c];
    end
    m_tready <= $urandom_range(99) < tready_pct;
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    cur_slot = StartSlot;
    cur_frame = 0;
    in_slack = 1'b0;
    frame_seen = 1'b0;
    taint = -1;
    untaint = 1'b0;
    mode = FaultNone;
    lose = 1'b0;
    tready_pct = 60;
    for (int c = 0; c < NumChannels; c++) begin
      offer_live[c] = 1'b0;
      mirq[c] = '0;
      for (int s = 0; s < NumChannels; s++) mdrop[c][s] = 0;
      for (int l = 0; l < NumLinks; l++) begin
        lost_seen[c][l]   = 0;
        lost_expect[c][l] = 0;
        for (int n = 0; n < CmdEnd; n++) deliv_ok[c][l][n] = 1'b0;
      end
    end
    active <= 1'b0;
    slot <= '0;
    frame <= '0;
    frame_edge <= 1'b0;
    exclude <= '0;
    cluster_run <= 1'b0;
    restart <= 1'b0;
    irq_enable <= '1;
    m_tready <= 1'b0;
    faulty <= '0;
    rx_valid <= '0;
    s_tvalid <= '0;
    irq_req <= '0;
    for (int c = 0; c < NumChannels; c++) rx_kind[c] <= SlotProc;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    active <= 1'b1;
    slot   <= SlotW'(StartSlot);

    while (cur_frame < NumFrames) begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
      check_outputs();
      if (!cluster_run) begin
        for (int c = 0; c < NumChannels; c++) mirq[c] = '0;
      end
      if (active) update_model();
      if (active && restart && untaint) begin
        taint   = -1;
        untaint = 1'b0;
      end
      if (!cluster_run) begin
        for (int c = 0; c < NumChannels; c++) mirq[c] = '0;
      end
      drive_next();
    end

    run_drop_saturation();

    if (n_checks == 0 || n_words_in == 0 || n_words_out == 0 || n_drops == 0 || n_lost == 0 ||
        n_excluded == 0 || n_irq == 0 || n_flushed == 0 || n_two_faced == 0) begin
      fail($sformatf(
           {
             "nothing checked: records %0d in %0d out %0d drops %0d lost %0d ",
             "excluded %0d irq %0d flushed %0d two-faced %0d"
           },
           n_checks,
           n_words_in,
           n_words_out,
           n_drops,
           n_lost,
           n_excluded,
           n_irq,
           n_flushed,
           n_two_faced
           ));
    end
    $display("PASS tb_scx_%0d records %0d words %0d drops %0d lost %0d", FrameCycles, n_checks,
             n_words_out, n_drops, n_lost);
    $finish;
  end

endmodule
