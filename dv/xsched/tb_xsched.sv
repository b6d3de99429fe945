// Unit testbench of the slot schedule and share release.
module tb_xsched;
  import ldr_pkg::*;

  parameter int unsigned FrameCycles = 512;
  parameter int unsigned FramesPerChannel = 24;

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned ScrubPeriod = FrameCycles / ScrubBlocks;
  localparam int unsigned FrameLog2 = $clog2(FrameCycles);
  localparam int unsigned Ring = 64;
  localparam int unsigned WatchdogCycles = 4 * (FramesPerChannel + 4) * (FrameCycles + 2) + 1000;

  // CLOCK AND DUT
  logic             clk;
  logic             rst_n;
  logic [ChanW-1:0] channel_id;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ldr_time_if tbase ();
  ldr_cfg_if cfg ();
  ldr_sched_if sched ();
  ldr_shrd_if share_rd ();
  ldr_xtx_if tx0 ();
  ldr_xtx_if tx1 ();
  ldr_xtx_if tx2 ();
  ldr_xrx_if rx0 ();
  ldr_xrx_if rx1 ();
  ldr_xrx_if rx2 ();
  ldr_cmd_if cmd ();
  ldr_dec_if dec ();

  ldr_xsched #(
      .FrameCycles(FrameCycles)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .channel_id_i(channel_id),
      .tbase       (tbase),
      .cfg         (cfg),
      .sched       (sched),
      .share_rd    (share_rd),
      .tx0         (tx0),
      .tx1         (tx1),
      .tx2         (tx2),
      .rx0         (rx0),
      .rx1         (rx1),
      .rx2         (rx2),
      .cmd         (cmd),
      .dec         (dec)
  );

  // SCHEDULE MODEL
  // Painted from the lowest priority up, one table per rebuild rate.
  slot_kind_e kind_table[16][NumSlots];

  function automatic bit is_share_kind(slot_kind_e kind);
    return kind == SlotProc || kind == SlotScrub || kind == SlotRebuild;
  endfunction

  function automatic bit is_cmd_kind(slot_kind_e kind);
    return kind == SlotCmd1 || kind == SlotCmd2;
  endfunction

  task automatic build_tables();
    for (int rate = 0; rate < 16; rate++) begin
      int stride_log2;
      for (int n = 0; n < NumSlots; n++) kind_table[rate][n] = SlotProc;
      stride_log2 = FrameLog2 - rate;
      if (stride_log2 < 1) stride_log2 = 1;
      if (rate != 0) begin
        for (int n = (1 << stride_log2) - 1; n < NumSlots; n += 1 << stride_log2) begin
          kind_table[rate][n] = SlotRebuild;
        end
      end
      for (int b = 0; b < ScrubBlocks; b++) begin
        for (int i = 0; i < ScrubBlockSlots; i++) begin
          kind_table[rate][ScrubPeriod-8+b*ScrubPeriod+i] = SlotScrub;
        end
      end
      for (int n = Cmd2First; n < Cmd2First + Cmd2Slots; n++) kind_table[rate][n] = SlotCmd2;
      for (int n = Cmd1First; n < Cmd1First + Cmd1Slots; n++) kind_table[rate][n] = SlotCmd1;
      kind_table[rate][MarkerSlot] = SlotMarker;
    end
  endtask

  // committed rebuild rate of each frame, and the frame of the last unit reset
  int committed_rate[int];
  int reset_frame;

  function automatic int effective_rate(int frame);
    if (frame == reset_frame) return 0;
    if (!committed_rate.exists(frame - 1)) return 0;
    return committed_rate[frame-1];
  endfunction

  function automatic slot_kind_e model_kind(int frame, int slot);
    return kind_table[effective_rate(frame)][slot];
  endfunction

  // Remote channel c sends this word in a slot, so a misrouted share is seen.
  function automatic logic [PayloadW-1:0] remote_word(int c, int frame, int slot);
    logic [11:0] mix;
    mix = 12'((slot * 37 + frame * 11 + c * 1291) ^ 12'h5a3);
    return {2'(c), 6'(frame), 12'(slot), mix};
  endfunction

  function automatic int link_channel(int link);
    return (int'(channel_id) + 1 + link) % NumChannels;
  endfunction

  // RECORDS PER ACTIVE CYCLE
  typedef struct {
    int slot;
    int frame;
    bit running;
    slot_kind_e kind;
    bit valid;
    logic [ShareW-1:0] share;
    int since_reset;  // active cycles of the unit since its reset
    bit rd_en;
    logic [PayloadW-1:0] rx_data[NumLinks];
    bit rx_ok[NumLinks];
  } record_t;

  record_t rec[Ring];
  int global_active;
  int since_reset;

  // TIME BASE AND STIMULUS STATE
  int cur_slot;
  int cur_frame;
  int slack_left;
  bit in_slack;
  int shadow_rate;
  bit commit_late;  // the next frame's rate shows only from commit_slot
  int commit_slot;
  int pending_rate;
  int cycle;
  int checks;
  int dec_reads;
  int cmd_words;
  int erasures;
  int hold_checks;
  int rate_seen[16];

  // held registered outputs, compared in slack cycles
  logic [63:0] held_sched;
  logic [63:0] held_dec;
  logic [ShareW-1:0] held_local;
  bit held_due;

  function automatic logic [63:0] sched_word();
    return 64'({sched.req_kind, sched.req_slot, sched.ar_kind, rx0.rd_slot, rx0.rd_frame});
  endfunction

  function automatic logic [63:0] dec_word();
    return 64'({dec.valid, dec.kind, dec.tx_slot, cmd.rx_valid, cmd.rx_kind, cmd.rx_slot});
  endfunction

  // CHECKS OF ONE CYCLE
  task automatic fail(string what);
    $fatal(1, "FAIL tb_xsched cycle %0d frame %0d slot %0d channel %0d: %s", cycle, cur_frame,
           cur_slot, channel_id, what);
  endtask

  task automatic record_slot();
    int g;
    g = global_active;
    rec[g%Ring].slot = cur_slot;
    rec[g%Ring].frame = cur_frame;
    rec[g%Ring].running = tbase.running;
    rec[g%Ring].kind = model_kind(cur_frame, cur_slot);
    rec[g%Ring].valid = share_rd.valid;
    rec[g%Ring].share = share_rd.data;
    rec[g%Ring].since_reset = since_reset;
    rec[g%Ring].rd_en = 1'b0;
  endtask

  task automatic check_active();
    int g;
    int target;
    int target_frame;
    slot_kind_e kind;
    logic [PayloadW-1:0] payload[NumLinks];
    logic [NumLinks-1:0] rd_en;
    bit expect_rd_en;
    g = global_active;
    kind = model_kind(cur_frame, cur_slot);
    rate_seen[effective_rate(cur_frame)]++;
    payload[0] = tx0.payload;
    payload[1] = tx1.payload;
    payload[2] = tx2.payload;
    rd_en = {rx2.rd_en, rx1.rd_en, rx0.rd_en};

    if (since_reset >= 1) begin
      // lookahead
      target = cur_slot + ReqToTx;
      target_frame = cur_frame;
      if (target >= NumSlots) begin
        target -= NumSlots;
        target_frame++;
      end
      if (sched.req_kind != model_kind(target_frame, target) || sched.req_slot != SlotW'(target))
        fail($sformatf(
             "req lookahead %s slot %0d, expected %s slot %0d",
             sched.req_kind.name(),
             sched.req_slot,
             model_kind(
                 target_frame, target
             ).name(),
             target
             ));
      target = cur_slot + ArToTx;
      target_frame = cur_frame;
      if (target >= NumSlots) begin
        target -= NumSlots;
        target_frame++;
      end
      if (sched.ar_kind != model_kind(target_frame, target))
        fail($sformatf(
             "ar lookahead %s, expected %s at slot %0d",
             sched.ar_kind.name(),
             model_kind(
                 target_frame, target
             ).name(),
             target
             ));

      // payload
      for (int l = 0; l < NumLinks; l++) begin
        if (is_cmd_kind(kind)) begin
          if (payload[l] != cmd.tx_word[l]) fail($sformatf("link %0d command payload", l));
        end else if (kind != SlotMarker) begin
          if (payload[l] != (share_rd.valid ? share_rd.data : '0))
            fail($sformatf("link %0d share payload %h", l, payload[l]));
        end
      end

      // release request, against the slot actually sent ReleaseDelay active cycles ago
      if (rec[(g-ReleaseDelay)%Ring].slot != int'(rx0.rd_slot) ||
          rec[(g-ReleaseDelay)%Ring].frame % (1 << FrameNumW) != int'(rx0.rd_frame))
        fail($sformatf(
             "release of slot %0d frame %0d, expected slot %0d frame %0d",
             rx0.rd_slot,
             rx0.rd_frame,
             rec[(g-ReleaseDelay)%Ring].slot,
             rec[(g-ReleaseDelay)%Ring].frame
             ));
      if (rx1.rd_slot != rx0.rd_slot || rx2.rd_slot != rx0.rd_slot ||
          rx1.rd_frame != rx0.rd_frame || rx2.rd_frame != rx0.rd_frame)
        fail("links released different slots");
    end

    expect_rd_en = tbase.running && since_reset >= ReleaseDelay &&
        rec[(g-ReleaseDelay)%Ring].running;
    if (rd_en != {NumLinks{expect_rd_en}})
      fail($sformatf("rd_en %b, expected %0d", rd_en, expect_rd_en));
    rec[g%Ring].rd_en = expect_rd_en;

    check_release(g);
    checks++;
  endtask

  // Decoder and command outputs of the slot sent ReleaseDelay + 1 active cycles ago.
  task automatic check_release(int g);
    record_t sent;
    record_t request;
    bit expect_valid;
    bit schedule_known;
    int id;
    id = int'(channel_id);
    sent = rec[(g-ReleaseDelay-1)%Ring];
    request = rec[(g-1)%Ring];
    schedule_known = since_reset >= ReleaseDelay + 2;
    expect_valid = schedule_known && sent.valid && is_share_kind(sent.kind);

    if (since_reset < ReleaseDelay + 1) begin
      if (dec.valid || cmd.rx_valid) fail("decoder or command output before any slot was sent");
      return;
    end
    if (dec.valid != expect_valid)
      fail($sformatf("dec.valid %0d, expected %0d", dec.valid, expect_valid));
    if (!schedule_known) return;

    if (dec.kind != sent.kind || int'(dec.tx_slot) != sent.slot)
      fail($sformatf(
           "dec kind %s slot %0d, expected %s slot %0d",
           dec.kind.name(),
           dec.tx_slot,
           sent.kind.name(),
           sent.slot
           ));

    // local share and channel mapping
    if (dec.erase[id] != cfg.exclude[id]) fail("local erasure");
    if (is_share_kind(sent.kind) && dec.share[id] != sent.share) fail("local share");
    for (int l = 0; l < NumLinks; l++) begin
      int c;
      bit ok;
      c  = link_channel(l);
      ok = request.rd_en && request.rx_ok[l];
      if (dec.share[c] != request.rx_data[l]) fail($sformatf("share of channel %0d", c));
      if (dec.erase[c] != (cfg.exclude[c] || !ok))
        fail($sformatf("erasure of channel %0d: %0d, ok %0d", c, dec.erase[c], ok));
      if (ok && dec.share[c] != remote_word(c, sent.frame, sent.slot))
        fail($sformatf("channel %0d share is not from slot %0d", c, sent.slot));
      if (expect_valid && dec.erase[c]) erasures++;
    end
    if (expect_valid) dec_reads++;

    // command phase
    if (is_cmd_kind(sent.kind)) begin
      if (!cmd.rx_valid || cmd.rx_kind != sent.kind || int'(cmd.rx_slot) != sent.slot)
        fail("command slot not routed to the exchange");
      for (int l = 0; l < NumLinks; l++) begin
        bit ok;
        ok = request.rd_en && request.rx_ok[l];
        if (cmd.rx_word[l] != request.rx_data[l] || cmd.rx_ok[l] != ok)
          fail($sformatf("command word of link %0d", l));
        if (ok && cmd.rx_word[l] != remote_word(link_channel(l), sent.frame, sent.slot))
          fail($sformatf("command word of link %0d is not from slot %0d", l, sent.slot));
      end
      cmd_words++;
    end else if (cmd.rx_valid) begin
      fail("command receive outside the command phase");
    end
  endtask

  task automatic check_slack();
    if (rx0.rd_en || rx1.rd_en || rx2.rd_en) fail("rd_en in a slack cycle");
  endtask

  // Registered outputs seen in a slack cycle hold until the next active cycle.
  task automatic check_held();
    if (sched_word() != held_sched || dec_word() != held_dec || dec.share[channel_id] != held_local)
      fail("registered output moved in a slack cycle");
    hold_checks++;
  endtask

  // STIMULUS FOR THE NEXT CYCLE
  task automatic drive_share(bit active_next);
    if (active_next) begin
      share_rd.valid <= ($urandom_range(99) < 70);
      share_rd.data  <= {channel_id, 6'(cur_frame), 12'(cur_slot), 12'($urandom)};
    end else begin
      share_rd.valid <= 1'($urandom);
      share_rd.data  <= $urandom;
    end
    cmd.tx_word <= {$urandom, $urandom, $urandom};
  endtask

  // Answer a release the way a link would, from the slot and frame it was asked for.
  task automatic drive_links(int g);
    logic [NumLinks-1:0][SlotW-1:0] slot;
    logic [NumLinks-1:0][FrameNumW-1:0] frame;
    logic [NumLinks-1:0] en;
    slot  = {rx2.rd_slot, rx1.rd_slot, rx0.rd_slot};
    frame = {rx2.rd_frame, rx1.rd_frame, rx0.rd_frame};
    en    = {rx2.rd_en, rx1.rd_en, rx0.rd_en};
    for (int l = 0; l < NumLinks; l++) begin
      bit ok;
      logic [PayloadW-1:0] data;
      ok = ($urandom_range(99) < 85);
      if (en[l] && ok) data = remote_word(link_channel(l), int'(frame[l]), int'(slot[l]));
      else data = $urandom;
      rec[g%Ring].rx_data[l] = data;
      rec[g%Ring].rx_ok[l]   = ok;
      case (l)
        0: begin
          rx0.rd_data <= data;
          rx0.rd_ok   <= ok;
        end
        1: begin
          rx1.rd_data <= data;
          rx1.rd_ok   <= ok;
        end
        default: begin
          rx2.rd_data <= data;
          rx2.rd_ok   <= ok;
        end
      endcase
    end
  endtask

  // Rate writes land in a shadow and commit at the next frame edge, like the register file.
  task automatic maybe_write_rate();
    int roll;
    roll = $urandom_range(999);
    if (cur_slot >= NumSlots - 6 && roll < 150) begin
      shadow_rate = $urandom_range(15);
    end else if (roll < 3) begin
      shadow_rate = ($urandom_range(3) == 0) ? 0 : $urandom_range(15);
    end
  endtask

  // Advances the time base by one cycle and returns whether the new cycle is active.
  task automatic advance(output bit active_next, input bit allow_drop);
    bit edge_next;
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

    if (edge_next) begin
      cur_frame++;
      pending_rate = shadow_rate;
      committed_rate[cur_frame] = pending_rate;
      commit_late = 1'(($urandom));
      commit_slot = $urandom_range(1, CmdDeliverySlot + 1);
      // Until the vote the register file drives another value, which must not be read.
      cfg.rebuild_rate <= commit_late ? 4'($urandom) : 4'(pending_rate);
      cfg.exclude <= ($urandom_range(3) == 0) ? 4'(1 << $urandom_range(3)) : 4'b0;
      if (allow_drop && $urandom_range(9) == 0) tbase.running <= 1'b0;
      else tbase.running <= 1'b1;
    end else if (active_next && cur_slot == commit_slot && commit_late) begin
      cfg.rebuild_rate <= 4'(pending_rate);
    end

    tbase.active <= active_next;
    tbase.slot <= active_next ? SlotW'(cur_slot) : SlotW'($urandom);
    tbase.frame <= FrameNumW'(cur_frame);
    tbase.frame_edge <= edge_next;
  endtask

  // MAIN LOOP
  task automatic run_cycles(int count, bit allow_drop);
    bit active_next;
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "FAIL tb_xsched watchdog at cycle %0d", cycle);

      // observe the cycle that ends at this edge
      if (!rst_n) since_reset = 0;
      if (held_due && rst_n) check_held();
      held_due   = rst_n && !tbase.active && since_reset >= 1;
      held_sched = sched_word();
      held_dec   = dec_word();
      held_local = dec.share[channel_id];
      if (tbase.active) begin
        record_slot();
        if (rst_n) check_active();
        drive_links(global_active);
        global_active++;
        if (rst_n) since_reset++;
      end else if (rst_n) begin
        check_slack();
      end

      // drive the next cycle
      maybe_write_rate();
      advance(active_next, allow_drop);
      drive_share(active_next);
    end
  endtask

  // Runs to a mid-frame slot, then resets the unit for a few cycles while the frame runs on.
  task automatic reset_mid_frame(int hold, bit stop, int id);
    while (in_slack || cur_slot < NumSlots / 3 || cur_slot > 2 * NumSlots / 3) begin
      run_cycles(1, 1'b0);
    end
    rst_n <= 1'b0;
    // the strap changes only while the unit is in reset
    channel_id <= ChanW'(id);
    reset_frame = cur_frame;
    if (stop) tbase.running <= 1'b0;
    run_cycles(hold, 1'b0);
    rst_n <= 1'b1;
  endtask

  initial begin
    build_tables();
    rst_n = 1'b0;
    channel_id = '0;
    cur_slot = $urandom_range(NumSlots - 1);
    cur_frame = (1 << FrameNumW) - 8;  // crosses the frame-number wrap early
    in_slack = 1'b0;
    slack_left = 0;
    shadow_rate = 0;
    commit_late = 1'b0;
    pending_rate = 0;
    committed_rate[cur_frame] = 0;
    reset_frame = cur_frame;
    global_active = 0;
    since_reset = 0;
    cycle = 0;
    checks = 0;
    dec_reads = 0;
    cmd_words = 0;
    erasures = 0;
    hold_checks = 0;
    held_due = 1'b0;
    tbase.active = 1'b1;
    tbase.slot = SlotW'(cur_slot);
    tbase.frame = FrameNumW'(cur_frame);
    tbase.frame_edge = 1'b0;
    tbase.running = 1'b0;
    tbase.started = 1'b0;
    tbase.tx_ctrl = CtrlNone;
    tbase.tx_state = '0;
    tbase.tx_subframe = '0;
    cfg.exclude = '0;
    cfg.link_comp = '0;
    cfg.scrub_en = 1'b0;
    cfg.rebuild_rate = '0;
    cfg.narrow_band = 1'b0;
    share_rd.valid = 1'b0;
    share_rd.data = '0;
    cmd.tx_word = '0;
    rx0.rd_data = '0;
    rx0.rd_ok = 1'b0;
    rx1.rd_data = '0;
    rx1.rd_ok = 1'b0;
    rx2.rd_data = '0;
    rx2.rd_ok = 1'b0;

    run_cycles(Ring, 1'b0);
    for (int id = 0; id < NumChannels; id++) begin
      reset_mid_frame(3, 1'b1, id);
      // one frame with the schedule not yet in force, then normal running
      run_cycles(FrameCycles, 1'b0);
      run_cycles(FramesPerChannel * FrameCycles / 2, 1'b1);
      // core reset in mid-frame with the time base still running
      reset_mid_frame(1 + id, 1'b0, id);
      run_cycles(FramesPerChannel * FrameCycles / 2, 1'b1);
    end

    for (int rate = 0; rate < 16; rate++) begin
      if (rate_seen[rate] == 0 && FrameCycles <= 1024)
        $fatal(1, "FAIL tb_xsched rebuild rate %0d never in force", rate);
    end
    if (dec_reads == 0 || cmd_words == 0 || erasures == 0 || hold_checks == 0)
      $fatal(
          1,
          "FAIL tb_xsched nothing checked: reads %0d command %0d erasures %0d holds %0d",
          dec_reads,
          cmd_words,
          erasures,
          hold_checks
      );
    $display(
        "tb_xsched FrameCycles %0d: %0d active cycles, %0d reads, %0d command words, %0d erasures, %0d slack cycles",
        FrameCycles, checks, dec_reads, cmd_words, erasures, hold_checks);
    $display("PASS tb_xsched_%0d", FrameCycles);
    $finish;
  end

endmodule
