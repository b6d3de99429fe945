// Multi-flop synchronizer for one level or toggle signal.
module ldr_sync_bit #(
    parameter int unsigned Stages     = 2,
    parameter logic        ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic data_i,
    output logic data_o
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], data_i};
    end
  end

  assign data_o = stage_q[Stages-1];

endmodule
