// Bound assertions of the link: buffer release, pointer crossings and marker hand-over.
module ldr_link_chk
  import ldr_pkg::*;
  import ldr_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rx_clk_i,
    input logic rx_rst_ni,

    // CORE SIDE
    input logic                          release_ok,
    input logic                          covered,
    input logic          [     PosW-1:0] written_count,
    input logic          [     PosW-1:0] rd_pos,
    input logic          [EbufAddrW-1:0] rd_addr,
    input logic          [     PosW-1:0] release_pos_q,
    input logic          [     PosW-1:0] release_next,
    input logic                          arrive,
    input ctrl_payload_t                 marker_fields,
    input logic                          marker_seen,
    input logic          [    FlitW-1:0] tx_data,

    // RECEIVE SIDE
    input logic                          wr_en,
    input logic         [ EbufAddrW-1:0] wr_addr,
    input ebuf_entry_t                   wr_entry,
    input logic         [SlotCosets-1:0] flit_cosets,
    input logic         [      PosW-1:0] pos_q,
    input logic         [      PosW-1:0] pos_next,
    input logic         [      PosW-1:0] rx_release_pos,
    input logic                          marker_toggle,
    input marker_hold_t                  marker_hold,
    input align_state_e                  align_state,

    // GRAY REGISTERS
    input logic [     PosW-1:0] written_gray,
    input logic [CrcCountW-1:0] crc_gray,
    input logic [     PosW-1:0] release_gray
);

  // RELEASE
  a_release_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_ok |-> covered && PosW'(written_count - rd_pos) < PosW'(ReadWindow));

  a_release_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_addr == rd_pos[EbufAddrW-1:0]);

  // An entry the core trusts must have been written well over a core period earlier, so
  // the release never samples an entry on its write edge.
  realtime last_write[EbufDepth];
  realtime last_core_edge;
  realtime core_period;

  initial begin
    foreach (last_write[i]) last_write[i] = 0.0;
    last_core_edge = 0.0;
    core_period = 0.0;
  end

  always @(posedge rx_clk_i) begin
    if (wr_en) begin
      last_write[wr_addr] = $realtime;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && covered && core_period > 0.0) begin
      a_release_settled :
      assert ($realtime - last_write[rd_addr] >= 1.5 * core_period)
      else
        $error("entry %0d released %0t after its write", rd_addr, $realtime - last_write[rd_addr]);
    end
    core_period = $realtime - last_core_edge;
    last_core_edge = $realtime;
  end

  // BUFFER POINTERS
  a_pos_step :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni)
      PosW'(pos_next - pos_q) <= PosW'(1));

  a_write_at_pos :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni)
      wr_en |-> pos_next == PosW'(pos_q + 1'b1) && wr_addr == pos_next[EbufAddrW-1:0]);

  a_write_guard :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni)
      wr_en |-> PosW'(pos_next - rx_release_pos) < PosW'(GuardLimit));

  // Data is written only under the coset of the slot in its tag, so a slipped flit never
  // reaches the buffer as data.
  a_slot_coset :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni)
      wr_en && wr_entry.data_ok |-> flit_cosets[wr_entry.tag.slot[SlotCosetW-1:0]]);

  a_release_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PosW'(release_next - release_pos_q + 1'b1) <= PosW'(2));

  a_align_state :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni)
      align_state inside {AlignHunt, AlignPresync, AlignSync});

  // GRAY CODES
  a_written_gray :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni) $past(
      rx_rst_ni
  ) |-> $countones(
      written_gray ^ $past(written_gray)
  ) <= 1);

  a_crc_gray :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni) $past(
      rx_rst_ni
  ) |-> $countones(
      crc_gray ^ $past(crc_gray)
  ) <= 1);

  a_release_gray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> $countones(
      release_gray ^ $past(release_gray)
  ) <= 1);

  // TRANSMIT
  // Every core reset is followed by QuietFlits zero flits, so a peer loses alignment however
  // short the reset was.
  logic [QuietFlits:0] reset_seen_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= {reset_seen_q[QuietFlits-1:0], ~rst_ni};
  end

  a_quiet_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |reset_seen_q |-> tx_data == '0);

  // MARKER HAND-OVER
  a_arrive_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> $past(marker_seen));

  a_arrive_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |=> !arrive);

  a_fields_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$stable(
      marker_fields
  ) |-> arrive);

  a_hold_with_toggle :
  assert property (@(posedge rx_clk_i) disable iff (!rx_rst_ni) $past(
      rx_rst_ni
  ) && !$stable(
      marker_hold
  ) |-> !$stable(
      marker_toggle
  ));

endmodule

bind ldr_link ldr_link_chk u_link_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rx_clk_i      (rx_clk_i),
    .rx_rst_ni     (rx_rst_ni),
    .release_ok    (release_ok),
    .covered       (covered),
    .written_count (written_count),
    .rd_pos        (rd_pos),
    .rd_addr       (rd_addr),
    .release_pos_q (release_pos_q),
    .release_next  (release_next),
    .arrive        (arrive_q),
    .marker_fields (marker_q),
    .marker_seen   (rx_marker_hold.seen),
    .tx_data       (tx_data_o),
    .wr_en         (wr_en),
    .wr_addr       (wr_addr),
    .wr_entry      (wr_entry),
    .flit_cosets   (u_rx.flit_cosets_q),
    .pos_q         (u_rx.pos_q),
    .pos_next      (rx_pos_next),
    .rx_release_pos(rx_release_pos),
    .marker_toggle (rx_marker_toggle),
    .marker_hold   (rx_marker_hold),
    .align_state   (u_rx.state_q),
    .written_gray  (u_sync_written.src_gray_q),
    .crc_gray      (u_sync_crc.src_gray_q),
    .release_gray  (u_sync_release.src_gray_q)
);
