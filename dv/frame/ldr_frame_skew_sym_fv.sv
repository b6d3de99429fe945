// Proof harness: the slack choice does not depend on which link carries which code.
module ldr_frame_skew_sym_fv
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
(
    input logic                           clk_i,
    input logic                           narrow_i,
    input logic [NumLinks-1:0]            valid_i,
    input logic [NumLinks-1:0][MeasW-1:0] meas_i
);

  logic [1:0] slack;
  logic [1:0] slack_rotated;
  logic [1:0] slack_swapped;

  ldr_frame_slack #(
      .MeasW(MeasW)
  ) u_slack (
      .narrow_i(narrow_i),
      .valid_i (valid_i),
      .meas_i  (meas_i),
      .slack_o (slack)
  );

  ldr_frame_slack #(
      .MeasW(MeasW)
  ) u_slack_rotated (
      .narrow_i(narrow_i),
      .valid_i ({valid_i[1], valid_i[0], valid_i[2]}),
      .meas_i  ({meas_i[1], meas_i[0], meas_i[2]}),
      .slack_o (slack_rotated)
  );

  ldr_frame_slack #(
      .MeasW(MeasW)
  ) u_slack_swapped (
      .narrow_i(narrow_i),
      .valid_i ({valid_i[2], valid_i[0], valid_i[1]}),
      .meas_i  ({meas_i[2], meas_i[0], meas_i[1]}),
      .slack_o (slack_swapped)
  );

  // A rotation and one exchange generate every order of the three links.
  slack_rotation :
  assert property (@(posedge clk_i) slack_rotated == slack);

  slack_exchange :
  assert property (@(posedge clk_i) slack_swapped == slack);

endmodule
