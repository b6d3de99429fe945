// Tier-2 manager port, landing buffer, pending-write buffer and zero fill of one channel.
module ldr_t2
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
#(
    parameter int unsigned T2WordsLog2 = T2WordAddrW,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MgrAddrW = ldr_t2_pkg::MgrAddrW,
    /* verilator lint_on VARHIDDEN */
    parameter logic [MgrAddrW-1:0] T2ShareBase = '0,
    parameter int unsigned T2FetchSlots = T2FetchSlotsFull,
    parameter int unsigned PwbLeaveSlots = PwbLeaveSlotsFull
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,  // restart, one active cycle in slot 0

    ldr_time_if.dst   tbase,
    ldr_t2ctl_if.dst  ctl,
    ldr_t2slot_if.t2  slot,
    ldr_t2fetch_if.t2 fetch,
    ldr_t2push_if.t2  proc_push,
    ldr_t2push_if.t2  wb_push,
    ldr_t2land_if.t2  land,
    ldr_t2stat_if.t2  stat,

    // CONTROLLER MANAGER
    output logic [  MgrReadIdW-1:0] m_axi_awid_o,
    output logic [    MgrAddrW-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_awlock_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [    MgrDataW-1:0] m_axi_wdata_o,
    output logic [    MgrStrbW-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    input  logic [  MgrReadIdW-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    output logic [  MgrReadIdW-1:0] m_axi_arid_o,
    output logic [    MgrAddrW-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic                    m_axi_arlock_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    input  logic [  MgrReadIdW-1:0] m_axi_rid_i,
    input  logic [    MgrDataW-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o
);

  localparam int unsigned BlockW = T2WordsLog2 - T2BeatW;

  if (T2ShareBase % ShareBaseAlign != 0) begin : gen_bad_base
    $error("ldr_t2: T2ShareBase must be a multiple of 2048");
  end

  if (MgrAddrW < T2WordsLog2 + 2) begin : gen_bad_addr
    $error("ldr_t2: MgrAddrW too narrow for the share region");
  end

  // A landing beat that points at a request from its lookup is launched before the
  // request's physical place is reused, at least PwbLeaveSlots after it left.
  if (T2FetchSlots + 2 * MaxBurstBeats > PwbLeaveSlots) begin : gen_bad_leave
    $error("ldr_t2: PwbLeaveSlots too short for T2FetchSlots");
  end

  // SLOT STAMP
  logic [T2StampW-1:0] now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (tbase.active) begin
      now_q <= now_q + 1'b1;
    end
  end

  // READ SIDE
  logic [    PwbPlaces-1:0][       BlockW-1:0] block;
  logic [    PwbPlaces-1:0][MgrBlockWords-1:0] live;
  logic [              1:0]                    snoop_valid;
  logic [              1:0][  T2WordsLog2-1:0] snoop_word;
  logic [              1:0][    PwbPlaceW-1:0] snoop_phys;
  logic                                        ovr_valid;
  logic [    PwbPlaceW-1:0]                    ovr_phys;
  logic [      T2BeatW-1:0]                    ovr_offset;
  logic [     MgrDataW-1:0]                    ovr_data;
  logic [MgrReadCountW-1:0]                    rd_outstanding;
  logic                                        rd_waiting;
  logic                                        rd_stray;
  logic                                        wr_stray;
  logic                                        arvalid;
  logic                                        awvalid;
  logic                                        wvalid;

  ldr_t2_rd #(
      .T2WordsLog2 (T2WordsLog2),
      .MgrAddrW    (MgrAddrW),
      .T2ShareBase (T2ShareBase),
      .T2FetchSlots(T2FetchSlots)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (tbase.active),
      .now_i           (now_q),
      .flush_i         (flush_i),
      .open_i          (ctl.open),
      .slot            (slot),
      .fetch           (fetch),
      .land            (land),
      .block_i         (block),
      .live_i          (live),
      .snoop_valid_i   (snoop_valid),
      .snoop_word_i    (snoop_word),
      .snoop_phys_i    (snoop_phys),
      .ovr_valid_o     (ovr_valid),
      .ovr_phys_o      (ovr_phys),
      .ovr_offset_o    (ovr_offset),
      .ovr_data_i      (ovr_data),
      .rd_outstanding_o(rd_outstanding),
      .rd_waiting_o    (rd_waiting),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i & rst_ni),
      .late_share_o    (stat.late_share),
      .late_data_o     (stat.late_data),
      .stray_o         (rd_stray),
      .read_error_o    (stat.read_error)
  );

  // WRITE SIDE
  ldr_t2_wr #(
      .T2WordsLog2  (T2WordsLog2),
      .MgrAddrW     (MgrAddrW),
      .T2ShareBase  (T2ShareBase),
      .PwbLeaveSlots(PwbLeaveSlots)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (tbase.active),
      .now_i           (now_q),
      .proc_push       (proc_push),
      .wb_push         (wb_push),
      .block_o         (block),
      .live_o          (live),
      .snoop_valid_o   (snoop_valid),
      .snoop_word_o    (snoop_word),
      .snoop_phys_o    (snoop_phys),
      .ovr_valid_i     (ovr_valid),
      .ovr_phys_i      (ovr_phys),
      .ovr_offset_i    (ovr_offset),
      .ovr_data_o      (ovr_data),
      .rd_outstanding_i(rd_outstanding),
      .rd_waiting_i    (rd_waiting),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i & rst_ni),
      .filled_o        (stat.filled),
      .fill_progress_o (stat.fill_progress),
      .push_refused_o  (stat.push_refused),
      .wb_lost_o       (stat.wb_lost),
      .late_b_o        (stat.late_b),
      .write_error_o   (stat.write_error),
      .stray_o         (wr_stray)
  );

  assign stat.stray = rd_stray | wr_stray;

  // MANAGER CONSTANTS
  // Valid and ready outputs are low from the first cycle of a reset.
  assign m_axi_awsize_o = 3'($clog2(ShareBytes));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awvalid_o = awvalid & rst_ni;
  assign m_axi_wvalid_o = wvalid & rst_ni;
  assign m_axi_bready_o = rst_ni;
  assign m_axi_arsize_o = 3'($clog2(ShareBytes));
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_arvalid_o = arvalid;
  assign m_axi_rready_o = rst_ni;

  // Settings and holders are used by the units around this one.
  logic unused_ctl;
  assign unused_ctl = ^{ctl.holders, ctl.pass_tier2, ctl.settings, tbase.slot, tbase.frame,
                        tbase.frame_edge, tbase.running, tbase.started, tbase.tx_ctrl,
                        tbase.tx_state, tbase.tx_subframe};

endmodule
