// Core clock generator with a programmable rate offset and start phase.
`timescale 1ps / 1fs

module ldr_tb_clock
  import ldr_tb_pkg::*;
(
    output logic clk_o
);

  realtime half_period = NominalPeriod / 2.0;
  realtime start_delay = 0.0;
  real     offset_ppm = 0.0;
  bit      enabled = 1'b0;

  // A positive offset makes the clock faster.
  task automatic configure(input real ppm, input realtime delay);
    offset_ppm = ppm;
    half_period = NominalPeriod / 2.0 / (1.0 + ppm * 1.0e-6);
    start_delay = delay;
  endtask

  task automatic start();
    enabled = 1'b1;
  endtask

  initial begin
    clk_o = 1'b0;
    wait (enabled);
    #(start_delay);
    forever begin
      #(half_period) clk_o = 1'b1;
      #(half_period) clk_o = 1'b0;
    end
  end

endmodule
