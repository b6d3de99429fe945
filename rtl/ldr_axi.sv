// AXI4 target of the shared memory, with slot-timed reads and RMW partial writes.
module ldr_axi
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned IdW = 4,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RbufBeats = ldr_pkg::RbufBeats,
    parameter int unsigned BurstSlots = ldr_axi_pkg::BurstSlots,
    parameter int unsigned MaxBurstBeats = ldr_pkg::MaxBurstBeats,
    parameter int unsigned ResultDelay = ldr_axi_pkg::ResultDelay
    /* verilator lint_on VARHIDDEN */
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             flush_i,       // restart, one active cycle in slot 0

    ldr_time_if.dst        tbase,
    ldr_sched_if.dst       sched,
    ldr_axi_if.target      axi,
    ldr_shreq_if.requester shreq,
    ldr_res_if.dst         res,
    ldr_slot_if.group      slot
);

  logic                        res_uncorr;
  logic                        rmw_valid;
  logic                        rmw_valid_next;
  logic                        rmw_multi_next;
  word_addr_t                  rmw_addr;
  word_addr_t                  rmw_addr_next;
  logic       [WordIndexW-1:0] rmw_index;
  logic                        rmw_pop;
  logic                        rmw_done;
  logic       [WordIndexW-1:0] rmw_done_index;
  logic                        rmw_done_fail;

  // DECODE STATUS
  always_comb begin
    res_uncorr = 1'b0;
    for (int j = 0; j < NumCodewords; j++) begin
      if (res.status[j] == CwUncorr) begin
        res_uncorr = 1'b1;
      end
    end
  end

  // READ FRONT END
  ldr_axi_rd #(
      .IdW          (IdW),
      .RbufBeats    (RbufBeats),
      .BurstSlots   (BurstSlots),
      .MaxBurstBeats(MaxBurstBeats),
      .ResultDelay  (ResultDelay)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (tbase.active),
      .started_i       (tbase.started),
      .flush_i         (flush_i),
      .ar_kind_i       (sched.ar_kind),
      .req_kind_i      (sched.req_kind),
      .req_slot_i      (sched.req_slot),
      .arid_i          (axi.arid),
      .araddr_i        (axi.araddr),
      .arlen_i         (axi.arlen),
      .arsize_i        (axi.arsize),
      .arburst_i       (axi.arburst),
      .arvalid_i       (axi.arvalid),
      .arready_o       (axi.arready),
      .rid_o           (axi.rid),
      .rdata_o         (axi.rdata),
      .rresp_o         (axi.rresp),
      .rlast_o         (axi.rlast),
      .rvalid_o        (axi.rvalid),
      .rready_i        (axi.rready),
      .rd_valid_o      (shreq.rd_valid),
      .rd_addr_o       (shreq.rd_addr),
      .res_valid_i     (res.valid),
      .res_kind_i      (res.kind),
      .res_tx_slot_i   (res.tx_slot),
      .res_data_i      (res.data),
      .res_uncorr_i    (res_uncorr),
      .rmw_valid_i     (rmw_valid),
      .rmw_hold_i      (slot.rmw_hold),
      .rmw_valid_next_i(rmw_valid_next),
      .rmw_multi_next_i(rmw_multi_next),
      .rmw_addr_i      (rmw_addr),
      .rmw_index_i     (rmw_index),
      .rmw_pop_o       (rmw_pop),
      .rmw_done_o      (rmw_done),
      .rmw_done_index_o(rmw_done_index),
      .rmw_done_fail_o (rmw_done_fail),
      .ar_wait_o       (slot.ar_wait),
      .ar_fire_o       (slot.ar_fire),
      .open_o          (slot.open),
      .open_next_o     (slot.open_next),
      .last_next_o     (slot.last_next)
  );

  // WRITE FRONT END
  ldr_axi_wr #(
      .IdW(IdW)
  ) u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .channel_id_i     (channel_id_i),
      .active_i         (tbase.active),
      .started_i        (tbase.started),
      .flush_i          (flush_i),
      .awid_i           (axi.awid),
      .awaddr_i         (axi.awaddr),
      .awlen_i          (axi.awlen),
      .awsize_i         (axi.awsize),
      .awburst_i        (axi.awburst),
      .awvalid_i        (axi.awvalid),
      .awready_o        (axi.awready),
      .wdata_i          (axi.wdata),
      .wstrb_i          (axi.wstrb),
      .wlast_i          (axi.wlast),
      .wvalid_i         (axi.wvalid),
      .wready_o         (axi.wready),
      .bid_o            (axi.bid),
      .bresp_o          (axi.bresp),
      .bvalid_o         (axi.bvalid),
      .bready_i         (axi.bready),
      .rmw_valid_o      (rmw_valid),
      .rmw_valid_next_o (rmw_valid_next),
      .rmw_multi_next_o (rmw_multi_next),
      .rmw_addr_o       (rmw_addr),
      .rmw_addr_next_o  (rmw_addr_next),
      .rmw_index_o      (rmw_index),
      .rmw_pop_i        (rmw_pop),
      .rmw_done_i       (rmw_done),
      .rmw_done_index_i (rmw_done_index),
      .rmw_done_data_i  (res.data),
      .rmw_done_uncorr_i(rmw_done_fail),
      .wr_valid_o       (shreq.wr_valid),
      .wr_ready_i       (shreq.wr_ready),
      .wr_addr_o        (shreq.wr_addr),
      .wr_share_o       (shreq.wr_share),
      .word_addr_o      (slot.word_addr),
      .word_flight_o    (slot.word_flight),
      .push_blocked_i   (slot.push_blocked)
  );

  // SLOT ARBITRATION
  assign slot.rmw_next = rmw_valid_next;
  assign slot.rmw_addr = rmw_addr;
  assign slot.rmw_addr_next = rmw_addr_next;

  // Processor writes are never write-backs, so no read stamp is kept.
  assign shreq.wr_writeback = 1'b0;
  assign shreq.wr_stamp = '0;
  assign shreq.rd_group = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read stamps matter only to scrub and rebuild write-backs.
  logic unused_stamp;
  assign unused_stamp = ^shreq.rd_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
