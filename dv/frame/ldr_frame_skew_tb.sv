// Random run of the skew model, so that its assertion is also checked in simulation.
module ldr_frame_skew_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  localparam int Frames = 200000;
  localparam int Good = NumChannels - 1;

  logic                            clk;
  logic [Good-1:0][      4:0]      drift;
  logic [Good-1:0]                 fault_valid;
  logic [Good-1:0][MeasW-1:0]      fault_meas;
  logic [Good-1:0][      1:0]      late;
  logic [Good-2:0][      6:0]      start;
  logic [Good-1:0][      1:0][3:0] link_phase;
  logic [Good-1:0]                 any_valid;
  logic [Good-1:0][MeasW-1:0]      any_meas;
  int                              worst;
  int                              rate        [Good];

  ldr_frame_skew_fv u_model (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start),
      .link_phase_i (link_phase)
  );

  ldr_frame_skew_sym_fv u_symmetry (
      .clk_i  (clk),
      .valid_i(any_valid),
      .meas_i (any_meas)
  );

  // Each channel keeps one rate for a stretch of frames, at the extremes most of the time.
  task automatic drive();
    for (int i = 0; i < Good; i++) begin
      if ($urandom_range(63) == 0) begin
        rate[i] = ($urandom_range(3) == 0) ? $urandom_range(14) - 7 : ($urandom_range(1) ? 7 : -7);
      end
      drift[i] = 5'(rate[i]);
      fault_valid[i] = ($urandom_range(7) != 0);
      fault_meas[i] = MeasW'($urandom_range(2 * MeasWindow) - MeasWindow);
      late[i] = 2'($urandom_range(3));
      any_valid[i] = 1'($urandom_range(1));
      any_meas[i] = MeasW'($urandom_range(31));
    end
    for (int i = 0; i < Good - 1; i++) begin
      start[i] = 7'(24 + $urandom_range(48));
    end
  endtask

  initial begin
    void'($urandom(7));
    worst = 0;
    link_phase = '0;
    for (int i = 0; i < Good; i++) rate[i] = 0;
    clk = 1'b0;
    drive();
    for (int frame = 0; frame < Frames; frame++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (!u_model.first_q && (int'(u_model.spread) > worst)) worst = int'(u_model.spread);
      drive();
    end
    $display("skew model: %0d frames, largest spread %0.3f cycles", Frames, real'(worst) / 16.0);
    $display("PASS skew_model");
    $finish;
  end

endmodule
