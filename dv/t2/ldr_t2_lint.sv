// Flat-port wrapper of the tier-2 unit for lint.
module ldr_t2_lint
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
#(
    parameter int unsigned T2WordsLog2 = T2WordAddrW,
    parameter int unsigned T2FetchSlots = T2FetchSlotsFull,
    parameter int unsigned PwbLeaveSlots = PwbLeaveSlotsFull
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                 active_i,
    input logic [    SlotW-1:0] slot_i,
    input logic [FrameNumW-1:0] frame_i,

    input logic                     open_i,
    input logic [  NumChannels-1:0] holders_i,
    input logic                     pass_tier2_i,
    input t2_settings_t             settings_i,

    input  logic                           accept_i,
    input  t2_read_kind_e                  accept_kind_i,
    input  logic          [    GroupW-1:0] accept_group_i,
    input  t2_word_addr_t                  accept_addr_i,
    input  logic          [   T2BeatW-1:0] accept_last_beat_i,
    output logic                           proc_room_o,
    input  logic                           tx_beat_i,
    input  logic          [    GroupW-1:0] tx_group_i,

    input  logic                         fetch_valid_i,
    input  t2_read_kind_e                fetch_kind_i,
    input  t2_word_addr_t                fetch_addr_i,
    output logic          [T2StampW-1:0] fetch_stamp_o,

    input  logic                          proc_valid_i,
    output logic                          proc_ready_o,
    input  t2_word_addr_t                 proc_addr_i,
    input  logic          [  ShareW-1:0]  proc_share_i,
    input  logic                          wb_valid_i,
    output logic                          wb_ready_o,
    input  t2_word_addr_t                 wb_addr_i,
    input  logic          [  ShareW-1:0]  wb_share_i,
    input  logic                          wb_writeback_i,
    input  logic          [T2StampW-1:0]  wb_stamp_i,
    input  logic                          wb_rebuild_i,
    input  logic                          wb_skip_i,

    output logic              land_valid_o,
    output logic              land_void_o,
    output logic [ShareW-1:0] land_data_o,

    output logic       filled_o,
    output logic [7:0] fill_progress_o,
    output logic [9:0] events_o,

    output logic [MgrReadIdW-1:0] m_axi_awid_o,
    output logic [  MgrAddrW-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  MgrDataW-1:0] m_axi_wdata_o,
    output logic [  MgrStrbW-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [MgrReadIdW-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [MgrReadIdW-1:0] m_axi_arid_o,
    output logic [  MgrAddrW-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [MgrReadIdW-1:0] m_axi_rid_i,
    input  logic [  MgrDataW-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  ldr_time_if tbase ();
  ldr_t2ctl_if ctl ();
  ldr_t2slot_if slot ();
  ldr_t2fetch_if fetch ();
  ldr_t2push_if proc_push ();
  ldr_t2push_if wb_push ();
  ldr_t2land_if land ();
  ldr_t2stat_if stat ();

  // TIME BASE AND AGREED STATE
  assign tbase.active = active_i;
  assign tbase.slot = slot_i;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = active_i & (slot_i == '0);
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;
  assign ctl.open = open_i;
  assign ctl.holders = holders_i;
  assign ctl.pass_tier2 = pass_tier2_i;
  assign ctl.settings = settings_i;

  // READS
  assign slot.accept = accept_i;
  assign slot.kind = accept_kind_i;
  assign slot.group = accept_group_i;
  assign slot.addr = accept_addr_i;
  assign slot.last_beat = accept_last_beat_i;
  assign slot.tx_beat = tx_beat_i;
  assign slot.tx_group = tx_group_i;
  assign proc_room_o = slot.proc_room;
  assign fetch.valid = fetch_valid_i;
  assign fetch.kind = fetch_kind_i;
  assign fetch.addr = fetch_addr_i;
  assign fetch_stamp_o = fetch.stamp;

  // PUSHES
  assign proc_push.valid = proc_valid_i;
  assign proc_push.addr = proc_addr_i;
  assign proc_push.share = proc_share_i;
  assign proc_push.writeback = 1'b0;
  assign proc_push.stamp = '0;
  assign proc_push.rebuild = 1'b0;
  assign proc_push.skip = 1'b0;
  assign proc_ready_o = proc_push.ready;
  assign wb_push.valid = wb_valid_i;
  assign wb_push.addr = wb_addr_i;
  assign wb_push.share = wb_share_i;
  assign wb_push.writeback = wb_writeback_i;
  assign wb_push.stamp = wb_stamp_i;
  assign wb_push.rebuild = wb_rebuild_i;
  assign wb_push.skip = wb_skip_i;
  assign wb_ready_o = wb_push.ready;

  // RESULTS
  assign land_valid_o = land.valid;
  assign land_void_o = land.void_share;
  assign land_data_o = land.data;
  assign filled_o = stat.filled;
  assign fill_progress_o = stat.fill_progress;
  assign events_o = {
    stat.late_share,
    stat.late_data,
    stat.stray,
    stat.late_b,
    stat.read_error,
    stat.write_error,
    stat.push_refused,
    stat.wb_lost,
    1'b0
  };

  ldr_t2 #(
      .T2WordsLog2  (T2WordsLog2),
      .T2FetchSlots (T2FetchSlots),
      .PwbLeaveSlots(PwbLeaveSlots)
  ) u_t2 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .tbase          (tbase),
      .ctl            (ctl),
      .slot           (slot),
      .fetch          (fetch),
      .proc_push      (proc_push),
      .wb_push        (wb_push),
      .land           (land),
      .stat           (stat),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

endmodule
