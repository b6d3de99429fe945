// Slack choice of the locked frame clock from the three link measurements.
module ldr_frame_slack
  import ldr_pkg::*;
#(
    parameter int unsigned MeasW = 6
) (
    input  logic                           narrow_i,  // agreed band setting
    input  logic [NumLinks-1:0]            valid_i,
    input  logic [NumLinks-1:0][MeasW-1:0] meas_i,    // half cycles
    output logic [         1:0]            slack_o
);

  // DEAD BANDS
  // A code is only ever late, so a channel that steps ahead on a code of +4 or back on one of
  // -2 never passes the channel it read, whatever the link phase. The wide band keeps to those
  // codes. The narrow band steps ahead on +3, which passes a neighbour read with a phase near
  // half a cycle, and is only safe with the link phase near a step of the compensation.
  localparam logic signed [MeasW-1:0] WideAhead = MeasW'(4);
  localparam logic signed [MeasW-1:0] WideBehind = -MeasW'(2);
  localparam logic signed [MeasW-1:0] WidePartAhead = MeasW'(4);
  localparam logic signed [MeasW-1:0] WidePartBehind = -MeasW'(2);
  localparam logic signed [MeasW-1:0] NarrowAhead = MeasW'(3);
  localparam logic signed [MeasW-1:0] NarrowBehind = -MeasW'(2);
  localparam logic signed [MeasW-1:0] NarrowPartAhead = MeasW'(2);
  localparam logic signed [MeasW-1:0] NarrowPartBehind = -MeasW'(1);

  logic                       full;
  logic signed [   MeasW-1:0] ahead_code;
  logic signed [   MeasW-1:0] behind_code;
  logic        [NumLinks-1:0] ahead;
  logic        [NumLinks-1:0] behind;
  logic                       ahead_major;
  logic                       behind_major;

  assign full = &valid_i;

  always_comb begin
    if (narrow_i) begin
      ahead_code  = full ? NarrowAhead : NarrowPartAhead;
      behind_code = full ? NarrowBehind : NarrowPartBehind;
    end else begin
      ahead_code  = full ? WideAhead : WidePartAhead;
      behind_code = full ? WideBehind : WidePartBehind;
    end
  end

  // VOTES
  // The median of three is at least a code exactly when two of the three are, and a missing
  // measurement counts as 0, which votes neither way.
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      ahead[l]  = valid_i[l] & ($signed(meas_i[l]) >= ahead_code);
      behind[l] = valid_i[l] & ($signed(meas_i[l]) <= behind_code);
    end
  end

  assign ahead_major = (ahead[0] & ahead[1]) | (ahead[0] & ahead[2]) | (ahead[1] & ahead[2]);
  assign behind_major = (behind[0] & behind[1]) | (behind[0] & behind[2]) | (behind[1] & behind[2]);

  // SLACK
  always_comb begin
    if (ahead_major) begin
      slack_o = 2'd2;
    end else if (behind_major) begin
      slack_o = 2'd0;
    end else begin
      slack_o = 2'd1;
    end
  end

endmodule
