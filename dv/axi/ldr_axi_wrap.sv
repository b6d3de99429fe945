// Flat-port wrapper of the AXI front end for the unit testbench, lint and proofs.
module ldr_axi_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned IdW = 4,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RbufBeats = ldr_pkg::RbufBeats,
    parameter int unsigned BurstSlots = ldr_pkg::MaxOutstandingReads,
    parameter int unsigned MaxBurstBeats = ldr_pkg::MaxBurstBeats,
    parameter int unsigned ResultDelay = ReadLatency - ArToReq - 1
    /* verilator lint_on VARHIDDEN */
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // TIME BASE AND SCHEDULE
    input logic                   active_i,
    input logic                   started_i,
    input logic                   flush_i,
    input slot_kind_e             ar_kind_i,
    input slot_kind_e             req_kind_i,
    input logic       [SlotW-1:0] req_slot_i,

    // AXI4
    input  logic [     IdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [   DataW-1:0] wdata_i,
    input  logic [   StrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [     IdW-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    input  logic [     IdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [     IdW-1:0] rid_o,
    output logic [   DataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i,

    // SHARE REQUESTS
    output logic                 rd_valid_o,
    output logic [WordAddrW-1:0] rd_addr_o,
    output logic                 wr_valid_o,
    input  logic                 wr_ready_i,
    output logic [WordAddrW-1:0] wr_addr_o,
    output logic [   ShareW-1:0] wr_share_o,
    output logic                 wr_writeback_o,

    // DECODED WORDS
    input logic                          res_valid_i,
    input slot_kind_e                    res_kind_i,
    input logic       [       SlotW-1:0] res_tx_slot_i,
    input logic       [       DataW-1:0] res_data_i,
    input cw_status_e [NumCodewords-1:0] res_status_i
);

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_axi_if #(.IdW(IdW)) axi ();
  ldr_shreq_if shreq ();
  ldr_res_if res ();
  ldr_slot_if slot ();

  assign tbase.active = active_i;
  assign tbase.started = started_i;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = started_i;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  assign sched.ar_kind = ar_kind_i;
  assign sched.req_kind = req_kind_i;
  assign sched.req_slot = req_slot_i;

  assign axi.awid = awid_i;
  assign axi.awaddr = awaddr_i;
  assign axi.awlen = awlen_i;
  assign axi.awsize = awsize_i;
  assign axi.awburst = awburst_i;
  assign axi.awvalid = awvalid_i;
  assign awready_o = axi.awready;
  assign axi.wdata = wdata_i;
  assign axi.wstrb = wstrb_i;
  assign axi.wlast = wlast_i;
  assign axi.wvalid = wvalid_i;
  assign wready_o = axi.wready;
  assign bid_o = axi.bid;
  assign bresp_o = axi.bresp;
  assign bvalid_o = axi.bvalid;
  assign axi.bready = bready_i;
  assign axi.arid = arid_i;
  assign axi.araddr = araddr_i;
  assign axi.arlen = arlen_i;
  assign axi.arsize = arsize_i;
  assign axi.arburst = arburst_i;
  assign axi.arvalid = arvalid_i;
  assign arready_o = axi.arready;
  assign rid_o = axi.rid;
  assign rdata_o = axi.rdata;
  assign rresp_o = axi.rresp;
  assign rlast_o = axi.rlast;
  assign rvalid_o = axi.rvalid;
  assign axi.rready = rready_i;

  assign rd_valid_o = shreq.rd_valid;
  assign rd_addr_o = shreq.rd_addr;
  assign shreq.rd_stamp = '0;
  assign wr_valid_o = shreq.wr_valid;
  assign shreq.wr_ready = wr_ready_i;
  assign wr_addr_o = shreq.wr_addr;
  assign wr_share_o = shreq.wr_share;
  assign wr_writeback_o = shreq.wr_writeback;

  assign res.valid = res_valid_i;
  assign res.kind = res_kind_i;
  assign res.tx_slot = res_tx_slot_i;
  assign res.data = res_data_i;
  assign res.status = res_status_i;
  assign res.bad_chan = '0;
  assign res.syndrome = '0;
  assign res.erase = '0;

  // A lone group owns every processor slot.
  assign slot.push_blocked = '0;
  assign slot.rmw_hold = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Fields that other units of the channel read.
  logic unused_fields;
  assign unused_fields = ^{
    tbase.slot,
    tbase.frame,
    tbase.frame_edge,
    tbase.running,
    tbase.tx_ctrl,
    tbase.tx_state,
    tbase.tx_subframe,
    shreq.wr_stamp,
    shreq.rd_group,
    slot.ar_wait,
    slot.ar_fire,
    slot.open,
    slot.open_next,
    slot.last_next,
    slot.rmw_next,
    slot.rmw_addr,
    slot.rmw_addr_next,
    slot.word_addr,
    slot.word_flight,
    res.bad_chan,
    res.syndrome,
    res.erase
  };
  /* verilator lint_on UNUSEDSIGNAL */

  ldr_axi #(
      .IdW          (IdW),
      .RbufBeats    (RbufBeats),
      .BurstSlots   (BurstSlots),
      .MaxBurstBeats(MaxBurstBeats),
      .ResultDelay  (ResultDelay)
  ) u_axi (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .flush_i     (flush_i),
      .tbase       (tbase),
      .sched       (sched),
      .axi         (axi),
      .shreq       (shreq),
      .res         (res),
      .slot        (slot)
  );

endmodule
