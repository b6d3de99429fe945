// Proof harness for the receive half: pointer steps, write address, guard and hand-over.
module ldr_link_rx_formal
  import ldr_pkg::*;
  import ldr_link_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             rx_valid_i,
    input logic [FlitW-1:0] rx_data_i,
    input logic [ PosW-1:0] release_pos_i
);

  logic                         wr_en;
  logic         [EbufAddrW-1:0] wr_addr;
  ebuf_entry_t                  wr_entry;
  logic         [     PosW-1:0] pos_next;
  logic                         marker_toggle;
  marker_hold_t                 marker_hold;
  logic                         in_sync;
  logic         [CrcCountW-1:0] crc_count_next;

  ldr_link_rx u_rx (
      .rx_clk_i        (clk_i),
      .rx_rst_ni       (rst_ni),
      .rx_valid_i      (rx_valid_i),
      .rx_data_i       (rx_data_i),
      .release_pos_i   (release_pos_i),
      .wr_en_o         (wr_en),
      .wr_addr_o       (wr_addr),
      .wr_entry_o      (wr_entry),
      .pos_next_o      (pos_next),
      .marker_toggle_o (marker_toggle),
      .marker_hold_o   (marker_hold),
      .in_sync_o       (in_sync),
      .crc_count_next_o(crc_count_next)
  );

  // HISTORY
  logic                         started_q = 1'b0;
  logic         [     PosW-1:0] pos_q;
  logic         [CrcCountW-1:0] crc_count_q;
  logic                         toggle_q;
  marker_hold_t                 hold_q;
  logic                         in_reset_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    in_reset_q  <= !rst_ni;
    pos_q       <= rst_ni ? pos_next : '0;
    crc_count_q <= rst_ni ? crc_count_next : '0;
    toggle_q    <= marker_toggle;
    hold_q      <= marker_hold;
  end

  logic [PosW-1:0] pos_step;
  logic [PosW-1:0] write_ahead;
  logic [CrcCountW-1:0] crc_step;
  logic [PosW-1:0] gray_now;
  logic [PosW-1:0] gray_before;

  assign pos_step = pos_next - pos_q;
  assign write_ahead = pos_next - release_pos_i;
  assign crc_step = crc_count_next - crc_count_q;
  assign gray_now = pos_next ^ (pos_next >> 1);
  assign gray_before = pos_q ^ (pos_q >> 1);

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      assume (!rst_ni);
    end else if (rst_ni && !in_reset_q) begin
      assert (pos_step <= PosW'(1));
      assert (!wr_en || (pos_step == PosW'(1) && wr_addr == pos_next[EbufAddrW-1:0]));
      assert (!wr_en || write_ahead < PosW'(GuardLimit));
      assert ($countones(gray_now ^ gray_before) <= 1);
      assert (crc_step <= CrcCountW'(1));
      assert (marker_hold == hold_q || marker_toggle != toggle_q);
      assert (u_rx.state_q != 2'd3);
      assert (!(wr_en && wr_entry.data_ok) || u_rx.flit_cosets_q[wr_entry.tag.slot[SlotCosetW-1:0]]);
    end
  end

endmodule
