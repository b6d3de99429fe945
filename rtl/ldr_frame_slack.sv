// Slack choice of the locked frame clock from the three link measurements.
module ldr_frame_slack
  import ldr_pkg::*;
#(
    parameter int unsigned MeasW = 5
) (
    input  logic [NumLinks-1:0]            valid_i,
    input  logic [NumLinks-1:0][MeasW-1:0] meas_i,
    output logic [         1:0]            slack_o
);

  localparam logic signed [MeasW-1:0] AheadCode = MeasW'(2);
  localparam logic signed [MeasW-1:0] BehindCode = -MeasW'(1);

  logic [NumLinks-1:0] ahead;
  logic [NumLinks-1:0] behind;
  logic                ahead_major;
  logic                behind_major;

  // VOTES
  // The median of three is at least a code exactly when two of the three are, and a missing
  // measurement counts as 0, which votes neither way.
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      ahead[l]  = valid_i[l] & ($signed(meas_i[l]) >= AheadCode);
      behind[l] = valid_i[l] & ($signed(meas_i[l]) <= BehindCode);
    end
  end

  assign ahead_major = (ahead[0] & ahead[1]) | (ahead[0] & ahead[2]) | (ahead[1] & ahead[2]);
  assign behind_major = (behind[0] & behind[1]) | (behind[0] & behind[2]) | (behind[1] & behind[2]);

  // DEAD BAND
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
