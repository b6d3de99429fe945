// Proof harness of the AXI front end: free requests and slots, results a fixed delay after each read.
module ldr_axi_fv
  import ldr_pkg::*;
#(
    parameter int unsigned RbufBeats = 9,
    parameter int unsigned BurstSlots = 4,
    parameter int unsigned MaxBurstBeats = 4,
    parameter int unsigned ResultDelay = 3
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

  // RESET
  // The harness alone uses an initial value, to hold reset in the first cycle.
  /* verilator lint_off PROCASSINIT */
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // BURST LENGTHS
  // The package rule passes bursts of up to 16 beats, so the lengths from MaxBurstBeats + 1 to 16
  // are left out. Longer bursts stay in as error bursts.
  always_comb begin
    assume ((arlen_i < 8'(MaxBurstBeats)) || (arlen_i >= 8'(ldr_pkg::MaxBurstBeats)));
  end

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
  logic [ResultDelay-1:0] due_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      due_q <= '0;
    end else if (active_i) begin
      due_q <= {due_q[ResultDelay-2:0], rd_valid};
    end
  end

  logic res_valid;
  cw_status_e [NumCodewords-1:0] res_status;
  assign res_valid = due_q[ResultDelay-1];
  for (genvar j = 0; j < NumCodewords; j++) begin : g_status
    assign res_status[j] = cw_status_e'(res_status_i[j]);
  end

  // RESULTS IN FLIGHT
  // Every ring entry of a share read or RMW read has its result on the way, with the slot
  // number 0 that the harness gives every request. The induction needs this stated, because
  // inactive cycles stall the ring and the delay line alike.
  localparam int unsigned RingW = $clog2(ResultDelay);
  logic due_ok;

  always_comb begin
    logic [RingW:0] index;
    ldr_axi_pkg::beat_kind_e kind;
    due_ok = 1'b1;
    for (int j = 0; j < ResultDelay; j++) begin
      index = (RingW + 1)'(u_wrap.u_axi.u_rd.ring_ptr_q) + (RingW + 1)'(ResultDelay - 1 - j);
      if (index >= (RingW + 1)'(ResultDelay)) begin
        index = index - (RingW + 1)'(ResultDelay);
      end
      kind = u_wrap.u_axi.u_rd.ring_kind_q[RingW'(index)];
      if (((kind == ldr_axi_pkg::BeatRead) || (kind == ldr_axi_pkg::BeatRmw)) &&
          (!due_q[j] || (u_wrap.u_axi.u_rd.ring_slot_q[RingW'(index)] != '0))) begin
        due_ok = 1'b0;
      end
    end
  end

  a_due :
  assert property (@(posedge clk_i) !rst_n_q || due_ok);

  // TURNOVER COVER
  // The R buffer fills under backpressure and its write pointer comes back to entry 0, then a
  // flush empties the front end and a new read is answered.
  localparam int unsigned CreditW = $clog2(RbufBeats + 1);
  logic rvalid;
  logic full_seen_q;
  logic lap_seen_q;
  logic turnover_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      full_seen_q <= 1'b0;
      lap_seen_q  <= 1'b0;
      turnover_q  <= 1'b0;
    end else if (active_i) begin
      if ((u_wrap.u_axi.u_rd.rbuf_count_q == CreditW'(RbufBeats)) && !rready_i) begin
        full_seen_q <= 1'b1;
      end
      if (u_wrap.u_axi.u_rd.result_beat && (u_wrap.u_axi.u_rd.rbuf_wr_q == '0) &&
          (u_wrap.u_axi.u_rd.rbuf_count_q != '0)) begin
        lap_seen_q <= 1'b1;
      end
      if (full_seen_q && lap_seen_q && flush_i) begin
        turnover_q <= 1'b1;
      end
    end
  end

  c_turnover :
  cover property (@(posedge clk_i) turnover_q && active_i && rvalid && rready_i);

  /* verilator lint_off PINCONNECTEMPTY */
  ldr_axi_wrap #(
      .IdW          (1),
      .RbufBeats    (RbufBeats),
      .BurstSlots   (BurstSlots),
      .MaxBurstBeats(MaxBurstBeats),
      .ResultDelay  (ResultDelay)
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
      .rvalid_o      (rvalid),
      .rready_i      (rready_i),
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
