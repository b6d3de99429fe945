// One frame clock driven by scripted arrivals, for the late-join edge records.
module ldr_frame_rec_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  parameter int unsigned FrameCycles = 512;

  localparam longint Frame = longint'(FrameCycles);
  localparam longint Beacon = longint'(BeaconPeriod);
  localparam longint Comp = longint'(LinkCompReset) / 2;  // whole cycles
  localparam longint LastSub = Frame / Beacon - 1;
  localparam logic [FrameNumW-1:0] RemoteFrame = 16'd37;
  localparam int WatchdogCycles = 8 * FrameCycles;
  localparam longint EvalPos = 128;  // coarse round applied in this cycle of a sub-frame
  localparam longint DecideAt = 96;  // slack and support decided at this position
  localparam longint LonelyLimit = 4;  // locked frames without support before listening

  string                                    scenario;
  logic                                     clk;
  logic                                     rst_n;
  longint                                   cycle;
  logic       [NumLinks-1:0]                arrive;
  ctrl_kind_e [NumLinks-1:0]                kind;
  logic       [NumLinks-1:0][          3:0] state;
  logic       [NumLinks-1:0][SubframeW-1:0] subframe;
  logic       [NumLinks-1:0][FrameNumW-1:0] remote_frame;

  ldr_cfg_if cfg ();
  ldr_marker_if mk[NumLinks] ();
  ldr_time_if tbase ();

  assign cfg.exclude = '0;
  assign cfg.link_comp = {NumLinks{LinkCompReset}};
  assign cfg.scrub_en = 1'b0;
  assign cfg.rebuild_rate = '0;
  assign cfg.narrow_band = 1'b0;

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    assign mk[l].arrive = arrive[l];
    assign mk[l].early = 1'b0;
    assign mk[l].kind = kind[l];
    assign mk[l].frame = remote_frame[l];
    assign mk[l].state = state[l];
    assign mk[l].subframe = subframe[l];
    assign mk[l].aligned = 1'b1;
  end

  ldr_frame #(
      .FrameCycles(FrameCycles)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .channel_id_i('0),
      .cluster_run_i(1'b0),
      .cfg         (cfg),
      .marker0     (mk[0]),
      .marker1     (mk[1]),
      .marker2     (mk[2]),
      .tbase       (tbase)
  );

  // CLOCK AND CYCLE COUNT
  // The testbench acts on falling edges, where the cycle number equals the DUT's now counter.
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // STIMULUS
  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic deliver(int link, ctrl_kind_e flit, logic [3:0] sender, longint sub);
    kind[link] = flit;
    state[link] = sender;
    subframe[link] = SubframeW'(sub);
    arrive[link] = 1'b1;
    @(negedge clk);
    arrive[link] = 1'b0;
  endtask

  // A remote whose edge lies at local cycle edge_cycle sends the beacon of its sub-frame g,
  // counted from that edge across frames, to arrive Comp cycles later.
  task automatic beacon_from(int link, longint edge_cycle, longint g);
    longint subframes;
    subframes = Frame / Beacon;
    wait_until(edge_cycle + g * Beacon + Comp);
    remote_frame[link] = RemoteFrame + FrameNumW'(g / subframes);
    deliver(link, CtrlBeacon, StateCoarse, g % subframes);
  endtask

  // Coarse round model: own edge 0 and three offsets, a missing one counting as 0, move the
  // frame by the midpoint of the middle two, rounded down.
  function automatic longint round_jump(longint values[4]);
    longint sorted[4];
    sorted = values;
    sorted.sort();
    return (sorted[1] + sorted[2]) >>> 1;
  endfunction

  // two coarse beacons from one remote edge in the same cycle
  task automatic deliver_pair(int link_a, int link_b);
    kind[link_a] = CtrlBeacon;
    kind[link_b] = CtrlBeacon;
    state[link_a] = StateCoarse;
    state[link_b] = StateCoarse;
    subframe[link_a] = '0;
    subframe[link_b] = '0;
    arrive[link_a] = 1'b1;
    arrive[link_b] = 1'b1;
    @(negedge clk);
    arrive = '0;
  endtask

  // CHECKS
  // With the compensation equal to the link delay a remote edge reads as local position 0, so
  // a channel that takes over an edge arriving in cycle a from sub-frame s is at position
  // c - (a - Comp - 256 s) in cycle c.
  task automatic check_follows(longint edge_cycle, longint start, longint stop, bit locks);
    longint position;
    wait_until(start);
    while (cycle < stop) begin
      position = cycle - edge_cycle;
      if (position < Frame || !locks) begin
        if (tbase.tx_state != StateCoarse || tbase.running) begin
          $fatal(1, "%s: cycle %0d, state %0d running %0d, expected coarse", scenario, cycle,
                 tbase.tx_state, tbase.running);
        end
        if ((tbase.tx_ctrl == CtrlBeacon) != (position % Beacon == 0)) begin
          $fatal(1, "%s: cycle %0d, position %0d, beacon %0d", scenario, cycle, position,
                 tbase.tx_ctrl == CtrlBeacon);
        end
        if (tbase.tx_subframe != SubframeW'((position % Frame) / Beacon)) begin
          $fatal(1, "%s: cycle %0d, position %0d, sub-frame %0d", scenario, cycle, position,
                 tbase.tx_subframe);
        end
      end else begin
        if (tbase.tx_state != StateLocked || !tbase.running) begin
          $fatal(1, "%s: cycle %0d, state %0d running %0d, expected locked", scenario, cycle,
                 tbase.tx_state, tbase.running);
        end
        if (tbase.frame_edge != (position == Frame)
            || (tbase.tx_ctrl == CtrlMarker) != (position == Frame)) begin
          $fatal(1, "%s: cycle %0d, position %0d, edge %0d marker %0d", scenario, cycle, position,
                 tbase.frame_edge, tbase.tx_ctrl == CtrlMarker);
        end
        if (!tbase.active || tbase.slot != SlotW'(position - Frame)) begin
          $fatal(1, "%s: cycle %0d, position %0d, slot %0d", scenario, cycle, position,
                 tbase.slot);
        end
      end
      if (tbase.frame != RemoteFrame + FrameNumW'(position / Frame)) begin
        $fatal(1, "%s: cycle %0d, position %0d, frame %0d", scenario, cycle, position, tbase.frame);
      end
      @(negedge clk);
    end
  endtask

  task automatic check_state(logic [3:0] expected, longint stop);
    while (cycle < stop) begin
      if (tbase.tx_state != expected) begin
        $fatal(1, "%s: cycle %0d, state %0d, expected %0d", scenario, cycle, tbase.tx_state,
               expected);
      end
      @(negedge clk);
    end
  endtask

  // SCENARIOS
  initial begin
    longint first;
    longint second;
    longint edge_cycle;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "record_hold";
    arrive = '0;
    kind = {NumLinks{CtrlBeacon}};
    state = '0;
    subframe = '0;
    remote_frame = {NumLinks{RemoteFrame}};
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    first = 20;

    case (scenario)
      // Two coarse beacons whose edges are 2 cycles apart, the second from the last sub-frame.
      // The first record is most of a frame old when the second arrives.
      "record_hold": begin
        second = first + LastSub * Beacon + 2;
        edge_cycle = second - Comp - LastSub * Beacon;
        wait_until(first);
        deliver(0, CtrlBeacon, StateCoarse, 0);
        check_state(StateListen, second);
        deliver(2, CtrlBeacon, StateCoarse, LastSub);
        check_follows(edge_cycle, second + 8, edge_cycle + Frame + Beacon + 1, 1'b0);
      end

      // Markers of a running pair arriving 3 cycles apart, followed into locked mode.
      "record_markers": begin
        second = first + 3;
        edge_cycle = second - Comp;
        wait_until(first);
        deliver(1, CtrlMarker, StateLocked, 0);
        wait_until(second);
        deliver(2, CtrlMarker, StateLocked, 0);
        check_follows(edge_cycle, second + 8, edge_cycle + Frame + 64, 1'b1);
      end

      // A record four frames old whose time stamp has wrapped onto the new edge. It has
      // expired, and with a single fresh remote the channel stays in announce.
      "record_expire": begin
        second = first + 4 * Frame;
        wait_until(first);
        deliver(0, CtrlBeacon, StateCoarse, 0);
        wait_until(second);
        deliver(2, CtrlBeacon, StateCoarse, 0);
        check_state(StateAnnounce, second + Frame);
      end

      // An offset that arrives in the cycle of a coarse jump must be stored relative to the
      // moved edge. Remotes sit 20 and 200 cycles after the joined edge, and link 2 sits
      // EvalPos - Comp after it, so that its sub-frame 1 beacon arrives in the cycle that
      // applies the second round. Its value then enters the middle two of the third round.
      // The check stops before the fourth round, which still counts the stale offsets.
      "coarse_jump": begin
        longint values[4];
        longint jump_a;
        longint jump_b;
        longint late;
        edge_cycle = first - Comp;
        late = EvalPos - Comp;
        wait_until(first);
        deliver_pair(0, 1);

        beacon_from(1, edge_cycle + 200, 0);
        beacon_from(0, edge_cycle + 20, 1);
        values = '{0, 20, 200, 0};
        jump_a = round_jump(values);
        beacon_from(2, edge_cycle + late, 1);
        beacon_from(1, edge_cycle + 200, 1);
        beacon_from(0, edge_cycle + 20, 2);
        values = '{0, 20 - jump_a, 200 - jump_a, late - jump_a};
        jump_b = round_jump(values);

        first = edge_cycle + jump_a + 2 * Beacon + EvalPos + 8;
        second = edge_cycle + jump_a + jump_b + 3 * Beacon + EvalPos - 8;
        check_follows(edge_cycle + jump_a + jump_b, first, second, 1'b0);
      end

      // The running pair of record_markers goes silent after the join. Every locked frame
      // then decides with no support, and the fourth such decision drops the frame.
      "lonely": begin
        longint position;
        second = first + 3;
        edge_cycle = second - Comp;
        wait_until(first);
        deliver(1, CtrlMarker, StateLocked, 0);
        wait_until(second);
        deliver(2, CtrlMarker, StateLocked, 0);
        check_follows(edge_cycle, second + 8, edge_cycle + Frame + 1, 1'b1);

        while (cycle < edge_cycle + LonelyLimit * Frame + DecideAt) begin
          position = cycle - edge_cycle;
          if (!tbase.running || tbase.tx_state != StateLocked
              || tbase.frame_edge != (position % Frame == 0)
              || (tbase.active && tbase.slot != SlotW'(position % Frame))
              || tbase.frame != RemoteFrame + FrameNumW'(position / Frame)) begin
            $fatal(1, "%s: cycle %0d, position %0d, state %0d running %0d edge %0d slot %0d %s",
                   scenario, cycle, position, tbase.tx_state, tbase.running, tbase.frame_edge,
                   tbase.slot, "while locked without support");
          end
          @(negedge clk);
        end

        wait_until(edge_cycle + LonelyLimit * Frame + DecideAt + 4);
        while (cycle < edge_cycle + LonelyLimit * Frame + DecideAt + Frame / 2) begin
          if (tbase.running || tbase.active || tbase.tx_state != StateListen
              || tbase.tx_ctrl != CtrlIdle) begin
            $fatal(1, "%s: cycle %0d, state %0d running %0d ctrl %0d, expected to listen",
                   scenario, cycle, tbase.tx_state, tbase.running, tbase.tx_ctrl);
          end
          @(negedge clk);
        end
      end

      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display("PASS %s F=%0d", scenario, FrameCycles);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired at cycle %0d", scenario, cycle);
  end

endmodule
