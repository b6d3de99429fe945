// Slack choice of the locked frame clock from the three link measurements.
module ldr_frame_slack
  import ldr_pkg::*;
#(
    parameter int unsigned MeasW = 6
) (
    input  logic [NumLinks-1:0]            valid_i,
    input  logic [NumLinks-1:0][MeasW-1:0] meas_i,   // half cycles
    output logic [         1:0]            slack_o
);

  // DEAD BANDS
  // With all three links measured, the faulty channel may be two-faced and push a channel
  // between the others to either side. The band is then a whole cycle on each side, because a
  // narrower one lets two close channels overtake each other in turn and leave the third. With
  // a link missing, every code is from a fault-free channel and half a cycle each side is safe.
  localparam logic signed [MeasW-1:0] FullAhead = MeasW'(3);
  localparam logic signed [MeasW-1:0] FullBehind = -MeasW'(2);
  localparam logic signed [MeasW-1:0] PartAhead = MeasW'(2);
  localparam logic signed [MeasW-1:0] PartBehind = -MeasW'(1);

  logic                       full;
  logic signed [   MeasW-1:0] ahead_code;
  logic signed [   MeasW-1:0] behind_code;
  logic        [NumLinks-1:0] ahead;
  logic        [NumLinks-1:0] behind;
  logic                       ahead_major;
  logic                       behind_major;

  assign full = &valid_i;
  assign ahead_code = full ? FullAhead : PartAhead;
  assign behind_code = full ? FullBehind : PartBehind;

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
