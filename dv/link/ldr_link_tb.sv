// Two link nodes back to back through PHY models, with faults, resets and measurements.
module ldr_link_tb;
  timeunit 1ps / 1fs;
  import ldr_pkg::*;
  import ldr_link_tb_pkg::*;

  longint unsigned watchdog_cycles = 400_000;
  localparam int unsigned RecoverFrames = 4;
  localparam real ReleaseSkew = 5.82;  // frame-edge bound after a lost marker plus one frame of drift

  // CLOCKS AND RESETS
  realtime             period     [2];
  realtime             clock_phase[2];
  logic                clk        [2];
  logic                rst_n      [2];
  logic                rx_rst_n   [2];

  logic    [FlitW-1:0] tx_data    [2];
  logic                rx_clk     [2];
  logic                rx_valid   [2];
  logic    [FlitW-1:0] rx_data    [2];

  string               scenario;

  for (genvar i = 0; i < 2; i++) begin : g_clock
    initial begin
      clk[i] = 1'b0;
      wait (period[i] > 0.0);
      #(clock_phase[i]);
      forever begin
        #(period[i] / 2.0) clk[i] = 1'b1;
        #(period[i] / 2.0) clk[i] = 1'b0;
      end
    end
  end

  // NODES AND PHYS
  // Node i transmits through phy i to node 1-i.
  ldr_link_tb_node #(
      .Node(0),
      .Peer(1)
  ) u_node0 (
      .clk_i     (clk[0]),
      .rst_ni    (rst_n[0]),
      .rx_clk_i  (rx_clk[0]),
      .rx_rst_ni (rx_rst_n[0]),
      .rx_valid_i(rx_valid[0]),
      .rx_data_i (rx_data[0]),
      .tx_data_o (tx_data[0])
  );

  ldr_link_tb_node #(
      .Node(1),
      .Peer(0)
  ) u_node1 (
      .clk_i     (clk[1]),
      .rst_ni    (rst_n[1]),
      .rx_clk_i  (rx_clk[1]),
      .rx_rst_ni (rx_rst_n[1]),
      .rx_valid_i(rx_valid[1]),
      .rx_data_i (rx_data[1]),
      .tx_data_o (tx_data[1])
  );

  ldr_phy_model #(
      .ExactPhase(1'b1)
  ) u_phy0 (
      .tx_clk_i  (clk[0]),
      .tx_data_i (tx_data[0]),
      .rx_clk_o  (rx_clk[1]),
      .rx_valid_o(rx_valid[1]),
      .rx_data_o (rx_data[1])
  );

  ldr_phy_model #(
      .ExactPhase(1'b1)
  ) u_phy1 (
      .tx_clk_i  (clk[1]),
      .tx_data_i (tx_data[1]),
      .rx_clk_o  (rx_clk[0]),
      .rx_valid_o(rx_valid[0]),
      .rx_data_o (rx_data[0])
  );

  // FALSE LOCK MONITOR
  // The true flit boundary lies at the PHY rotation, so every entry into sync must be there.
  int unsigned false_syncs[2] = '{0, 0};
  bit trace_lock = $test$plusargs("tracelock");

  for (genvar n = 0; n < 2; n++) begin : g_lock_mon
    ldr_link_pkg::align_state_e state_seen = ldr_link_pkg::AlignHunt;

    always @(posedge rx_clk[n]) begin
      ldr_link_pkg::align_state_e state_now;
      int unsigned offset_now;
      int unsigned rotation;
      if (n == 0) begin
        state_now  = u_node0.u_link.u_rx.state_q;
        offset_now = 32'(u_node0.u_link.u_rx.offset_q);
        rotation   = u_phy1.rotation;
      end else begin
        state_now  = u_node1.u_link.u_rx.state_q;
        offset_now = 32'(u_node1.u_link.u_rx.offset_q);
        rotation   = u_phy0.rotation;
      end
      if (!rx_rst_n[n]) state_now = ldr_link_pkg::AlignHunt;
      if (state_now == ldr_link_pkg::AlignSync && state_seen != ldr_link_pkg::AlignSync
          && offset_now != rotation) begin
        false_syncs[n]++;
        if (trace_lock)
          $display(
              "%t node %0d sync at offset %0d, rotation %0d", $realtime, n, offset_now, rotation
          );
      end
      state_seen = state_now;
    end
  end

  // WATCHDOG
  longint unsigned cycles = 0;

  always @(posedge clk[0]) begin
    cycles++;
    if (cycles > watchdog_cycles) begin
      $fatal(1, "watchdog: %s still running after %0d cycles", scenario, cycles);
    end
  end

  // HELPERS
  task automatic wait_cycles(input int unsigned node, input int unsigned count);
    repeat (count) begin
      if (node == 0) @(posedge clk[0]);
      else @(posedge clk[1]);
    end
    #1;
  endtask

  task automatic wait_frames(input int unsigned count);
    wait_cycles(0, count * FrameCycles);
  endtask

  // Wait until the sender is in the middle of a frame, so that the flit entering the
  // PHY window is a data flit.
  task automatic wait_mid_frame(input int unsigned node);
    int unsigned slot;
    do begin
      wait_cycles(node, 1);
      slot = (node == 0) ? u_node0.slot : u_node1.slot;
    end while (slot < 40 || slot > FrameSlots - 60);
  endtask

  task automatic set_strict(input bit on);
    strict[0] = on;
    strict[1] = on;
  endtask

  // The slot a fault landed on is found by matching the line flit against every logged
  // slot of the current and the previous frame.
  function automatic longint unsigned flit_key(input int unsigned node,
                                               input logic [FlitW-1:0] flit);
    int unsigned frame_now;
    longint unsigned key;

    if (!is_data_flit(flit)) begin
      $fatal(1, "fault landed on a flit that is not a data flit: %h", flit);
    end
    frame_now = (node == 0) ? u_node0.frame : u_node1.frame;
    for (int f = 0; f < 2; f++) begin
      for (int unsigned slot = 1; slot < FrameSlots; slot++) begin
        key = slot_key(node, frame_now - f, slot);
        if (sent.exists(key) && data_flit(sent[key], slot) == flit) return key;
      end
    end
    $fatal(1, "no logged slot of node %0d sent flit %h", node, flit);
    return 0;
  endfunction

  task automatic flip_one(input int unsigned node);
    logic [FlitW-1:0] mask;
    int unsigned done_count;
    mask = FlitW'(1) << $urandom_range(FlitW - 1, 0);
    wait_mid_frame(node);
    if (node == 0) begin
      done_count = u_phy0.flips_done;
      u_phy0.flip_bits(mask);
      wait (u_phy0.flips_done != done_count);
      crc_fail[flit_key(node, u_phy0.last_fault_flit)] = 1'b1;
    end else begin
      done_count = u_phy1.flips_done;
      u_phy1.flip_bits(mask);
      wait (u_phy1.flips_done != done_count);
      crc_fail[flit_key(node, u_phy1.last_fault_flit)] = 1'b1;
    end
  endtask

  task automatic tamper_one(input int unsigned node);
    logic [PayloadW-1:0] mask;
    longint unsigned key;
    int unsigned done_count;
    mask = $urandom() | 32'h1;
    wait_mid_frame(node);
    if (node == 0) begin
      done_count = u_phy0.tampers_done;
      u_phy0.tamper_payload(mask);
      wait (u_phy0.tampers_done != done_count);
      key = flit_key(node, u_phy0.last_fault_flit);
    end else begin
      done_count = u_phy1.tampers_done;
      u_phy1.tamper_payload(mask);
      wait (u_phy1.tampers_done != done_count);
      key = flit_key(node, u_phy1.last_fault_flit);
    end
    sent[key] = sent[key] ^ mask;
  endtask

  task automatic relock(input int unsigned node, input realtime phase_fraction);
    if (node == 0) begin
      u_phy0.set_phase(phase_fraction * period[0]);
      u_phy0.relock(-1);
    end else begin
      u_phy1.set_phase(phase_fraction * period[1]);
      u_phy1.relock(-1);
    end
  endtask

  task automatic check_counts(input string label);
    for (int n = 0; n < 2; n++) begin
      $display("%s: node %0d releases %0d ok %0d control %0d bad %0d crc-failed %0d %s %0d %s %0d",
               label, n, releases[n], released_ok[n], released_control[n], released_bad[n],
               crc_fail_seen[n], "crc pulses", crc_pulses[n], "missing", missing_pulses[n]);
      if (strict_missing[n] != 0) begin
        $fatal(1, "node %0d: %0d missing pulses in clean windows", n, strict_missing[n]);
      end
    end
  endtask

  task automatic clear_counts();
    for (int n = 0; n < 2; n++) begin
      releases[n] = 0;
      released_ok[n] = 0;
      released_bad[n] = 0;
      released_control[n] = 0;
      crc_fail_seen[n] = 0;
      crc_pulses[n] = 0;
      missing_pulses[n] = 0;
      strict_missing[n] = 0;
    end
  endtask

  task automatic start(input real ppm0, input real ppm1, input real phase1, input int offset1);
    period[0] = NominalPeriod * (1.0 + ppm0 * 1.0e-6);
    period[1] = NominalPeriod * (1.0 + ppm1 * 1.0e-6);
    clock_phase[0] = 0.0;
    clock_phase[1] = phase1 * NominalPeriod;
    u_node1.start_slot = (FrameSlots + offset1) % FrameSlots;
    u_phy0.set_phase(0.37 * NominalPeriod);
    u_phy1.set_phase(0.61 * NominalPeriod);
    u_phy0.relock(-1);
    u_phy1.relock(-1);
    wait_cycles(0, 12);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    rx_rst_n[0] = 1'b1;
    rx_rst_n[1] = 1'b1;
  endtask

  // TRAFFIC SCENARIO
  task automatic run_traffic();
    int unsigned flips;
    int unsigned pulses_before[2];

    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    clear_counts();
    set_strict(1'b1);
    wait_frames(4);
    check_counts("clean");
    if (released_ok[0] == 0 || released_ok[1] == 0 || released_bad[0] + released_bad[1] != 0) begin
      $fatal(1, "clean traffic did not release every slot");
    end

    // single-bit errors, each an erasure of its own slot only
    pulses_before = crc_pulses;
    flips = 0;
    for (int k = 0; k < 40; k++) begin
      flip_one(k % 2);
      flips++;
      wait_cycles(0, $urandom_range(60, 20));
    end
    wait_cycles(0, 80);
    check_counts("single-bit errors");
    if (crc_pulses[0] + crc_pulses[1] - pulses_before[0] - pulses_before[1] != flips) begin
      $fatal(1, "%0d crc_error pulses for %0d flipped flits",
             crc_pulses[0] + crc_pulses[1] - pulses_before[0] - pulses_before[1], flips);
    end
    if (crc_fail_seen[0] + crc_fail_seen[1] != flips) begin
      $fatal(1, "%0d erased releases for %0d flipped flits", crc_fail_seen[0] + crc_fail_seen[1],
             flips);
    end

    // tampered payloads keep a valid CRC and are delivered as sent
    for (int k = 0; k < 20; k++) begin
      tamper_one(k % 2);
      wait_cycles(0, $urandom_range(40, 10));
    end
    wait_cycles(0, 80);
    check_counts("tampered payloads");

    // dropped words
    set_strict(1'b0);
    wait_mid_frame(0);
    u_phy0.set_drop(1'b1);
    wait_cycles(0, 30);
    u_phy0.set_drop(1'b0);
    wait_frames(RecoverFrames);
    set_strict(1'b1);
    wait_frames(2);
    check_counts("drop");

    // relock at a new rotation and phase
    set_strict(1'b0);
    relock(1, 0.83);
    wait_frames(RecoverFrames);
    set_strict(1'b1);
    wait_frames(2);
    check_counts("relock");

    // receive resets at random phases
    for (int k = 0; k < 4; k++) begin
      set_strict(1'b0);
      wait_cycles(k % 2, $urandom_range(FrameCycles, 1));
      #($urandom_range(2000, 0) * 1.0);
      rx_rst_n[k%2] = 1'b0;
      wait_cycles(k % 2, $urandom_range(6, 1));
      rx_rst_n[k%2] = 1'b1;
      wait_frames(RecoverFrames);
      set_strict(1'b1);
      wait_frames(2);
      check_counts("receive reset");
    end

    // receive resets late in a frame, so that the link is back in sync before the next
    // marker and the old frame's last slots are still being released
    for (int k = 0; k < 8; k++) begin
      set_strict(1'b0);
      do wait_cycles(0, 1); while (u_node0.slot != FrameSlots - 60 + 4 * k);
      rx_rst_n[1] = 1'b0;
      wait_cycles(1, 2);
      rx_rst_n[1] = 1'b1;
      wait_frames(RecoverFrames);
      set_strict(1'b1);
      wait_frames(1);
      check_counts("late receive reset");
    end

    // core resets in mid traffic
    for (int k = 0; k < 4; k++) begin
      set_strict(1'b0);
      wait_cycles(k % 2, $urandom_range(FrameCycles, 1));
      rst_n[k%2] = 1'b0;
      wait_cycles(k % 2, $urandom_range(8, 1));
      rst_n[k%2] = 1'b1;
      wait_frames(RecoverFrames);
      set_strict(1'b1);
      wait_frames(2);
      check_counts("core reset");
    end

    // an unlocked sender sends beacons, and slot 256 carries one instead of data
    u_node0.beacon_mode = 1'b1;
    u_node1.beacon_mode = 1'b1;
    wait_frames(3);
    check_counts("beacons");
    u_node0.beacon_mode = 1'b0;
    u_node1.beacon_mode = 1'b0;

    // a listening sender sends idle flits only, and the receiver relocks meanwhile
    set_strict(1'b0);
    u_node0.listen_mode = 1'b1;
    wait_frames(1);
    relock(0, 0.29);
    wait_frames(2);
    u_node0.listen_mode = 1'b0;
    wait_frames(RecoverFrames);
    set_strict(1'b1);
    wait_frames(2);
    check_counts("listen");

    // a late sender: every release of a flit that is not yet covered must be missing
    for (int extra = 1; extra <= 8; extra++) begin
      set_strict(1'b0);
      u_phy0.set_drop(1'b1);
      u_phy0.set_extra_delay(extra);
      wait_cycles(0, 8);
      u_phy0.set_drop(1'b0);
      wait_frames(RecoverFrames);
      clear_counts();
      wait_frames(2);
      $display("sender %0d cycles late: node 1 releases %0d ok %0d missing %0d", extra,
               releases[1], released_ok[1], missing_pulses[1]);
      if (extra <= 2 && released_bad[1] != 0) begin
        $fatal(1, "slots lost with the sender %0d cycles late", extra);
      end
    end
    u_phy0.set_drop(1'b1);
    u_phy0.set_extra_delay(0);
    wait_cycles(0, 8);
    u_phy0.set_drop(1'b0);
    wait_frames(RecoverFrames);
    set_strict(1'b1);
    wait_frames(2);
    check_counts("late sender");

    $display("RESULT false marker arrivals while relocking: %0d",
             u_node0.arrive_false + u_node1.arrive_false);
    if (u_node0.arrive_bad_fields + u_node1.arrive_bad_fields != 0) begin
      $fatal(1, "marker arrivals with wrong fields in clean windows");
    end
  endtask

  // MARKER GAP SCENARIO
  // The flip turns a data flit a few slots after the marker into a control flit with a
  // good CRC. The receiver must refuse it as a failed flit, because MarkerGap receive
  // cycles have not passed since the real marker.
  task automatic run_marker_gap();
    int unsigned arrivals_before;
    int unsigned frame_before;
    int unsigned frames;
    int unsigned flips;
    int unsigned frame;
    longint unsigned key;
    ctrl_payload_t fake;
    logic [FlitW-1:0] sent_flit;
    logic [FlitW-1:0] fake_flit;

    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    do wait_cycles(0, 1); while (u_node0.slot != FrameSlots / 2);
    clear_counts();
    set_strict(1'b1);
    arrivals_before = u_node1.arrive_count;
    frame_before = u_node0.frame;

    // one spurious marker or beacon per frame, MarkerGap down to 1 slot after the marker
    for (int gap = ldr_link_pkg::MarkerGap; gap >= 1; gap--) begin
      // the flit entering the PHY window during slot 11 + gap is that of slot gap
      do wait_cycles(0, 1); while (u_node0.slot != 11 + gap);
      frame = u_node0.frame;
      key   = slot_key(0, frame, gap);
      if (!sent.exists(key)) $fatal(1, "frame %0d slot %0d was not logged", frame, gap);
      sent_flit = data_flit(sent[key], gap);
      fake = '{
          kind: (gap % 2 == 1) ? CtrlMarker : CtrlBeacon,
          frame: FrameNumW'(frame),
          state: 4'(1),
          subframe: SubframeW'(gap % 2 == 0)
      };
      fake_flit = make_flit(fake, 1'b1);

      flips = u_phy0.flips_done;
      u_phy0.flip_bits(sent_flit ^ fake_flit);
      wait (u_phy0.flips_done != flips);
      if (u_phy0.last_fault_flit !== sent_flit) begin
        $fatal(1, "gap %0d: flip landed on %h, expected slot %0d flit %h", gap,
               u_phy0.last_fault_flit, gap, sent_flit);
      end
      crc_fail[key] = 1'b1;
      wait_frames(1);
    end

    do wait_cycles(0, 1); while (u_node0.slot != FrameSlots / 2);
    wait_frames(1);
    frames = u_node0.frame - frame_before;
    check_counts("marker gap");

    // every spurious flit is one failure and one erasure, and only real markers arrive
    if (crc_pulses[1] != ldr_link_pkg::MarkerGap ||
        crc_fail_seen[1] != ldr_link_pkg::MarkerGap) begin
      $fatal(1, "%0d crc_error pulses and %0d erasures for %0d spurious markers", crc_pulses[1],
             crc_fail_seen[1], ldr_link_pkg::MarkerGap);
    end
    if (u_node1.arrive_count - arrivals_before != frames) begin
      $fatal(1, "%0d marker arrivals for %0d frames sent", u_node1.arrive_count - arrivals_before,
             frames);
    end
    if (released_ok[1] == 0 || released_ok[0] == 0) begin
      $fatal(1, "no slot released during the marker gap run");
    end
    $display("RESULT spurious markers refused: %0d, marker arrivals %0d over %0d frames",
             crc_fail_seen[1], u_node1.arrive_count - arrivals_before, frames);
  endtask

  // MARGIN SCENARIO
  // The receiver (node 1) releases at delays other than ReleaseDelay to find the range
  // that still delivers every slot, with its frame skewed by the given amount.
  function automatic bit window_clean();
    return released_bad[1] == 0 && released_ok[1] > 0;
  endfunction

  task automatic try_delay(input int delay, output bit clean);
    release_delay[1] = delay;
    wait_cycles(1, 40);
    clear_counts();
    wait_frames(2);
    clean = window_clean();
  endtask

  task automatic run_margin(input real skew);
    int lowest;
    int highest;
    int phase_low;
    int phase_high;
    bit clean;
    real phases[3] = '{0.08, 0.5, 0.92};

    skew_target = skew;
    start(0.0, 0.0, skew - $floor(skew), 0);
    wait_frames(RecoverFrames + 4);
    lowest  = 0;
    highest = 1000;

    foreach (phases[p]) begin
      relock(0, phases[p]);
      release_delay[1] = ReleaseDelay;
      wait_frames(RecoverFrames);

      phase_low = ReleaseDelay + 1;
      for (int d = ReleaseDelay; d >= 8; d--) begin
        try_delay(d, clean);
        if (!clean) break;
        phase_low = d;
      end
      release_delay[1] = ReleaseDelay;
      wait_frames(RecoverFrames);

      phase_high = ReleaseDelay - 1;
      for (int d = ReleaseDelay; d <= 64; d++) begin
        try_delay(d, clean);
        if (!clean) break;
        phase_high = d;
      end
      release_delay[1] = ReleaseDelay;
      wait_frames(RecoverFrames);

      $display("skew %0.2f, PHY phase %0.2f: every slot released at delays %0d to %0d", skew,
               phases[p], phase_low, phase_high);
      if (phase_low > lowest) lowest = phase_low;
      if (phase_high < highest) highest = phase_high;
    end

    if (lowest > ReleaseDelay || highest < ReleaseDelay) begin
      $fatal(1, "skew %0.2f: release at delay %0d loses slots", skew, ReleaseDelay);
    end
    $display("RESULT release margin at skew %0.2f: %0d slots early, %0d slots late", skew,
             ReleaseDelay - lowest, highest - ReleaseDelay);
  endtask

  // LATENCY SCENARIO
  // Clocks 30 ppm apart sweep the receiver's phase while the frames stay aligned. The PHY
  // phases of the two links are 0.24 cycles apart, so each receiver is checked on its own.
  // Across both, the half-cycle code must be one offset plus floor(2 x), where x is the PHY
  // phase less the receiver's frame skew, in cycles.
  localparam real CodeEdgeGuard = 0.01;  // x this close to a half cycle may take either code

  task automatic run_latency();
    int lowest;
    int highest;
    int early_count;
    int samples[$];
    int codes[$];
    real skews[$];
    real phase;
    real delay;
    real fraction;
    int offset;
    int offsets[int];
    int total;
    int compared;
    int pooled_low;
    int pooled_high;

    start(15.0, -15.0, 0.21, 0);
    wait_frames(300);
    total = 0;
    compared = 0;
    pooled_low = 1000;
    pooled_high = -1000;

    for (int n = 0; n < 2; n++) begin
      if (n == 0) begin
        samples = u_node0.arrive_latency;
        codes = u_node0.arrive_half_latency;
        skews = u_node0.arrive_skew;
        phase = u_phy1.phase / NominalPeriod;
      end else begin
        samples = u_node1.arrive_latency;
        codes = u_node1.arrive_half_latency;
        skews = u_node1.arrive_skew;
        phase = u_phy0.phase / NominalPeriod;
      end
      if (samples.size() < 200 || codes.size() != samples.size() ||
          skews.size() != samples.size()) begin
        $fatal(1, "node %0d: %0d marker arrivals, %0d codes and %0d skews measured", n,
               samples.size(), codes.size(), skews.size());
      end
      total += samples.size();

      // whole cycles
      lowest  = samples[0];
      highest = samples[0];
      foreach (samples[i]) begin
        if (samples[i] < lowest) lowest = samples[i];
        if (samples[i] > highest) highest = samples[i];
      end
      $display("RESULT node %0d, PHY phase %0.2f: marker latency %0d to %0d cycles, %0d arrivals",
               n, phase, lowest, highest, samples.size());
      if (highest - lowest > 1) begin
        $fatal(1, "node %0d: marker latency spread %0d..%0d is wider than one cycle", n, lowest,
               highest);
      end
      if (lowest < pooled_low) pooled_low = lowest;
      if (highest > pooled_high) pooled_high = highest;

      // half cycles, at most three codes and both sampling edges
      lowest = codes[0];
      highest = codes[0];
      early_count = 0;
      foreach (codes[i]) begin
        if (codes[i] < lowest) lowest = codes[i];
        if (codes[i] > highest) highest = codes[i];
        if (codes[i] % 2 != 0) early_count++;
      end
      $display("RESULT node %0d: half cycles %0d to %0d, %0d of %0d on a falling edge", n, lowest,
               highest, early_count, codes.size());
      if (highest - lowest > 2 || early_count == 0 || early_count == codes.size()) begin
        $fatal(1, "node %0d: half-cycle marker latency %0d..%0d with %0d falling-edge arrivals",
               n, lowest, highest, early_count);
      end

      // code against PHY phase less frame skew
      foreach (codes[i]) begin
        delay = phase - skews[i];
        fraction = 2.0 * delay - $floor(2.0 * delay);
        if (fraction < 2.0 * CodeEdgeGuard || fraction > 1.0 - 2.0 * CodeEdgeGuard) continue;
        offset = codes[i] - int'($floor(2.0 * delay));
        if (offsets.exists(offset)) offsets[offset]++;
        else offsets[offset] = 1;
        compared++;
      end
    end

    $display("RESULT marker latency %0d to %0d cycles over both links and %0d arrivals",
             pooled_low, pooled_high, total);
    foreach (offsets[o]) begin
      $display("RESULT half-cycle code floor(2 x) + %0d at %0d arrivals", o, offsets[o]);
    end
    if (compared < 400 || offsets.num() != 1) begin
      $fatal(1, "%0d code offsets over %0d arrivals away from a half-cycle edge", offsets.num(),
             compared);
    end
    if (u_node0.arrive_bad_fields + u_node1.arrive_bad_fields + u_node0.arrive_false +
        u_node1.arrive_false != 0) begin
      $fatal(1, "marker arrivals with wrong fields");
    end
  endtask

  // CONTROL FLIT LOSS SCENARIO
  // A single-bit error on a marker, a slack flit or a beacon must cost that flit only. The
  // receiver stays strict throughout, so any erased data slot fails the run.
  task automatic flip_control(input int unsigned node, input int unsigned window_slot,
                              input ctrl_kind_e kind);
    int unsigned done_count;
    logic [FlitW-1:0] mask;
    logic [FlitW-1:0] flit;
    mask = FlitW'(1) << $urandom_range(FlitW - 1, 0);
    // the flit entering the PHY window during slot n + 11 is that of slot n
    if (node == 0) begin
      do wait_cycles(0, 1); while (u_node0.slot != window_slot || u_node0.in_slack);
      done_count = u_phy0.flips_done;
      u_phy0.flip_bits(mask);
      wait (u_phy0.flips_done != done_count);
      flit = u_phy0.last_fault_flit;
    end else begin
      do wait_cycles(1, 1); while (u_node1.slot != window_slot || u_node1.in_slack);
      done_count = u_phy1.flips_done;
      u_phy1.flip_bits(mask);
      wait (u_phy1.flips_done != done_count);
      flit = u_phy1.last_fault_flit;
    end
    if (flit != make_flit(flit[FlitW-1-:PayloadW], 1'b1) || flit[FlitW-1-:4] != kind) begin
      $fatal(1, "error meant for a control flit of kind %0d landed on %h", kind, flit);
    end
    wait_cycles(node, 40);
  endtask

  task automatic run_control_loss();
    int unsigned flips;
    int unsigned arrivals_before[2];

    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    clear_counts();
    set_strict(1'b1);
    arrivals_before = '{u_node0.arrive_count, u_node1.arrive_count};
    flips = 0;

    // node 0 always ends its frame with one slack flit, node 1 with 0 to 2
    for (int k = 0; k < 8; k++) begin
      flip_control(k % 2, 11, CtrlMarker);
      flips++;
    end
    for (int k = 0; k < 6; k++) begin
      // the slack flit enters the window in the cycle before the marker does
      flip_control(0, 10, CtrlSlack);
      flips++;
    end
    check_counts("lost markers and slack");

    u_node0.beacon_mode = 1'b1;
    u_node1.beacon_mode = 1'b1;
    wait_frames(2);
    for (int k = 0; k < 8; k++) begin
      flip_control(k % 2, (k % 4 < 2) ? 11 : BeaconPeriod + 11, CtrlBeacon);
      flips++;
    end
    u_node0.beacon_mode = 1'b0;
    u_node1.beacon_mode = 1'b0;
    wait_frames(2);
    check_counts("lost beacons");

    if (crc_pulses[0] + crc_pulses[1] != flips) begin
      $fatal(1, "%0d crc_error pulses for %0d lost control flits", crc_pulses[0] + crc_pulses[1],
             flips);
    end
    if (released_bad[0] + released_bad[1] != 0) begin
      $fatal(1, "%0d data slots erased after lost control flits",
             released_bad[0] + released_bad[1]);
    end
    if (released_ok[0] == 0 || released_ok[1] == 0) begin
      $fatal(1, "no slot released in the control loss run");
    end
    $display("RESULT %0d lost control flits, %0d slots released, none erased", flips,
             released_ok[0] + released_ok[1]);
  endtask

  // REGULAR PAYLOAD SCENARIO
  // Every payload pattern at every rotation must lock at the true flit boundary: after the
  // relock every slot is released with its data and every arrival has the right fields.
  task automatic run_payloads();
    payload_e modes[4] = '{PayloadZero, PayloadOnes, PayloadConstant, PayloadCounter};
    int unsigned locks;

    watchdog_cycles = 2_000_000;
    start(100.0, -100.0, 0.43, 0);
    locks = 0;
    foreach (modes[m]) begin
      payload_mode = modes[m];
      // Each step moves the rotation far, so the receiver hunts across many false offsets.
      for (int step = 0; step < FlitW; step++) begin
        int rotation;
        rotation = (step * 17 + m * 5) % FlitW;
        set_strict(1'b0);
        u_phy0.relock(rotation);
        u_phy1.relock((step * 23 + m * 3) % FlitW);
        wait_frames(RecoverFrames);
        clear_counts();
        set_strict(1'b1);
        wait_frames(1);
        if (false_syncs[0] + false_syncs[1] != 0) begin
          $fatal(1, "payload %s rotation %0d: sync entered at a false boundary",
                 payload_mode.name(), rotation);
        end
        for (int n = 0; n < 2; n++) begin
          if (released_ok[n] == 0 || released_bad[n] != 0 || strict_missing[n] != 0) begin
            $fatal(1, "payload %s rotation %0d: node %0d released %0d ok, %0d bad",
                   payload_mode.name(), rotation, n, released_ok[n], released_bad[n]);
          end
        end
        locks += 2;
      end
    end
    if (u_node0.arrive_bad_fields + u_node1.arrive_bad_fields != 0) begin
      $fatal(1, "marker arrivals with wrong fields after a relock");
    end
    if (false_syncs[0] + false_syncs[1] + u_node0.arrive_false + u_node1.arrive_false != 0) begin
      $fatal(1, "%0d entries into sync at a false boundary, %0d false marker arrivals",
             false_syncs[0] + false_syncs[1], u_node0.arrive_false + u_node1.arrive_false);
    end
    $display("RESULT %0d relocks with regular payloads, all at the true boundary", locks);
  endtask

  // SHORT CORE RESET SCENARIO
  // A core reset of 1 to 3 cycles must look like any other to the peer: its receiver loses
  // alignment, and the link recovers in full.
  task automatic run_short_reset();
    int unsigned peer;
    bit dropped;

    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    for (int length = 1; length <= 3; length++) begin
      for (int k = 0; k < 4; k++) begin
        peer = 1 - k % 2;
        set_strict(1'b0);
        wait_cycles(k % 2, $urandom_range(FrameCycles, 1));
        rst_n[k%2] = 1'b0;
        wait_cycles(k % 2, length);
        rst_n[k%2] = 1'b1;
        dropped = 1'b0;
        repeat (40) begin
          wait_cycles(peer, 1);
          if (!((peer == 0) ? u_node0.stat.aligned : u_node1.stat.aligned)) dropped = 1'b1;
        end
        if (!dropped) begin
          $fatal(1, "node %0d stayed aligned through a %0d-cycle core reset of node %0d", peer,
                 length, k % 2);
        end
        wait_frames(RecoverFrames);
        clear_counts();
        set_strict(1'b1);
        wait_frames(2);
        check_counts($sformatf("core reset of %0d cycles", length));
        if (released_ok[0] == 0 || released_ok[1] == 0 || released_bad[0] + released_bad[1] != 0)
        begin
          $fatal(1, "link did not recover after a %0d-cycle core reset", length);
        end
      end
    end
  endtask

  // LONG SLACK SCENARIO
  // A sender never ends a frame with more than two slack flits, so the third in a row is
  // a failure and the fourth a second one. Either way the marker that follows must frame
  // the next frame, so no data slot is lost.
  task automatic run_slack_run();
    int unsigned expected;
    int unsigned arrivals_before;

    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    clear_counts();
    set_strict(1'b1);
    arrivals_before = u_node1.arrive_count;
    expected = 0;

    for (int k = 0; k < 8; k++) begin
      int unsigned run;
      run = 3 + k % 2;
      wait_mid_frame(0);
      u_node0.slack_once = run;
      expected += run - 2;
      // node 1 takes back one cycle of skew a frame
      wait_frames(4);
    end
    wait_frames(1);
    check_counts("long slack");

    if (crc_pulses[1] != expected || crc_pulses[0] != 0) begin
      $fatal(1, "long slack: %0d and %0d crc_error pulses, expected 0 and %0d", crc_pulses[0],
             crc_pulses[1], expected);
    end
    if (released_bad[0] + released_bad[1] != 0 || released_ok[1] == 0) begin
      $fatal(1, "long slack: %0d data slots erased, %0d released",
             released_bad[0] + released_bad[1], released_ok[1]);
    end
    if (u_node1.arrive_count - arrivals_before < 32) begin
      $fatal(1, "long slack: %0d marker arrivals in 33 frames",
             u_node1.arrive_count - arrivals_before);
    end
    $display("RESULT %0d long slack runs, %0d failed flits, no slot erased", 8, expected);
  endtask

  // SLIP SCENARIO
  // The PHY sends one data flit twice or skips one, with its CRC intact, so the receiver
  // counts the flits after it one slot off until the next marker. Those slots must all be
  // erased, each failed flit must give one crc_error pulse, and the next frame must be
  // released in full. A repeat also fails the sender's last flit, which lands in the
  // frame tail, and a drop leaves the last slot unwritten, so it is missing.
  task automatic slip_one(input int unsigned node, input bit repeat_it);
    int unsigned peer;
    int unsigned target;
    int unsigned done_count;
    int unsigned frame_before;
    int unsigned arrivals_before;
    int unsigned frames;
    int unsigned arrivals;
    int unsigned first;
    int unsigned erased;
    int unsigned pulses;
    int unsigned missing;
    longint unsigned key;
    logic [FlitW-1:0] flit;

    peer   = 1 - node;
    target = $urandom_range(FrameSlots - 70, 40);
    do wait_cycles(node, 1); while (((node == 0) ? u_node0.slot : u_node1.slot) != target);
    clear_counts();
    frame_before = (node == 0) ? u_node0.frame : u_node1.frame;
    arrivals_before = (peer == 0) ? u_node0.arrive_count : u_node1.arrive_count;

    if (node == 0) begin
      done_count = repeat_it ? u_phy0.repeats_done : u_phy0.drops_done;
      if (repeat_it) u_phy0.repeat_flit();
      else u_phy0.drop_flit();
      wait ((repeat_it ? u_phy0.repeats_done : u_phy0.drops_done) != done_count);
      flit = u_phy0.last_fault_flit;
    end else begin
      done_count = repeat_it ? u_phy1.repeats_done : u_phy1.drops_done;
      if (repeat_it) u_phy1.repeat_flit();
      else u_phy1.drop_flit();
      wait ((repeat_it ? u_phy1.repeats_done : u_phy1.drops_done) != done_count);
      flit = u_phy1.last_fault_flit;
    end

    // erased slots, from the first one off to the last slot of the frame
    key = flit_key(node, flit);
    first = repeat_it ? 32'(key) + 1 : 32'(key);
    erased = FrameSlots - first;
    pulses = repeat_it ? erased + 1 : erased - 1;
    missing = repeat_it ? 0 : 1;
    for (int unsigned slot = first; slot < FrameSlots; slot++) begin
      crc_fail[slot_key(node, 32'(key[47:32]), slot)] = 1'b1;
    end

    wait_frames(2);
    wait_mid_frame(node);
    frames   = ((node == 0) ? u_node0.frame : u_node1.frame) - frame_before;
    arrivals = ((peer == 0) ? u_node0.arrive_count : u_node1.arrive_count) - arrivals_before;
    $display("%s of node %0d slot %0d: node %0d erased %0d, crc pulses %0d, missing %0d",
             repeat_it ? "repeat" : "drop", node, 32'(key), peer, released_bad[peer],
             crc_pulses[peer], missing_pulses[peer]);

    if (crc_fail_seen[peer] != erased || released_bad[peer] != erased) begin
      $fatal(1, "node %0d erased %0d slots, %0d of them slipped, expected %0d", peer,
             released_bad[peer], crc_fail_seen[peer], erased);
    end
    if (crc_pulses[peer] != pulses || missing_pulses[peer] != missing) begin
      $fatal(1, "node %0d: %0d crc_error and %0d missing pulses, expected %0d and %0d", peer,
             crc_pulses[peer], missing_pulses[peer], pulses, missing);
    end
    if (released_bad[node] != 0 || crc_pulses[node] != 0 || released_ok[peer] == 0) begin
      $fatal(1, "slip disturbed the other direction or released nothing");
    end
    if (arrivals != frames) begin
      $fatal(1, "node %0d: %0d marker arrivals over %0d frames", peer, arrivals, frames);
    end
  endtask

  task automatic run_slip();
    start(100.0, -100.0, 0.43, 0);
    wait_frames(RecoverFrames);
    set_strict(1'b0);
    for (int k = 0; k < 16; k++) begin
      slip_one(k % 2, k % 4 < 2);
    end
    if (u_phy0.slip != 0 || u_phy1.slip != 0) $fatal(1, "PHY slips do not add up");
    if (u_node0.arrive_bad_fields + u_node1.arrive_bad_fields != 0) begin
      $fatal(1, "marker arrivals with wrong fields around a slip");
    end
    $display("RESULT %0d repeated and %0d dropped flits, all slipped slots erased", 8, 8);
  endtask

  int unsigned check_slots[6] = '{0, 1, 2, 255, 256, 4093};

  initial begin
    period = '{0.0, 0.0};
    clock_phase = '{0.0, 0.0};
    rst_n = '{1'b0, 1'b0};
    rx_rst_n = '{1'b0, 1'b0};
    set_strict(1'b0);
    clear_counts();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "traffic";

    // the key words the design uses must be those of the model
    foreach (check_slots[i]) begin
      if (ldr_link_pkg::scrambler_word(8'(check_slots[i])) !== key_of(check_slots[i])) begin
        $fatal(1, "key of slot %0d: design %h, model %h", check_slots[i],
               ldr_link_pkg::scrambler_word(8'(check_slots[i])), key_of(check_slots[i]));
      end
    end

    case (scenario)
      "traffic": run_traffic();
      "margin_ahead": run_margin(-ReleaseSkew);
      "margin_behind": run_margin(ReleaseSkew);
      "latency": run_latency();
      "marker_gap": run_marker_gap();
      "short_reset": run_short_reset();
      "control_loss": run_control_loss();
      "payloads": run_payloads();
      "slack_run": run_slack_run();
      "slip": run_slip();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display("PASS link_%s", scenario);
    $finish;
  end

endmodule
