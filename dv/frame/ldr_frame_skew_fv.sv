// Frame-level model of three fault-free frame clocks and one unconstrained channel.
module ldr_frame_skew_fv
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int Unit = 64,  // model time steps per clock cycle
    parameter int DriftMax = 27,  // per channel and frame, 0.42 cycles
    parameter int SpreadMax = 4,
    parameter int SpreadSteps = SpreadMax * Unit - 1,  // bound checked, one step of rounding kept
    parameter int StartSteps = SpreadSteps,  // spread of the first frame
    parameter int LateWindow = 3,  // steps before a sampling edge where a code may be one more
    parameter int LinkPhase = Unit - 1,  // largest fixed fraction of a cycle in a link delay, in steps
    parameter bit Silent = 1'b0,  // the fourth channel sends nothing
    parameter bit Narrow = 1'b0,  // band setting
    parameter int LostGap = 0,  // frames from one lost fault-free marker to the next, 0 for none
    parameter bit LostOnce = 1'b0,  // a single lost marker in the whole run, in any frame
    parameter int StepDown = 0,  // steps the spread must lose in one frame, 0 for no check
    parameter int StepDownAbove = SpreadSteps,  // spread above which it must lose them
    localparam int Good = NumChannels - 1,
    localparam int Half = Unit / 2,
    localparam int StartOffset = SpreadMax * Unit,
    localparam int UnitW = $clog2(Unit),
    localparam int HalfW = UnitW - 1,
    localparam int PosW = UnitW + 6,
    localparam int PosInitW = UnitW + 4,
    localparam int DriftW = UnitW + 1
) (
    input logic clk_i,

    // FREE INPUTS
    input logic [NumChannels-2:0][DriftW-1:0] drift_i,  // signed steps this frame
    input logic [NumChannels-2:0] fault_valid_i,  // faulty marker in the window
    input logic [NumChannels-2:0][MeasW-1:0] fault_meas_i,  // faulty code at each receiver
    input logic [NumChannels-2:0][1:0] late_i,  // synchronizer takes a sampling edge more
    input logic [NumChannels-3:0][PosInitW-1:0] start_i,  // channels 1 and 2, SpreadMax early
    input logic [NumChannels-2:0][1:0][UnitW-1:0] link_phase_i,  // taken in the first frame
    input logic [NumChannels-2:0][1:0] lost_i  // fault-free marker lost at its receiver
);

  // EDGE POSITIONS
  // Edges are kept relative to channel 0, in model steps.
  logic                                             first_q = 1'b1;
  logic signed [    PosW-1:0]                       edge_q         [Good];
  logic signed [    PosW-1:0]                       edge_d         [Good];
  logic        [    Good-1:0]                       valid          [Good];
  logic        [    Good-1:0][MeasW-1:0]            meas           [Good];
  logic        [         1:0]                       slack          [Good];
  logic signed [    PosW-1:0]                       spread;
  logic signed [    PosW-1:0]                       highest;
  logic signed [    PosW-1:0]                       lowest;
  logic        [    Good-1:0]                       drift_ok;
  logic        [    Good-2:0]                       start_ok;
  logic        [PosInitW-1:0]                       start_high;
  logic        [PosInitW-1:0]                       start_low;
  logic        [    Good-1:0][      1:0][UnitW-1:0] phase_q;
  logic        [    Good-1:0]                       phase_ok;
  logic        [         7:0]                       since_lost_q = 8'(LostGap);
  logic                                             lost_done_q = 1'b0;
  logic                                             opening_q = 1'b0;
  logic                                             second_q = 1'b0;
  logic signed [    PosW-1:0]                       spread_open_q;
  logic                                             lost_ok;

  // QUANTIZED MEASUREMENT
  // A remote edge t cycles after the local one reads as ceil(2 (t + phase)) half cycles, where
  // the phase is the fixed fraction of a cycle in the link delay beyond link_comp. Within
  // LateWindow steps before a sampling edge of either synchronizer the code may be one more.
  function automatic logic [MeasW-1:0] code(input logic signed [PosW-1:0] local_edge,
                                            input logic signed [PosW-1:0] remote_edge,
                                            input logic late);
    logic signed [ PosW-1:0] distance;
    logic signed [ PosW-1:0] rounded;
    logic        [HalfW-1:0] fraction;
    distance = remote_edge - local_edge;
    rounded  = (distance + PosW'(Half - 1)) >>> HalfW;
    fraction = distance[HalfW-1:0];
    if (late && ((fraction == '0) || (fraction >= HalfW'(Half - LateWindow)))) begin
      rounded = rounded + 1'b1;
    end
    return rounded[MeasW-1:0];
  endfunction

  always_comb begin
    for (int i = 0; i < Good; i++) begin
      valid[i]   = {fault_valid_i[i], ~lost_i[i][1], ~lost_i[i][0]};
      meas[i][0] = code(edge_q[i], edge_q[(i+1)%Good] + PosW'(phase_q[i][0]), late_i[i][0]);
      meas[i][1] = code(edge_q[i], edge_q[(i+2)%Good] + PosW'(phase_q[i][1]), late_i[i][1]);
      meas[i][2] = fault_meas_i[i];
    end
  end

  // LOCKED RULE UNDER TEST
  for (genvar i = 0; i < Good; i++) begin : g_rule
    ldr_frame_slack #(
        .MeasW(MeasW)
    ) u_slack (
        .narrow_i(Narrow),
        .valid_i (valid[i]),
        .meas_i  (meas[i]),
        .slack_o (slack[i])
    );
  end

  // FRAME STEP
  logic signed [PosW-1:0] moved[Good];

  always_comb begin
    for (int i = 0; i < Good; i++) begin
      moved[i] = edge_q[i] + PosW'($signed({1'b0, slack[i]}) - 3'sd1) * PosW'(Unit) +
          PosW'($signed(drift_i[i]));
    end
    for (int i = 0; i < Good; i++) begin
      edge_d[i] = moved[i] - moved[0];
    end
  end

  // LOST MARKERS
  // A lost marker leaves its receiver with the other fault-free code and the faulty one. The
  // count saturates at the gap, so the first frame may lose one.
  always_ff @(posedge clk_i) begin
    if (|lost_i) begin
      since_lost_q <= '0;
      lost_done_q  <= 1'b1;
    end else if (since_lost_q < 8'(LostGap)) begin
      since_lost_q <= since_lost_q + 1'b1;
    end
  end

  // FIRST STEP
  always_ff @(posedge clk_i) begin
    opening_q <= first_q;
    second_q  <= opening_q;
    if (opening_q) begin
      spread_open_q <= spread;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    for (int i = 0; i < Good; i++) begin
      if (first_q) begin
        edge_q[i]  <= (i == 0) ? '0 : PosW'($signed({1'b0, start_i[i-1]})) - PosW'(StartOffset);
        phase_q[i] <= link_phase_i[i];
      end else begin
        edge_q[i] <= edge_d[i];
      end
    end
  end

  // BOUNDS
  always_comb begin
    for (int i = 0; i < Good; i++) begin
      drift_ok[i] = ($signed(drift_i[i]) <= DriftMax) && ($signed(drift_i[i]) >= -DriftMax);
    end
    start_high = PosInitW'(StartOffset);
    start_low  = PosInitW'(StartOffset);
    for (int i = 0; i < Good - 1; i++) begin
      start_ok[i] = (start_i[i] <= PosInitW'(2 * StartOffset));
      if (start_i[i] > start_high) start_high = start_i[i];
      if (start_i[i] < start_low) start_low = start_i[i];
    end
    for (int i = 0; i < Good; i++) begin
      phase_ok[i] = (link_phase_i[i][0] <= UnitW'(LinkPhase)) &&
                    (link_phase_i[i][1] <= UnitW'(LinkPhase)) && (!Silent || !fault_valid_i[i]);
    end
    lost_ok = ($countones(lost_i) <= 1) &&
              ((lost_i == '0) || (LostOnce && !lost_done_q) ||
               ((LostGap != 0) && (since_lost_q >= 8'(LostGap - 1))));
    highest = edge_q[0];
    lowest  = edge_q[0];
    for (int i = 1; i < Good; i++) begin
      if (edge_q[i] > highest) highest = edge_q[i];
      if (edge_q[i] < lowest) lowest = edge_q[i];
    end
    spread = highest - lowest;
  end

  drift_bound :
  assume property (@(posedge clk_i) &drift_ok);

  // Any start with the edges within StartSteps. With StartSteps at SpreadSteps the bound is
  // shown to be inductive.
  start_bound :
  assume property (@(posedge clk_i) &start_ok && (start_high - start_low <= PosInitW'(StartSteps)));

  phase_bound :
  assume property (@(posedge clk_i) &phase_ok);

  lost_bound :
  assume property (@(posedge clk_i) lost_ok);

  // Frame edges of the fault-free channels stay within SpreadSteps of each other.
  skew_bound :
  assert property (@(posedge clk_i) first_q || (StepDown != 0) || (spread <= PosW'(SpreadSteps)));

  // From any start within StartSteps and above StepDownAbove, one frame later the spread is
  // StepDown less or within StepDownAbove.
  step_down :
  assert property (@(posedge clk_i) (StepDown == 0) || !second_q ||
                   (spread_open_q <= PosW'(StepDownAbove)) || (spread <= PosW'(StepDownAbove)) ||
                   (spread <= spread_open_q - PosW'(StepDown)));

endmodule
