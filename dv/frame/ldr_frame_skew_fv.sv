// Frame-level model of three fault-free frame clocks and one unconstrained channel.
module ldr_frame_skew_fv
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int Unit = 16,  // model time steps per clock cycle
    parameter int DriftMax = 7,  // per channel and frame, 0.44 cycles
    parameter int SpreadMax = 3,
    localparam int Good = NumChannels - 1,
    localparam int PosW = 10,
    localparam int PosInitW = 6
) (
    input logic clk_i,

    // FREE INPUTS
    input logic [NumChannels-2:0][         4:0] drift_i,        // signed steps this frame
    input logic [NumChannels-2:0]               fault_valid_i,  // faulty marker in the window
    input logic [NumChannels-2:0][   MeasW-1:0] fault_meas_i,   // faulty code at each receiver
    input logic [NumChannels-2:0][         1:0] late_i,         // synchronizer takes a cycle more
    input logic [NumChannels-3:0][PosInitW-1:0] start_i         // initial edge of channels 1 and 2
);

  // EDGE POSITIONS
  // Edges are kept relative to channel 0, in model steps.
  logic                              first_q = 1'b1;
  logic signed [PosW-1:0]            edge_q         [Good];
  logic signed [PosW-1:0]            edge_d         [Good];
  logic        [Good-1:0]            valid          [Good];
  logic        [Good-1:0][MeasW-1:0] meas           [Good];
  logic        [     1:0]            slack          [Good];
  logic signed [PosW-1:0]            spread;
  logic signed [PosW-1:0]            highest;
  logic signed [PosW-1:0]            lowest;
  logic        [Good-1:0]            drift_ok;
  logic        [Good-2:0]            start_ok;

  // QUANTIZED MEASUREMENT
  // A remote edge t cycles after the local one reads as ceil(t). Within an eighth of a cycle
  // before a local clock edge the synchronizer may take one cycle more.
  function automatic logic [MeasW-1:0] code(input logic signed [PosW-1:0] local_edge,
                                            input logic signed [PosW-1:0] remote_edge,
                                            input logic late);
    logic signed [PosW-1:0] distance;
    logic signed [PosW-1:0] rounded;
    logic        [     3:0] fraction;
    distance = remote_edge - local_edge;
    rounded  = (distance + PosW'(Unit - 1)) >>> 4;
    fraction = distance[3:0];
    if (late && ((fraction == 4'd0) || (fraction >= 4'd14))) begin
      rounded = rounded + 1'b1;
    end
    return rounded[MeasW-1:0];
  endfunction

  always_comb begin
    for (int i = 0; i < Good; i++) begin
      valid[i]   = {fault_valid_i[i], 1'b1, 1'b1};
      meas[i][0] = code(edge_q[i], edge_q[(i+1)%Good], late_i[i][0]);
      meas[i][1] = code(edge_q[i], edge_q[(i+2)%Good], late_i[i][1]);
      meas[i][2] = fault_meas_i[i];
    end
  end

  // LOCKED RULE UNDER TEST
  for (genvar i = 0; i < Good; i++) begin : g_rule
    ldr_frame_slack #(
        .MeasW(MeasW)
    ) u_slack (
        .valid_i(valid[i]),
        .meas_i (meas[i]),
        .slack_o(slack[i])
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

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    for (int i = 0; i < Good; i++) begin
      if (first_q) begin
        edge_q[i] <= (i == 0) ? '0 : PosW'($signed({1'b0, start_i[i-1]})) - PosW'(Unit);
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
    for (int i = 0; i < Good - 1; i++) begin
      start_ok[i] = (start_i[i] <= PosInitW'(2 * Unit));
    end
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

  start_bound :
  assume property (@(posedge clk_i) &start_ok);

  // Frame edges of the fault-free channels stay within three cycles of each other.
  skew_bound :
  assert property (@(posedge clk_i) first_q || (spread <= PosW'(SpreadMax * Unit)));

endmodule
