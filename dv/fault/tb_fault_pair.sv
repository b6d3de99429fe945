// Two fault policies with shared random agreed inputs and independent random local errors.
module tb_fault_pair;
  import ldr_pkg::*;

  localparam int unsigned FrameCycles = MinFrameCycles;
  localparam int unsigned WordsLog2 = 8;
  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned ReqToRes = ReqToTx + ReleaseDelay + DecodeStages;
  localparam int unsigned Frames = 600;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // SHARED INPUTS
  logic                                                          rst_n;
  logic       [      ChanW-1:0]                                  channel_id;
  logic                                                          init_busy;
  logic                                                          check;
  logic                                                          t_active;
  logic       [      SlotW-1:0]                                  t_slot;
  logic       [  FrameNumW-1:0]                                  t_frame;
  logic                                                          t_edge;
  logic                                                          running;
  logic                                                          agree_valid;
  record_t    [NumChannels-1:0]                                  agree_rec;
  logic                                                          scrub_en;
  logic       [            1:0]                                  scrub_period;
  logic       [  ErrCountW-1:0]                                  accuse_threshold;
  logic       [            3:0]                                  accuse_window;
  logic       [            7:0]                                  cmd_watchdog;
  logic       [            7:0]                                  start_watchdog;
  logic                                                          cmd_write;
  cmd_word_t                                                     cmd_word;
  logic                                                          rb_done;
  logic                                                          rb_error;
  logic                                                          rb_lost;
  logic       [            7:0]                                  rb_progress;

  // LOCAL INPUTS
  logic       [            1:0]                                  res_valid;
  cw_status_e [            1:0][NumCodewords-1:0]                res_status;
  logic       [            1:0][NumCodewords-1:0][    ChanW-1:0] res_bad_chan;
  logic       [            1:0][NumCodewords-1:0][    SyndW-1:0] res_syndrome;
  logic       [            1:0][    NumLinks-1:0]                rd_valid;
  logic       [            1:0][    NumLinks-1:0][WordAddrW-1:0] rd_addr;
  logic       [            1:0][      GroupW-1:0]                proc_rd_group;
  logic       [            1:0][    NumLinks-1:0]                crc_error;
  logic       [            1:0][    NumLinks-1:0]                missing;
  logic       [            1:0][    NumLinks-1:0]                lost;
  logic       [            1:0][             2:0]                wb_lost;

  ldr_fault_fv #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) u_fv (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .channel_id_i      (channel_id),
      .init_busy_i       (init_busy),
      .check_i           (check),
      .active_i          (t_active & running),
      .slot_i            (t_slot),
      .frame_i           (t_frame),
      .frame_edge_i      (t_edge & running),
      .running_i         (running),
      .agree_valid_i     (agree_valid),
      .agree_rec_i       (agree_rec),
      .scrub_en_i        (scrub_en),
      .scrub_period_i    (scrub_period),
      .accuse_threshold_i(accuse_threshold),
      .accuse_threshold_next_i(accuse_threshold),
      .accuse_window_i   (accuse_window),
      .cmd_watchdog_i    (cmd_watchdog),
      .start_watchdog_i  (start_watchdog),
      .cmd_write_i       (cmd_write),
      .cmd_word_i        (cmd_word),
      .rebuild_busy_i    (1'b0),
      .rebuild_done_i    (rb_done),
      .rebuild_error_i   (rb_error),
      .rebuild_progress_i(rb_progress),
      .rebuild_lost_i    (rb_lost),
      .res_valid_i       (res_valid),
      .res_status_i      (res_status),
      .res_bad_chan_i    (res_bad_chan),
      .res_syndrome_i    (res_syndrome),
      .rd_valid_i        (rd_valid),
      .rd_addr_i         (rd_addr),
      .proc_rd_group_i   (proc_rd_group),
      .crc_error_i       (crc_error),
      .missing_i         (missing),
      .agree_lost_i      (lost),
      .wb_lost_i         (wb_lost)
  );

  // RANDOM RECORDS
  // Few distinct values, so that starts, joins, votes, accusations and decisions happen.
  function automatic record_t random_record();
    record_t r;
    r = '0;
    r.health.locked = $urandom_range(9) != 0;
    r.health.started = $urandom_range(1) == 0;
    r.health.adopted = $urandom_range(2) != 0;
    r.health.exclude = ($urandom_range(3) == 0) ? 4'(1 << $urandom_range(3)) : 4'b0;
    r.health.accuse = ($urandom_range(4) == 0) ? 4'(1 << $urandom_range(3)) : 4'b0;
    r.health.rebuild_error = $urandom_range(5) == 0;
    r.health.rebuild_lost = r.health.rebuild_error && $urandom_range(1) == 0;
    r.health.wb_lost = 4'($urandom);
    r.health.rebuild_active = $urandom_range(5) == 0;
    r.command.op = ($urandom_range(2) == 0) ? CmdReintegrate : cmd_op_e'($urandom_range(6));
    r.command.target = 2'($urandom_range(3));
    r.command.seq = 8'($urandom_range(1));
    return r;
  endfunction

  int cycle;
  int frames;
  int slack_left;
  int seen_run;
  int seen_exclude;
  int seen_restart;
  int seen_rebuild;
  int seen_join;
  int local_words[2];
  bit req_line[2][ReqToRes];

  always @(posedge clk) begin
    bit next_active;
    int next_slot;
    cycle++;
    if (cycle > (Frames + 20) * (FrameCycles + 2)) $fatal(1, "FAIL tb_fault_pair watchdog");

    // observe
    if (rst_n && check) begin
      seen_run += int'(u_fv.g_copy[0].cluster_run);
      seen_exclude += int'(u_fv.g_copy[0].exclude != '0);
      seen_restart += int'(u_fv.g_copy[0].restart);
      seen_rebuild += int'(u_fv.g_copy[0].rebuild_start);
      seen_join += int'(u_fv.g_copy[0].start_state == 2'd2);
    end
    for (int i = 0; i < 2; i++) begin
      if (!rst_n) begin
        for (int k = 0; k < ReqToRes; k++) req_line[i][k] = 0;
      end else if (t_active && running) begin
        for (int k = ReqToRes - 1; k > 0; k--) req_line[i][k] = req_line[i][k-1];
        req_line[i][0] = |rd_valid[i] && !init_busy;
      end
      if (t_active && running && res_valid[i] && status_nonzero(i)) local_words[i]++;
    end

    // time base, with a rare stop of the frame clock
    if (t_active && t_slot == SlotW'(NumSlots - 1)) slack_left = $urandom_range(2);
    else if (!t_active && slack_left > 0) slack_left--;
    if (slack_left > 0) begin
      next_active = 0;
      next_slot   = NumSlots - 1;
    end else if (t_active && t_slot != SlotW'(NumSlots - 1)) begin
      next_active = 1;
      next_slot   = int'(t_slot) + 1;
    end else begin
      next_active = 1;
      next_slot   = 0;
      t_frame <= t_frame + 1'b1;
      frames++;
      if ($urandom_range(29) == 0) running <= ~running;
      else running <= 1'b1;
    end
    t_active <= next_active;
    t_slot <= SlotW'(next_slot);
    t_edge <= next_active && next_slot == 0;
    agree_valid <= next_active && next_slot == CmdDeliverySlot;
    if (next_active && next_slot == 0) begin
      for (int c = 0; c < NumChannels; c++) agree_rec[c] <= random_record();
    end
    cmd_write <= $urandom_range(999) == 0;
    cmd_word <= random_record().command;
    rb_done <= $urandom_range(1999) == 0;
    rb_error <= $urandom_range(3) == 0;
    rb_lost <= $urandom_range(5) == 0;
    rb_progress <= 8'($urandom);

    // local errors, different in each copy
    for (int i = 0; i < 2; i++) begin
      rd_valid[i]  <= ($urandom_range(2) == 0) ? NumLinks'(1 << $urandom_range(2)) : '0;
      rd_addr[i]   <= {NumLinks{WordAddrW'($urandom)}};
      proc_rd_group[i] <= GroupW'($urandom);
      res_valid[i] <= req_line[i][ReqToRes-1];
      for (int j = 0; j < NumCodewords; j++) begin
        res_status[i][j]   <= cw_status_e'($urandom_range(3));
        res_bad_chan[i][j] <= ChanW'($urandom);
        res_syndrome[i][j] <= SyndW'($urandom);
      end
      crc_error[i] <= NumLinks'($urandom) & NumLinks'($urandom);
      missing[i] <= NumLinks'($urandom) & NumLinks'($urandom);
      lost[i] <= NumLinks'($urandom) & NumLinks'($urandom);
      wb_lost[i] <= ($urandom_range(9) == 0) ? 3'($urandom_range(4)) : 3'd0;
    end
  end

  function automatic bit status_nonzero(int i);
    return res_status[i] != '0;
  endfunction

  initial begin
    cycle = 0;
    frames = 0;
    slack_left = 0;
    rst_n = 0;
    check = 0;
    channel_id = 2'd1;
    init_busy = 1;
    t_active = 0;
    t_slot = '0;
    t_frame = '0;
    t_edge = 0;
    running = 1;
    agree_valid = 0;
    agree_rec = '0;
    scrub_en = 1;
    scrub_period = 0;
    accuse_threshold = 16'd5;
    accuse_window = 4'd1;
    cmd_watchdog = 8'd1;
    start_watchdog = 8'd1;
    cmd_write = 0;
    cmd_word = '0;
    rb_done = 0;
    rb_error = 0;
    rb_lost = 0;
    rb_progress = '0;
    res_valid = '0;
    res_status = '0;
    res_bad_chan = '0;
    res_syndrome = '0;
    rd_valid = '0;
    rd_addr = '0;
    proc_rd_group = '0;
    crc_error = '0;
    missing = '0;
    lost = '0;
    wb_lost = '0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    check = 1;
    repeat (300) @(negedge clk);
    init_busy = 0;
    while (frames < Frames) begin
      @(negedge clk);
      if ($urandom_range(99999) == 0) begin
        rst_n = 0;
        @(negedge clk);
        rst_n = 1;
      end
    end
    if (seen_run == 0 || seen_exclude == 0 || seen_restart == 0 || seen_rebuild == 0 ||
        seen_join == 0 || local_words[0] == 0 || local_words[1] == 0)
      $fatal(
          1,
          "FAIL tb_fault_pair nothing exercised: run %0d exclude %0d restart %0d rebuild %0d join %0d",
          seen_run,
          seen_exclude,
          seen_restart,
          seen_rebuild,
          seen_join
      );
    $display(
        "PASS tb_fault_pair frames %0d cycles run %0d excluded %0d restarts %0d rebuilds %0d joined %0d",
        frames, seen_run, seen_exclude, seen_restart, seen_rebuild, seen_join);
    $finish;
  end

endmodule
