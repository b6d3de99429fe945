// Drives the proof harness through a join, lock and many locked frames within its assumptions.
module ldr_frame_rtl_fv_tb;
  import ldr_pkg::*;
  import ldr_frame_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  parameter int unsigned FrameCycles = 512;

  localparam int CompCycles = int'(LinkCompReset) / 2;
  localparam int SkewMax = 5;
  localparam int CheckedEdges = 400;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     cluster_run;
  logic                                     narrow_band;
  logic       [NumLinks-1:0]                arrive;
  logic       [NumLinks-1:0]                early;
  ctrl_kind_e [NumLinks-1:0]                kind;
  logic       [NumLinks-1:0][FrameNumW-1:0] frame;
  logic       [NumLinks-1:0][          3:0] state;
  logic       [NumLinks-1:0][SubframeW-1:0] subframe;
  logic       [NumLinks-1:0]                aligned;

  ldr_frame_rtl_fv #(
      .FrameCycles(FrameCycles),
      .SkewMax    (SkewMax)
  ) u_fv (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cluster_run_i(cluster_run),
      .narrow_band_i(narrow_band),
      .arrive_i     (arrive),
      .early_i      (early),
      .kind_i       (kind),
      .frame_i      (frame),
      .state_i      (state),
      .subframe_i   (subframe),
      .aligned_i    (aligned)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS
  // Inputs change on falling edges. Each fault-free link picks one arrival cycle a frame
  // within the assumed window, and link 2 sends random flits.
  int unsigned cycle = 0;
  int          due          [2];
  int unsigned edges = 0;
  int unsigned arrivals = 0;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cluster_run = 1'b0;
    narrow_band = 1'b0;
    arrive = '0;
    early = '0;
    kind = '{default: CtrlMarker};
    frame = '0;
    state = '0;
    subframe = '0;
    aligned = '0;
    due = '{-1, -1};
    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      cycle++;
      drive();
    end
  end

  task automatic drive();
    arrive = '0;
    early = 3'($urandom_range(7));
    cluster_run = $urandom_range(1);
    if (!u_fv.tbase.running) begin
      // a pair of running remotes on links 0 and 1 to join
      aligned = 3'b011;
      if (cycle == 5) begin
        for (int l = 0; l < 2; l++) begin
          arrive[l] = 1'b1;
          kind[l]   = CtrlMarker;
          frame[l]  = 16'd700;
          state[l]  = StateLocked;
        end
      end
      return;
    end

    aligned = {1'($urandom_range(1)), 2'b11};
    if (u_fv.since == '0) begin
      narrow_band = $urandom_range(1);
      for (int l = 0; l < 2; l++) begin
        due[l] = CompCycles + $urandom_range(2 * SkewMax + 1) - SkewMax;
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (int'(u_fv.since) == due[l]) begin
        arrive[l] = 1'b1;
        kind[l]   = CtrlMarker;
        frame[l]  = u_fv.tbase.frame;
        state[l]  = $urandom_range(1) ? StateLocked : StateStarted;
        arrivals++;
      end
    end
    if ($urandom_range(15) == 0) begin
      arrive[2] = 1'b1;
      kind[2] = ctrl_kind_e'($urandom_range(4));
      frame[2] = u_fv.tbase.frame + 16'($urandom_range(1));
      state[2] = 4'($urandom_range(5));
      subframe[2] = 8'($urandom_range(1));
    end
  endtask

  // COUNT AND FINISH
  always @(posedge clk) begin
    if (u_fv.seen_edge_q && u_fv.tbase.frame_edge) begin
      edges++;
    end
    if (edges == CheckedEdges) begin
      $display("frame harness: F=%0d, %0d frame edges checked, %0d fault-free arrivals",
               FrameCycles, edges, arrivals);
      $display("PASS frame_rtl_harness");
      $finish;
    end
    if (cycle > (CheckedEdges + 4) * (FrameCycles + 2)) begin
      $fatal(1, "FAIL frame_rtl_harness: only %0d checked edges, running %0d", edges,
             u_fv.tbase.running);
    end
  end

endmodule
