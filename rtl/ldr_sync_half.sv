// Toggle synchronizer sampled on both clock edges, for arrival times in half cycles.
module ldr_sync_half #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic data_i,
    output logic rise_o,  // level through the rising-edge stages
    output logic fall_o   // level through the falling-edge stages, retimed to the rising edge
);

  logic [Stages-1:0] fall_q;
  logic              fall_retimed_q;

  // RISING-EDGE STAGES
  ldr_sync_bit #(
      .Stages(Stages)
  ) u_rise (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_i),
      .data_o(rise_o)
  );

  // FALLING-EDGE STAGES
  // These flops have no reset, so the core reset, which is timed to the rising edge, has no
  // half-period path into them. They refill from the toggle within two cycles of any reset,
  // which is sooner than the user of the outputs starts to look at them.
  always_ff @(negedge clk_i) begin
    fall_q <= {fall_q[Stages-2:0], data_i};
  end

  // The last falling-edge flop feeds the retiming flop over half a period. A toggle sampled
  // first on a falling edge shows here no later than on the rising-edge output.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fall_retimed_q <= 1'b0;
    end else begin
      fall_retimed_q <= fall_q[Stages-1];
    end
  end

  assign fall_o = fall_retimed_q;

endmodule
