// Random run of the skew model, so that its assertion is also checked in simulation.
module ldr_frame_skew_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  localparam int Frames = 200000;
  localparam int Good = NumChannels - 1;
  localparam int Unit = 64;
  localparam int WidePhase = 31;
  localparam int NarrowPhase = 6;
  localparam int LostGapWide = 9;
  localparam int LostGapNarrow = 65;
  localparam int Models = 6;

  // MODELS
  localparam int TwoFacedWide = 0;
  localparam int SilentWide = 1;
  localparam int LostWide = 2;
  localparam int TwoFacedNarrow = 3;
  localparam int SilentNarrow = 4;
  localparam int LostNarrow = 5;

  logic                                    clk;
  logic [Good-1:0][      6:0]              drift;
  logic [Good-1:0]                         fault_valid;
  logic [Good-1:0][MeasW-1:0]              fault_meas;
  logic [Good-1:0][      1:0]              late;
  logic [Good-2:0][      9:0]              start_wide;
  logic [Good-2:0][      9:0]              start_narrow;
  logic [Good-1:0][      1:0][        5:0] phase        [Models];
  logic [Good-1:0][      1:0]              lost_wide;
  logic [Good-1:0][      1:0]              lost_narrow;
  logic                                    any_narrow;
  logic [Good-1:0]                         any_valid;
  logic [Good-1:0][MeasW-1:0]              any_meas;
  int                                      worst        [Models];
  int                                      rate         [Good];
  int                                      since_wide;
  int                                      since_narrow;
  int                                      lost_count     [2];

  ldr_frame_skew_fv #(
      .LinkPhase(WidePhase)
  ) u_twofaced_wide (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_wide),
      .link_phase_i (phase[TwoFacedWide]),
      .lost_i       ('0)
  );

  ldr_frame_skew_fv #(
      .LinkPhase(WidePhase),
      .Silent   (1'b1)
  ) u_silent_wide (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i('0),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_wide),
      .link_phase_i (phase[SilentWide]),
      .lost_i       ('0)
  );

  ldr_frame_skew_fv #(
      .SpreadMax(5),
      .LinkPhase(WidePhase),
      .LostGap  (LostGapWide)
  ) u_lost_wide (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_wide),
      .link_phase_i (phase[LostWide]),
      .lost_i       (lost_wide)
  );

  ldr_frame_skew_fv #(
      .SpreadMax(3),
      .LinkPhase(NarrowPhase),
      .Narrow   (1'b1)
  ) u_twofaced_narrow (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_narrow),
      .link_phase_i (phase[TwoFacedNarrow]),
      .lost_i       ('0)
  );

  ldr_frame_skew_fv #(
      .SpreadMax(3),
      .Silent   (1'b1),
      .Narrow   (1'b1)
  ) u_silent_narrow (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i('0),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_narrow),
      .link_phase_i (phase[SilentNarrow]),
      .lost_i       ('0)
  );

  ldr_frame_skew_fv #(
      .SpreadMax(4),
      .LinkPhase(NarrowPhase),
      .Narrow   (1'b1),
      .LostGap  (LostGapNarrow)
  ) u_lost_narrow (
      .clk_i        (clk),
      .drift_i      (drift),
      .fault_valid_i(fault_valid),
      .fault_meas_i (fault_meas),
      .late_i       (late),
      .start_i      (start_narrow),
      .link_phase_i (phase[LostNarrow]),
      .lost_i       (lost_narrow)
  );

  ldr_frame_skew_sym_fv u_symmetry (
      .clk_i   (clk),
      .narrow_i(any_narrow),
      .valid_i (any_valid),
      .meas_i  (any_meas)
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
    any_narrow = 1'($urandom_range(1));
    lost_wide   = '0;
    lost_narrow = '0;
    if ((since_wide >= LostGapWide - 1) && ($urandom_range(3) == 0)) begin
      lost_wide[$urandom_range(Good-1)][$urandom_range(1)] = 1'b1;
    end
    if ((since_narrow >= LostGapNarrow - 1) && ($urandom_range(3) == 0)) begin
      lost_narrow[$urandom_range(Good-1)][$urandom_range(1)] = 1'b1;
    end
    for (int i = 0; i < Good - 1; i++) begin
      start_wide[i]   = 10'(224 + $urandom_range(64));
      start_narrow[i] = 10'(160 + $urandom_range(64));
    end
  endtask

  function automatic int spread_of(input int m);
    case (m)
      TwoFacedWide: return u_twofaced_wide.first_q ? 0 : int'(u_twofaced_wide.spread);
      SilentWide: return u_silent_wide.first_q ? 0 : int'(u_silent_wide.spread);
      LostWide: return u_lost_wide.first_q ? 0 : int'(u_lost_wide.spread);
      TwoFacedNarrow: return u_twofaced_narrow.first_q ? 0 : int'(u_twofaced_narrow.spread);
      SilentNarrow: return u_silent_narrow.first_q ? 0 : int'(u_silent_narrow.spread);
      default: return u_lost_narrow.first_q ? 0 : int'(u_lost_narrow.spread);
    endcase
  endfunction

  initial begin
    void'($urandom(7));
    since_wide = LostGapWide;
    since_narrow = LostGapNarrow;
    lost_count = '{0, 0};
    for (int m = 0; m < Models; m++) begin
      worst[m] = 0;
      for (int i = 0; i < Good; i++) begin
        for (int d = 0; d < 2; d++) begin
          case (m)
            TwoFacedNarrow, LostNarrow: phase[m][i][d] = 6'($urandom_range(NarrowPhase));
            SilentNarrow: phase[m][i][d] = 6'($urandom_range(Unit - 1));
            default: phase[m][i][d] = 6'($urandom_range(WidePhase));
          endcase
        end
      end
    end
    for (int i = 0; i < Good; i++) rate[i] = 0;
    clk = 1'b0;
    drive();
    for (int frame = 0; frame < Frames; frame++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (lost_wide != '0) begin
        since_wide = 0;
        lost_count[0]++;
      end else begin
        since_wide++;
      end
      if (lost_narrow != '0) begin
        since_narrow = 0;
        lost_count[1]++;
      end else begin
        since_narrow++;
      end
      for (int m = 0; m < Models; m++) begin
        if (spread_of(m) > worst[m]) worst[m] = spread_of(m);
      end
      drive();
    end
    $display("skew model: %0d frames, largest spread in cycles", Frames);
    $display("  wide: %0.3f two-faced, %0.3f silent, %0.3f with %0d lost markers",
             real'(worst[TwoFacedWide]) / real'(Unit), real'(worst[SilentWide]) / real'(Unit),
             real'(worst[LostWide]) / real'(Unit), lost_count[0]);
    $display("  narrow: %0.3f two-faced, %0.3f silent, %0.3f with %0d lost markers",
             real'(worst[TwoFacedNarrow]) / real'(Unit), real'(worst[SilentNarrow]) / real'(Unit),
             real'(worst[LostNarrow]) / real'(Unit), lost_count[1]);
    $display("PASS skew_model");
    $finish;
  end

endmodule
