// Proof harness of the slot schedule around a frame counter with free slack.
module ldr_xsched_fv
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = MinFrameCycles
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [      ChanW-1:0]               channel_id_i,
    input logic [            1:0]               slack_i,
    input logic                                 running_i,
    input logic [NumChannels-1:0]               exclude_i,
    input logic [            3:0]               rebuild_rate_i,
    input logic                                 share_valid_i,
    input logic [     ShareW-1:0]               share_i,
    input logic [   NumLinks-1:0][PayloadW-1:0] cmd_tx_word_i,
    input logic [   NumLinks-1:0][PayloadW-1:0] rd_data_i,
    input logic [   NumLinks-1:0]               rd_ok_i
);

  localparam int unsigned NumSlots = FrameCycles - 1;

  // TIME BASE
  // A frame counter with a free choice of 0, 1 or 2 slack cycles, so slots always follow
  // each other and the frame number steps at slot 0.
  logic                 first_q = 1'b1;
  logic [    SlotW-1:0] slot_q;
  logic [FrameNumW-1:0] frame_q;
  logic [          1:0] slack_q;
  logic [          3:0] last_rate_q;
  logic                 active;

  assign active = slack_q == '0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    last_rate_q <= rebuild_rate_i;
    if (!active) begin
      slack_q <= slack_q - 1'b1;
      if (slack_q == 2'd1) begin
        slot_q  <= '0;
        frame_q <= frame_q + 1'b1;
      end
    end else if (slot_q == SlotW'(NumSlots - 1)) begin
      if (slack_i == '0) begin
        slot_q  <= '0;
        frame_q <= frame_q + 1'b1;
      end else begin
        slack_q <= slack_i;
      end
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // ASSUMPTIONS
  // The next frame's rate holds from the slot after the delivery to the edge.
  always @(posedge clk_i) begin
    assume (slot_q < SlotW'(NumSlots) && slack_q <= 2'd2 && slack_i <= 2'd2);
    assume (active || slot_q == SlotW'(NumSlots - 1));
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q && active && slot_q >= SlotW'(CmdDeliverySlot + 2)) begin
      assume (rebuild_rate_i == last_rate_q);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // outputs are read through the bound checker only
  ldr_xsched_wrap #(
      .FrameCycles(FrameCycles)
  ) u_wrap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .channel_id_i  (channel_id_i),
      .active_i      (active),
      .slot_i        (slot_q),
      .frame_i       (frame_q),
      .running_i     (running_i),
      .exclude_i     (exclude_i),
      .rebuild_rate_i(rebuild_rate_i),
      .req_kind_o    (),
      .req_slot_o    (),
      .ar_kind_o     (),
      .share_valid_i (share_valid_i),
      .share_i       (share_i),
      .cmd_tx_word_i (cmd_tx_word_i),
      .payload_o     (),
      .rd_en_o       (),
      .rd_slot_o     (),
      .rd_frame_o    (),
      .rd_data_i     (rd_data_i),
      .rd_ok_i       (rd_ok_i),
      .dec_valid_o   (),
      .dec_kind_o    (),
      .dec_tx_slot_o (),
      .dec_share_o   (),
      .dec_erase_o   (),
      .cmd_rx_valid_o(),
      .cmd_rx_kind_o (),
      .cmd_rx_slot_o (),
      .cmd_rx_word_o (),
      .cmd_rx_ok_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
