// Proof harness of the AXI front end: free requests and slots, results a fixed delay after each read.
module ldr_axi_fv
  import ldr_pkg::*;
#(
    parameter bit RreadyHigh = 1'b0
) (
    input logic clk_i,

    input logic active_i,
    input logic started_i,
    input logic flush_i,
    input logic ar_proc_i,  // transmit slot ArToTx ahead is a processor slot
    input logic awid_i,
    input logic [4:0] awaddr_i,  // four words, to keep the proof small
    input logic [1:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic awvalid_i,
    input logic [DataW-1:0] wdata_i,
    input logic [StrbW-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    input logic bready_i,
    input logic arid_i,
    input logic [11:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic arvalid_i,
    input logic rready_i,
    input logic wr_ready_i,
    input logic [DataW-1:0] res_data_i,
    input logic [NumCodewords-1:0][1:0] res_status_i
);

  localparam int unsigned ResultSlots = ReadLatency - ArToReq - 1;

  // RESET
  // The harness alone uses an initial value, to hold reset in the first cycle.
  /* verilator lint_off PROCASSINIT */
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // SCHEDULE
  // The request kind of a slot is the AR kind of the slot before it.
  logic req_proc_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      req_proc_q <= 1'b0;
    end else if (active_i) begin
      req_proc_q <= ar_proc_i;
    end
  end

  // EXCHANGE AND DECODER
  logic                   rd_valid;
  logic [ResultSlots-1:0] due_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      due_q <= '0;
    end else if (active_i) begin
      due_q <= {due_q[ResultSlots-2:0], rd_valid};
    end
  end

  logic res_valid;
  cw_status_e [NumCodewords-1:0] res_status;
  assign res_valid = due_q[ResultSlots-1];
  for (genvar j = 0; j < NumCodewords; j++) begin : g_status
    assign res_status[j] = cw_status_e'(res_status_i[j]);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ldr_axi_wrap #(
      .IdW(1)
  ) u_wrap (
      .clk_i         (clk_i),
      .rst_ni        (rst_n_q),
      .channel_id_i  (2'd2),
      .active_i      (active_i),
      .started_i     (started_i),
      .flush_i       (flush_i),
      .ar_kind_i     (ar_proc_i ? SlotProc : SlotScrub),
      .req_kind_i    (req_proc_q ? SlotProc : SlotScrub),
      .req_slot_i    ('0),
      .awid_i        (awid_i),
      .awaddr_i      ({17'h0, awaddr_i}),
      .awlen_i       ({6'h0, awlen_i}),
      .awsize_i      (awsize_i),
      .awburst_i     (awburst_i),
      .awvalid_i     (awvalid_i),
      .awready_o     (),
      .wdata_i       (wdata_i),
      .wstrb_i       (wstrb_i),
      .wlast_i       (wlast_i),
      .wvalid_i      (wvalid_i),
      .wready_o      (),
      .bid_o         (),
      .bresp_o       (),
      .bvalid_o      (),
      .bready_i      (bready_i),
      .arid_i        (arid_i),
      .araddr_i      ({10'h0, araddr_i}),
      .arlen_i       (arlen_i),
      .arsize_i      (arsize_i),
      .arburst_i     (arburst_i),
      .arvalid_i     (arvalid_i),
      .arready_o     (),
      .rid_o         (),
      .rdata_o       (),
      .rresp_o       (),
      .rlast_o       (),
      .rvalid_o      (),
      .rready_i      (rready_i || RreadyHigh),
      .rd_valid_o    (rd_valid),
      .rd_addr_o     (),
      .wr_valid_o    (),
      .wr_ready_i    (wr_ready_i),
      .wr_addr_o     (),
      .wr_share_o    (),
      .wr_writeback_o(),
      .res_valid_i   (res_valid),
      .res_kind_i    (SlotProc),
      .res_tx_slot_i ('0),
      .res_data_i    (res_data_i),
      .res_status_i  (res_status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
