// Proof harness: one frame clock RTL against a reference of its locked rule, cycle by cycle.
module ldr_frame_rtl_fv
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter  int unsigned FrameCycles = 512,
    parameter  int          SkewMax     = 5,
    localparam int unsigned CountW      = $clog2(FrameCycles) + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cluster_run_i,
    input logic narrow_band_i,

    // FREE ARRIVALS
    input logic       [NumLinks-1:0]                arrive_i,
    input logic       [NumLinks-1:0]                early_i,
    input ctrl_kind_e [NumLinks-1:0]                kind_i,
    input logic       [NumLinks-1:0][FrameNumW-1:0] frame_i,
    input logic       [NumLinks-1:0][          3:0] state_i,
    input logic       [NumLinks-1:0][SubframeW-1:0] subframe_i,
    input logic       [NumLinks-1:0]                aligned_i
);

  localparam int Comp = int'(LinkCompReset);  // half cycles
  localparam int CompCycles = Comp / 2;
  localparam int Half = int'(FrameCycles / 2);
  localparam int EarliestArrival = CompCycles - SkewMax;
  localparam int LatestArrival = CompCycles + SkewMax + 1;  // one cycle more through the synchronizer
  localparam logic signed [MeasW-1:0] WindowCode = MeasW'(2 * MeasWindow);
  localparam logic signed [CountW+1:0] Window = (CountW + 2)'(2 * MeasWindow);
  localparam logic signed [CountW+1:0] SkewLow = -(CountW + 2)'(2 * SkewMax + 1);
  localparam logic signed [CountW+1:0] SkewHigh = (CountW + 2)'(2 * SkewMax + 2);

  // DESIGN
  ldr_cfg_if cfg ();
  ldr_marker_if marker0 ();
  ldr_marker_if marker1 ();
  ldr_marker_if marker2 ();
  ldr_time_if tbase ();

  assign cfg.exclude = '0;
  assign cfg.link_comp = {NumLinks{LinkCompReset}};
  assign cfg.scrub_en = 1'b0;
  assign cfg.rebuild_rate = '0;
  assign cfg.narrow_band = narrow_band_i;

  assign marker0.arrive = arrive_i[0];
  assign marker0.early = early_i[0];
  assign marker0.kind = kind_i[0];
  assign marker0.frame = frame_i[0];
  assign marker0.state = state_i[0];
  assign marker0.subframe = subframe_i[0];
  assign marker0.aligned = aligned_i[0];
  assign marker1.arrive = arrive_i[1];
  assign marker1.early = early_i[1];
  assign marker1.kind = kind_i[1];
  assign marker1.frame = frame_i[1];
  assign marker1.state = state_i[1];
  assign marker1.subframe = subframe_i[1];
  assign marker1.aligned = aligned_i[1];
  assign marker2.arrive = arrive_i[2];
  assign marker2.early = early_i[2];
  assign marker2.kind = kind_i[2];
  assign marker2.frame = frame_i[2];
  assign marker2.state = state_i[2];
  assign marker2.subframe = subframe_i[2];
  assign marker2.aligned = aligned_i[2];

  ldr_frame #(
      .FrameCycles(FrameCycles)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .channel_id_i ('0),
      .cluster_run_i(cluster_run_i),
      .cfg          (cfg),
      .marker0      (marker0),
      .marker1      (marker1),
      .marker2      (marker2),
      .tbase        (tbase)
  );

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // REFERENCE TIME
  // Cycles since the last frame edge seen on tbase, and the reference's own slack choice.
  logic        [  CountW-1:0]             since_q;
  logic        [  CountW-1:0]             since;
  logic                                   armed_q;
  logic        [         1:0]             slack_q;
  logic        [         1:0]             slack_now;
  logic        [         1:0]             slack_next;
  logic                                   decide;
  logic        [NumLinks-1:0]             ref_valid_q;
  logic signed [NumLinks-1:0][CountW+1:0] ref_code_q;
  logic        [NumLinks-1:0]             base_valid;
  logic signed [NumLinks-1:0][CountW+1:0] base_code;
  logic        [NumLinks-1:0]             accept;
  logic signed [NumLinks-1:0][CountW+1:0] code;

  assign since  = tbase.frame_edge ? '0 : since_q;
  assign decide = armed_q & (since == CountW'(DecidePos));

  // Until the reference is armed at the first locked edge, it starts from the measurements
  // already held by the design. From then on it keeps its own.
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      base_valid[l] = armed_q ? ref_valid_q[l] : u_dut.meas_valid[l];
      base_code[l]  = armed_q ? ref_code_q[l] : (CountW + 2)'($signed(u_dut.meas[l]));
    end
  end

  // A remote edge is measured against the local edge in the first half of the frame, and
  // against the next local edge in the second half, whose distance depends on the slack
  // chosen so far.
  assign slack_now = armed_q ? slack_q : u_dut.slack_q;

  logic signed [CountW:0] phase;
  logic [FrameNumW-1:0] frame_expected;
  logic [NumLinks-1:0] at_edge;
  logic [NumLinks-1:0] has_frame_state;
  logic [NumLinks-1:0] in_window;

  always_comb begin
    if (since < CountW'(Half)) begin
      phase = $signed({1'b0, since});
      frame_expected = tbase.frame;
    end else begin
      phase = $signed({1'b0, since}) - (CountW + 1)'(FrameCycles - 1) - (CountW + 1)'(slack_now);
      frame_expected = tbase.frame + 1'b1;
    end
    for (int l = 0; l < NumLinks; l++) begin
      code[l] = {phase, 1'b0} - (CountW + 2)'(early_i[l]) - (CountW + 2)'(Comp);
      at_edge[l] = (kind_i[l] == CtrlMarker) | ((kind_i[l] == CtrlBeacon) & (subframe_i[l] == '0));
      has_frame_state[l] = (state_i[l] == 4'(StateCoarse)) | (state_i[l] == 4'(StateLocked))
                         | (state_i[l] == 4'(StateStarted));
      in_window[l] = ($signed(code[l]) >= -Window) & ($signed(code[l]) <= Window);
      accept[l] = arrive_i[l] & aligned_i[l] & at_edge[l] & tbase.running & has_frame_state[l]
                & in_window[l] & (frame_i[l] == frame_expected);
    end
  end

  // MEDIAN RULE
  // Median of the three half-cycle codes, a missing one counting as 0, against the dead band of
  // the band setting and the number of links measured.
  always_comb begin
    logic signed [CountW+1:0] value  [NumLinks];
    logic signed [CountW+1:0] median;
    logic signed [CountW+1:0] lower;
    logic signed [CountW+1:0] upper;
    logic signed [CountW+1:0] ahead;
    logic signed [CountW+1:0] behind;
    for (int l = 0; l < NumLinks; l++) begin
      value[l] = base_valid[l] ? $signed(base_code[l]) : '0;
    end
    lower  = (value[0] < value[1]) ? value[0] : value[1];
    upper  = (value[0] < value[1]) ? value[1] : value[0];
    upper  = (upper < value[2]) ? upper : value[2];
    median = (lower > upper) ? lower : upper;
    if (narrow_band_i) begin
      ahead  = (&base_valid) ? 3 : 2;
      behind = (&base_valid) ? -2 : -1;
    end else begin
      ahead  = 4;
      behind = -2;
    end
    if (median >= ahead) begin
      slack_next = 2'd2;
    end else if (median <= behind) begin
      slack_next = 2'd0;
    end else begin
      slack_next = 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= '0;
      armed_q <= 1'b0;
      slack_q <= 2'd1;
      ref_valid_q <= '0;
      ref_code_q <= '0;
    end else begin
      since_q <= (since == '1) ? since : since + 1'b1;
      if (tbase.frame_edge & tbase.running) begin
        armed_q <= 1'b1;
      end
      if (tbase.frame_edge & tbase.running & ~armed_q) begin
        slack_q <= u_dut.slack_q;
      end
      if (decide) begin
        slack_q <= slack_next;
      end
      for (int l = 0; l < NumLinks; l++) begin
        if (accept[l]) begin
          ref_valid_q[l] <= 1'b1;
          ref_code_q[l]  <= code[l];
        end else if (since == CountW'(DecidePos)) begin
          ref_valid_q[l] <= 1'b0;
          ref_code_q[l]  <= base_code[l];
        end else begin
          ref_valid_q[l] <= base_valid[l];
          ref_code_q[l]  <= base_code[l];
        end
      end
    end
  end

  // ENVIRONMENT
  // Links 0 and 1 come from fault-free channels whose edges lie within SkewMax cycles of the
  // local one. While the channel runs, each sends one marker a frame, seen between CompCycles -
  // SkewMax and CompCycles + SkewMax + 1 cycles after the local edge, either half. Link 2 is
  // free.
  logic [1:0] sent_q;
  logic       late_missing;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || tbase.frame_edge) begin
      sent_q <= tbase.frame_edge ? arrive_i[1:0] : '0;
    end else begin
      sent_q <= sent_q | arrive_i[1:0];
    end
  end

  always_comb begin
    late_missing = 1'b0;
    for (int l = 0; l < 2; l++) begin
      if (tbase.running && (since == CountW'(LatestArrival)) && !sent_q[l] && !arrive_i[l]) begin
        late_missing = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    for (int l = 0; l < 2; l++) begin
      if (tbase.running) begin
        assume (aligned_i[l]);
        if (arrive_i[l]) begin
          assume ((since >= CountW'(EarliestArrival)) && (since <= CountW'(LatestArrival)));
          assume (!sent_q[l] || tbase.frame_edge);
          assume (kind_i[l] == CtrlMarker);
          assume (frame_i[l] == tbase.frame);
          assume ((state_i[l] == StateLocked) || (state_i[l] == StateStarted));
        end
      end
    end
    if (tbase.running) begin
      assume (!late_missing);
    end
  end

  // ARRIVAL TIMES AND FRAME NUMBER
  logic        [ NumLinks-2:0][CountW-1:0] arrival_q;
  logic        [ NumLinks-2:0]             arrival_early_q;
  logic        [FrameNumW-1:0]             ref_frame_q;
  logic signed [ NumLinks-2:0][CountW+1:0] arrival_code;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arrival_q <= '0;
      arrival_early_q <= '0;
      ref_frame_q <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (arrive_i[l]) begin
          arrival_q[l] <= since;
          arrival_early_q[l] <= early_i[l];
        end
      end
      if (tbase.frame_edge & tbase.running & ~armed_q) begin
        ref_frame_q <= tbase.frame;
      end else if (armed_q & tbase.frame_edge) begin
        ref_frame_q <= ref_frame_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      arrival_code[l] = $signed({1'b0, arrival_q[l], 1'b0}) - (CountW + 2)'(arrival_early_q[l]) -
          (CountW + 2)'(Comp);
    end
  end

  // PROPERTIES
  // Once locked, every frame lasts FrameCycles - 1 cycles plus the slack the reference chose,
  // and the channel never leaves its frame.
  logic seen_edge_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_edge_q <= 1'b0;
    end else if (tbase.frame_edge & armed_q) begin
      seen_edge_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      if (armed_q && tbase.frame_edge) begin
        assert (since_q == CountW'(FrameCycles - 1) + CountW'(slack_q));
      end
      if (armed_q && !tbase.frame_edge) begin
        assert (since_q != CountW'(FrameCycles - 1) + CountW'(slack_q) || !tbase.running);
      end
      if (armed_q) begin
        assert (tbase.running);
      end
      if (decide) begin
        assert (u_dut.slack_d == slack_next);
      end
      cover (seen_edge_q && tbase.frame_edge);
    end
  end

  // MEASUREMENT AND SENDER
  // Each fault-free link is counted at the decision with the code twice the arrival cycle,
  // less the early bit and link_comp. The channel itself sends its marker on every edge with the next frame number
  // and a running state, and slack flits only in slack cycles.
  logic checked;

  assign checked = rst_ni & ~first_q & armed_q;

  code_is_arrival0 :
  assert property (@(posedge clk_i) !(checked && decide) || (u_dut.meas_valid[0] && ($signed(
      u_dut.meas[0]
  ) == arrival_code[0][MeasW-1:0])));

  code_is_arrival1 :
  assert property (@(posedge clk_i) !(checked && decide) || (u_dut.meas_valid[1] && ($signed(
      u_dut.meas[1]
  ) == arrival_code[1][MeasW-1:0])));

  faulty_code_range :
  assert property (@(posedge clk_i) !(checked && decide) || !u_dut.meas_valid[2] || (($signed(
      u_dut.meas[2]
  ) >= -WindowCode) && ($signed(
      u_dut.meas[2]
  ) <= WindowCode)));

  marker_on_each_edge :
  assert property (@(posedge clk_i) !checked ||
                   ((tbase.tx_ctrl == CtrlMarker) == tbase.frame_edge));

  marker_running_state :
  assert property (@(posedge clk_i) !checked || !tbase.frame_edge ||
                   (tbase.tx_state == StateLocked) || (tbase.tx_state == StateStarted));

  frame_number_steps :
  assert property (@(posedge clk_i) !checked ||
                   (tbase.frame == (tbase.frame_edge ? ref_frame_q + 1'b1 : ref_frame_q)));

  active_slots :
  assert property (@(posedge clk_i) !checked ||
                   (tbase.active == (since <= CountW'(FrameCycles - 2))));

  slack_flits :
  assert property (@(posedge clk_i) !checked || ((tbase.tx_ctrl == CtrlSlack) == !tbase.active));

  // REFINEMENT MAP
  // Once armed, the reference and the design agree on the position, the held measurements
  // and the slack, and the design stays in the plain locked state. These are proved with the
  // properties above and make them inductive.
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      for (int l = 0; l < NumLinks; l++) begin
        assert (!u_dut.meas_valid[l] || (($signed(u_dut.meas[l]) >= -WindowCode) &&
                                         ($signed(u_dut.meas[l]) <= WindowCode)));
      end
      assert (tbase.running == (u_dut.mode_q == ModeLocked));
    end
    if (rst_ni && !first_q && !armed_q && tbase.running) begin
      assert (tbase.frame_edge && (u_dut.pos_q == '0) && (tbase.frame == u_dut.frame_q));
      assert (!u_dut.lock_pending_q && !u_dut.lonely_q && (u_dut.lonely_frames_q == '0));
      assert (!u_dut.join_q);
      assert (!u_dut.catch_later_q && !u_dut.catch_earlier_q);
    end
    if (rst_ni && !first_q && armed_q) begin
      assert (u_dut.mode_q == ModeLocked);
      assert (tbase.running && (tbase.frame == u_dut.frame_q));
      assert (tbase.frame_edge == (u_dut.pos_q == '0));
      assert (u_dut.has_frame);
      assert (CountW'(u_dut.pos_q) == since);
      assert (u_dut.pos_q <= u_dut.last_pos);
      assert (u_dut.slack_q == slack_q);
      assert (!u_dut.lock_pending_q && !u_dut.lonely_q && (u_dut.lonely_frames_q == '0));
      assert (!u_dut.join_q);
      assert (!u_dut.catch_later_q && !u_dut.catch_earlier_q);
      assert (u_dut.meas_valid == ref_valid_q);
      for (int l = 0; l < NumLinks; l++) begin
        assert (!ref_valid_q[l] ||
                (($signed(ref_code_q[l]) >= -Window) && ($signed(ref_code_q[l]) <= Window) &&
                 (u_dut.meas[l] == ref_code_q[l][MeasW-1:0])));
      end
    end
    if (rst_ni && !first_q && armed_q) begin
      for (int l = 0; l < 2; l++) begin
        if (since == '0) begin
          assert (sent_q[l]);
        end else if (since <= CountW'(EarliestArrival)) begin
          assert (!sent_q[l]);
        end else if (since > CountW'(LatestArrival)) begin
          assert (sent_q[l]);
        end
        if (sent_q[l] && (since > CountW'(EarliestArrival)) && (since <= CountW'(DecidePos))) begin
          assert (ref_valid_q[l] && ($signed(ref_code_q[l]) >= SkewLow) &&
                  ($signed(ref_code_q[l]) <= SkewHigh));
        end
        if (sent_q[l] && (since > CountW'(EarliestArrival))) begin
          assert ((arrival_q[l] >= CountW'(EarliestArrival)) &&
                  (arrival_q[l] <= CountW'(LatestArrival)));
        end
        if (sent_q[l] && (since > CountW'(EarliestArrival)) && (since <= CountW'(DecidePos))) begin
          assert (ref_code_q[l] == arrival_code[l]);
        end
        if (since > CountW'(DecidePos)) begin
          assert (!ref_valid_q[l]);
        end
        if (seen_edge_q && (since <= CountW'(EarliestArrival))) begin
          assert (!ref_valid_q[l]);
        end
      end
    end
    if (rst_ni && !first_q && seen_edge_q) begin
      assert (armed_q);
    end
  end

endmodule
