// Proof harness: marker delay of one link looped back through a fixed-latency PHY.
module ldr_link_marker_formal
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter  int unsigned FrameCycles = 64,
    parameter  int unsigned PhyLatency  = 12,
    localparam int unsigned MarkerDelay = PhyLatency + 6,
    localparam int unsigned CountW      = $clog2(FrameCycles) + 1
) (
    input logic clk_i,

    // FREE INPUTS
    input logic [ PayloadW-1:0] payload_i,
    input logic [   CountW-1:0] start_pos_i,   // sender position at reset release
    input logic [          1:0] slack_i,
    input logic                 started_i,
    input logic                 rd_en_i,
    input logic [    SlotW-1:0] rd_slot_i,
    input logic [FrameNumW-1:0] rd_frame_i,
    input logic [FrameNumW-1:0] start_frame_i
);

  localparam logic [CountW-1:0] LastSlot = CountW'(FrameCycles - 2);

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = ~first_q;

  // SENDER TIME BASE
  // A locked frame clock: marker in slot 0, data in the other slots, then 0 to 2 slack cycles.
  ldr_time_if tbase ();
  ldr_xtx_if tx ();
  ldr_xrx_if rx ();
  ldr_marker_if marker ();
  ldr_linkstat_if stat ();

  logic [   CountW-1:0] pos_q;
  logic [          1:0] slack_q;
  logic [FrameNumW-1:0] frame_q;
  logic                 started_q;
  logic [   CountW-1:0] pos_next;

  assign pos_next = (pos_q >= LastSlot + CountW'(slack_q)) ? '0 : pos_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pos_q     <= (start_pos_i > LastSlot) ? LastSlot : start_pos_i;
      slack_q   <= 2'd1;
      frame_q   <= start_frame_i;
      started_q <= 1'b0;
    end else begin
      pos_q <= pos_next;
      if (pos_next == '0) begin
        frame_q   <= frame_q + 1'b1;
        slack_q   <= (slack_i == 2'd3) ? 2'd2 : slack_i;
        started_q <= started_i;
      end
    end
  end

  always_comb begin
    tbase.active = pos_q <= LastSlot;
    tbase.slot = SlotW'(pos_q);
    tbase.frame = frame_q;
    tbase.frame_edge = pos_q == '0;
    tbase.running = 1'b1;
    tbase.started = started_q;
    tbase.tx_state = started_q ? StateStarted : StateLocked;
    tbase.tx_subframe = '0;
    if (pos_q == '0) begin
      tbase.tx_ctrl = CtrlMarker;
    end else if (pos_q > LastSlot) begin
      tbase.tx_ctrl = CtrlSlack;
    end else begin
      tbase.tx_ctrl = CtrlNone;
    end
  end

  assign tx.payload  = payload_i;
  assign rx.rd_en    = rd_en_i;
  assign rx.rd_slot  = rd_slot_i;
  assign rx.rd_frame = rd_frame_i;

  // LINK AND PHY
  // The PHY shows the line invalid until the first flit after the quiet flits, so the aligner
  // finds the boundary at once. The receive clock is the core clock.
  logic [PhyLatency-1:0][FlitW-1:0] line_q;
  logic [     FlitW-1:0]            tx_data;
  logic                             line_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      line_q       <= '0;
      line_valid_q <= 1'b0;
    end else begin
      line_q <= {line_q[PhyLatency-2:0], tx_data};
      if (line_q[PhyLatency-1] != '0) begin
        line_valid_q <= 1'b1;
      end
    end
  end

  ldr_link #(
      .FrameCycles(FrameCycles)
  ) u_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rx_clk_i  (clk_i),
      .rx_rst_ni (rst_n),
      .tbase     (tbase),
      .tx        (tx),
      .rx        (rx),
      .marker    (marker),
      .stat      (stat),
      .tx_data_o (tx_data),
      .rx_valid_i(line_valid_q | (line_q[PhyLatency-1] != '0)),
      .rx_data_i (line_q[PhyLatency-1])
  );

  // SENT MARKERS
  // Bit k of each history is the sender's time base k cycles ago.
  logic [MarkerDelay:1]                sent_q;
  logic [MarkerDelay:1][FrameNumW-1:0] sent_frame_q;
  logic [MarkerDelay:1][          3:0] sent_state_q;
  logic [MarkerDelay:1]                sync_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      sent_q <= '0;
      sync_q <= '0;
    end else begin
      sent_q <= {sent_q[MarkerDelay-1:1], tbase.tx_ctrl == CtrlMarker};
      sync_q <= {sync_q[MarkerDelay-1:1], u_link.u_rx.in_sync_o};
    end
    sent_frame_q <= {sent_frame_q[MarkerDelay-1:1], tbase.frame};
    sent_state_q <= {sent_state_q[MarkerDelay-1:1], tbase.tx_state};
  end

  // PROPERTIES
  // A marker whose flit reaches a receiver in sync arrives exactly MarkerDelay cycles after
  // the sender's edge cycle, once and with its fields, and nothing else arrives.
  localparam int unsigned FlitSeen = MarkerDelay - PhyLatency - 1;  // cycles before arrival

  marker_arrives :
  assert property (@(posedge clk_i) !(rst_n && sent_q[MarkerDelay] && sync_q[FlitSeen]) ||
                   marker.arrive);

  arrival_is_marker :
  assert property (@(posedge clk_i) !(rst_n && marker.arrive) || sent_q[MarkerDelay]);

  arrival_fields :
  assert property (@(posedge clk_i) !(rst_n && marker.arrive) ||
                   ((marker.kind == CtrlMarker) && (marker.frame == sent_frame_q[MarkerDelay]) &&
                    (marker.state == sent_state_q[MarkerDelay]) && (marker.subframe == '0)));

  stays_in_sync :
  assert property (@(posedge clk_i) !(rst_n && sync_q[1]) || u_link.u_rx.in_sync_o);

  synced_marker :
  cover property (@(posedge clk_i) rst_n && marker.arrive && sync_q[FlitSeen]);

endmodule
