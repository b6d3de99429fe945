// Four fault policies closed through a model of the exchange, checked against a reference model.
module tb_fault;
  import ldr_pkg::*;

  parameter int unsigned FrameCycles = 512;
  parameter int unsigned WordsLog2 = 8;

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned ReqToRes = ReqToTx + ReleaseDelay + DecodeStages;
  localparam int unsigned Liar = 3;
  localparam int unsigned MaxCycles = 400 * (FrameCycles + 2);

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS
  logic t_active;
  logic [SlotW-1:0] t_slot;
  logic [FrameNumW-1:0] t_frame;
  logic t_edge;
  bit [3:0] settled;
  logic [NumChannels-1:0] rst_n;
  logic [NumChannels-1:0] init_busy;
  logic [NumChannels-1:0] down;  // frame clock of the channel stopped
  logic [NumChannels-1:0] res_valid;
  cw_status_e [NumChannels-1:0][NumCodewords-1:0] res_status;
  logic [NumChannels-1:0][NumCodewords-1:0][ChanW-1:0] res_bad_chan;
  logic [NumChannels-1:0][NumCodewords-1:0][SyndW-1:0] res_syndrome;
  logic [NumChannels-1:0][NumLinks-1:0] rd_valid;
  logic [NumChannels-1:0][WordAddrW-1:0] rd_addr;
  logic [NumChannels-1:0][GroupW-1:0] rd_group;  // driven on every requester, kept for the processor only
  logic [NumChannels-1:0][NumLinks-1:0] crc_error;
  logic [NumChannels-1:0][NumLinks-1:0] missing;
  logic [NumChannels-1:0][NumLinks-1:0] lost;
  logic agree_valid;
  record_t [NumChannels-1:0] agree_rec;
  logic scrub_en;
  logic [1:0] scrub_period;
  logic [ErrCountW-1:0] accuse_threshold;  // agreed for the next frame
  logic [ErrCountW-1:0] threshold_agreed;  // in force, taken at the edge
  logic [3:0] accuse_window;
  logic [7:0] cmd_watchdog;
  logic [7:0] start_watchdog;
  logic [NumChannels-1:0] cmd_write;
  cmd_word_t [NumChannels-1:0] cmd_word;
  logic [NumChannels-1:0] rb_done;
  logic [NumChannels-1:0] rb_error;
  logic [NumChannels-1:0][7:0] rb_progress;
  logic [NumChannels-1:0] rb_lost;
  logic [NumChannels-1:0][2:0] wb_lost;

  // DUT OUTPUTS
  health_t [NumChannels-1:0] o_health;
  logic [NumChannels-1:0][PayloadW-1:0] o_report;
  cmd_word_t [NumChannels-1:0] o_command;
  logic [NumChannels-1:0][NumChannels-1:0] o_exclude;
  logic [NumChannels-1:0] o_adopted;
  logic [NumChannels-1:0] o_run;
  logic [NumChannels-1:0] o_rb_active;
  logic [NumChannels-1:0][ChanW-1:0] o_rb_target;
  logic [NumChannels-1:0][7:0] o_rb_progress;
  logic [NumChannels-1:0] o_rb_failed;
  logic [NumChannels-1:0] o_rb_wb_lost;
  logic [NumChannels-1:0] o_cmd_busy;
  logic [NumChannels-1:0][7:0] o_cmd_seq;
  logic [NumChannels-1:0] o_cmd_failed;
  logic [NumChannels-1:0][1:0] o_start_state;
  logic [NumChannels-1:0][5:0] o_events;  // restart, exclude, include, done, cmd, start
  logic [NumChannels-1:0][ChanW-1:0] o_start_target;

  for (genvar i = 0; i < NumChannels; i++) begin : g_chan
    ldr_time_if tbase ();
    ldr_res_if res ();
    ldr_shreq_if proc_mon ();
    ldr_shreq_if scrub_mon ();
    ldr_shreq_if rebuild_mon ();
    ldr_linkstat_if link_stat0 ();
    ldr_linkstat_if link_stat1 ();
    ldr_linkstat_if link_stat2 ();
    ldr_agree_if agree ();
    ldr_regcfg_if regcfg ();
    ldr_local_if own ();
    ldr_fstat_if fstat ();
    ldr_rebuild_if rebuild ();

    assign tbase.active = t_active & ~down[i];
    assign tbase.slot = t_slot;
    assign tbase.frame = t_frame;
    assign tbase.frame_edge = t_edge & ~down[i];
    assign tbase.running = ~down[i];
    assign tbase.started = 1'b0;
    assign tbase.tx_ctrl = CtrlNone;
    assign tbase.tx_state = '0;
    assign tbase.tx_subframe = '0;

    assign res.valid = res_valid[i];
    assign res.kind = SlotProc;
    assign res.tx_slot = '0;
    assign res.data = '0;
    assign res.status = res_status[i];
    assign res.bad_chan = res_bad_chan[i];
    assign res.syndrome = res_syndrome[i];
    assign res.erase = '0;
    assign proc_mon.rd_valid = rd_valid[i][ReqProc];
    assign proc_mon.rd_addr = rd_addr[i];
    assign proc_mon.rd_group = rd_group[i];
    assign scrub_mon.rd_valid = rd_valid[i][ReqScrub];
    assign scrub_mon.rd_addr = rd_addr[i];
    assign scrub_mon.rd_group = rd_group[i];
    assign rebuild_mon.rd_valid = rd_valid[i][ReqRebuild];
    assign rebuild_mon.rd_addr = rd_addr[i];
    assign rebuild_mon.rd_group = rd_group[i];
    assign link_stat0.crc_error = crc_error[i][0];
    assign link_stat0.missing = missing[i][0];
    assign link_stat0.aligned = 1'b1;
    assign link_stat1.crc_error = crc_error[i][1];
    assign link_stat1.missing = missing[i][1];
    assign link_stat1.aligned = 1'b1;
    assign link_stat2.crc_error = crc_error[i][2];
    assign link_stat2.missing = missing[i][2];
    assign link_stat2.aligned = 1'b1;
    assign agree.valid = agree_valid;
    assign agree.rec = agree_rec;
    assign agree.lost = lost[i];
    assign regcfg.link_comp = '0;
    assign regcfg.scrub_en = scrub_en;
    assign regcfg.scrub_period = scrub_period;
    assign regcfg.rebuild_rate = 4'd1;
    assign regcfg.narrow_band = 1'b0;
    assign regcfg.accuse_threshold = threshold_agreed;
    assign regcfg.accuse_threshold_next = accuse_threshold;
    assign regcfg.accuse_window = accuse_window;
    assign regcfg.cmd_watchdog = cmd_watchdog;
    assign regcfg.start_watchdog = start_watchdog;
    assign regcfg.irq_enable = '0;
    assign regcfg.cmd_write = cmd_write[i];
    assign regcfg.cmd_word = cmd_word[i];
    assign rebuild.busy = 1'b0;
    assign rebuild.done = rb_done[i];
    assign rebuild.error = rb_error[i];
    assign rebuild.progress = rb_progress[i];
    assign rebuild.lost = rb_lost[i];
    assign rebuild.wb_lost = wb_lost[i];

    ldr_fault #(
        .FrameCycles(FrameCycles),
        .WordsLog2  (WordsLog2)
    ) dut (
        .clk_i       (clk),
        .rst_ni      (rst_n[i]),
        .channel_id_i(ChanW'(i)),
        .init_busy_i (init_busy[i]),
        .tbase       (tbase),
        .res         (res),
        .proc_mon    (proc_mon),
        .scrub_mon   (scrub_mon),
        .rebuild_mon (rebuild_mon),
        .link_stat0  (link_stat0),
        .link_stat1  (link_stat1),
        .link_stat2  (link_stat2),
        .agree       (agree),
        .regcfg      (regcfg),
        .own         (own),
        .fstat       (fstat),
        .rebuild     (rebuild)
    );

    assign o_health[i] = own.health;
    assign o_report[i] = own.report;
    assign o_command[i] = own.command;
    assign o_exclude[i] = fstat.exclude;
    assign o_adopted[i] = fstat.adopted;
    assign o_run[i] = fstat.cluster_run;
    assign o_rb_active[i] = fstat.rebuild_active;
    assign o_rb_target[i] = fstat.rebuild_target;
    assign o_rb_progress[i] = fstat.rebuild_progress;
    assign o_rb_failed[i] = fstat.rebuild_failed;
    assign o_rb_wb_lost[i] = fstat.rebuild_wb_lost;
    assign o_cmd_busy[i] = fstat.cmd_busy;
    assign o_cmd_seq[i] = fstat.cmd_seq;
    assign o_cmd_failed[i] = fstat.cmd_failed;
    assign o_start_state[i] = fstat.start_state;
    assign o_events[i] = {
      rebuild.start,
      fstat.ev_cmd_done,
      fstat.ev_rebuild_done,
      fstat.ev_include,
      fstat.ev_exclude,
      fstat.restart
    };
    assign o_start_target[i] = rebuild.target;
  end

  // REFERENCE MODEL STATE
  typedef struct {
    bit [3:0] exclude;
    bit adopted;
    bit started;
    bit run;
    bit hold;
    int start_state;
    int hold_left;
    int start_count;
    cmd_word_t wait_word;
    int wait_count;
    bit rb_active;
    int rb_target;
    bit rb_await;
    bit rb_failed;
    bit rb_wb_lost;
    bit done_seen;
    bit [5:0] events;  // as o_events
    bit [3:0] mask_accuse;
    int progress;
    // local command word
    cmd_word_t cmd;
    bit cmd_busy;
    int cmd_age;
    int cmd_seq;
    bit cmd_failed;
    // agreed records of the frame
    bit seen;
    health_t rec_health[NumChannels];
    cmd_word_t rec_cmd[NumChannels];  // reserved bits cleared
    cmd_wait_t rec_wait[NumChannels];
  } model_t;

  typedef struct {
    int count[14];  // symbol 0-3, crc 0-2, missing 0-2, lost 0-2, uncorrectable
    logic [31:0] cap_addr[4];
    logic [31:0] cap_synd[4];
    int pass_uncorr;
    int scrub_passes;
    int wb_lost;
    logic [15:0] wb_sent;  // count sampled for the nibbles of the current group
    int window[NumChannels];
    int window_prev[NumChannels];
    // rebuild status taken at the edge for the record of the next frame
    bit rb_error;
    bit rb_lost;
  } local_t;

  typedef struct {
    bit valid;
    int requester;
    int group;
    int addr;
  } req_t;

  model_t m[NumChannels];
  local_t lm[NumChannels];
  req_t req_line[NumChannels][ReqToRes];

  // scenario knobs
  bit lie;  // the liar's record is replaced by liar_rec
  record_t liar_rec;
  bit [3:0] lose_rec;  // records replaced by the default record this frame
  int named_bias[NumChannels];  // channel named by most corrected codewords, or -1
  int noise;  // background error rate, per mille of cycles
  int cycle;
  int frame_count;
  record_t frame_rec[NumChannels];
  int pass_frames;  // frames from rebuild start to done
  bit [3:0] pass_error;  // channels whose pass reads an uncorrectable word
  bit [3:0] pass_lost;  // channels whose pass loses a write-back
  int wb_rate;  // lost write-backs, per cent of cycles
  int pass_left[NumChannels];
  int checks;
  bit [3:0] cmd_req;
  cmd_word_t cmd_req_word[NumChannels];

  // coverage of the scenarios
  int cov_start4, cov_start3, cov_wd_clear, cov_join, cov_unanimous, cov_majority, cov_expired;
  int cov_ignored, cov_accused, cov_restart, cov_incl_ok, cov_incl_fail, cov_reports, cov_drop;
  int cov_count_taken, cov_pass_lost, cov_wb_nibbles;

  task automatic fail(string what);
    $fatal(1, "FAIL tb_fault_%0d cycle %0d frame %0d slot %0d: %s", FrameCycles, cycle, t_frame,
           t_slot, what);
  endtask

  function automatic int count4(bit [3:0] mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]) + int'(mask[3]);
  endfunction

  function automatic int sat16(int value);
    return value > 65535 ? 65535 : value;
  endfunction

  // POLICY MODEL AT A FRAME EDGE
  // Written from the rules of the specification: command, exclusion by accusation, rebuild
  // decision, cluster reset release, in that order.
  task automatic model_edge(int i, bit pass_done_now);
    model_t s;
    model_t n;
    bit [3:0] locked;
    bit [3:0] adopted;
    bit [3:0] members;
    bit any_started;
    bit join_ok;
    bit [3:0] join_mask;
    cmd_wait_t join_wait;
    bit joining;
    bit start;
    bit acting;
    bit [3:0] mask;
    int best;
    s = m[i];
    n = s;
    n.events = '0;
    for (int c = 0; c < NumChannels; c++) begin
      locked[c]  = s.rec_health[c].locked;
      adopted[c] = s.rec_health[c].adopted;
    end
    any_started = 0;
    for (int c = 0; c < NumChannels; c++) any_started |= s.rec_health[c].started;

    // adoption and power-up start
    join_ok   = 0;
    join_mask = '0;
    join_wait = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      for (int d = NumChannels - 1; d >= 0; d--) begin
        health_t hc, hd;
        hc = s.rec_health[c];
        hd = s.rec_health[d];
        if (c != d && c != i && d != i && hc.started && hc.adopted && hd.started && hd.adopted
            && !hc.rebuild_active && !hd.rebuild_active && hc.exclude == hd.exclude
            && s.rec_wait[c] == s.rec_wait[d]) begin
          join_ok   = 1;
          join_mask = hc.exclude;
          join_wait = s.rec_wait[c];
        end
      end
    end
    joining = !s.adopted && locked[i] && join_ok;
    start = !s.adopted && !any_started && locked[i] &&
        (count4(locked) == 4 || (count4(locked) == 3 && s.start_count >= int'(start_watchdog)));
    n.start_count = count4(locked) >= 3 ? (s.start_count == 255 ? 255 : s.start_count + 1) : 0;
    acting = s.adopted || joining;
    mask = joining ? join_mask : s.exclude;
    if (joining) begin
      n.adopted = 1;
      n.hold = 1;
      n.run = 0;
      n.start_state = 2;
      n.rb_active = 0;
      n.rb_await = 0;
      cov_join++;
    end

    // command
    members = ~mask & adopted;
    best = -1;
    for (int c = 0; c < NumChannels; c++) begin
      int votes;
      votes = 0;
      for (int d = 0; d < NumChannels; d++) begin
        if (members[d] && s.rec_cmd[d] == s.rec_cmd[c]) votes++;
      end
      if (best < 0 && members[c] && s.rec_cmd[c].op != CmdNone && 2 * votes > count4(members)) begin
        best = c;
      end
    end
    if (best < 0) begin
      n.wait_word  = '0;
      n.wait_count = 0;
    end else begin
      cmd_word_t w;
      int votes;
      int waited;
      bit ok;
      w = s.rec_cmd[best];
      votes = 0;
      for (int d = 0; d < NumChannels; d++) if (members[d] && s.rec_cmd[d] == w) votes++;
      if (joining) begin
        waited = (join_wait.count != 0 && join_wait.seq == w.seq) ?
            (join_wait.count == 255 ? 255 : join_wait.count + 1) : 1;
        if (join_wait.count != 0) cov_count_taken++;
      end else begin
        waited = (w == s.wait_word) ? (s.wait_count == 255 ? 255 : s.wait_count + 1) : 1;
      end
      n.wait_word  = w;
      n.wait_count = waited;
      if (acting && (votes == count4(members) || waited >= int'(cmd_watchdog))) begin
        if (votes == count4(members)) cov_unanimous++;
        else cov_majority++;
        n.wait_word = '0;
        n.wait_count = 0;
        ok = 0;
        case (w.op)
          CmdExclude: begin
            ok = mask == 0;
            if (ok) begin
              mask[w.target] = 1;
              n.events[1] = 1;
            end
          end
          CmdInclude: begin
            ok = mask[w.target] && !n.rb_active;
            if (ok) begin
              mask[w.target] = 0;
              n.events[2] = 1;
            end
          end
          CmdRestart: begin
            ok = 1;
            n.events[0] = 1;
            n.run = 0;
            n.hold = 1;
            n.hold_left = RestartHoldFrames;
            n.rb_failed = 0;
            n.rb_wb_lost = 0;
          end
          CmdReintegrate: begin
            ok = mask[w.target] && !n.rb_active;
            if (ok) begin
              n.rb_active = 1;
              n.rb_target = w.target;
              n.events[5] = 1;
            end
          end
          CmdClear: ok = 1;
          default:  ok = 0;
        endcase
        if (w.op == CmdRestart || w.op == CmdClear) clear_local(i);
        if (w.op == CmdRestart) begin
          n.cmd_busy = 0;
          n.cmd_seq = 0;
          n.cmd_failed = 0;
        end else if (s.cmd_busy && w == s.cmd) begin
          n.cmd_busy = 0;
          n.cmd_seq = s.cmd.seq;
          n.cmd_failed = !ok;
          n.events[4] = 1;
        end
      end
    end

    // accusation
    if (acting && mask == 0) begin
      for (int d = 0; d < NumChannels; d++) begin
        int accusers;
        accusers = 0;
        for (int c = 0; c < NumChannels; c++) begin
          if (c != d && members[c] && s.rec_health[c].accuse[d]) accusers++;
        end
        if (accusers >= 2 && mask == 0) begin
          mask[d] = 1;
          n.events[1] = 1;
          cov_accused++;
        end
      end
    end

    // rebuild decision
    if (acting && s.rb_await && s.seen) begin
      bit error_seen;
      bit lost_seen;
      error_seen = 0;
      lost_seen  = 0;
      for (int c = 0; c < NumChannels; c++) begin
        if (members[c] && s.rec_health[c].rebuild_error) error_seen = 1;
        if (members[c] && s.rec_health[c].rebuild_lost) lost_seen = 1;
      end
      n.rb_active = 0;
      n.rb_await  = 0;
      n.events[3] = 1;
      if (!error_seen) begin
        mask[s.rb_target] = 0;
        n.events[2] = 1;
        n.rb_failed = 0;
        n.rb_wb_lost = 0;
        cov_incl_ok++;
      end else begin
        n.rb_failed = 1;
        n.rb_wb_lost = lost_seen;
        cov_incl_fail++;
        if (lost_seen) cov_pass_lost++;
      end
    end
    if (acting) n.exclude = mask;

    // release
    if (!n.events[0] && s.hold_left > 0) begin
      n.hold_left = s.hold_left - 1;
      if (s.hold_left == 1) begin
        n.run = 1;
        n.hold = 0;
        n.started = 1;
        n.start_state = 1;
      end
    end
    if (start) begin
      n.adopted = 1;
      n.started = 1;
      n.run = 1;
      n.hold = 0;
      n.start_state = 1;
      n.exclude = ~locked;
      if (count4(locked) == 4) cov_start4++;
      else cov_start3++;
    end

    // pass done in this frame, decided at the next edge
    if (n.rb_active && s.rb_active && !s.rb_await && (s.done_seen || pass_done_now)) begin
      n.rb_await = 1;
    end
    n.done_seen = 0;

    // local command expiry
    if (s.cmd_busy && n.cmd_busy) begin
      if (s.cmd_age + 1 >= int'(cmd_watchdog) + 2) begin
        n.cmd_busy = 0;
        n.cmd_seq = s.cmd.seq;
        n.cmd_failed = 1;
        n.events[4] = 1;
        cov_expired++;
      end else begin
        n.cmd_age = s.cmd_age + 1;
      end
    end

    n.mask_accuse = '0;
    if (s.adopted) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (s.rec_health[c].adopted && s.rec_health[c].exclude != s.exclude) n.mask_accuse[c] = 1;
      end
    end
    n.progress = rb_progress[i];
    n.seen = 0;
    for (int c = 0; c < NumChannels; c++) begin
      n.rec_health[c] = '0;
      n.rec_cmd[c] = '0;
      n.rec_wait[c] = '0;
    end
    m[i] = n;
  endtask

  // A channel that is not locked still ages its own command word.
  task automatic command_age(int i);
    if (!m[i].cmd_busy) return;
    if (m[i].cmd_age + 1 >= int'(cmd_watchdog) + 2) begin
      m[i].cmd_busy = 0;
      m[i].cmd_seq = m[i].cmd.seq;
      m[i].cmd_failed = 1;
      cov_expired++;
    end else begin
      m[i].cmd_age++;
    end
  endtask

  task automatic model_reset(int i, bit keep_command);
    model_t n;
    n = '{default: 0};
    n.wait_word = '0;
    for (int c = 0; c < NumChannels; c++) begin
      n.rec_health[c] = '0;
      n.rec_cmd[c] = '0;
      n.rec_wait[c] = '0;
    end
    if (keep_command) begin
      n.cmd = m[i].cmd;
      n.cmd_busy = m[i].cmd_busy;
      n.cmd_age = m[i].cmd_age;
      n.cmd_seq = m[i].cmd_seq;
      n.cmd_failed = m[i].cmd_failed;
    end else begin
      n.cmd = '0;
    end
    m[i] = n;
  endtask

  // LOCAL COUNTER MODEL
  task automatic clear_local(int i);
    for (int k = 0; k < 14; k++) lm[i].count[k] = 0;
    for (int k = 0; k < 4; k++) begin
      lm[i].cap_addr[k] = '0;
      lm[i].cap_synd[k] = '0;
    end
    lm[i].pass_uncorr  = 0;
    lm[i].scrub_passes = 0;
    lm[i].wb_lost = 0;
    lm[i].wb_sent = '0;
  endtask

  task automatic local_reset(int i);
    clear_local(i);
    for (int d = 0; d < NumChannels; d++) begin
      lm[i].window[d] = 0;
      lm[i].window_prev[d] = 0;
    end
    lm[i].rb_error = 0;
    lm[i].rb_lost = 0;
    for (int k = 0; k < ReqToRes; k++) req_line[i][k] = '{valid: 0, requester: 0, group: 0, addr: 0};
  endtask

  // Both windows are compared with the threshold in force now.
  function automatic bit [3:0] count_accuse(int i);
    bit [3:0] accuse;
    accuse = '0;
    for (int d = 0; d < NumChannels; d++) begin
      if (d != i && threshold_agreed != 0 && (lm[i].window[d] >= int'(threshold_agreed)
          || lm[i].window_prev[d] >= int'(threshold_agreed)))
        accuse[d] = 1;
    end
    return accuse;
  endfunction

  function automatic int link_to(int i, int d);
    return (d - i - 1 + 2 * NumChannels) % NumChannels;
  endfunction

  // Counts what the DUT samples at this edge, before any clear of the same edge.
  task automatic local_cycle(int i, bit active, bit edge_load);
    req_t out;
    bit [3:0] named;
    int corr;
    int uncorr;
    int step[NumChannels];
    out = req_line[i][ReqToRes-1];
    named = '0;
    corr = -1;
    uncorr = -1;
    for (int d = 0; d < NumChannels; d++) step[d] = 0;
    if (active && res_valid[i]) begin
      for (int j = NumCodewords - 1; j >= 0; j--) begin
        if (res_status[i][j] == CwCorrected) begin
          named[res_bad_chan[i][j]] = 1;
          corr = j;
        end
        if (res_status[i][j] == CwUncorr) uncorr = j;
      end
      for (int d = 0; d < NumChannels; d++) begin
        if (named[d]) begin
          lm[i].count[d] = sat16(lm[i].count[d] + 1);
          step[d]++;
        end
      end
      if (uncorr >= 0) begin
        logic [31:0] a;
        lm[i].count[13] = sat16(lm[i].count[13] + 1);
        a = {1'b1, 4'd0, 2'(out.group), 2'(uncorr), 2'd0, 2'(out.requester), 19'(out.addr)};
        if (!lm[i].cap_addr[2][31]) begin
          lm[i].cap_addr[2] = a;
          lm[i].cap_synd[2] = {1'b1, 15'd0, res_syndrome[i][uncorr]};
        end
        lm[i].cap_addr[3] = a;
        lm[i].cap_synd[3] = {1'b1, 15'd0, res_syndrome[i][uncorr]};
        if (out.requester == ReqRebuild) lm[i].pass_uncorr = sat16(lm[i].pass_uncorr + 1);
      end else if (corr >= 0) begin
        logic [31:0] a;
        a = {1'b1, 4'd0, 2'(out.group), 2'(corr), res_bad_chan[i][corr], 2'(out.requester), 19'(out.addr)};
        if (!lm[i].cap_addr[0][31]) begin
          lm[i].cap_addr[0] = a;
          lm[i].cap_synd[0] = {1'b1, 15'd0, res_syndrome[i][corr]};
        end
        lm[i].cap_addr[1] = a;
        lm[i].cap_synd[1] = {1'b1, 15'd0, res_syndrome[i][corr]};
      end
    end
    // link events count only while the channel is adopted
    for (int l = 0; l < NumLinks && m[i].adopted; l++) begin
      int d;
      d = (i + 1 + l) % NumChannels;
      if (crc_error[i][l]) lm[i].count[4+l] = sat16(lm[i].count[4+l] + 1);
      if (missing[i][l]) lm[i].count[7+l] = sat16(lm[i].count[7+l] + 1);
      if (lost[i][l]) lm[i].count[10+l] = sat16(lm[i].count[10+l] + 1);
      step[d] += int'(crc_error[i][l]) + int'(missing[i][l]) + int'(lost[i][l]);
    end

    // scrub pass: the frame that reads the top 64 words
    if (edge_load && scrub_en && (int'(t_frame) % (1 << scrub_period)) == 0) begin
      int index;
      index = int'(t_frame) >> scrub_period;
      if (((index + 1) * 64) % (1 << WordsLog2) == 0) begin
        lm[i].scrub_passes = sat16(lm[i].scrub_passes + 1);
      end
    end

    // accusation window
    for (int d = 0; d < NumChannels; d++) begin
      if (edge_load && ((int'(t_frame) + 1) % (1 << accuse_window)) == 0) begin
        lm[i].window_prev[d] = sat16(lm[i].window[d] + step[d]);
        lm[i].window[d] = 0;
      end else begin
        lm[i].window[d] = sat16(lm[i].window[d] + step[d]);
      end
    end

    // request line
    if (active) begin
      req_t in;
      in = '{valid: 0, requester: 0, group: 0, addr: 0};
      for (int r = NumLinks - 1; r >= 0; r--) begin
        if (rd_valid[i][r] && !init_busy[i])
          in = '{
              valid: 1,
              requester: r,
              group: (r == ReqProc) ? int'(rd_group[i]) : 0,
              addr: int'(rd_addr[i][WordsLog2-1:0])
          };
      end
      for (int k = ReqToRes - 1; k > 0; k--) req_line[i][k] = req_line[i][k-1];
      req_line[i][0] = in;
    end
  endtask

  function automatic logic [31:0] model_slice(int i, int index);
    if (index < 7) begin
      return {16'(lm[i].count[2*index+1]), 16'(lm[i].count[2*index])};
    end else if (index < 15) begin
      return (index % 2 == 1) ? lm[i].cap_addr[(index-7)/2] : lm[i].cap_synd[(index-7)/2];
    end
    return {16'(lm[i].scrub_passes), 16'(lm[i].pass_uncorr)};
  endfunction

  // CHECKS
  task automatic check_channel(int i);
    bit [5:0] events;
    events = (t_edge && !down[i]) ? m[i].events : '0;
    if (o_exclude[i] !== m[i].exclude)
      fail($sformatf("ch%0d exclude %b model %b", i, o_exclude[i], m[i].exclude));
    if (o_adopted[i] !== m[i].adopted)
      fail($sformatf("ch%0d adopted %b model %b", i, o_adopted[i], m[i].adopted));
    if (o_run[i] !== m[i].run)
      fail($sformatf("ch%0d cluster_run %b model %b", i, o_run[i], m[i].run));
    if (o_rb_active[i] !== m[i].rb_active ||
        (m[i].rb_active && o_rb_target[i] !== 2'(m[i].rb_target)))
      fail($sformatf(
           "ch%0d rebuild state %b %0d model %b %0d",
           i,
           o_rb_active[i],
           o_rb_target[i],
           m[i].rb_active,
           m[i].rb_target
           ));
    if (o_rb_failed[i] !== m[i].rb_failed)
      fail($sformatf("ch%0d rebuild_failed %b", i, o_rb_failed[i]));
    if (o_rb_wb_lost[i] !== m[i].rb_wb_lost)
      fail($sformatf("ch%0d rebuild_wb_lost %b model %b", i, o_rb_wb_lost[i], m[i].rb_wb_lost));
    if (o_rb_progress[i] !== 8'(m[i].progress))
      fail($sformatf("ch%0d rebuild_progress %0d", i, o_rb_progress[i]));
    if (o_start_state[i] !== 2'(m[i].start_state))
      fail($sformatf("ch%0d start_state %0d model %0d", i, o_start_state[i], m[i].start_state));
    if (o_cmd_busy[i] !== m[i].cmd_busy)
      fail($sformatf("ch%0d cmd_busy %b model %b", i, o_cmd_busy[i], m[i].cmd_busy));
    if (o_cmd_seq[i] !== 8'(m[i].cmd_seq) || o_cmd_failed[i] !== m[i].cmd_failed)
      fail($sformatf(
           "ch%0d cmd_seq %0d failed %b model %0d %b",
           i,
           o_cmd_seq[i],
           o_cmd_failed[i],
           m[i].cmd_seq,
           m[i].cmd_failed
           ));
    begin
      cmd_word_t sent;
      sent = m[i].cmd_busy ? m[i].cmd : '0;
      sent.reserved = {m[i].wait_word.seq, 8'(m[i].wait_count)};
      if (o_command[i] !== sent)
        fail($sformatf("ch%0d own.command %h model %h", i, o_command[i], sent));
    end
    if (o_events[i] !== events) fail($sformatf("ch%0d events %b model %b", i, o_events[i], events));
    if (o_events[i][5] && o_start_target[i] !== 2'(m[i].rb_target)) fail("rebuild target");
    if (t_edge && !down[i]) begin
      health_t h;
      h = o_health[i];
      if (h.exclude !== m[i].exclude || h.erasure !== (|m[i].exclude) || h.started !== m[i].started
          || h.adopted !== m[i].adopted || h.cluster_hold !== m[i].hold
          || h.rebuild_active !== m[i].rb_active || h.locked !== settled[i]
          || h.rebuild_error !== lm[i].rb_error || h.rebuild_progress !== 8'(m[i].progress)
          || h.rebuild_lost !== lm[i].rb_lost || h.spare_mode !== '0)
        fail($sformatf("ch%0d health word %h", i, h));
      if (h.wb_lost !== lm[i].wb_sent[4*(int'(t_frame)%4)+:4])
        fail($sformatf("ch%0d lost write-back nibble %h of %h", i, h.wb_lost, lm[i].wb_sent));
      if (h.wb_lost != 0) cov_wb_nibbles++;
      if (h.accuse !== (count_accuse(i) | m[i].mask_accuse))
        fail($sformatf(
             "ch%0d accuse %b model %b | %b", i, h.accuse, count_accuse(i), m[i].mask_accuse));
      if (o_report[i] !== model_slice(i, int'(t_frame) % ReportSlices))
        fail($sformatf(
             "ch%0d report slice %0d %h model %h",
             i,
             int'(t_frame) % ReportSlices,
             o_report[i],
             model_slice(
                 i, int'(t_frame) % ReportSlices
             )
             ));
      cov_reports++;
    end
    checks++;
  endtask

  // CYCLE PROCESS
  // Each edge first checks and models what the DUTs sample at it, then drives the next cycle.
  int slack_left;
  int pos;

  always @(posedge clk) begin
    bit edge_load;
    bit deliver;
    cycle++;
    if (cycle > MaxCycles) fail("watchdog");
    edge_load = t_active && t_slot == SlotW'(NumSlots - 1);
    deliver   = t_active && t_slot == SlotW'(CmdDeliverySlot);

    for (int i = 0; i < NumChannels; i++) begin
      bit run;
      bit live;
      run  = rst_n[i] && !down[i];
      live = run && !init_busy[i];
      if (rst_n[i]) check_channel(i);

      // locked is shown from the second locked frame on
      if (!live) settled[i] = 1'b0;
      else if (edge_load) settled[i] = 1'b1;

      // model update of this edge
      if (!rst_n[i]) begin
        model_reset(i, 0);
        local_reset(i);
      end else begin
        lm[i].wb_lost = sat16(lm[i].wb_lost + int'(wb_lost[i]));
        local_cycle(i, run && t_active, run && edge_load);
        if (!live) begin
          model_reset(i, 1);
          if (down[i]) cov_drop++;
        end
        if (cmd_write[i]) begin
          if (live && edge_load) fail("command write in the last slot");
          m[i].cmd = cmd_word[i];
          m[i].cmd_busy = 1;
          m[i].cmd_age = 0;
        end
        if (live && edge_load) begin
          model_edge(i, rb_done[i] && m[i].rb_active && !m[i].rb_await);
        end else if (run && edge_load) begin
          command_age(i);
        end else if (live && t_active && rb_done[i] && m[i].rb_active && !m[i].rb_await) begin
          m[i].done_seen = 1;
        end
        if (live && deliver) begin
          m[i].seen = 1;
          for (int c = 0; c < NumChannels; c++) begin
            m[i].rec_health[c] = agree_rec[c].health;
            m[i].rec_cmd[c] = agree_rec[c].command;
            m[i].rec_cmd[c].reserved = '0;
            m[i].rec_wait[c] = agree_rec[c].command.reserved;
          end
        end
        if (live && t_edge && m[i].events[5]) lm[i].pass_uncorr = 0;
        if (run && edge_load && int'(t_frame) % 4 == 3) lm[i].wb_sent = 16'(lm[i].wb_lost);
        if (run && edge_load) begin
          lm[i].rb_error = rb_error[i];
          lm[i].rb_lost = rb_lost[i];
        end
      end
    end

    // Every adopted channel holds the same mask, whatever its own history.
    for (int i = 0; i < NumChannels; i++) begin
      for (int j = 0; j < NumChannels; j++) begin
        if (rst_n[i] && rst_n[j] && o_adopted[i] && o_adopted[j] && o_exclude[i] !== o_exclude[j])
          fail($sformatf("adopted ch%0d and ch%0d hold masks %b and %b", i, j, o_exclude[i],
                         o_exclude[j]));
      end
    end

    // sample the own records at slot 0
    if (t_edge) begin
      for (int c = 0; c < NumChannels; c++) begin
        record_t r;
        r = '0;
        if (rst_n[c] && !down[c] && !lose_rec[c]) begin
          r.health  = o_health[c];
          r.command = o_command[c];
          r.report  = o_report[c];
        end
        if (lie && c == Liar) r = liar_rec;
        frame_rec[c] = r;
      end
      agree_rec <= '0;
    end
    if (t_active && t_slot == SlotW'(CmdDeliverySlot - 1)) begin
      for (int c = 0; c < NumChannels; c++) agree_rec[c] <= frame_rec[c];
    end
    if (edge_load) threshold_agreed <= accuse_threshold;

    drive_next();
  end

  // NEXT CYCLE
  task automatic drive_next();
    bit next_active;
    int next_slot;
    // time base with 0 to 2 slack cycles
    if (t_active && t_slot == SlotW'(NumSlots - 1)) begin
      slack_left = $urandom_range(2);
    end else if (!t_active && slack_left > 0) begin
      slack_left--;
    end
    if (t_active && t_slot == SlotW'(NumSlots - 1) && slack_left > 0) begin
      next_active = 0;
      next_slot   = NumSlots - 1;
    end else if (!t_active && slack_left > 0) begin
      next_active = 0;
      next_slot   = NumSlots - 1;
    end else if (t_active && t_slot != SlotW'(NumSlots - 1)) begin
      next_active = 1;
      next_slot   = int'(t_slot) + 1;
    end else begin
      next_active = 1;
      next_slot   = 0;
      t_frame <= t_frame + 1'b1;
      frame_count++;
    end
    t_active <= next_active;
    t_slot <= SlotW'(next_slot);
    t_edge <= next_active && next_slot == 0;
    agree_valid <= next_active && next_slot == CmdDeliverySlot;

    for (int i = 0; i < NumChannels; i++) begin
      // share reads and decoded words
      req_t due;
      bit   req;
      int   r;
      due = req_line[i][ReqToRes-1];
      req = next_active && rst_n[i] && !init_busy[i] && $urandom_range(3) == 0;
      r   = $urandom_range(2);
      rd_valid[i]  <= req ? NumLinks'(1 << r) : '0;
      rd_addr[i]   <= WordAddrW'($urandom);
      rd_group[i]  <= GroupW'($urandom_range(MaxGroups - 1));
      res_valid[i] <= due.valid;
      for (int j = 0; j < NumCodewords; j++) begin
        int roll;
        roll = $urandom_range(999);
        res_syndrome[i][j] <= SyndW'($urandom);
        res_bad_chan[i][j] <= (named_bias[i] >= 0 && roll < 400) ? ChanW'(named_bias[i]) :
            ChanW'($urandom);
        if (named_bias[i] >= 0 && roll < 400) res_status[i][j] <= CwCorrected;
        else if (roll < 850) res_status[i][j] <= CwClean;
        else if (roll < 920) res_status[i][j] <= CwCorrected;
        else if (roll < 960) res_status[i][j] <= CwErased;
        else res_status[i][j] <= CwUncorr;
      end
      for (int l = 0; l < NumLinks; l++) begin
        crc_error[i][l] <= $urandom_range(999) < noise;
        missing[i][l] <= $urandom_range(999) < noise;
        lost[i][l] <= next_active && $urandom_range(999) < noise;
      end

      // scrubber of the rebuild pass
      rb_done[i] <= 1'b0;
      if (t_edge && rst_n[i] && !down[i] && o_events[i][5]) begin
        rb_error[i] <= 1'b0;
        rb_lost[i] <= 1'b0;
        pass_left[i] = pass_frames;
      end
      if (next_active && next_slot == 200 && pass_left[i] > 0) begin
        pass_left[i]--;
        rb_progress[i] <= 8'(rb_progress[i] + 8'd37);
        if (pass_left[i] == pass_frames / 2 && pass_error[i]) rb_error[i] <= 1'b1;
        if (pass_left[i] == pass_frames / 2 && pass_lost[i]) begin
          rb_error[i] <= 1'b1;
          rb_lost[i]  <= 1'b1;
        end
        if (pass_left[i] == 0) rb_done[i] <= 1'b1;
      end
      wb_lost[i] <= ($urandom_range(99) < wb_rate) ? 3'($urandom_range(1, 4)) : 3'd0;
      cmd_write[i] <= cmd_req[i];
      cmd_word[i]  <= cmd_req_word[i];
      cmd_req[i] = 0;
    end
  endtask

  // SCENARIO HELPERS
  // Scenario changes are made on the falling edge, so the DUTs and the models see them at
  // the same rising edge.
  task automatic wait_frames(int count);
    repeat (count) begin
      @(posedge clk);
      while (!(t_active && t_slot == 0)) @(posedge clk);
    end
    @(negedge clk);
  endtask

  task automatic to_slot(int slot);
    @(posedge clk);
    while (!(t_active && t_slot == SlotW'(slot))) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic write_cmd(bit [3:0] who, cmd_op_e op, int target, int seq);
    to_slot(300);
    for (int i = 0; i < NumChannels; i++) begin
      if (who[i]) begin
        cmd_req_word[i] = '{reserved: '0, seq: 8'(seq), spare: '0, target: 2'(target), op: op};
        cmd_req[i] = 1;
      end
    end
  endtask

  task automatic expect_all(bit [3:0] who, string what, bit value_run, bit [3:0] mask);
    for (int i = 0; i < NumChannels; i++) begin
      if (who[i] && (o_run[i] !== value_run || o_exclude[i] !== mask))
        fail($sformatf(
             "%s: ch%0d cluster_run %b exclude %b, expected %b %b",
             what,
             i,
             o_run[i],
             o_exclude[i],
             value_run,
             mask
             ));
    end
  endtask

  task automatic power_up(bit [3:0] busy_after);
    rst_n = '0;
    init_busy = '1;
    down = '0;
    lie = 0;
    lose_rec = '0;
    wait_frames(2);
    rst_n = '1;
    wait_frames(1);
    to_slot(100);
    init_busy = busy_after;
  endtask

  // SCENARIOS
  initial begin
    cycle = 0;
    t_active = 0;
    t_slot = '0;
    t_frame = 16'hfff0;
    t_edge = 0;
    slack_left = 0;
    rst_n = '0;
    init_busy = '1;
    down = '0;
    res_valid = '0;
    res_status = '0;
    res_bad_chan = '0;
    res_syndrome = '0;
    rd_valid = '0;
    rd_addr = '0;
    rd_group = '0;
    crc_error = '0;
    missing = '0;
    lost = '0;
    agree_valid = 0;
    agree_rec = '0;
    scrub_en = 1;
    scrub_period = 0;
    accuse_threshold = 16'd400;
    threshold_agreed = 16'd400;
    accuse_window = 4'd2;
    cmd_watchdog = 8'd3;
    start_watchdog = 8'd2;
    cmd_write = '0;
    cmd_word = '0;
    rb_done = '0;
    rb_error = '0;
    rb_progress = '0;
    rb_lost = '0;
    wb_lost = '0;
    pass_lost = '0;
    wb_rate = 2;
    lie = 0;
    liar_rec = '0;
    lose_rec = '0;
    noise = 4;
    pass_frames = 5;
    pass_error = '0;
    cmd_req = '0;
    for (int i = 0; i < NumChannels; i++) begin
      named_bias[i] = -1;
      pass_left[i]  = 0;
    end

    // power-up with four locked: released at the edge of the first frame showing four
    power_up('0);
    wait_frames(1);
    expect_all('1, "before the first record shows four locked", 0, '0);
    wait_frames(1);
    to_slot(5);
    expect_all('1, "power-up start with four locked", 1, '0);

    // unanimous exclude, executed at the end of the frame after the write
    write_cmd('1, CmdExclude, 2, 8'h11);
    wait_frames(1);
    to_slot(5);
    expect_all('1, "exclude not yet executed", 1, '0);
    wait_frames(1);
    to_slot(5);
    expect_all('1, "unanimous exclude", 1, 4'b0100);

    // a second exclude fails, then include and clear by majority
    write_cmd('1, CmdExclude, 1, 8'h12);
    wait_frames(3);
    write_cmd(4'b0111, CmdInclude, 2, 8'h13);
    wait_frames(2);
    expect_all('1, "majority include waits for the watchdog", 1, 4'b0100);
    wait_frames(3);
    to_slot(5);
    expect_all('1, "majority include", 1, 4'b0000);
    write_cmd(4'b1110, CmdClear, 0, 8'h14);
    wait_frames(8);

    // a command of two channels expires as failed
    write_cmd(4'b0011, CmdExclude, 3, 8'h15);
    wait_frames(8);
    for (int i = 0; i < NumChannels; i++) if (o_cmd_busy[i]) fail("command did not expire");

    // the liar lies about its mask, gets accused by mismatch and excluded
    lie = 1;
    liar_rec = '0;
    liar_rec.health.locked = 1;
    liar_rec.health.started = 1;
    liar_rec.health.adopted = 1;
    liar_rec.health.exclude = 4'b0001;
    wait_frames(4);
    to_slot(5);
    expect_all(4'b0111, "excluded for a differing mask", 1, 4'b1000);

    // The excluded liar votes with channel 0, so only a vote without it gives channels 1 and 2
    // a majority.
    liar_rec.health.exclude = 4'b1000;
    liar_rec.command = '{reserved: '0, seq: 8'h21, spare: '0, target: 2'd3, op: CmdInclude};
    write_cmd(4'b0001, CmdInclude, 3, 8'h21);
    write_cmd(4'b0110, CmdClear, 0, 8'h22);
    wait_frames(6);
    expect_all(4'b0111, "include from the excluded liar and one channel", 1, 4'b1000);
    if (o_cmd_seq[1] !== 8'h22 || o_cmd_failed[1] || o_cmd_seq[0] !== 8'h21 || !o_cmd_failed[0])
      fail("majority without the excluded liar");
    cov_ignored++;

    // a liar that claims to be unadopted is left out of E, so one vote of three is unanimous
    liar_rec.health.exclude = 4'b0000;
    liar_rec.health.adopted = 0;
    wait_frames(1);
    write_cmd(4'b0111, CmdInclude, 3, 8'h23);
    wait_frames(3);
    expect_all(4'b0111, "include by the three adopted channels", 1, 4'b0000);
    write_cmd(4'b0111, CmdClear, 0, 8'h24);
    wait_frames(2);
    if (o_cmd_busy[0] || o_cmd_seq[0] !== 8'h24) fail("unadopted liar counted in E");
    liar_rec.health.adopted = 1;
    liar_rec.health.exclude = 4'b1000;
    wait_frames(3);

    // rebuild of the liar's channel that reads an uncorrectable word, then a clean pass
    lie = 0;
    pass_error = 4'b0010;
    write_cmd('1, CmdReintegrate, 3, 8'h31);
    wait_frames(pass_frames + 6);
    expect_all('1, "no inclusion after a reported error", 1, 4'b1000);
    if (o_rb_wb_lost !== '0) fail("lost write-back shown for an uncorrectable word");
    pass_lost = 4'b0001;
    write_cmd('1, CmdReintegrate, 3, 8'h33);
    wait_frames(pass_frames + 6);
    expect_all('1, "no inclusion after a lost write-back", 1, 4'b1000);
    if (o_rb_wb_lost !== '1 || o_rb_failed !== '1) fail("pass failed on a lost write-back not shown");
    pass_lost = '0;
    pass_error = '0;
    write_cmd('1, CmdReintegrate, 3, 8'h32);
    wait_frames(pass_frames + 6);
    expect_all('1, "inclusion after a clean pass", 1, 4'b0000);

    // threshold raised at a window end
    // Counts gathered under threshold 0 accuse nobody, and the new threshold applies to the
    // window that has just ended.
    accuse_threshold = 16'd0;
    accuse_window = 4'd1;
    named_bias[0] = 2;
    wait_frames(5);
    while (t_frame[0] != 1'b0) wait_frames(1);
    if (o_health[0].accuse !== 4'b0000) fail("accusation under threshold 0");
    named_bias[0] = -1;
    accuse_threshold = 16'd120;
    wait_frames(1);
    if (o_health[0].accuse !== 4'b0100) fail("threshold raised at a window end accuses nobody");
    wait_frames(1);
    if (o_health[0].accuse !== 4'b0000) fail("accusation past the previous window");
    expect_all('1, "one accuser after a threshold change", 1, 4'b0000);
    accuse_threshold = 16'd400;
    accuse_window = 4'd2;
    wait_frames(8);

    // accusation by one channel is not enough, by two it excludes
    accuse_threshold = 16'd150;
    named_bias[0] = 2;
    wait_frames(6);
    expect_all('1, "one accuser", 1, 4'b0000);
    named_bias[1] = 2;
    wait_frames(6);
    expect_all('1, "two accusers", 1, 4'b0100);
    named_bias[0] = -1;
    named_bias[1] = -1;
    accuse_threshold = 16'd400;
    wait_frames(8);

    // late join of a reset channel, then the restart that releases it
    rst_n[3] = 0;
    init_busy[3] = 1;
    wait_frames(2);
    rst_n[3] = 1;
    wait_frames(1);
    to_slot(50);
    init_busy[3] = 0;
    wait_frames(3);
    if (o_start_state[3] !== 2'd2 || o_run[3] !== 0 || o_exclude[3] !== 4'b0100)
      fail("late joiner not adopted and held");
    // Written in frame L, executed at the edge R that ends L + 1, released at R + 18.
    write_cmd('1, CmdRestart, 0, 8'h41);
    wait_frames(2);
    expect_all('1, "cluster reset from the restart", 0, 4'b0100);
    wait_frames(RestartHoldFrames - 1);
    to_slot(5);
    expect_all('1, "cluster reset in the last held frame", 0, 4'b0100);
    wait_frames(1);
    to_slot(5);
    expect_all('1, "released after the restart hold", 1, 4'b0100);
    cov_restart++;

    // a channel whose frame clock stops drops out and rejoins
    wait_frames(2);
    to_slot(20);
    down[1] = 1;
    wait_frames(2);
    to_slot(20);
    down[1] = 0;
    wait_frames(4);
    if (o_start_state[1] !== 2'd2) fail("stopped channel did not rejoin as a late joiner");

    // A channel that stops while a majority command is being counted keeps its own word and
    // adopts two frames later with the peers' count. Written in frame L, the command counts
    // 1 to 3 at the edges that end L + 1 to L + 3, the joiner adopting at the last, and
    // executes everywhere at the edge that ends L + 4.
    write_cmd(4'b1011, CmdInclude, 2, 8'h51);
    wait_frames(3);
    expect_all(4'b1001, "include before the join", 1, 4'b0000);
    cmd_watchdog = 8'd4;
    write_cmd(4'b0111, CmdExclude, 3, 8'h52);
    wait_frames(1);
    to_slot(20);
    down[1] = 1;
    wait_frames(1);
    to_slot(20);
    down[1] = 0;
    wait_frames(2);
    to_slot(5);
    if (!o_adopted[1] || o_start_state[1] !== 2'd2)
      fail("joiner not adopted at the edge ending L + 3");
    expect_all(4'b1101, "majority command before its watchdog edge", 1, 4'b0000);
    if (o_exclude[1] !== 4'b0000) fail("joiner executed the majority command early");
    wait_frames(1);
    to_slot(5);
    expect_all(4'b1101, "majority command across a join", 1, 4'b1000);
    if (o_exclude[1] !== 4'b1000)
      fail("joiner did not execute the majority command with its peers");
    if (o_cmd_busy !== '0 || o_cmd_failed[0] || o_cmd_seq[0] !== 8'h52)
      fail("majority command across a join not reported as done");
    cmd_watchdog = 8'd3;

    // A faulty channel that shows itself locked and unadopted in every other frame does not
    // hold back a majority command of channels 0 and 2. It is excluded, so E is 0 to 2 and the
    // command executes at the edge that ends L + 3.
    lie = 1;
    liar_rec = '0;
    liar_rec.health.locked = 1;
    liar_rec.health.started = 1;
    liar_rec.health.exclude = 4'b1000;
    write_cmd(4'b0101, CmdInclude, 3, 8'h61);
    for (int f = 1; f <= 3; f++) begin
      liar_rec.health.adopted = f % 2 == 0;
      wait_frames(1);
    end
    to_slot(5);
    expect_all(4'b0101, "toggling joiner, before the watchdog edge", 1, 4'b1000);
    liar_rec.health.adopted = 0;
    wait_frames(1);
    to_slot(5);
    expect_all(4'b0101, "majority command with a toggling joiner", 1, 4'b0000);
    if (o_exclude[1] !== 4'b0000 || o_cmd_busy[0] || o_cmd_failed[0] || o_cmd_seq[0] !== 8'h61)
      fail("majority command held back by a toggling joiner");

    // The same in every frame, with a count in its record that adopted channels must ignore.
    liar_rec.health.started   = 0;
    liar_rec.health.exclude   = 4'b0000;
    liar_rec.command.reserved = {8'h62, 8'd200};
    write_cmd(4'b0101, CmdExclude, 3, 8'h62);
    wait_frames(3);
    to_slot(5);
    expect_all(4'b0101, "steady joiner, before the watchdog edge", 1, 4'b0000);
    wait_frames(1);
    to_slot(5);
    expect_all(4'b0101, "majority command with a steady joiner", 1, 4'b1000);
    if (o_exclude[1] !== 4'b1000 || o_cmd_busy[0] || o_cmd_failed[0] || o_cmd_seq[0] !== 8'h62)
      fail("majority command held back by a steady joiner");
    lie = 0;

    // power-up with three locked and the start watchdog, which a lost record clears
    start_watchdog = 8'd3;
    power_up(4'b1000);
    wait_frames(2);
    to_slot(10);
    lose_rec = 4'b0010;
    wait_frames(1);
    lose_rec = '0;
    cov_wd_clear++;
    wait_frames(3);
    to_slot(5);
    expect_all(4'b0111, "held by the cleared start watchdog", 0, '0);
    wait_frames(2);
    to_slot(5);
    expect_all(4'b0111, "start of three after the watchdog", 1, 4'b1000);
    // With the records of channels 1 and 2 lost, one started channel is not enough to join.
    to_slot(100);
    lose_rec = 4'b0110;
    init_busy[3] = 0;
    wait_frames(2);
    lose_rec = '0;
    wait_frames(1);
    to_slot(5);
    if (o_start_state[3] !== 2'd0) fail("joined on the records of one started channel");
    wait_frames(1);
    to_slot(5);
    if (o_start_state[3] !== 2'd2 || o_exclude[3] !== 4'b1000) fail("unlocked channel not joined");
    wait_frames(2);

    if (cov_start4 == 0 || cov_start3 == 0 || cov_join == 0 || cov_unanimous == 0 ||
        cov_majority == 0 || cov_expired == 0 || cov_accused == 0 || cov_incl_ok == 0 ||
        cov_incl_fail == 0 || cov_drop == 0 || cov_reports < 100 || cov_count_taken == 0 ||
        cov_pass_lost == 0 || cov_wb_nibbles == 0)
      fail($sformatf(
           "scenario not reached: start %0d/%0d join %0d cmd %0d/%0d expired %0d accused %0d incl %0d/%0d drop %0d reports %0d count taken %0d pass lost %0d nibbles %0d",
           cov_start4,
           cov_start3,
           cov_join,
           cov_unanimous,
           cov_majority,
           cov_expired,
           cov_accused,
           cov_incl_ok,
           cov_incl_fail,
           cov_drop,
           cov_reports,
           cov_count_taken,
           cov_pass_lost,
           cov_wb_nibbles
           ));
    $display(
        "PASS tb_fault_%0d checks %0d frames %0d starts %0d/%0d joins %0d commands %0d/%0d expired %0d accused %0d rebuilds %0d/%0d reports %0d",
        FrameCycles, checks, frame_count, cov_start4, cov_start3, cov_join, cov_unanimous,
        cov_majority, cov_expired, cov_accused, cov_incl_ok, cov_incl_fail, cov_reports);
    $finish;
  end

endmodule
