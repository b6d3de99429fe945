// Flat-port shell around one link, so that lint sees every interface signal used.
module ldr_link_lint
  import ldr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rx_clk_i,
    input logic rx_rst_ni,

    input logic                       active_i,
    input logic       [    SlotW-1:0] slot_i,
    input logic       [FrameNumW-1:0] frame_i,
    input logic                       frame_edge_i,
    input logic                       running_i,
    input logic                       started_i,
    input ctrl_kind_e                 tx_ctrl_i,
    input logic       [          3:0] tx_state_i,
    input logic       [SubframeW-1:0] tx_subframe_i,

    input  logic [ PayloadW-1:0] payload_i,
    input  logic                 rd_en_i,
    input  logic [    SlotW-1:0] rd_slot_i,
    input  logic [FrameNumW-1:0] rd_frame_i,
    output logic [ PayloadW-1:0] rd_data_o,
    output logic                 rd_ok_o,

    output logic                       arrive_o,
    output logic                       early_o,
    output ctrl_kind_e                 kind_o,
    output logic       [FrameNumW-1:0] marker_frame_o,
    output logic       [          3:0] state_o,
    output logic       [SubframeW-1:0] subframe_o,
    output logic                       marker_aligned_o,
    output logic                       aligned_o,
    output logic                       crc_error_o,
    output logic                       missing_o,

    output logic [FlitW-1:0] tx_data_o,
    input  logic             rx_valid_i,
    input  logic [FlitW-1:0] rx_data_i
);

  ldr_time_if tbase ();
  ldr_xtx_if tx ();
  ldr_xrx_if rx ();
  ldr_marker_if marker ();
  ldr_linkstat_if stat ();

  assign tbase.active = active_i;
  assign tbase.slot = slot_i;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = frame_edge_i;
  assign tbase.running = running_i;
  assign tbase.started = started_i;
  assign tbase.tx_ctrl = tx_ctrl_i;
  assign tbase.tx_state = tx_state_i;
  assign tbase.tx_subframe = tx_subframe_i;
  assign tx.payload = payload_i;
  assign rx.rd_en = rd_en_i;
  assign rx.rd_slot = rd_slot_i;
  assign rx.rd_frame = rd_frame_i;
  assign rd_data_o = rx.rd_data;
  assign rd_ok_o = rx.rd_ok;
  assign arrive_o = marker.arrive;
  assign early_o = marker.early;
  assign kind_o = marker.kind;
  assign marker_frame_o = marker.frame;
  assign state_o = marker.state;
  assign subframe_o = marker.subframe;
  assign marker_aligned_o = marker.aligned;
  assign aligned_o = stat.aligned;
  assign crc_error_o = stat.crc_error;
  assign missing_o = stat.missing;

  ldr_link u_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_clk_i  (rx_clk_i),
      .rx_rst_ni (rx_rst_ni),
      .tbase     (tbase),
      .tx        (tx),
      .rx        (rx),
      .marker    (marker),
      .stat      (stat),
      .tx_data_o (tx_data_o),
      .rx_valid_i(rx_valid_i),
      .rx_data_i (rx_data_i)
  );

endmodule
