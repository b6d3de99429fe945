// Flat-port wrapper that lets the frame clock be linted on its own.
module ldr_frame_lint
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic       [    ChanW-1:0]                channel_id_i,
    input  logic                                      cluster_run_i,
    input  logic       [ NumLinks-1:0][LinkCompW-1:0] link_comp_i,
    input  logic                                      narrow_band_i,
    input  logic       [ NumLinks-1:0]                arrive_i,
    input  logic       [ NumLinks-1:0]                early_i,
    input  ctrl_kind_e [ NumLinks-1:0]                kind_i,
    input  logic       [ NumLinks-1:0][FrameNumW-1:0] frame_i,
    input  logic       [ NumLinks-1:0][          3:0] state_i,
    input  logic       [ NumLinks-1:0][SubframeW-1:0] subframe_i,
    input  logic       [ NumLinks-1:0]                aligned_i,
    output logic                                      active_o,
    output logic       [    SlotW-1:0]                slot_o,
    output logic       [FrameNumW-1:0]                frame_o,
    output logic                                      frame_edge_o,
    output logic                                      running_o,
    output logic                                      started_o,
    output ctrl_kind_e                                tx_ctrl_o,
    output logic       [          3:0]                tx_state_o,
    output logic       [SubframeW-1:0]                tx_subframe_o
);

  ldr_cfg_if cfg ();
  ldr_marker_if marker0 ();
  ldr_marker_if marker1 ();
  ldr_marker_if marker2 ();
  ldr_time_if tbase ();

  assign cfg.exclude = '0;
  assign cfg.link_comp = link_comp_i;
  assign cfg.scrub_en = 1'b0;
  assign cfg.rebuild_rate = '0;
  assign cfg.narrow_band = narrow_band_i;

  assign marker0.arrive = arrive_i[0];
  assign marker0.early = early_i[0];
  assign marker0.kind = kind_i[0];
  assign marker0.frame = frame_i[0];
  assign marker0.state = state_i[0];
  assign marker0.subframe = subframe_i[0];
  assign marker0.aligned = aligned_i[0];
  assign marker1.arrive = arrive_i[1];
  assign marker1.early = early_i[1];
  assign marker1.kind = kind_i[1];
  assign marker1.frame = frame_i[1];
  assign marker1.state = state_i[1];
  assign marker1.subframe = subframe_i[1];
  assign marker1.aligned = aligned_i[1];
  assign marker2.arrive = arrive_i[2];
  assign marker2.early = early_i[2];
  assign marker2.kind = kind_i[2];
  assign marker2.frame = frame_i[2];
  assign marker2.state = state_i[2];
  assign marker2.subframe = subframe_i[2];
  assign marker2.aligned = aligned_i[2];

  ldr_frame #(
      .FrameCycles(FrameCycles)
  ) u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .channel_id_i (channel_id_i),
      .cluster_run_i(cluster_run_i),
      .cfg          (cfg),
      .marker0      (marker0),
      .marker1      (marker1),
      .marker2      (marker2),
      .tbase        (tbase)
  );

  assign active_o = tbase.active;
  assign slot_o = tbase.slot;
  assign frame_o = tbase.frame;
  assign frame_edge_o = tbase.frame_edge;
  assign running_o = tbase.running;
  assign started_o = tbase.started;
  assign tx_ctrl_o = tbase.tx_ctrl;
  assign tx_state_o = tbase.tx_state;
  assign tx_subframe_o = tbase.tx_subframe;

endmodule
