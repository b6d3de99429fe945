// Unit testbench of the scrubber with the real share array and a slot-level decoder model.
module tb_scrub;
  import ldr_pkg::*;

  parameter int unsigned FrameCycles = 512;
  parameter int unsigned WordsLog2 = 10;

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned FrameLog2 = $clog2(FrameCycles);
  localparam int unsigned BlockPeriod = FrameCycles / ScrubBlocks;
  localparam int unsigned Words = 2 ** WordsLog2;
  localparam int unsigned ResultDelay = ReadLatency - ArToReq - 1;
  localparam int unsigned Window = 64;
  localparam int unsigned History = 256;
  localparam longint FullWords = 64'd1 << WordAddrW;
  localparam longint TargetCycles = 34_000_000;

  // CLOCK, TIME BASE AND DUT
  logic             clk;
  logic             rst_n;
  logic [ChanW-1:0] channel_id;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_regcfg_if regcfg ();
  ldr_res_if res ();
  ldr_shreq_if proc ();
  ldr_shreq_if scrub ();
  ldr_shreq_if rebuild ();
  ldr_shrd_if share_rd ();
  ldr_rebuild_if ctl ();
  logic init_busy;

  ldr_share #(
      .WordsLog2(WordsLog2)
  ) u_share (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .tbase      (tbase),
      .sched      (sched),
      .proc       (proc),
      .scrub      (scrub),
      .rebuild    (rebuild),
      .rd         (share_rd),
      .init_busy_o(init_busy)
  );

  ldr_scrub #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .channel_id_i(channel_id),
      .tbase       (tbase),
      .sched       (sched),
      .regcfg      (regcfg),
      .res         (res),
      .scrub       (scrub),
      .rebuild     (rebuild),
      .ctl         (ctl)
  );

  // INDEPENDENT ENCODER
  logic [7:0] enc_table[NumChannels*2*256];

  function automatic logic [ShareW-1:0] encode(logic [DataW-1:0] word, int k);
    logic [ShareW-1:0] share;
    for (int j = 0; j < NumCodewords; j++) begin
      share[8*j+:8] = enc_table[(k*2+0)*256+int'(word[16*j+:8])] ^
          enc_table[(k*2+1)*256+int'(word[16*j+8+:8])];
    end
    return share;
  endfunction

  // SCHEDULE MODEL
  function automatic slot_kind_e slot_kind(int n, int rate);
    int k;
    k = FrameLog2 - rate;
    if (k < 1) k = 1;
    if (n == 0) return SlotMarker;
    if (n >= Cmd1First && n < Cmd1First + Cmd1Slots) return SlotCmd1;
    if (n >= Cmd2First && n < Cmd2First + Cmd2Slots) return SlotCmd2;
    if ((n + 8) % BlockPeriod < 4) return SlotScrub;
    if (rate != 0 && ((n + 1) % (1 << k)) == 0) return SlotRebuild;
    return SlotProc;
  endfunction

  int slot_q;
  int frame_q;
  int slack_q;
  int rate_cur;
  int rate_next;
  int unsigned cycle;
  int unsigned slot_count;  // active cycles since reset, the share stamp
  bit slack_en;

  assign tbase.active = rst_n && (slack_q == 0);
  assign tbase.slot = SlotW'(slot_q);
  assign tbase.frame = FrameNumW'(frame_q);
  assign tbase.frame_edge = tbase.active && (slot_q == 0);
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  int req_tx;
  assign req_tx = (slot_q + ReqToTx) % NumSlots;
  assign sched.req_kind = slot_kind(req_tx, (req_tx < slot_q) ? rate_next : rate_cur);
  assign sched.req_slot = SlotW'(req_tx);
  int ar_tx;
  assign ar_tx = (slot_q + ArToTx) % NumSlots;
  assign sched.ar_kind = slot_kind(ar_tx, (ar_tx < slot_q) ? rate_next : rate_cur);

  int frame_start;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cycle <= 0;
      slot_q <= 0;
      slack_q <= 0;
      slot_count <= 0;
      frame_q <= frame_start;
      rate_cur <= 0;
    end else if (slack_q != 0) begin
      slack_q <= slack_q - 1;
      if (slack_q == 1) begin
        slot_q   <= 0;
        frame_q  <= frame_q + 1;
        rate_cur <= rate_next;
      end
    end else begin
      slot_count <= slot_count + 1;
      if (slot_q == NumSlots - 1) begin
        int slack;
        slack = slack_en ? $urandom_range(2) : 1;
        if (slack == 0) begin
          slot_q   <= 0;
          frame_q  <= frame_q + 1;
          rate_cur <= rate_next;
        end else begin
          slack_q <= slack;
        end
      end else begin
        slot_q <= slot_q + 1;
      end
    end
  end

  // CONFIGURATION
  logic scrub_en;
  logic [1:0] scrub_period;
  assign regcfg.link_comp = '0;
  assign regcfg.scrub_en = scrub_en;
  assign regcfg.scrub_period = scrub_period;
  assign regcfg.rebuild_rate = 4'(rate_cur);
  assign regcfg.narrow_band = 1'b0;
  assign regcfg.accuse_threshold = '0;
  assign regcfg.accuse_threshold_next = '0;
  assign regcfg.accuse_window = '0;
  assign regcfg.cmd_watchdog = '0;
  assign regcfg.start_watchdog = '0;
  assign regcfg.irq_enable = '0;
  assign regcfg.cmd_write = 1'b0;
  assign regcfg.cmd_word = '0;
  assign ctl.target = '0;

  // REFERENCE MEMORY
  // True word of every address and the bad shares of the three remote channels.
  logic [DataW-1:0] ref_data[Words];
  logic [ShareW-1:0] remote_err[Words][NumChannels];
  logic [ShareW-1:0] local_model[Words];
  int unsigned last_proc_push[Words];  // slot of the newest processor push, plus one
  bit ever_proc[Words];

  // PROCESSOR TRAFFIC
  // Writes of new words and of locally corrupted shares, held until taken.
  bit proc_traffic;
  bit proc_hot;
  bit proc_jam;  // reads and writes on bank 0 in every slot, so the share queue fills
  logic proc_wr_valid;
  logic [WordAddrW-1:0] proc_wr_addr;
  logic [ShareW-1:0] proc_wr_share;
  logic [DataW-1:0] proc_wr_data;
  bit proc_wr_corrupt;

  assign proc.wr_valid = proc_wr_valid;
  assign proc.wr_addr = proc_wr_addr;
  assign proc.wr_share = proc_wr_share;
  assign proc.wr_writeback = 1'b0;
  assign proc.wr_stamp = '0;
  assign proc.rd_valid = rst_n && proc_traffic && (sched.req_kind == SlotProc) &&
      (proc_jam || $urandom_range(1) == 0);
  assign proc.rd_addr = WordAddrW'({$urandom_range(3), 2'b00});
  assign proc.rd_group = '0;

  function automatic int scrub_word(int frame, int p, int offset);
    return (((frame >> p) * 64) + offset) % Words;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proc_wr_valid <= 1'b0;
    end else if (tbase.active && (!proc_wr_valid || proc.wr_ready)) begin
      // One idle slot after each push, so that the model holds the pushed word.
      proc_wr_valid <= 1'b0;
      if (!proc_wr_valid && proc_traffic && !init_busy && (proc_jam || $urandom_range(99) < 6))
      begin
        int w;
        bit corrupt;
        logic [DataW-1:0] d;
        w = proc_hot ? scrub_word(frame_q, int'(scrub_period), $urandom_range(63)) :
            $urandom_range(Words - 1);
        if (proc_jam) w = w & ~3;
        d = {$urandom, $urandom};
        corrupt = ($urandom_range(3) == 0);
        proc_wr_valid <= 1'b1;
        proc_wr_addr <= WordAddrW'(w);
        proc_wr_corrupt <= corrupt;
        proc_wr_data <= d;
        proc_wr_share <= corrupt ? encode(
            ref_data[w], int'(channel_id)
        ) ^ (32'd1 << $urandom_range(
            31
        )) : encode(
            d, int'(channel_id)
        );
      end
    end
  end

  // EXCHANGE AND DECODER MODEL
  typedef struct {
    bit valid;
    slot_kind_e kind;
    int tx_slot;
    bit read;
    int addr;
    logic [DataW-1:0] data;
    logic [NumChannels-1:0][ShareW-1:0] shares;
    int unsigned slot;
  } flight_t;

  flight_t flight[64];

  typedef struct {
    int addr;
    logic [StampW-1:0] stamp;
    logic [ShareW-1:0] share;
    int unsigned read_slot;
  } wb_t;

  wb_t wb_expect[2][$];

  function automatic bit is_share_kind(slot_kind_e kind);
    return kind == SlotProc || kind == SlotScrub || kind == SlotRebuild;
  endfunction

  // Results ResultDelay slots after each request.
  flight_t due;
  logic [NumCodewords-1:0] due_uncorr;
  always_comb begin
    due = flight[(slot_count+64-ResultDelay)%64];
    res.valid = 1'b0;
    res.kind = SlotProc;
    res.tx_slot = '0;
    res.data = '0;
    res.status = '{default: CwClean};
    res.bad_chan = '0;
    res.syndrome = '0;
    res.erase = '0;
    due_uncorr = '0;
    if (slot_count >= ResultDelay && due.valid) begin
      res.valid = 1'b1;
      res.kind = due.kind;
      res.tx_slot = SlotW'(due.tx_slot);
      if (due.read) begin
        res.data = due.data;
        for (int j = 0; j < NumCodewords; j++) begin
          int bad;
          bad = 0;
          for (int k = 0; k < NumChannels; k++) begin
            if (due.shares[k][8*j+:8] != encode(due.data, k) [8*j+:8]) bad++;
          end
          res.status[j] = bad == 0 ? CwClean : bad == 1 ? CwCorrected : CwUncorr;
          due_uncorr[j] = (bad > 1);
        end
        if (due_uncorr != '0) res.data = '0;
      end else begin
        // Fillers of unused slots carry junk that must be ignored.
        res.data   = {due.slot, due.slot};
        res.status = '{default: CwCorrected};
      end
    end
  end

  // WRITE-BACK CHECK
  // Pushes must follow the clean results in order, and the share array's drop rule decides
  // which reach the model.
  int errors;
  int stat_kept;
  int stat_drop_write;
  int stat_drop_age;
  int stat_uncorr;
  int stat_corrected;
  int stat_fillers;
  int lost_model[2];  // write-backs that never reached the share array, by port
  int lost_dut;  // sum of ctl.wb_lost
  int lost_pass_start;  // lost_model[1] when the pass started

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("FAIL scrub: %s (cycle %0d)", msg, cycle);
  endtask

  task automatic check_push(int p, logic [WordAddrW-1:0] addr, logic [ShareW-1:0] share,
                            logic [StampW-1:0] stamp, logic writeback);
    wb_t e;
    if (wb_expect[p].size() == 0) begin
      fail($sformatf("port %0d pushed word %0d with no clean result pending", p, addr));
      return;
    end
    // Write-backs skipped in order were lost at a full queue, and the DUT has counted them.
    e = wb_expect[p].pop_front();
    while (wb_expect[p].size() != 0 && (int'(addr) != e.addr || stamp != e.stamp)) begin
      lost_model[p]++;
      e = wb_expect[p].pop_front();
    end
    if (lost_dut < lost_model[0] + lost_model[1])
      fail($sformatf("%0d write-backs lost, %0d counted", lost_model[0] + lost_model[1], lost_dut));
    if (int'(addr) != e.addr || share != e.share || stamp != e.stamp || !writeback) begin
      fail($sformatf(
           "port %0d push word %0d share %h stamp %0d, expected word %0d share %h stamp %0d",
           p,
           addr,
           share,
           stamp,
           e.addr,
           e.share,
           e.stamp
           ));
      return;
    end
    if (slot_count - e.read_slot >= Window) begin
      stat_drop_age++;
      lost_model[p]++;
    end else if (ever_proc[e.addr] && last_proc_push[e.addr] > e.read_slot) begin
      stat_drop_write++;
    end else begin
      stat_kept++;
      local_model[e.addr] = e.share;
      for (int k = 0; k < NumChannels; k++) remote_err[e.addr][k] = '0;
    end
  endtask

  // READ ORDER AND PASS STATE
  bit start_req;
  bit pass_on;
  int pass_next;
  bit busy_expect;
  int rb_results;
  bit rb_uncorr_seen;
  int unsigned done_due;  // active cycle of the expected done, 0 for none
  int done_count;
  bit scrub_seen[Words];
  int scrub_seen_count;
  bit cover_on;
  int unsigned cover_start;
  int unsigned cover_cycles;
  bit cover_done;
  int scrub_reads;
  int rebuild_reads;
  bit inject_en;
  int shown_pointer;

  assign ctl.start = start_req && tbase.active && (slot_q == 0);

  // MODEL AND CHECKS, ONE SLOT AT A TIME
  always @(posedge clk) begin
    // The loss count is a pulse of one cycle, which may fall in a slack cycle.
    if (rst_n) lost_dut += int'(ctl.wb_lost);

    if (rst_n && tbase.active) begin
      flight_t f;
      int ls;

      shown_pointer = (pass_next < Words) ? pass_next : Words - 1;

      // requests of this slot, against the state before its pushes
      f.valid = is_share_kind(sched.req_kind);
      f.kind = sched.req_kind;
      f.tx_slot = int'(sched.req_slot);
      f.read = !init_busy && ((sched.req_kind == SlotScrub && scrub.rd_valid) ||
          (sched.req_kind == SlotRebuild && rebuild.rd_valid));
      f.addr = int'((sched.req_kind == SlotScrub ? scrub.rd_addr : rebuild.rd_addr) %
          WordAddrW'(Words));
      f.data = ref_data[f.addr];
      f.slot = slot_count;
      for (int k = 0; k < NumChannels; k++) f.shares[k] = encode(f.data, k) ^ remote_err[f.addr][k];

      // local share of the request four slots back
      ls = (slot_count + 64 - ReqToTx) % 64;
      if (flight[ls].read) begin
        if (!share_rd.valid) fail("share array did not present a scrub or rebuild read");
        flight[ls].shares[channel_id] = share_rd.data;
      end

      // result of this slot
      if (slot_count >= ResultDelay && due.valid) begin
        if (due.read) begin
          int p;
          p = (due.kind == SlotScrub) ? 0 : 1;
          if (due_uncorr != '0) begin
            stat_uncorr++;
            if (p == 1) rb_uncorr_seen = 1'b1;
          end else begin
            wb_t e;
            e.addr = due.addr;
            e.stamp = StampW'(due.slot);
            e.share = encode(due.data, int'(channel_id));
            e.read_slot = due.slot;
            wb_expect[p].push_back(e);
            if (due.shares[channel_id] != e.share) stat_corrected++;
          end
          if (p == 1) begin
            rb_results++;
            if (due.addr == Words - 1) done_due = slot_count + 1;
          end
        end else if (due.kind == SlotScrub || due.kind == SlotRebuild) begin
          stat_fillers++;
        end
      end
      flight[slot_count%64] = f;

      // processor push, which counts before the write-backs of the same slot
      if (proc_wr_valid && proc.wr_ready) begin
        int w;
        w = int'(proc_wr_addr[WordsLog2-1:0]);
        last_proc_push[w] = slot_count + 1;
        ever_proc[w] = 1'b1;
        local_model[w] = proc_wr_share;
        if (!proc_wr_corrupt) begin
          ref_data[w] = proc_wr_data;
          for (int k = 0; k < NumChannels; k++) remote_err[w][k] = '0;
        end
      end

      // write-backs
      if (scrub.wr_valid && scrub.wr_ready) begin
        check_push(0, scrub.wr_addr, scrub.wr_share, scrub.wr_stamp, scrub.wr_writeback);
      end
      if (rebuild.wr_valid && rebuild.wr_ready) begin
        check_push(1, rebuild.wr_addr, rebuild.wr_share, rebuild.wr_stamp, rebuild.wr_writeback);
      end

      // remote faults in one or two other channels
      if (inject_en && $urandom_range(99) < 3) begin
        int w;
        int k;
        w = $urandom_range(Words - 1);
        k = (int'(channel_id) + 1 + $urandom_range(2)) % NumChannels;
        remote_err[w][k] = 32'd1 << $urandom_range(31);
      end
    end

    if (rst_n && tbase.active && !init_busy) begin
      bit expect_scrub;

      // scrub order
      expect_scrub = (sched.req_kind == SlotScrub) && scrub_en &&
          ((frame_q & ((1 << scrub_period) - 1)) == 0);
      if (scrub.rd_valid != expect_scrub) fail("scrub read in the wrong slot or frame");
      if (expect_scrub) begin
        int expect_addr;
        int pos;
        pos = int'(sched.req_slot) + 8;
        expect_addr = scrub_word(frame_q, int'(scrub_period),
                                 (pos / BlockPeriod - 1) * 4 + pos % BlockPeriod);
        scrub_reads++;
        if (int'(scrub.rd_addr) != expect_addr) begin
          fail($sformatf("scrub read %0d, expected %0d", scrub.rd_addr, expect_addr));
        end
        if (cover_on && !cover_done) begin
          if (scrub_seen_count == 0) cover_start = cycle;
          if (!scrub_seen[expect_addr]) begin
            scrub_seen[expect_addr] = 1'b1;
            scrub_seen_count++;
            if (scrub_seen_count == Words) begin
              cover_cycles = cycle - cover_start + 1;
              cover_done   = 1'b1;
            end
          end
        end
      end

      // rebuild order
      if (sched.req_kind == SlotRebuild && pass_on && pass_next < Words && !ctl.start) begin
        if (!rebuild.rd_valid || int'(rebuild.rd_addr) != pass_next) begin
          fail($sformatf(
               "rebuild read %0d/%0d, expected %0d", rebuild.rd_valid, rebuild.rd_addr, pass_next));
        end
        pass_next++;
        rebuild_reads++;
      end else if (rebuild.rd_valid) begin
        fail("rebuild read outside a pass");
      end
    end

    // pass status
    if (rst_n && tbase.active) begin
      if (ctl.busy != busy_expect) fail("busy does not follow the pass");
      if (ctl.done != (done_due != 0 && slot_count == done_due)) fail("done at the wrong slot");
      if (ctl.done) begin
        done_count++;
        busy_expect = 1'b0;
        pass_on = 1'b0;
        if (ctl.error != (rb_uncorr_seen || ctl.lost))
          fail("rebuild error does not match the results");
        if (rb_results != Words) fail($sformatf("done after %0d results", rb_results));
      end
      if (ctl.start) begin
        start_req <= 1'b0;
        pass_on = 1'b1;
        pass_next = 0;
        busy_expect = 1'b1;
        rb_results = 0;
        rb_uncorr_seen = 1'b0;
        done_due = 0;
        lost_pass_start = lost_model[1];
      end
      if (ctl.progress != 8'((shown_pointer << 8) >> WordsLog2)) begin
        fail($sformatf("progress %0d for pointer %0d", ctl.progress, shown_pointer));
      end
    end
  end

  // BACKDOOR CHECK
  function automatic logic [ShareW-1:0] stored(int w);
    int row;
    row = w >> 2;
    case (w % 4)
      0: return u_share.gen_bank[0].u_sram.mem[row];
      1: return u_share.gen_bank[1].u_sram.mem[row];
      2: return u_share.gen_bank[2].u_sram.mem[row];
      default: return u_share.gen_bank[3].u_sram.mem[row];
    endcase
  endfunction

  // SEQUENCE
  task automatic wait_active(int n);
    repeat (n) begin
      @(posedge clk);
      while (!tbase.active) @(posedge clk);
    end
  endtask

  task automatic wait_slot0();
    @(posedge clk);
    while (!(tbase.active && slot_q == 0)) @(posedge clk);
  endtask

  task automatic run_pass(int rate, bit expect_error, bit expect_lost);
    // Rebuild slots before the pass must stay unused.
    rate_next = rate;
    wait_slot0();
    wait_active(100);
    wait_slot0();
    start_req = 1'b1;
    while (start_req || busy_expect) @(posedge clk);
    rate_next = 0;
    proc_jam = 1'b0;
    wait_slot0();
    wait_slot0();
    if (expect_error && !ctl.error) fail("pass with uncorrectable words not flagged");
    // the queue has drained, so every loss of the pass is known
    if (wb_expect[1].size() != 0) begin
      lost_model[1] += wb_expect[1].size();
      wb_expect[1].delete();
    end
    if (ctl.lost != (lost_model[1] != lost_pass_start))
      fail($sformatf("rebuild lost flag %0d after %0d lost", ctl.lost,
                     lost_model[1] - lost_pass_start));
    if (expect_lost && !ctl.lost) fail("pass did not lose a write-back");
  endtask

  task automatic quiesce();
    proc_traffic = 1'b0;
    inject_en = 1'b0;
    scrub_en = 1'b0;
    wait_active(200);
  endtask

  int seed;
  string name;
  initial begin
    start_req = 1'b0;
    busy_expect = 1'b0;
    pass_on = 1'b0;
    pass_next = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh("dv/tests/cases/rs_enc_table.hex", enc_table);
    name = $sformatf("scrub_w%0d_f%0d", WordsLog2, FrameCycles);
    channel_id = ChanW'(seed % NumChannels);
    for (int w = 0; w < Words; w++) begin
      ref_data[w] = '0;
      local_model[w] = '0;
      ever_proc[w] = 1'b0;
      last_proc_push[w] = 0;
      for (int k = 0; k < NumChannels; k++) remote_err[w][k] = '0;
    end
    for (int i = 0; i < 64; i++) flight[i].valid = 1'b0;
    scrub_en = 1'b0;
    scrub_period = 2'd0;
    proc_traffic = 1'b0;
    proc_hot = 1'b0;
    proc_jam = 1'b0;
    lost_model = '{0, 0};
    lost_dut = 0;
    lost_pass_start = 0;
    inject_en = 1'b0;
    slack_en = 1'b1;
    rate_next = 0;
    frame_start = 16'hfff0 + seed;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (init_busy) @(posedge clk);

    // Coverage at the default period, no traffic.
    wait_slot0();
    scrub_en = 1'b1;
    cover_on = 1'b1;
    while (!cover_done) @(posedge clk);
    cover_on = 1'b0;

    // Scrub under traffic and injected faults, every period.
    proc_traffic = 1'b1;
    inject_en = 1'b1;
    for (int p = 0; p < 4; p++) begin
      wait_slot0();
      scrub_period = 2'(p);
      proc_hot = (p == 0);
      repeat ((Words / 64) * (1 << p) + 2) wait_slot0();
    end
    scrub_period = 2'd0;
    wait_slot0();
    scrub_en = 1'b0;
    wait_slot0();
    wait_slot0();
    scrub_en = 1'b1;

    // Rebuild passes, one with uncorrectable words, one clean.
    run_pass(FrameLog2 - 1, 1'b0, 1'b0);

    // Jammed share queue: scrub write-backs are lost and counted, then a pass that loses some.
    proc_jam = 1'b1;
    repeat (4) wait_slot0();
    proc_jam = 1'b0;
    repeat (2) wait_slot0();
    if (lost_model[0] == 0) fail("jam lost no scrub write-back");
    proc_jam = 1'b1;
    run_pass(FrameLog2 - 1, 1'b1, 1'b1);
    quiesce();
    for (int i = 0; i < 6; i++) begin
      int w;
      w = $urandom_range(Words - 1);
      remote_err[w][(int'(channel_id)+1)%NumChannels] = 32'h100;
      remote_err[w][(int'(channel_id)+2)%NumChannels] = 32'h100;
    end
    run_pass(FrameLog2 - 3, 1'b1, 1'b0);
    for (int w = 0; w < Words; w++) begin
      for (int k = 0; k < NumChannels; k++) remote_err[w][k] = '0;
    end
    proc_traffic = 1'b1;
    run_pass(FrameLog2 - 2, 1'b0, 1'b0);
    if (ctl.error) fail("error flag of a clean pass");

    // Final comparison after everything has drained.
    quiesce();
    wait_slot0();
    for (int p = 0; p < 2; p++) begin
      if (wb_expect[p].size() != 0)
        fail($sformatf("port %0d lost %0d write-backs", p, wb_expect[p].size()));
    end
    if (lost_dut != lost_model[0] + lost_model[1])
      fail($sformatf("lost write-backs counted %0d, model %0d", lost_dut,
                     lost_model[0] + lost_model[1]));
    for (int w = 0; w < Words; w++) begin
      if (stored(w) !== local_model[w]) begin
        fail($sformatf("word %0d holds %h, expected %h", w, stored(w), local_model[w]));
      end
    end

    $display("METRIC scrub_cover_cycles_reduced %0d", cover_cycles);
    $display("METRIC scrub_cover_cycles_full %0d",
             longint'(cover_cycles) * (FullWords / Words) * (FrameCyclesFull / FrameCycles));
    $display(
        "INFO reads scrub %0d rebuild %0d, write-backs kept %0d, dropped by write %0d, by age %0d, lost %0d/%0d",
        scrub_reads, rebuild_reads, stat_kept, stat_drop_write, stat_drop_age, lost_model[0],
        lost_model[1]);
    $display("INFO corrected local shares %0d, uncorrectable %0d, fillers %0d, passes %0d",
             stat_corrected, stat_uncorr, stat_fillers, done_count);
    if (longint'(cover_cycles) * (FullWords / Words) * (FrameCyclesFull / FrameCycles) >
        TargetCycles)
      fail("scaled scrub coverage misses its target");
    if (stat_drop_write == 0) fail("no write-back was dropped by a processor write");
    if (stat_corrected == 0 || stat_uncorr == 0 || stat_kept == 0) fail("fault mix not covered");
    if (done_count != 4) fail($sformatf("%0d passes done, expected 4", done_count));
    if (errors == 0) $display("PASS %s seed %0d", name, seed);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  end

  initial begin
    #(2 * 400 * FrameCycles * 4);
    $display("FAIL scrub: time-out");
    $finish;
  end

endmodule
