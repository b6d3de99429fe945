// Fault policy: start, adoption, commands, exclusion, rebuild decision, restart and health word.
module ldr_fault
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned WordsLog2   = WordAddrW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             init_busy_i,

    ldr_time_if.dst      tbase,
    ldr_res_if.dst       res,
    ldr_shreq_if.mon     proc_mon,
    ldr_shreq_if.mon     scrub_mon,
    ldr_shreq_if.mon     rebuild_mon,
    ldr_linkstat_if.dst  link_stat0,
    ldr_linkstat_if.dst  link_stat1,
    ldr_linkstat_if.dst  link_stat2,
    ldr_agree_if.dst     agree,
    ldr_regcfg_if.dst    regcfg,
    ldr_local_if.fault   own,
    ldr_fstat_if.fault   fstat,
    ldr_rebuild_if.fault rebuild
);

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned HoldW = $clog2(RestartHoldFrames + 1);
  localparam int unsigned AgeW = 9;  // reaches cmd_watchdog + 2
  localparam int unsigned CountW = 3;  // members of E

  typedef logic [NumChannels-1:0] chan_mask_t;

  typedef enum logic [1:0] {
    StartWaiting = 2'd0,
    StartRunning = 2'd1,
    StartJoined  = 2'd2
  } start_state_e;

  // Agreed fault state, loaded only at frame edges. The event fields hold for the whole
  // frame after their edge and are gated to slot 0 at the outputs.
  typedef struct packed {
    chan_mask_t exclude;
    logic                adopted;
    logic                started;
    logic                cluster_run;
    logic                hold;
    start_state_e        start_state;
    logic [HoldW-1:0]    hold_left;        // edges until the restart releases the cluster
    logic [7:0]          start_count;
    cmd_word_t           wait_word;        // majority word the command watchdog counts
    logic [7:0]          wait_count;
    logic                rb_active;
    logic [ChanW-1:0]    rb_target;
    logic                rb_await;         // the pass is done, decide at the next edge
    logic                rb_failed;
    logic                rb_lost;          // the failed pass lost a write-back
    logic                ev_restart;
    logic                ev_exclude;
    logic                ev_include;
    logic                ev_rebuild_done;
    logic                rb_start;
    logic                clear;
    logic                exec;             // a command executed at the edge
    logic                exec_ok;
    cmd_word_t           exec_word;
  } policy_t;

  // Digest of the agreed records of the current frame.
  typedef struct packed {
    logic                                    seen;
    chan_mask_t                              adopted;
    chan_mask_t                              locked;
    logic                                    any_started;
    logic [CountW-1:0]                       locked_count;
    chan_mask_t                              rb_error;
    chan_mask_t                              rb_lost;
    logic [NumChannels-1:0][NumChannels-1:0] accused_by;    // [d][c]: c accuses d
    logic [NumChannels-1:0][NumChannels-1:0] same_cmd;
    chan_mask_t                              cmd_live;
    logic                                    join_ok;
    chan_mask_t                              join_mask;
    cmd_wait_t                               join_wait;     // peers' command watchdog
    chan_mask_t                              mask_differs;
  } digest_t;

  if (FrameCycles < MinFrameCycles || (FrameCycles & (FrameCycles - 1)) != 0 ||
      FrameCycles > (1 << SlotW)) begin : g_bad_frame
    $fatal(1, "FrameCycles must be a power of two from MinFrameCycles to 2**SlotW");
  end

  function automatic logic [CountW-1:0] count_ones(input chan_mask_t mask);
    logic [CountW-1:0] count;
    count = '0;
    for (int c = 0; c < NumChannels; c++) begin
      count = count + CountW'(mask[c]);
    end
    return count;
  endfunction

  function automatic logic [7:0] inc_sat(input logic [7:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic cmd_word_t plain_word(input cmd_word_t word);
    cmd_word_t plain;
    plain = word;
    plain.reserved = '0;
    return plain;
  endfunction

  // TIME BASE
  logic edge_load;
  logic slot0;
  logic locked;

  assign edge_load = tbase.active & (tbase.slot == SlotW'(NumSlots - 1));
  assign slot0 = tbase.frame_edge;
  assign locked = tbase.running & ~init_busy_i;

  // A channel shows itself locked from its second locked frame on. Its links may still lose
  // records in the first one, and a start decided on those would differ from its peers'.
  logic settled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !locked) begin
      settled_q <= 1'b0;
    end else if (edge_load) begin
      settled_q <= 1'b1;
    end
  end

  // AGREED RECORDS OF THE FRAME
  // Cleared at every edge, so a frame without a delivery decides on default records.
  health_t   [NumChannels-1:0] rec_health_q;
  cmd_word_t [NumChannels-1:0] rec_cmd_q;
  cmd_wait_t [NumChannels-1:0] rec_wait_q;
  logic                        rec_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !locked || edge_load) begin
      rec_health_q <= '0;
      rec_cmd_q <= '0;
      rec_wait_q <= '0;
      rec_seen_q <= 1'b0;
    end else if (tbase.active && agree.valid) begin
      for (int c = 0; c < NumChannels; c++) begin
        rec_health_q[c] <= agree.rec[c].health;
        rec_cmd_q[c] <= plain_word(agree.rec[c].command);
        rec_wait_q[c] <= cmd_wait_t'(agree.rec[c].command.reserved);
      end
      rec_seen_q <= 1'b1;
    end
  end

  // RECORD DIGEST
  policy_t pol_q;
  digest_t dig_d;
  digest_t dig_q;

  always_comb begin
    dig_d = '0;
    dig_d.seen = rec_seen_q;
    for (int c = 0; c < NumChannels; c++) begin
      dig_d.adopted[c] = rec_health_q[c].adopted;
      dig_d.locked[c] = rec_health_q[c].locked;
      dig_d.rb_error[c] = rec_health_q[c].rebuild_error;
      dig_d.rb_lost[c] = rec_health_q[c].rebuild_lost;
      dig_d.cmd_live[c] = rec_cmd_q[c].op != CmdNone;
      dig_d.mask_differs[c] = rec_health_q[c].adopted & (rec_health_q[c].exclude != pol_q.exclude);
      for (int d = 0; d < NumChannels; d++) begin
        dig_d.accused_by[d][c] = rec_health_q[c].accuse[d];
        dig_d.same_cmd[c][d]   = rec_cmd_q[c] == rec_cmd_q[d];
      end
    end
    dig_d.any_started = |{rec_health_q[3].started, rec_health_q[2].started,
                          rec_health_q[1].started, rec_health_q[0].started};
    dig_d.locked_count = count_ones(dig_d.locked);

    // Late join: mask and watchdog of the lowest of two other channels that are started and
    // adopted, run no pass and show the same mask and watchdog. One of any such two is
    // fault-free, so a faulty channel cannot choose what the joiner takes.
    for (int c = NumChannels - 1; c >= 0; c--) begin
      for (int d = 0; d < NumChannels; d++) begin
        if (c != d && ChanW'(c) != channel_id_i && ChanW'(d) != channel_id_i &&
            rec_health_q[c].started && rec_health_q[c].adopted &&
            !rec_health_q[c].rebuild_active &&
            rec_health_q[d].started && rec_health_q[d].adopted &&
            !rec_health_q[d].rebuild_active &&
            rec_health_q[c].exclude == rec_health_q[d].exclude &&
            rec_wait_q[c] == rec_wait_q[d]) begin
          dig_d.join_ok   = 1'b1;
          dig_d.join_mask = rec_health_q[c].exclude;
          dig_d.join_wait = rec_wait_q[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dig_q <= '0;
    end else begin
      dig_q <= dig_d;
    end
  end

  // NEXT EDGE STATE
  // Computed every cycle from the digest and the state, both steady from a few slots after
  // the delivery to the last slot, so the edge only copies a register.
  policy_t                      pol_d;
  policy_t                      pol_next_q;
  logic                         adopt_now;
  logic                         start_now;
  logic                         acting;
  chan_mask_t                   mask;
  chan_mask_t                   member;
  logic       [     CountW-1:0] member_count;
  logic       [NumChannels-1:0] majority;
  logic       [NumChannels-1:0] unanimous;
  logic                         found;
  logic                         found_all;
  cmd_word_t                    found_word;
  logic       [            7:0] wait_count;
  logic                         accused;
  logic       [      ChanW-1:0] accused_chan;

  always_comb begin
    pol_d = pol_q;
    pol_d.ev_restart = 1'b0;
    pol_d.ev_exclude = 1'b0;
    pol_d.ev_include = 1'b0;
    pol_d.ev_rebuild_done = 1'b0;
    pol_d.rb_start = 1'b0;
    pol_d.clear = 1'b0;
    pol_d.exec = 1'b0;
    pol_d.exec_ok = 1'b0;
    pol_d.exec_word = '0;

    // start watchdog and adoption
    pol_d.start_count = (dig_q.locked_count >= CountW'(3)) ? inc_sat(pol_q.start_count) : '0;
    adopt_now = ~pol_q.adopted & dig_q.locked[channel_id_i] & dig_q.join_ok;
    start_now = ~pol_q.adopted & ~dig_q.any_started & dig_q.locked[channel_id_i]
              & ((dig_q.locked_count == CountW'(4))
                 | ((dig_q.locked_count == CountW'(3))
                    & (pol_q.start_count >= regcfg.start_watchdog)));
    acting = pol_q.adopted | adopt_now;
    mask = adopt_now ? dig_q.join_mask : pol_q.exclude;
    if (adopt_now) begin
      pol_d.adopted = 1'b1;
      pol_d.hold = 1'b1;
      pol_d.cluster_run = 1'b0;
      pol_d.start_state = StartJoined;
      pol_d.rb_active = 1'b0;
      pol_d.rb_await = 1'b0;
    end

    // commands
    member = ~mask & dig_q.adopted;
    member_count = count_ones(member);
    for (int c = 0; c < NumChannels; c++) begin
      logic [CountW-1:0] match;
      match = count_ones(member & dig_q.same_cmd[c]);
      majority[c] = member[c] & dig_q.cmd_live[c] & ({match, 1'b0} > {1'b0, member_count});
      unanimous[c] = match == member_count;
    end
    found = 1'b0;
    found_all = 1'b0;
    found_word = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (majority[c]) begin
        found = 1'b1;
        found_all = unanimous[c];
        found_word = rec_cmd_q[c];
      end
    end
    // A joiner goes on from its peers' count when their counted word has the tag of this
    // frame's majority word. An adopted channel never takes a count from a record.
    if (adopt_now) begin
      wait_count = (dig_q.join_wait.count != '0 && dig_q.join_wait.seq == found_word.seq) ?
          inc_sat(dig_q.join_wait.count) : 8'd1;
    end else begin
      wait_count = (found_word == pol_q.wait_word) ? inc_sat(pol_q.wait_count) : 8'd1;
    end
    pol_d.wait_word  = found ? found_word : '0;
    pol_d.wait_count = found ? wait_count : '0;

    if (acting && found && (found_all || wait_count >= regcfg.cmd_watchdog)) begin
      pol_d.exec = 1'b1;
      pol_d.exec_word = found_word;
      pol_d.wait_word = '0;
      pol_d.wait_count = '0;
      unique case (found_word.op)
        CmdExclude: begin
          pol_d.exec_ok = mask == '0;
          if (mask == '0) begin
            mask[found_word.target] = 1'b1;
            pol_d.ev_exclude = 1'b1;
          end
        end
        CmdInclude: begin
          pol_d.exec_ok = mask[found_word.target] & ~pol_d.rb_active;
          if (pol_d.exec_ok) begin
            mask[found_word.target] = 1'b0;
            pol_d.ev_include = 1'b1;
          end
        end
        CmdRestart: begin
          pol_d.exec_ok = 1'b1;
          pol_d.ev_restart = 1'b1;
          pol_d.cluster_run = 1'b0;
          pol_d.hold = 1'b1;
          pol_d.hold_left = HoldW'(RestartHoldFrames);
          pol_d.rb_failed = 1'b0;
          pol_d.rb_lost = 1'b0;
          pol_d.clear = 1'b1;
        end
        CmdReintegrate: begin
          pol_d.exec_ok = mask[found_word.target] & ~pol_d.rb_active;
          if (pol_d.exec_ok) begin
            pol_d.rb_active = 1'b1;
            pol_d.rb_target = found_word.target;
            pol_d.rb_start  = 1'b1;
          end
        end
        CmdClear: begin
          pol_d.exec_ok = 1'b1;
          pol_d.clear   = 1'b1;
        end
        default: begin
          pol_d.exec_ok = 1'b0;
        end
      endcase
    end

    // exclusion by accusation
    accused = 1'b0;
    accused_chan = '0;
    for (int d = NumChannels - 1; d >= 0; d--) begin
      chan_mask_t accusers;
      accusers = member & dig_q.accused_by[d];
      accusers[d] = 1'b0;
      if (count_ones(accusers) >= CountW'(2)) begin
        accused = 1'b1;
        accused_chan = ChanW'(d);
      end
    end
    if (acting && mask == '0 && accused) begin
      mask[accused_chan] = 1'b1;
      pol_d.ev_exclude   = 1'b1;
    end

    // rebuild decision, deferred past a frame without records
    if (acting && pol_q.rb_await && dig_q.seen) begin
      pol_d.rb_active = 1'b0;
      pol_d.rb_await = 1'b0;
      pol_d.ev_rebuild_done = 1'b1;
      if ((member & dig_q.rb_error) == '0) begin
        mask[pol_q.rb_target] = 1'b0;
        pol_d.ev_include = 1'b1;
        pol_d.rb_failed = 1'b0;
        pol_d.rb_lost = 1'b0;
      end else begin
        pol_d.rb_failed = 1'b1;
        pol_d.rb_lost   = (member & dig_q.rb_lost) != '0;
      end
    end

    if (acting) begin
      pol_d.exclude = mask;
    end

    // cluster reset release
    if (!pol_d.ev_restart && pol_q.hold_left != '0) begin
      pol_d.hold_left = pol_q.hold_left - 1'b1;
      if (pol_q.hold_left == HoldW'(1)) begin
        pol_d.cluster_run = 1'b1;
        pol_d.hold = 1'b0;
        pol_d.started = 1'b1;
        pol_d.start_state = StartRunning;
      end
    end

    if (start_now) begin
      pol_d.adopted = 1'b1;
      pol_d.started = 1'b1;
      pol_d.cluster_run = 1'b1;
      pol_d.hold = 1'b0;
      pol_d.start_state = StartRunning;
      pol_d.exclude = ~dig_q.locked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pol_next_q <= '0;
    end else begin
      pol_next_q <= pol_d;
    end
  end

  // EDGE STATE
  // A pass whose done pulse fell in this frame is decided at the next edge. A channel that
  // stops being locked drops out of the agreed state, so it later comes back as a late joiner.
  logic pass_done;
  logic done_seen_q;

  assign pass_done = tbase.active & rebuild.done & pol_q.rb_active & ~pol_q.rb_await;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !locked) begin
      pol_q <= '0;
      done_seen_q <= 1'b0;
    end else if (edge_load) begin
      pol_q <= pol_next_q;
      pol_q.rb_await <= pol_next_q.rb_await
                      | (pol_next_q.rb_active & ~pol_q.rb_await & (done_seen_q | pass_done));
      done_seen_q <= 1'b0;
    end else if (pass_done) begin
      done_seen_q <= 1'b1;
    end
  end

  // Accusations of a differing mask hold through the record of the next frame.
  chan_mask_t       mask_accuse_q;
  logic       [7:0] progress_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !locked) begin
      mask_accuse_q <= '0;
      progress_q <= '0;
    end else if (edge_load) begin
      mask_accuse_q <= pol_q.adopted ? dig_q.mask_differs : '0;
      progress_q <= rebuild.progress;
    end
  end

  // LOCAL COMMAND WORD
  cmd_word_t            cmd_q;
  logic                 cmd_busy_q;
  logic      [AgeW-1:0] cmd_age_q;
  logic      [     7:0] cmd_seq_q;
  logic                 cmd_failed_q;
  logic                 cmd_done_q;
  logic                 cmd_executed;
  logic                 cmd_expired;

  assign cmd_executed = cmd_busy_q & pol_next_q.exec & (pol_next_q.exec_word == cmd_q);
  assign cmd_expired  = cmd_busy_q & (cmd_age_q + 1'b1 >= AgeW'(regcfg.cmd_watchdog) + AgeW'(2));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      cmd_busy_q <= 1'b0;
      cmd_age_q <= '0;
      cmd_seq_q <= '0;
      cmd_failed_q <= 1'b0;
      cmd_done_q <= 1'b0;
    end else begin
      if (edge_load || !locked) begin
        cmd_done_q <= 1'b0;
      end
      // A restart clears the command status in every channel, the held joiner included,
      // which never saw the write, so the restart itself reports nothing.
      if (edge_load && pol_next_q.ev_restart) begin
        cmd_q <= '0;
        cmd_busy_q <= 1'b0;
        cmd_age_q <= '0;
        cmd_seq_q <= '0;
        cmd_failed_q <= 1'b0;
      end else if (regcfg.cmd_write) begin
        cmd_q <= plain_word(regcfg.cmd_word);
        cmd_busy_q <= 1'b1;
        cmd_age_q <= '0;
      end else if (edge_load && (cmd_executed || cmd_expired)) begin
        cmd_busy_q <= 1'b0;
        cmd_seq_q <= cmd_q.seq;
        cmd_failed_q <= ~(cmd_executed & pol_next_q.exec_ok);
        cmd_done_q <= 1'b1;
      end else if (edge_load && cmd_busy_q) begin
        cmd_age_q <= cmd_age_q + 1'b1;
      end
    end
  end

  // LOCAL CAPTURE
  logic [NumChannels-1:0] count_accuse;
  logic                   res_expected;  // a share read was requested ReqToRes slots ago

  // Link errors count only once the channel holds the agreed state, so the start-up of the
  // links, while peers are still unlocked, accuses nobody.
  logic [   NumLinks-1:0] link_errors;
  logic [   NumLinks-1:0] link_missing;

  assign link_errors  = {link_stat2.crc_error, link_stat1.crc_error, link_stat0.crc_error};
  assign link_missing = {link_stat2.missing, link_stat1.missing, link_stat0.missing};

  ldr_fault_cap #(
      .WordsLog2(WordsLog2)
  ) u_cap (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .channel_id_i           (channel_id_i),
      .init_busy_i            (init_busy_i),
      .active_i               (tbase.active),
      .edge_load_i            (edge_load),
      .frame_i                (tbase.frame),
      .proc_rd_valid_i        (proc_mon.rd_valid),
      .proc_rd_addr_i         (proc_mon.rd_addr[WordsLog2-1:0]),
      .proc_rd_group_i        (proc_mon.rd_group),
      .scrub_rd_valid_i       (scrub_mon.rd_valid),
      .scrub_rd_addr_i        (scrub_mon.rd_addr[WordsLog2-1:0]),
      .rebuild_rd_valid_i     (rebuild_mon.rd_valid),
      .rebuild_rd_addr_i      (rebuild_mon.rd_addr[WordsLog2-1:0]),
      .res_valid_i            (res.valid),
      .res_status_i           (res.status),
      .res_bad_chan_i         (res.bad_chan),
      .res_syndrome_i         (res.syndrome),
      .crc_error_i            (link_errors & {NumLinks{pol_q.adopted}}),
      .missing_i              (link_missing & {NumLinks{pol_q.adopted}}),
      .lost_i                 (agree.lost & {NumLinks{pol_q.adopted}}),
      .accuse_threshold_i     (regcfg.accuse_threshold),
      .accuse_threshold_next_i(regcfg.accuse_threshold_next),
      .accuse_window_i        (regcfg.accuse_window),
      .scrub_en_i             (regcfg.scrub_en),
      .scrub_period_i         (regcfg.scrub_period),
      .clear_i                (edge_load & pol_next_q.clear),
      .pass_start_i           (rebuild.start),
      .report_o               (own.report),
      .accuse_o               (count_accuse),
      .req_valid_o            (res_expected)
  );

  // LOST WRITE-BACKS
  // The count is sampled at the edge before every frame n with n mod 4 = 0 and sent as one
  // nibble a frame in frames n to n + 3. The sample takes the count of the edge cycle
  // itself, and the clear of a restart edge, so no loss falls between two samples.
  localparam int unsigned NibbleIndexW = $clog2(WbLostFrames);

  logic [ErrCountW-1:0] wb_lost_q;
  logic [ErrCountW-1:0] wb_lost_d;
  logic [  ErrCountW:0] wb_lost_sum;
  logic [ErrCountW-1:0] wb_sent_q;
  logic [ErrCountW-1:0] wb_sent_d;
  logic                 wb_clear;
  logic                 wb_sample;

  assign wb_clear = edge_load & pol_next_q.clear;
  assign wb_sample = edge_load & (tbase.frame[NibbleIndexW-1:0] == '1);
  assign wb_lost_sum = {1'b0, wb_lost_q} + (ErrCountW + 1)'(rebuild.wb_lost);

  always_comb begin
    if (wb_clear) begin
      wb_lost_d = '0;
    end else if (wb_lost_sum[ErrCountW]) begin
      wb_lost_d = '1;
    end else begin
      wb_lost_d = wb_lost_sum[ErrCountW-1:0];
    end
  end

  always_comb begin
    wb_sent_d = wb_sent_q;
    if (wb_sample || wb_clear) begin
      wb_sent_d = wb_sample ? wb_lost_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_lost_q <= '0;
      wb_sent_q <= '0;
    end else begin
      wb_lost_q <= wb_lost_d;
      wb_sent_q <= wb_sent_d;
    end
  end

  // LOCAL FIELDS OF THE HEALTH WORD
  // The rebuild status and the nibble of the next frame are taken at the edge, so no input
  // reaches the record built in slot 0 through logic.
  logic [NibbleIndexW-1:0] next_nibble;
  logic [WbLostNibbleW-1:0] wb_nibble_q;
  logic rb_error_q;
  logic rb_lost_q;

  assign next_nibble = tbase.frame[NibbleIndexW-1:0] + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_nibble_q <= '0;
      rb_error_q  <= 1'b0;
      rb_lost_q   <= 1'b0;
    end else if (edge_load) begin
      wb_nibble_q <= wb_sent_d[WbLostNibbleW*next_nibble+:WbLostNibbleW];
      rb_error_q  <= rebuild.error;
      rb_lost_q   <= rebuild.lost;
    end
  end

  // HEALTH WORD AND COMMAND
  always_comb begin
    own.health = '0;
    own.health.exclude = pol_q.exclude;
    own.health.rebuild_lost = rb_lost_q;
    own.health.erasure = |pol_q.exclude;
    own.health.accuse = count_accuse | mask_accuse_q;
    own.health.locked = settled_q;
    own.health.started = pol_q.started;
    own.health.adopted = pol_q.adopted;
    own.health.rebuild_active = pol_q.rb_active;
    own.health.rebuild_target = pol_q.rb_target;
    own.health.rebuild_error = rb_error_q;
    own.health.cluster_hold = pol_q.hold;
    own.health.rebuild_progress = progress_q;
    own.health.wb_lost = wb_nibble_q;
  end

  always_comb begin
    own.command = cmd_busy_q ? cmd_q : '0;
    own.command.reserved = cmd_wait_t'{seq: pol_q.wait_word.seq, count: pol_q.wait_count};
  end

  // AGREED STATUS AND EVENTS
  assign fstat.exclude = pol_q.exclude;
  assign fstat.adopted = pol_q.adopted;
  assign fstat.cluster_run = pol_q.cluster_run;
  assign fstat.rebuild_active = pol_q.rb_active;
  assign fstat.rebuild_target = pol_q.rb_target;
  assign fstat.rebuild_progress = progress_q;
  assign fstat.rebuild_failed = pol_q.rb_failed;
  assign fstat.rebuild_wb_lost = pol_q.rb_lost;
  assign fstat.cmd_busy = cmd_busy_q;
  assign fstat.cmd_seq = cmd_seq_q;
  assign fstat.cmd_failed = cmd_failed_q;
  assign fstat.start_state = pol_q.start_state;
  assign fstat.restart = slot0 & pol_q.ev_restart;
  assign fstat.ev_exclude = slot0 & pol_q.ev_exclude;
  assign fstat.ev_include = slot0 & pol_q.ev_include;
  assign fstat.ev_rebuild_done = slot0 & pol_q.ev_rebuild_done;
  assign fstat.ev_cmd_done = slot0 & cmd_done_q;

  assign rebuild.start = slot0 & pol_q.rb_start;
  assign rebuild.target = pol_q.rb_target;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
          tbase.started,
          tbase.tx_ctrl,
          tbase.tx_state,
          tbase.tx_subframe,
          proc_mon.rd_addr,
          scrub_mon.rd_addr,
          rebuild_mon.rd_addr,
          scrub_mon.rd_group,
          rebuild_mon.rd_group,
          res.kind,
          res.tx_slot,
          res.data,
          res.erase,
          link_stat0.aligned,
          link_stat1.aligned,
          link_stat2.aligned,
          regcfg.link_comp,
          regcfg.narrow_band,
          regcfg.own_settings,
          regcfg.rebuild_rate,
          regcfg.irq_enable,
          rebuild.busy,
          res_expected
  };

endmodule
