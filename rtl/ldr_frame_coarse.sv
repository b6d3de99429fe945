// Coarse round of the frame clock: midpoint of the two middle edges and the settle test.
module ldr_frame_coarse
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int unsigned OffsetW = FrameNumW + 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sample_i,
    input logic compute_i,

    input logic [NumLinks-1:0]              valid_i,
    input logic [NumLinks-1:0][OffsetW-1:0] offset_i,

    output logic [OffsetW-1:0] jump_o,
    output logic               settled_o
);

  localparam logic signed [OffsetW-1:0] Band = OffsetW'(CoarseExitBand);

  function automatic logic in_band(input logic signed [OffsetW-1:0] value);
    return (value >= -Band) && (value <= Band);
  endfunction

  logic signed [ OffsetW-1:0] value    [4];
  logic        [NumLinks-1:0] close;
  logic signed [ OffsetW-1:0] low_a_q;
  logic signed [ OffsetW-1:0] high_a_q;
  logic signed [ OffsetW-1:0] low_b_q;
  logic signed [ OffsetW-1:0] high_b_q;
  logic                       heard_q;
  logic signed [ OffsetW-1:0] mid_low;
  logic signed [ OffsetW-1:0] mid_high;
  // The midpoint drops the low bit of the sum, rounding toward minus infinity.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   OffsetW:0] mid_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // VALUES
  // The own edge is value 0, and a missing remote counts as the own edge.
  always_comb begin
    value[0] = '0;
    for (int l = 0; l < NumLinks; l++) begin
      value[l+1] = valid_i[l] ? $signed(offset_i[l]) : '0;
      close[l]   = valid_i[l] & in_band(offset_i[l]);
    end
  end

  // PAIR SORT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      low_a_q  <= '0;
      high_a_q <= '0;
      low_b_q  <= '0;
      high_b_q <= '0;
      heard_q  <= 1'b0;
    end else if (sample_i) begin
      low_a_q  <= (value[0] < value[1]) ? value[0] : value[1];
      high_a_q <= (value[0] < value[1]) ? value[1] : value[0];
      low_b_q  <= (value[2] < value[3]) ? value[2] : value[3];
      high_b_q <= (value[2] < value[3]) ? value[3] : value[2];
      heard_q  <= (close[0] & close[1]) | (close[0] & close[2]) | (close[1] & close[2]);
    end
  end

  // MIDPOINT AND SETTLE TEST
  // The middle two of four values are the larger of the pair minima and the smaller of the
  // pair maxima, in either order. A round settles only when two remote edges are themselves
  // close, so the own value counted for a missing channel and one faulty value cannot end
  // coarse mode.
  assign mid_low  = (low_a_q > low_b_q) ? low_a_q : low_b_q;
  assign mid_high = (high_a_q < high_b_q) ? high_a_q : high_b_q;
  assign mid_sum  = (OffsetW + 1)'(mid_low) + (OffsetW + 1)'(mid_high);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jump_o <= '0;
      settled_o <= 1'b0;
    end else if (compute_i) begin
      jump_o <= mid_sum[OffsetW:1];
      settled_o <= heard_q & in_band(mid_low) & in_band(mid_high);
    end
  end

endmodule
