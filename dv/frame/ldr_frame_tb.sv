// Four frame clocks on separate oscillators, joined by a link model with a synchronizer.
module ldr_frame_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  parameter int unsigned FrameCycles = 512;

  // SETTINGS
  localparam int NumCh = NumChannels;
  localparam longint NominalFs = 2083333;  // 480 MHz
  localparam int LinkDelay = int'(LinkCompReset) / 2;
  localparam real SpreadLimit = 3.0;
  localparam real WindowCycles = real'(MeasWindow);
  localparam real SteerMargin = 0.08;  // cycles beyond a code step, above the synchronizer window
  localparam int SyncLimitFrames = 8;
  localparam int WatchdogFrames = 64;

  typedef enum int {
    FaultNone,
    FaultSilent,
    FaultTwoFaced,
    FaultSkewed
  } fault_e;

  typedef enum int {
    AttackRandom,
    AttackSpread,
    AttackCircle,
    AttackOvertake
  } attack_e;

  typedef struct {
    longint               cycle;
    ctrl_kind_e           kind;
    logic [FrameNumW-1:0] frame;
    logic [3:0]           state;
    logic [SubframeW-1:0] subframe;
    bit                   early;
  } event_t;

  string                                 scenario;
  string                                 run_name;
  int                                    seed;
  int                                    run_frames;
  fault_e                                fault_mode;
  attack_e                               attack;
  int                                    fault_ch;
  int                                    join_ch;
  longint                                period_fs       [NumCh];
  longint                                phase_fs        [NumCh];
  longint                                release_fs      [NumCh];
  int                                    ppm             [NumCh];
  int                                    extra           [NumCh] [   NumCh];
  longint                                link_phase_fs   [NumCh] [   NumCh];
  int                                    comp_step       [NumCh] [   NumCh];
  bit                                    comp_reset;
  bit                                    exact_edges;
  real                                   phase_low;
  real                                   phase_high;
  bit                                    configured;
  bit                                    trace;
  int                                    trace_ch;

  // LIMITS AND ATTACK SETTINGS
  real                                   bound;
  real                                   phase3;
  bit                                    narrow;
  bit                                    check3;
  real                                   limit;
  bit                                    expect_exceed;
  bit                                    steer;
  int                                    drop_every;
  int                                    reach;
  int                                    stretch_code;
  int                                    shrink_code;

  // CHANNEL SIGNALS
  logic       [NumCh-1:0]                clk;
  logic       [NumCh-1:0]                rst_n;
  logic       [NumCh-1:0]                hold_reset;
  logic       [NumCh-1:0]                cluster_run;
  logic       [NumCh-1:0]                cluster_stopped;
  logic       [NumCh-1:0]                running;
  logic       [NumCh-1:0]                started;
  logic       [NumCh-1:0]                frame_edge;
  logic       [NumCh-1:0]                active;
  logic       [NumCh-1:0][FrameNumW-1:0] frame_num;
  ctrl_kind_e                            tx_ctrl         [NumCh];
  logic       [NumCh-1:0][          3:0] tx_state;
  logic       [NumCh-1:0][SubframeW-1:0] tx_subframe;

  event_t                                queue           [NumCh] [NumLinks] [$];

  // CLOCK STATE
  // The period may change at a rising edge, which then becomes anchor 0 of the clock. Anchor 1
  // is the one before, so that half-cycle edges shortly before a change are still found.
  longint                                cycle_index     [NumCh];
  bit                                    reanchor        [NumCh];
  longint                                rise_fs         [NumCh];
  longint                                prev_rise_fs    [NumCh];
  longint                                next_period_fs  [NumCh];
  longint                                anchor_fs       [NumCh] [       2];
  longint                                anchor_cycle    [NumCh] [       2];
  longint                                anchor_period   [NumCh] [       2];

  // MEASUREMENT STATE
  bit         [NumCh-1:0]                good;
  longint                                edge_time       [NumCh] [int];
  longint                                edge_cycle      [NumCh] [int];
  longint                                last_edge_time  [NumCh];
  int                                    last_frame      [NumCh];
  bit         [NumCh-1:0]                seen_edge;
  bit                                    synced;
  real                                   sync_frames;
  real                                   max_spread;
  int                                    checked_frames;
  longint                                last_release;
  int                                    next_frame;
  int                                    start_frame     [NumCh];
  bit                                    joining;
  longint                                join_release;
  real                                   join_frames;
  int                                    join_frame;
  bit                                    join_done;
  bit                                    started_late;
  bit                                    stopped_late;
  int                                    overtake_from;
  int                                    exceed_frame;
  int                                    dropped;
  event                                  frame_complete;
  int                                    complete_frame;

  // CONFIGURATION
  function automatic longint period_of(int ppm_value);
    return NominalFs + (NominalFs * ppm_value) / 1000000;
  endfunction

  function automatic string band_name();
    if (narrow) return "narrow";
    return "wide";
  endfunction

  function automatic longint frame_fs();
    return longint'(FrameCycles) * NominalFs;
  endfunction

  initial begin
    int signs;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "clean";
    if (!$value$plusargs("name=%s", run_name)) run_name = scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", run_frames)) run_frames = 24;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    if (!$value$plusargs("tracech=%d", trace_ch)) trace_ch = 0;
    fault_mode = FaultNone;
    attack = AttackRandom;
    fault_ch = NumCh - 1;
    join_ch = -1;
    foreach (extra[s, d]) extra[s][d] = 0;
    if (!$value$plusargs("narrow=%d", narrow)) narrow = 1'b0;
    if (!$value$plusargs("bound=%f", bound)) bound = narrow ? 3.0 : 4.0;
    if (!$value$plusargs("phase3=%f", phase3)) phase3 = narrow ? 6.0 / 64.0 : -1.0;
    expect_exceed = $test$plusargs("exceed");
    steer = $test$plusargs("steer");
    if (!$value$plusargs("drop=%d", drop_every)) drop_every = 0;
    if (!$value$plusargs("reach=%d", reach)) reach = 1;
    if (!$value$plusargs("stretch=%d", stretch_code)) stretch_code = narrow ? 3 : 4;
    if (!$value$plusargs("shrink=%d", shrink_code)) shrink_code = -2;
    if (!$value$plusargs("phaselow=%f", phase_low)) phase_low = 0.0;
    if (!$value$plusargs("phasehigh=%f", phase_high)) phase_high = phase_low;
    comp_reset = $test$plusargs("compreset");
    exact_edges = $test$plusargs("exact");
    set_link_phases();
    for (int k = 0; k < NumCh; k++) begin
      ppm[k] = $urandom_range(200) - 100;
      phase_fs[k] = longint'($urandom_range(1000000)) * NominalFs / 1000000 + 1;
      release_fs[k] = longint'($urandom_range(2 * FrameCycles)) * NominalFs + phase_fs[k];
    end

    case (scenario)
      "clean": ;
      "silent": fault_mode = FaultSilent;
      "twofaced": begin
        fault_mode = FaultTwoFaced;
        attack = AttackRandom;
      end
      "spread": begin
        fault_mode = FaultTwoFaced;
        attack = AttackSpread;
      end
      "circle": begin
        // the faulty channel beacons before the others leave reset
        fault_mode = FaultTwoFaced;
        attack = AttackCircle;
        for (int k = 0; k < NumCh; k++) begin
          release_fs[k] = longint'($urandom_range(64)) * NominalFs + phase_fs[k];
        end
      end
      "skewed": begin
        fault_mode = FaultSkewed;
        extra[fault_ch][0] = -2;
        extra[fault_ch][1] = 2;
      end
      "latejoin": join_ch = 1;
      "latejoin_twofaced": begin
        fault_mode = FaultTwoFaced;
        attack = AttackRandom;
        join_ch = 1;
      end
      "sweep", "sweep_twofaced", "sweep_silent", "overtake": begin
        if (!$value$plusargs("signs=%d", signs)) signs = 0;
        for (int k = 0; k < NumCh; k++) begin
          ppm[k] = signs[k] ? -100 : 100;
        end
        if (scenario == "sweep_twofaced") begin
          fault_mode = FaultTwoFaced;
          attack = AttackSpread;
        end
        if (scenario == "sweep_silent") fault_mode = FaultSilent;
        if (scenario == "overtake") begin
          fault_mode = FaultTwoFaced;
          attack = AttackOvertake;
        end
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    // Rates of the start sweep, at one sign combination of ±100 ppm
    if (!(scenario inside {"sweep", "sweep_twofaced", "sweep_silent", "overtake"})
        && $value$plusargs("signs=%d", signs)) begin
      for (int k = 0; k < NumCh; k++) ppm[k] = signs[k] ? -100 : 100;
    end

    for (int k = 0; k < NumCh; k++) begin
      period_fs[k] = period_of(ppm[k]);
      next_period_fs[k] = period_fs[k];
      good[k] = !((fault_mode != FaultNone) && (k == fault_ch));
      cycle_index[k] = -1;
      reanchor[k] = 1'b0;
      rise_fs[k] = 0;
      prev_rise_fs[k] = 0;
      for (int a = 0; a < 2; a++) begin
        anchor_fs[k][a] = phase_fs[k];
        anchor_cycle[k][a] = 0;
        anchor_period[k][a] = period_fs[k];
      end
    end

    // A band without a 3-cycle set takes a negative phase3. Lost markers are bounded by +bound
    // alone.
    check3 = (phase3 >= 0.0) && (drop_every == 0)
        && (!(fault_mode inside {FaultTwoFaced, FaultSkewed}) || (largest_phase() <= phase3));
    limit = ((check3 && (SpreadLimit < bound) && !expect_exceed) ? SpreadLimit : bound);
    last_release = 0;
    for (int k = 0; k < NumCh; k++) begin
      if (good[k] && release_fs[k] > last_release) last_release = release_fs[k];
    end
    overtake_from = 1 << 30;
    exceed_frame = -1;
    dropped = 0;
    hold_reset = '0;
    configured = 1'b1;
    $display("%s: F=%0d seed=%0d ppm %0d %0d %0d %0d, link phases %0.3f and %0.3f", scenario,
             FrameCycles, seed, ppm[0], ppm[1], ppm[2], ppm[3], phase_low, phase_high);
    $display(
        "%s: %0s band, LINK_COMP %0s, bound %0.2f, 3-cycle phases up to %0.4f, limit %0.2f cycles",
        scenario, band_name(), comp_reset ? "at reset" : "at the step below the delay", bound,
        phase3, limit);
    if (!narrow && (largest_phase() >= 0.5)) begin
      $display("%s: link phase %0.3f past LINK_COMP, outside the wide band's proof", scenario,
               largest_phase());
    end
    if (exact_edges) $display("%s: link model edges exact", scenario);
    if (steer) $display("%s: oscillators steered by the attack", scenario);
    if (drop_every > 0) $display("%s: a marker lost every %0d frames", scenario, drop_every);
  end

  // CLOCKS, RESETS AND DUTS
  for (genvar k = 0; k < NumCh; k++) begin : g_ch
    ldr_cfg_if cfg ();
    ldr_marker_if mk[NumLinks] ();
    ldr_time_if tbase ();

    assign cfg.exclude = '0;
    assign cfg.scrub_en = 1'b0;
    assign cfg.rebuild_rate = '0;
    assign cfg.narrow_band = narrow;

    initial begin
      clk[k]   = 1'b0;
      rst_n[k] = 1'b0;
      wait (configured);
      #(phase_fs[k]);
      forever begin
        cycle_index[k]++;
        if ((next_period_fs[k] != period_fs[k]) || reanchor[k]) begin
          reanchor[k] = 1'b0;
          anchor_fs[k][1] = anchor_fs[k][0];
          anchor_cycle[k][1] = anchor_cycle[k][0];
          anchor_period[k][1] = anchor_period[k][0];
          anchor_fs[k][0] = $time;
          anchor_cycle[k][0] = cycle_index[k];
          anchor_period[k][0] = next_period_fs[k];
          period_fs[k] = next_period_fs[k];
        end
        prev_rise_fs[k] = rise_fs[k];
        rise_fs[k] = $time;
        clk[k] = 1'b1;
        #(period_fs[k] / 2);
        clk[k] = 1'b0;
        #(period_fs[k] - period_fs[k] / 2);
      end
    end

    always @(posedge clk[k]) begin
      rst_n[k] <= ($time >= release_fs[k]) && !hold_reset[k]
               && !((fault_mode inside {FaultSilent, FaultTwoFaced}) && (k == fault_ch));
    end

    // CLUSTER RUN
    // Stands in for the fault unit. The run flag changes in the active cycle of the last slot,
    // releases every fault-free cluster into a frame number that is a multiple of 4 after
    // synchronization, and is dropped again for channel 0 for a few frames.
    always @(posedge clk[k]) begin
      if (!rst_n[k] || hold_reset[k] || (joining && (k == join_ch))) begin
        cluster_run[k] <= 1'b0;
      end else if (active[k] && (tbase.slot == SlotW'(FrameCycles - 2))) begin
        if (synced && !join_done && ((frame_num[k] % 4) == 3)) begin
          cluster_run[k] <= 1'b1;
        end
        if ((k == 0) && (checked_frames >= run_frames / 2) && ((frame_num[k] % 4) == 1)) begin
          cluster_run[k] <= cluster_stopped[k];
          cluster_stopped[k] <= !cluster_stopped[k];
        end
      end
    end

    // Started must be the run flag of the same cycle while running, and markers must carry the
    // run flag of the cycle before.
    logic run_seen;
    logic run_past;

    always @(posedge clk[k]) begin
      if (rst_n[k] && (started[k] !== (cluster_run[k] && running[k]))) begin
        fail($sformatf(
             "channel %0d started %0d, run flag %0d, running %0d",
             k,
             started[k],
             cluster_run[k],
             running[k]
             ));
      end
      if (rst_n[k] && run_seen && (tx_ctrl[k] == CtrlMarker)
          && (tx_state[k] != ((run_past && running[k]) ? StateStarted : StateLocked))) begin
        fail($sformatf("channel %0d marker state %0d", k, tx_state[k]));
      end
      if (started[k] && (k == 0) && (checked_frames >= run_frames / 2)) begin
        started_late = 1'b1;
      end
      if (!started[k] && started_late && (k == 0)) begin
        stopped_late = 1'b1;
      end
      run_seen <= rst_n[k];
      run_past <= cluster_run[k];
    end

    ldr_frame #(
        .FrameCycles(FrameCycles)
    ) u_dut (
        .clk_i        (clk[k]),
        .rst_ni       (rst_n[k]),
        .channel_id_i (ChanW'(k)),
        .cluster_run_i(cluster_run[k]),
        .cfg          (cfg),
        .marker0      (mk[0]),
        .marker1      (mk[1]),
        .marker2      (mk[2]),
        .tbase        (tbase)
    );

    assign running[k] = tbase.running;
    assign started[k] = tbase.started;
    assign frame_edge[k] = tbase.frame_edge;
    assign active[k] = tbase.active;
    assign frame_num[k] = tbase.frame;
    assign tx_ctrl[k] = tbase.tx_ctrl;
    assign tx_state[k] = tbase.tx_state;
    assign tx_subframe[k] = tbase.tx_subframe;

    // LINK MODEL, SENDING SIDE
    // Signals are read at the clock edge, so they belong to the cycle that just ended.
    always @(posedge clk[k]) begin
      if (rst_n[k] && (tx_ctrl[k] inside {CtrlMarker, CtrlBeacon})
          && !((fault_mode inside {FaultSilent, FaultTwoFaced}) && (k == fault_ch))) begin
        for (int d = 0; d < NumCh; d++) begin
          if (d != k) begin
            send(k, d, prev_rise_fs[k], tx_ctrl[k], frame_num[k], tx_state[k], tx_subframe[k]);
          end
        end
      end
    end

    // LINK MODEL, RECEIVING SIDE
    for (genvar l = 0; l < NumLinks; l++) begin : g_link
      localparam int Source = (k + 1 + l) % NumCh;

      assign cfg.link_comp[l] = LinkCompReset + LinkCompW'(comp_step[Source][k]);

      initial begin
        mk[l].arrive = 1'b0;
        mk[l].early = 1'b0;
        mk[l].kind = CtrlBeacon;
        mk[l].frame = '0;
        mk[l].state = '0;
        mk[l].subframe = '0;
        mk[l].aligned = 1'b1;
      end

      always @(posedge clk[k]) begin
        longint n;
        n = cycle_index[k];
        mk[l].aligned <= !((fault_mode == FaultSilent) && (Source == fault_ch));
        mk[l].arrive  <= 1'b0;
        while ((queue[k][l].size() > 0) && (queue[k][l][0].cycle < n)) begin
          void'(queue[k][l].pop_front());
        end
        if ((queue[k][l].size() > 0) && (queue[k][l][0].cycle == n)) begin
          if (trace && (k == trace_ch)) begin
            $display(
                "  ch%0d link %0d arrive kind %0d state %0d frame %0d sub %0d pos %0d mode %0d", k,
                l, queue[k][l][0].kind, queue[k][l][0].state, queue[k][l][0].frame,
                queue[k][l][0].subframe, u_dut.pos_q, u_dut.mode_q);
          end
          mk[l].arrive <= 1'b1;
          mk[l].early <= queue[k][l][0].early;
          mk[l].kind <= queue[k][l][0].kind;
          mk[l].frame <= queue[k][l][0].frame;
          mk[l].state <= queue[k][l][0].state;
          mk[l].subframe <= queue[k][l][0].subframe;
          void'(queue[k][l].pop_front());
        end
      end
    end

    // TWO-FACED CHANNEL, AS SEEN BY THIS ONE
    always @(posedge clk[k]) begin
      longint n;
      int     offset;
      n = cycle_index[k];
      if ((fault_mode == FaultTwoFaced) && (k != fault_ch) && rst_n[k]
          && (int'(frame_num[k]) < overtake_from)) begin
        if ((tx_ctrl[k] == CtrlMarker)
            || ((tx_ctrl[k] == CtrlBeacon) && (tx_state[k] == StateCoarse)
                && (tx_subframe[k] == '0))) begin
          offset = fake_offset(k);
          inject(k, n - 1 + LinkDelay + offset,
                 (tx_ctrl[k] == CtrlMarker) ? CtrlMarker : CtrlBeacon, frame_num[k],
                 (tx_ctrl[k] == CtrlMarker) ? StateLocked : StateCoarse, '0);
        end else if ((tx_state[k] inside {StateListen, StateAnnounce}) && (n % BeaconPeriod == 7)) begin
          fake_beacon(k, n);
        end
      end
    end

    // STATE TRACE
    logic [3:0] traced_state;

    always @(posedge clk[k]) begin
      if (trace && (tx_state[k] != traced_state)) begin
        $display("%0.1f frames: channel %0d state %0d -> %0d, frame %0d",
                 real'($time) / real'(frame_fs()), k, traced_state, tx_state[k], frame_num[k]);
      end
      traced_state <= tx_state[k];
      if (trace && u_dut.round_apply && !u_dut.lock_pending_q) begin
        $display(
            "%0.1f frames: channel %0d round %0d jump %0d settled %0d offsets %0d %0d %0d valid %b",
            real'($time) / real'(frame_fs()), k, u_dut.rounds_q, $signed(u_dut.jump_q),
            u_dut.settled_q, $signed(u_dut.offset[0]), $signed(u_dut.offset[1]),
            $signed(u_dut.offset[2]), u_dut.offset_valid);
      end
      if (trace && (u_dut.mode_q == ModeLocked) && (u_dut.pos_q == DecidePos)) begin
        $display("%0.1f frames: channel %0d decide meas %b %b %b valid %b slack %0d",
                 real'($time) / real'(frame_fs()), k, u_dut.meas[0], u_dut.meas[1], u_dut.meas[2],
                 u_dut.meas_valid, u_dut.slack_choice);
      end
      if (trace && u_dut.join_apply) begin
        $display("%0.1f frames: channel %0d joins, lonely %0d mode %0d pos %0d meas_valid %b",
                 real'($time) / real'(frame_fs()), k, u_dut.lonely_q, u_dut.mode_q, u_dut.pos_q,
                 u_dut.meas_valid);
      end
    end

    // EDGE RECORD
    longint traced_edge;

    always @(posedge clk[k]) begin
      if (rst_n[k] && frame_edge[k]) begin
        if (trace) begin
          $display("%0.3f frames: channel %0d edge of frame %0d, %0d cycles on, state %0d",
                   real'(prev_rise_fs[k]) / real'(frame_fs()), k, frame_num[k],
                   cycle_index[k] - 1 - traced_edge, tx_state[k]);
        end
        traced_edge <= cycle_index[k] - 1;
        record_edge(k, int'(frame_num[k]), prev_rise_fs[k], cycle_index[k] - 1);
      end
    end

    always @(posedge clk[k]) begin
      if (rst_n[k] && started[k] && active[k] && (start_frame[k] < 0)) begin
        start_frame[k] = int'(frame_num[k]);
      end
      if (!rst_n[k]) begin
        start_frame[k] = -1;
      end
    end
  end

  // LINK PHASES
  // Each direction of a link lags by its own fraction of a cycle. A direction towards a higher
  // channel number takes phase_high and one towards a lower number phase_low, so that one
  // channel reads a common neighbour late and another reads it early.
  // LINK_COMP takes the half-cycle step at or below each direction's delay, or stays at its
  // reset value with +compreset.
  task automatic set_link_phases();
    real phase;
    for (int src = 0; src < NumCh; src++) begin
      for (int dst = 0; dst < NumCh; dst++) begin
        phase = (dst > src) ? phase_high : phase_low;
        link_phase_fs[src][dst] = longint'(phase * real'(NominalFs));
        comp_step[src][dst] = comp_reset ? 0 : int'($floor(2.0 * phase));
      end
    end
  endtask

  // Phase past LINK_COMP
  function automatic real link_phase(int src, int dst);
    return real'(link_phase_fs[src][dst]) / real'(NominalFs) - real'(comp_step[src][dst]) / 2.0;
  endfunction

  function automatic real largest_phase();
    real largest;
    largest = 0.0;
    for (int src = 0; src < NumCh; src++) begin
      for (int dst = 0; dst < NumCh; dst++) begin
        if (good[src] && good[dst] && (src != dst) && (link_phase(src, dst) > largest)) begin
          largest = link_phase(src, dst);
        end
      end
    end
    return largest;
  endfunction

  // HALF-CYCLE EDGES
  // Index of the first clock edge of channel ch at or after time t, counted in half cycles from
  // its first rising edge (rising edges even), and the time of that edge. By default half a
  // period is rounded down to whole femtoseconds, so the edges found run ahead of the clock by
  // up to a femtosecond a cycle since the anchor. With +exact the edges are those of the clock
  // process, a rising edge every period and a falling one half a period, rounded down, later.
  function automatic longint half_edge(int ch, longint t, output longint at);
    int     a;
    longint period;
    longint half;
    longint first;
    longint cycles;
    longint rest;
    a = (t >= anchor_fs[ch][0]) ? 0 : 1;
    period = anchor_period[ch][a];
    half = period / 2;
    first = 0;
    if (exact_edges) begin
      at = anchor_fs[ch][a];
      if (t > anchor_fs[ch][a]) begin
        cycles = (t - anchor_fs[ch][a]) / period;
        rest = (t - anchor_fs[ch][a]) - cycles * period;
        first = 2 * cycles;
        if (rest > half) first += 2;
        else if (rest > 0) first += 1;
        at = anchor_fs[ch][a] + (first / 2) * period + ((first % 2 == 1) ? half : 0);
      end
    end else begin
      if (t > anchor_fs[ch][a]) first = (t - anchor_fs[ch][a] + half - 1) / half;
      at = anchor_fs[ch][a] + first * half;
    end
    return 2 * anchor_cycle[ch][a] + first;
  endfunction

  // LINK DELIVERY
  // The remote edge, late by the link phase, is sampled at the first local clock edge of either
  // kind at or after it, so the code seen is ceil(2 (t + p)) half cycles. Close to a sampling
  // edge the synchronizer may take half a cycle more. A falling edge shows as an arrival in
  // the next cycle with the early bit.
  task automatic send(int src, int dst, longint edge_fs, ctrl_kind_e kind,
                      logic [FrameNumW-1:0] frame, logic [3:0] state,
                      logic [SubframeW-1:0] subframe);
    longint first;
    longint at;
    longint seen_fs;
    event_t item;
    int     link;
    seen_fs = edge_fs + link_phase_fs[src][dst];
    first   = half_edge(dst, seen_fs, at);
    if ((at - seen_fs < period_fs[dst] / 20) && ($urandom_range(1) == 1)) first++;
    item.cycle = (first + 1) / 2 + LinkDelay + extra[src][dst];
    item.early = first[0];
    item.kind = kind;
    item.frame = frame;
    item.state = state;
    item.subframe = subframe;
    link = (src - dst - 1 + NumCh) % NumCh;
    queue[dst][link].push_back(item);
  endtask

  task automatic inject(int dst, longint cycle, ctrl_kind_e kind, logic [FrameNumW-1:0] frame,
                        logic [3:0] state, logic [SubframeW-1:0] subframe, int early = -1);
    event_t item;
    int     link;
    link = (fault_ch - dst - 1 + NumCh) % NumCh;
    item.cycle = cycle;
    item.early = (early < 0) ? 1'($urandom_range(1)) : 1'(early);
    item.kind = kind;
    item.frame = frame;
    item.state = state;
    item.subframe = subframe;
    if ((queue[dst][link].size() == 0) || (queue[dst][link][$].cycle < cycle)) begin
      queue[dst][link].push_back(item);
    end
  endtask

  // Offset of the faulty edge shown to one receiver, in codes after compensation.
  function automatic int fake_offset(int dst);
    longint earliest;
    longint latest;
    case (attack)
      AttackCircle: return 0;
      AttackSpread: begin
        earliest = last_edge_time[dst];
        latest   = last_edge_time[dst];
        for (int k = 0; k < NumCh; k++) begin
          if (good[k] && seen_edge[k]) begin
            if (last_edge_time[k] < earliest) earliest = last_edge_time[k];
            if (last_edge_time[k] > latest) latest = last_edge_time[k];
          end
        end
        if (last_edge_time[dst] == earliest) return -int'(MeasWindow);
        if (last_edge_time[dst] == latest) return int'(MeasWindow);
        return $urandom_range(2 * MeasWindow) - int'(MeasWindow);
      end
      default: return $urandom_range(2 * MeasWindow + 4) - int'(MeasWindow) - 2;
    endcase
  endfunction

  // Before a receiver has a frame, the faulty channel shows it an edge of its own choosing. In
  // the circle case the three receivers are shown edges a third of a frame apart.
  task automatic fake_beacon(int dst, longint n);
    longint       shown;
    logic   [3:0] state;
    int           order;
    order = (dst - fault_ch - 1 + NumCh) % NumCh;
    if (attack == AttackCircle) begin
      shown = n - longint'(order) * (FrameCycles / 3);
      state = StateCoarse;
    end else begin
      shown = n - $urandom_range(FrameCycles - 1);
      state = 4'($urandom_range(StateStarted));
    end
    shown = ((shown % FrameCycles) + FrameCycles) % FrameCycles;
    inject(dst, n + LinkDelay, CtrlBeacon, FrameNumW'($urandom_range(3)), state,
           SubframeW'(shown / BeaconPeriod));
  endtask

  // OVERTAKING ATTACK
  // Once the fault-free channels are synchronized, the faulty channel plays the overtaking moves
  // on the codes that the receivers are about to see. The two closest fault-free channels form
  // the pair and the third is pushed away from it. Every receiver is shown a code one step beyond
  // all it reads (its own edge counting as 0), on the pair's side away from the third and on the
  // third's side away from the pair. The pair member nearer the third then follows its partner
  // and steps past it whenever it reads the partner a step away, and the third follows only the
  // nearer pair member.
  function automatic int link_of(int src, int dst);
    return (src - dst - 1 + NumCh) % NumCh;
  endfunction

  function automatic bit marker_of(event_t item, int frame);
    return (item.kind == CtrlMarker) && (item.frame == FrameNumW'(frame));
  endfunction

  // Code of a fault-free marker of the given frame still on its way, or missing.
  function automatic bit queued_code(int src, int dst, int frame, longint local_edge,
                                     output int code);
    int link;
    link = link_of(src, dst);
    code = 0;
    foreach (queue[dst][link][i]) begin
      if (marker_of(queue[dst][link][i], frame)) begin
        code = 2 * int'(queue[dst][link][i].cycle - local_edge - LinkDelay)
             - int'(queue[dst][link][i].early) - comp_step[src][dst];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void drop_marker(int src, int dst, int frame);
    int link;
    link = link_of(src, dst);
    foreach (queue[dst][link][i]) begin
      if (marker_of(queue[dst][link][i], frame)) begin
        queue[dst][link].delete(i);
        dropped++;
        return;
      end
    end
  endfunction

  // Slack expected of the median rule as the specification gives it. It only steers the
  // oscillators, so a rule that differs weakens the attack and never the check. The wide band
  // keeps its codes at every count.
  function automatic int expected_slack(int codes[3], int count);
    int median;
    int up;
    int down;
    median = codes[0];
    if ((codes[1] - codes[0]) * (codes[1] - codes[2]) <= 0) median = codes[1];
    if ((codes[2] - codes[0]) * (codes[2] - codes[1]) <= 0) median = codes[2];
    up   = (!narrow || (count == 3)) ? stretch_code : 2;
    down = (!narrow || (count == 3)) ? shrink_code : -1;
    if (median >= up) return 2;
    if (median <= down) return 0;
    return 1;
  endfunction

  function automatic string role(bit is_third);
    if (is_third) return "third";
    return "pair";
  endfunction

  task automatic overtake(int frame);
    int member[3];
    int order[3];
    int third;
    int away;
    int push[NumCh];
    int code[NumCh][NumCh];
    bit have[NumCh][NumCh];
    int shown[NumCh];
    int slack[NumCh];
    int codes[3];
    int n;
    int swap;
    int r;
    int extreme;
    int offset;
    int raw;
    int count;
    longint local_edge;

    n = 0;
    for (int k = 0; k < NumCh; k++) begin
      if (good[k]) member[n++] = k;
    end
    order = member;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2 - i; j++) begin
        if (edge_time[order[j]][frame] > edge_time[order[j+1]][frame]) begin
          swap = order[j];
          order[j] = order[j+1];
          order[j+1] = swap;
        end
      end
    end

    // third channel and the direction the pair is pushed
    if (edge_time[order[1]][frame] - edge_time[order[0]][frame]
        <= edge_time[order[2]][frame] - edge_time[order[1]][frame]) begin
      third = order[2];
      away  = -1;
    end else begin
      third = order[0];
      away  = 1;
    end
    foreach (member[i]) push[member[i]] = (member[i] == third) ? -away : away;

    // lost marker, the one of the middle channel at the third
    if ((drop_every > 0) && ((frame % drop_every) == 0)) drop_marker(order[1], third, frame);

    // codes shown by the faulty channel
    foreach (member[i]) begin
      r = member[i];
      extreme = 0;
      count = 1;
      local_edge = edge_cycle[r][frame];
      foreach (member[j]) begin
        if (member[j] != r) begin
          have[r][member[j]] = queued_code(member[j], r, frame, local_edge, code[r][member[j]]);
          if (have[r][member[j]]) begin
            if ((push[r] > 0) && (code[r][member[j]] > extreme)) extreme = code[r][member[j]];
            if ((push[r] < 0) && (code[r][member[j]] < extreme)) extreme = code[r][member[j]];
          end
        end
      end
      shown[r] = extreme + push[r] * reach;
      if (shown[r] > 2 * int'(MeasWindow)) shown[r] = 2 * int'(MeasWindow);
      if (shown[r] < -2 * int'(MeasWindow)) shown[r] = -2 * int'(MeasWindow);
      raw = shown[r] + comp_step[fault_ch][r];
      offset = (raw >= 0) ? (raw + 1) / 2 : -((-raw) / 2);
      if (local_edge + LinkDelay + offset > cycle_index[r]) begin
        inject(r, local_edge + LinkDelay + offset, CtrlMarker, FrameNumW'(frame), StateLocked, '0,
               raw & 1);
      end
      codes[0] = shown[r];
      n = 1;
      foreach (member[j]) begin
        if ((member[j] != r) && have[r][member[j]]) begin
          codes[n++] = code[r][member[j]];
          count++;
        end
      end
      for (int j = n; j < 3; j++) codes[j] = 0;
      slack[r] = expected_slack(codes, count);
    end

    // Re-anchoring every frame keeps the rounding of the link model's edges small over long runs.
    foreach (member[i]) reanchor[member[i]] = 1'b1;

    if (steer) begin
      steer_clocks(frame, (order[0] == third) ? order[1] : order[0],
                   (order[2] == third) ? order[1] : order[2], third, away, slack);
    end

    if (trace) begin
      foreach (member[i]) begin
        r = member[i];
        $display("frame %0d: ch%0d edge %0.2f shown %0d push %0d expected slack %0d period %0d %s",
                 frame, r, real'(edge_time[r][frame] - edge_time[order[0]][frame]) / NominalFs,
                 shown[r], push[r], slack[r], next_period_fs[r], role(r == third));
      end
    end
  endtask

  // OSCILLATOR STEERING
  // Every fault-free oscillator stays within ±100 ppm but changes its rate at will from frame to
  // frame, as the drift of the skew model does. The pair runs with the push and the third
  // against it. The member expected to trail the pair at the next edge is sped up just enough
  // to read its partner a code step away again, which sets up the next overtaking step.
  task automatic steer_clocks(int frame, int low, int high, int third, int away, int slack[NumCh]);
    longint period [NumCh];
    longint fast;
    longint slow;
    real    next   [NumCh];
    int     trail;
    int     lead;
    real    gap;
    real    needed;
    real    cycles;
    fast = period_of(-100);
    slow = period_of(100);
    foreach (period[k]) period[k] = period_fs[k];
    period[low]   = (away > 0) ? slow : fast;
    period[high]  = period[low];
    period[third] = (away > 0) ? fast : slow;
    foreach (next[k]) begin
      if (good[k]) begin
        next[k] = real'(edge_time[k][frame]) + real'(FrameCycles - 1 + slack[k]) * real'(period[k]);
      end
    end
    trail = (next[low] <= next[high]) ? low : high;
    lead  = (trail == low) ? high : low;
    gap   = (next[lead] - next[trail]) / real'(NominalFs);
    if (away > 0) begin
      // trailing member reads the leader at the stretch code
      needed = real'(stretch_code - 1) / 2.0 - link_phase(lead, trail) + SteerMargin;
      if (gap < needed) begin
        cycles = real'(FrameCycles - 1 + slack[trail]);
        period[trail] -= longint'((needed - gap) * real'(NominalFs) / cycles);
        if (period[trail] < fast) period[trail] = fast;
      end
    end else begin
      // leading member reads the trailer at the shrink code
      needed = link_phase(trail, lead) - real'(shrink_code) / 2.0 + SteerMargin;
      if (gap < needed) begin
        cycles = real'(FrameCycles - 1 + slack[lead]);
        period[lead] += longint'((needed - gap) * real'(NominalFs) / cycles);
        if (period[lead] > slow) period[lead] = slow;
      end
    end
    foreach (period[k]) if (good[k]) next_period_fs[k] = period[k];
  endtask

  initial begin
    forever begin
      @(frame_complete);
      // after every send of the same time step
      #1;
      overtake(complete_frame);
    end
  end

  // SPREAD AND SYNCHRONIZATION
  function automatic real spread_of(int frame, output bit complete);
    longint lo;
    longint hi;
    complete = 1'b1;
    lo = 0;
    hi = 0;
    for (int k = 0; k < NumCh; k++) begin
      if (good[k] && !(joining && (k == join_ch))) begin
        if (!edge_time[k].exists(frame)) begin
          complete = 1'b0;
        end else begin
          if ((lo == 0) || (edge_time[k][frame] < lo)) lo = edge_time[k][frame];
          if (edge_time[k][frame] > hi) hi = edge_time[k][frame];
        end
      end
    end
    return real'(hi - lo) / real'(NominalFs);
  endfunction

  function automatic bit all_running();
    for (int k = 0; k < NumCh; k++) begin
      if (good[k] && !(joining && (k == join_ch)) && !running[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_join();
    bit     complete;
    int     frame;
    longint joiner;
    longint other;
    if (join_frame < 0) return;
    frame = join_frame;
    void'(spread_of(frame, complete));
    if (!complete) return;
    joiner = edge_time[join_ch][frame];
    other = edge_time[(join_ch + 1) % NumCh][frame];
    join_frame = -1;
    if ((joiner - other <= longint'(SpreadLimit * NominalFs))
        && (other - joiner <= longint'(SpreadLimit * NominalFs))) begin
      joining = 1'b0;
      join_done = 1'b1;
      join_frames = real'(joiner - join_release) / real'(frame_fs());
      $display("%s: channel %0d rejoined at frame %0d, %0.2f frames after its reset release",
               scenario, join_ch, frame, join_frames);
      if (join_frames > real'(SyncLimitFrames)) begin
        fail($sformatf("late join took %0.2f frames", join_frames));
      end
    end
  endtask

  task automatic record_edge(int ch, int frame, longint edge_fs, longint cycle);
    real spread;
    bit  complete;
    edge_time[ch][frame] = edge_fs;
    edge_cycle[ch][frame] = cycle;
    last_edge_time[ch] = edge_fs;
    seen_edge[ch] = 1'b1;
    if (synced && good[ch] && !(joining && (ch == join_ch)) && (last_frame[ch] >= 0)
        && (frame != ((last_frame[ch] + 1) % 65536))) begin
      fail($sformatf("channel %0d went from frame %0d to %0d", ch, last_frame[ch], frame));
    end
    last_frame[ch] = frame;
    if (!good[ch]) return;

    // The joiner's edge may come before those of the others, so the frame is checked at
    // whichever edge completes it.
    if (joining && (ch == join_ch)) begin
      if (running[ch] && ($time > join_release)) join_frame = frame;
      check_join();
      return;
    end
    if (joining) check_join();

    spread = spread_of(frame, complete);
    if (!complete) return;
    if (trace) $display("frame %0d spread %0.2f running %b", frame, spread, running);
    if (!synced) begin
      if (all_running() && (spread <= SpreadLimit)) begin
        synced = 1'b1;
        next_frame = (frame + 1) % 65536;
        if (attack == AttackOvertake) overtake_from = frame + 1;
        sync_frames = real'(edge_fs - last_release) / real'(frame_fs());
        $display("%s: synchronized at frame %0d, %0.2f frames after the last reset release",
                 scenario, frame, sync_frames);
        if (sync_frames > real'(SyncLimitFrames)) begin
          fail($sformatf("synchronization took %0.2f frames", sync_frames));
        end
      end
    end else begin
      if (frame != next_frame) begin
        fail($sformatf("frame %0d completed, expected %0d", frame, next_frame));
      end
      next_frame = (frame + 1) % 65536;
      if (spread > max_spread) max_spread = spread;
      checked_frames++;
      if ((spread > limit) && (exceed_frame < 0)) begin
        exceed_frame = frame;
        $display("%s: edge spread %0.3f cycles at frame %0d, above the limit", scenario, spread,
                 frame);
      end

      // The overtaking runs go on past the limit to measure how far the edges part, until the
      // third channel falls out of the measurement window of the others.
      if (attack != AttackOvertake) begin
        if (spread > limit) begin
          fail($sformatf("edge spread %0.3f cycles at frame %0d", spread, frame));
        end
      end else if (spread > WindowCycles) begin
        conclude();
      end else if (frame >= overtake_from) begin
        complete_frame = frame;
        ->frame_complete;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    for (int k = 0; k < NumCh; k++) begin
      last_frame[k] = -1;
      start_frame[k] = -1;
      last_edge_time[k] = 0;
    end
    seen_edge = '0;
    cluster_stopped = '0;
    started_late = 1'b0;
    stopped_late = 1'b0;
    synced = 1'b0;
    max_spread = 0.0;
    checked_frames = 0;
    joining = 1'b0;
    join_done = 1'b0;
    join_frame = -1;
    wait (configured);

    wait (synced);
    if (join_ch >= 0) begin
      wait (checked_frames >= 6);
      hold_reset[join_ch] = 1'b1;
      joining = 1'b1;
      #(frame_fs() * 3 / 2);
      join_release = $time;
      hold_reset[join_ch] = 1'b0;
      wait (join_done);
      for (int k = 0; k < NumCh; k++) last_frame[k] = -1;
    end
    wait (checked_frames >= run_frames);

    // cluster release
    for (int k = 0; k < NumCh; k++) begin
      if (good[k] && (k != join_ch) && (start_frame[k] >= 0)) begin
        if ((start_frame[k] % 4) != 0) begin
          fail($sformatf("channel %0d released its cluster at frame %0d", k, start_frame[k]));
        end
        for (int j = 0; j < NumCh; j++) begin
          if (good[j] && (j != join_ch) && (start_frame[j] >= 0)
              && (start_frame[j] != start_frame[k])) begin
            fail($sformatf("clusters released at frames %0d and %0d", start_frame[k], start_frame[j]
                 ));
          end
        end
      end
    end
    if ((join_ch >= 0) && started[join_ch]) begin
      fail("late joiner released its cluster");
    end
    if ((join_ch < 0) && (start_frame[0] < 0) && (start_frame[1] < 0)) begin
      fail("no cluster was released");
    end
    if ((join_ch < 0) && good[0] && !(started_late && stopped_late)) begin
      fail("channel 0 did not follow its run flag down and up");
    end

    conclude();
  end

  // VERDICT
  task automatic fail(string message);
    $display("FAIL %s: %s", run_name, message);
    $fatal(1, "%s: %s", scenario, message);
  endtask

  task automatic conclude();
    string figure;
    figure = $sformatf("maximum spread %0.3f cycles over %0d frames", max_spread, checked_frames);
    if (dropped > 0) figure = {figure, $sformatf(", %0d markers lost", dropped)};
    if (expect_exceed) begin
      if (max_spread <= bound) begin
        fail($sformatf(
             "%s, within the bound %0.2f, so the run no longer shows the overtaking", figure, bound
             ));
      end
      $display("PASS %s: %s, above the bound %0.2f as expected", run_name, figure, bound);
    end else begin
      if (max_spread > limit) begin
        fail($sformatf("%s, above the limit %0.2f from frame %0d", figure, limit, exceed_frame));
      end
      $display("PASS %s: %s, limit %0.2f", run_name, figure, limit);
    end
    $finish;
  endtask

  // WATCHDOG
  initial begin
    wait (configured);
    #(frame_fs() * (WatchdogFrames + 3 * FrameCycles / 512 + run_frames));
    fail($sformatf("watchdog expired, synced=%0d checked=%0d", synced, checked_frames));
  end

endmodule
