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

  // PORT LIST ONLY
  // The body follows. Every output is held low until then.
  assign slot.proc_room = 1'b0;
  assign fetch.stamp = '0;
  assign proc_push.ready = 1'b0;
  assign wb_push.ready = 1'b0;
  assign land.valid = 1'b0;
  assign land.void_share = 1'b0;
  assign land.data = '0;
  assign stat.filled = 1'b0;
  assign stat.fill_progress = '0;
  assign stat.late_share = 1'b0;
  assign stat.late_data = 1'b0;
  assign stat.stray = 1'b0;
  assign stat.late_b = 1'b0;
  assign stat.read_error = 1'b0;
  assign stat.write_error = 1'b0;
  assign stat.push_refused = 1'b0;
  assign stat.wb_lost = '0;

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awvalid_o = 1'b0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = 1'b0;
  assign m_axi_wvalid_o = 1'b0;
  assign m_axi_bready_o = 1'b0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arvalid_o = 1'b0;
  assign m_axi_rready_o = 1'b0;

endmodule
