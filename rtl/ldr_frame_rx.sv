// Frame clock view of one link: marker phase, beacon offset and remote edge record.
module ldr_frame_rx
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    localparam int unsigned FrameW = $clog2(FrameCycles),
    localparam int unsigned TsW = FrameW + 2,
    localparam int unsigned PhaseW = FrameW + 2,
    localparam int unsigned OffsetW = FrameNumW + FrameW
) (
    input logic clk_i,
    input logic rst_ni,

    ldr_marker_if.frame_clk marker,

    input logic [LinkCompW-1:0] link_comp_i,
    input logic                 has_frame_i,
    input logic [   FrameW-1:0] pos_i,
    input logic [   PhaseW-1:0] phase_i,        // signed, cycles from the nearest local edge
    input logic [FrameNumW-1:0] frame_i,
    input logic [      TsW-1:0] now_i,
    input logic                 meas_clear_i,
    input logic                 round_clear_i,
    input logic                 jump_i,
    input logic [  OffsetW-1:0] jump_value_i,

    output logic                 fresh_o,
    output logic [          3:0] state_o,
    output logic                 meas_valid_o,
    output logic [    MeasW-1:0] meas_o,
    output logic                 offset_valid_o,
    output logic [  OffsetW-1:0] offset_o,
    output logic                 rec_new_o,
    output logic                 rec_valid_o,
    output logic [      TsW-1:0] rec_ts_o,
    output logic [FrameNumW-1:0] rec_frame_o,
    output logic [          3:0] rec_state_o
);

  localparam int unsigned FreshCycles = FrameCycles + BeaconPeriod;
  localparam int unsigned AgeW = FrameW + 1;
  localparam int unsigned CodeW = PhaseW + 1;
  localparam logic signed [CodeW-1:0] Window = CodeW'(2 * MeasWindow);

  logic                        arrive;
  logic                        edge_kind;
  logic                        carries_frame;
  logic                        at_edge;
  logic        [SubframeW-1:0] subframe;
  logic        [   FrameW-1:0] subframe_cycles;
  logic signed [    CodeW-1:0] meas_full;
  logic        [   FrameW-1:0] comp_cycles;
  logic                        in_window;
  logic        [FrameNumW-1:0] frame_expected;
  logic        [  OffsetW-1:0] offset;
  logic        [      TsW-1:0] remote_edge;
  logic        [     AgeW-1:0] age_q;
  logic        [     AgeW-1:0] rec_age_q;

  // ARRIVAL DECODE
  assign arrive = marker.arrive & marker.aligned;
  assign edge_kind = (marker.kind == CtrlMarker) | (marker.kind == CtrlBeacon);
  assign carries_frame = arrive & edge_kind & state_has_frame(marker.state);
  assign subframe = (marker.kind == CtrlMarker) ? '0 : marker.subframe;
  assign at_edge = (subframe == '0);
  assign subframe_cycles = FrameW'({subframe, 8'h00});

  // LOCKED MEASUREMENT
  // Codes are in half cycles. An arrival before the local edge belongs to the next frame, so
  // its frame number is one more.
  assign meas_full = $signed({phase_i, 1'b0}) - CodeW'(marker.early) - $signed(CodeW'(link_comp_i));
  assign in_window = (meas_full >= -Window) & (meas_full <= Window);
  assign frame_expected = phase_i[PhaseW-1] ? frame_i + 1'b1 : frame_i;

  // COARSE OFFSET AND EDGE RECORD
  // The offset counts frames too, so the coarse rounds work on a line and not on a circle.
  // Both work in whole cycles, so the half-cycle bit of the compensation is dropped.
  assign comp_cycles = FrameW'(link_comp_i[LinkCompW-1:1]);
  assign offset = {frame_i, pos_i} - {marker.frame, subframe_cycles} - OffsetW'(comp_cycles);
  assign remote_edge = now_i - TsW'(comp_cycles) - TsW'(subframe_cycles);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meas_valid_o <= 1'b0;
      meas_o <= '0;
    end else if (carries_frame & at_edge & has_frame_i & in_window
                 & (marker.frame == frame_expected)) begin
      meas_valid_o <= 1'b1;
      meas_o <= meas_full[MeasW-1:0];
    end else if (meas_clear_i) begin
      meas_valid_o <= 1'b0;
    end
  end

  // A coarse jump moves the local edge, so a stored offset moves with it and stays usable for
  // the next round. An offset not refreshed for a whole round is dropped, except that a running
  // sender's offset is kept for a frame, because it sends one marker a frame and not a beacon in
  // every sub-frame.
  logic offset_fresh_q;
  logic offset_running_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offset_valid_o <= 1'b0;
      offset_fresh_q <= 1'b0;
      offset_running_q <= 1'b0;
      offset_o <= '0;
    end else if (carries_frame & has_frame_i) begin
      offset_valid_o <= 1'b1;
      offset_fresh_q <= 1'b1;
      offset_running_q <= state_running(marker.state);
      offset_o <= jump_i ? offset - jump_value_i : offset;
    end else begin
      if (round_clear_i) begin
        offset_fresh_q <= 1'b0;
        offset_valid_o <= offset_valid_o & (offset_fresh_q | (offset_running_q & rec_valid_o));
      end
      if (jump_i) begin
        offset_o <= offset_o - jump_value_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_new_o <= 1'b0;
      rec_ts_o <= '0;
      rec_frame_o <= '0;
      rec_state_o <= StateListen;
      rec_age_q <= AgeW'(FrameCycles);
    end else begin
      rec_new_o <= carries_frame;
      if (carries_frame) begin
        rec_ts_o <= remote_edge;
        rec_frame_o <= marker.frame;
        rec_state_o <= marker.state;
        rec_age_q <= '0;
      end else if (rec_age_q < AgeW'(FrameCycles)) begin
        rec_age_q <= rec_age_q + 1'b1;
      end
    end
  end

  assign rec_valid_o = rec_age_q < AgeW'(FrameCycles);

  // SENDER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_o <= StateListen;
      age_q   <= AgeW'(FreshCycles);
    end else if (arrive & edge_kind) begin
      state_o <= marker.state;
      age_q   <= '0;
    end else if (age_q < AgeW'(FreshCycles)) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign fresh_o = marker.aligned & (age_q < AgeW'(FreshCycles));

endmodule
