// Random run of the skew model, so that its assertion is also checked in simulation.
module ldr_frame_skew_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  localparam int Frames = 200000;
  localparam int Good = NumChannels - 1;
  localparam int Unit = 64;
  localparam int TwoFacedPhase = 6;

  logic                            clk;
  logic [Good-1:0][      6:0]      drift;
  logic [Good-1:0]                 fault_valid;
  logic [Good-1:0][MeasW-1:0]      fault_meas;
  logic [Good-1:0][      1:0]      late;
  logic [Good-2:0][      8:0]      start;
  logic [Good-1:0][      1:0][5:0] link_phase;
  logic [Good-1:0][      1:0][5:0] silent_phase;
  logic [Good-1:0]                 any_valid;
  logic [Good-1:0][MeasW-1:0]      any_meas;
  int                              worst;
  int                              worst_silent;
  int                              rate         [Good];

  ldr_frame_skew_fv #(
      .LinkPhase(TwoFacedPhase)
  ) u_model (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start),
      .link_phase_i (link_phase)
  );

  ldr_frame_skew_fv #(
      .Silent(1'b1)
  ) u_silent (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i('0),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start),
      .link_phase_i (silent_phase)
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
        rate[i] = ($urandom_range(3) == 0) ?
            $urandom_range(54) - 27 : ($urandom_range(1) ? 27 : -27);
      end
      drift[i] = 7'(rate[i]);
      fault_valid[i] = ($urandom_range(7) != 0);
      fault_meas[i] = MeasW'($urandom_range(4 * MeasWindow) - 2 * MeasWindow);
      late[i] = 2'($urandom_range(3));
      any_valid[i] = 1'($urandom_range(1));
      any_meas[i] = MeasW'($urandom_range(31));
    end
    for (int i = 0; i < Good - 1; i++) begin
      start[i] = 9'(160 + $urandom_range(64));
    end
  endtask

  initial begin
    void'($urandom(7));
    worst = 0;
    worst_silent = 0;
    for (int i = 0; i < Good; i++) begin
      for (int d = 0; d < 2; d++) begin
        link_phase[i][d]   = 6'($urandom_range(TwoFacedPhase));
        silent_phase[i][d] = 6'($urandom_range(Unit - 1));
      end
    end
    for (int i = 0; i < Good; i++) rate[i] = 0;
    clk = 1'b0;
    drive();
    for (int frame = 0; frame < Frames; frame++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (!u_model.first_q && (int'(u_model.spread) > worst)) worst = int'(u_model.spread);
      if (!u_silent.first_q && (int'(u_silent.spread) > worst_silent)) begin
        worst_silent = int'(u_silent.spread);
      end
      drive();
    end
    $display("skew model: %0d frames, largest spread %0.3f cycles two-faced, %0.3f silent", Frames,
             real'(worst) / real'(Unit), real'(worst_silent) / real'(Unit));
    $display("PASS skew_model");
    $finish;
  end

endmodule
