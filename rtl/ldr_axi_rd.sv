// AXI read front end: AR gating, processor-slot issue, result ring and R buffer.
module ldr_axi_rd
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned IdW = 4,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RbufBeats = ldr_pkg::RbufBeats,
    parameter int unsigned BurstSlots = ldr_axi_pkg::BurstSlots,
    parameter int unsigned MaxBurstBeats = ldr_pkg::MaxBurstBeats,
    parameter int unsigned ResultDelay = ldr_axi_pkg::ResultDelay
) (
    input logic clk_i,
    input logic rst_ni,

    // TIME BASE AND SCHEDULE
    input logic                   active_i,
    input logic                   started_i,
    input logic                   flush_i,
    input slot_kind_e             ar_kind_i,
    input slot_kind_e             req_kind_i,
    input logic       [SlotW-1:0] req_slot_i,

    // AR CHANNEL
    input  logic [     IdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [    LenW-1:0] arlen_i,
    input  logic [   SizeW-1:0] arsize_i,
    input  logic [  BurstW-1:0] arburst_i,
    input  logic                arvalid_i,
    output logic                arready_o,

    // R CHANNEL
    output logic [  IdW-1:0] rid_o,
    output logic [DataW-1:0] rdata_o,
    output logic [      1:0] rresp_o,
    output logic             rlast_o,
    output logic             rvalid_o,
    input  logic             rready_i,

    // SHARE READ REQUEST
    output logic       rd_valid_o,
    output word_addr_t rd_addr_o,

    // DECODED WORD
    input logic                   res_valid_i,
    input slot_kind_e             res_kind_i,
    input logic       [SlotW-1:0] res_tx_slot_i,
    input logic       [DataW-1:0] res_data_i,
    input logic                   res_uncorr_i,

    // RMW READS FROM THE WRITE FRONT END
    input  logic                        rmw_valid_i,
    input  logic                        rmw_hold_i,        // held back by another group's write
    input  logic                        rmw_valid_next_i,  // one or more waiting next cycle
    input  logic                        rmw_multi_next_i,  // two or more waiting next cycle
    input  word_addr_t                  rmw_addr_i,
    input  logic       [WordIndexW-1:0] rmw_index_i,
    output logic                        rmw_pop_o,
    output logic                        rmw_done_o,
    output logic       [WordIndexW-1:0] rmw_done_index_o,
    output logic                        rmw_done_fail_o,

    // SLOT ARBITRATION
    output logic ar_wait_o,
    output logic ar_fire_o,
    output logic open_o,
    output logic open_next_o,
    output logic last_next_o
);

  // SIZES
  // The sizes hide their package values on purpose, so that a proof can build a smaller copy.
  localparam int unsigned BeatW = $clog2(MaxBurstBeats);
  localparam int unsigned RingW = $clog2(ResultDelay);
  localparam int unsigned CreditW = $clog2(RbufBeats + 1);
  localparam int unsigned RbufPtrW = $clog2(RbufBeats);
  localparam int unsigned BurstPtrW = $clog2(BurstSlots);
  /* verilator lint_on VARHIDDEN */

  // With RREADY high an AR handshake finds up to ReadLatency credits in use, and it asks for
  // room for the longest burst on top.
  if (RbufBeats < ResultDelay + ArToReq + 1 + MaxBurstBeats) begin : g_bad_rbuf
    $fatal(1, "R buffer smaller than the read latency plus the longest burst");
  end

  // BURST BEING ISSUED
  logic cur_valid_q;
  logic [AxiAddrW-1:0] cur_addr_q;
  logic [BeatW-1:0] cur_left_q;  // beats after the next one
  logic [SizeW-1:0] cur_size_q;
  logic cur_error_q;
  logic cur_valid_d;
  logic [BeatW-1:0] cur_left_d;

  logic issue_slot;
  logic issue_beat;
  logic issue_rmw;

  // AR GATING
  logic ar_error;
  logic [CreditW-1:0] ar_credits;
  logic [CreditW-1:0] credit_used_q;
  logic [CreditW-1:0] credit_used_d;
  logic room_q;  // a slot, 16 credits and no error burst
  logic room_d;
  logic clear_q;  // nothing waits, whatever the next slot
  logic clear_issue_q;  // nothing waits if the next slot issues
  logic ar_fire;

  // RESULT RING
  beat_kind_e ring_kind_q[ResultDelay];
  logic [WordIndexW-1:0] ring_index_q[ResultDelay];
  logic [SlotW-1:0] ring_slot_q[ResultDelay];
  logic [RingW-1:0] ring_ptr_q;
  beat_kind_e ring_kind_in;
  beat_kind_e ring_kind;
  logic [SlotW-1:0] ring_slot;  // transmit slot of the result due now
  logic result_beat;
  logic result_match;
  logic result_fail;

  // R BUFFER
  logic [DataW-1:0] rbuf_data_q[RbufBeats];
  logic rbuf_error_q[RbufBeats];
  logic [RbufPtrW-1:0] rbuf_wr_q;
  logic [RbufPtrW-1:0] rbuf_rd_q;
  logic [CreditW-1:0] rbuf_count_q;

  // READ BURSTS IN ORDER
  logic [IdW-1:0] burst_id_q[BurstSlots];
  logic [LenW-1:0] burst_len_q[BurstSlots];
  logic burst_error_q[BurstSlots];
  logic [BurstPtrW-1:0] burst_wr_q;
  logic [BurstPtrW-1:0] burst_rd_q;
  logic [BurstPtrW:0] burst_count_q;
  logic [BurstPtrW:0] burst_count_d;
  logic error_busy_q;  // an error burst is not yet out
  logic error_busy_d;

  logic [LenW-1:0] beat_q;
  logic r_fire;
  logic entry_pop;
  logic burst_pop;

  // ISSUE
  // The open burst goes first, so an RMW read queued in the AR cycle waits behind it.
  assign issue_slot = active_i && !flush_i && (req_kind_i == SlotProc);
  assign issue_beat = issue_slot && cur_valid_q;
  assign issue_rmw = issue_slot && !cur_valid_q && rmw_valid_i && !rmw_hold_i;

  assign rd_valid_o = rst_ni && ((issue_beat && !cur_error_q) || issue_rmw);
  assign rd_addr_o = cur_valid_q ? cur_addr_q[AxiAddrW-1:WordOffsetW] : rmw_addr_i;
  assign rmw_pop_o = issue_rmw;

  // AR HANDSHAKE
  assign ar_error = burst_error(araddr_i[PageW-1:0], arlen_i, arsize_i, arburst_i);
  assign ar_credits = ar_error ? CreditW'(1) : CreditW'(arlen_i[BeatW-1:0]) + 1'b1;

  // ARREADY is taken from flops only. The unit's own part is registered a cycle ahead from
  // the next state, and the credit test asks for the longest burst whatever the request, so
  // no AXI input reaches ARREADY. The two queue flops cover both kinds of the next slot,
  // which is known only from the schedule flop in that cycle.
  assign arready_o = rst_ni && active_i && started_i && !flush_i && (ar_kind_i == SlotProc) &&
      room_q && (clear_q || ((req_kind_i == SlotProc) && clear_issue_q));
  assign ar_fire = arvalid_i && arready_o;

  // OPEN BURST
  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_left_d  = cur_left_q;
    if (active_i && flush_i) begin
      cur_valid_d = 1'b0;
    end else if (active_i && ar_fire) begin
      cur_valid_d = 1'b1;
      cur_left_d  = ar_error ? '0 : arlen_i[BeatW-1:0];
    end else if (issue_beat) begin
      cur_valid_d = (cur_left_q != '0);
      cur_left_d  = cur_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= cur_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_left_q <= cur_left_d;
    if (active_i) begin
      if (ar_fire) begin
        cur_addr_q  <= araddr_i;
        cur_size_q  <= arsize_i;
        cur_error_q <= ar_error;
      end else if (issue_beat) begin
        cur_addr_q <= next_addr(cur_addr_q, cur_size_q);
      end
    end
  end

  // AR LOOKAHEAD
  assign room_d = (burst_count_d < (BurstPtrW + 1)'(BurstSlots)) &&
      (credit_used_d <= CreditW'(RbufBeats - MaxBurstBeats)) && !error_busy_d;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      room_q        <= 1'b1;
      clear_q       <= 1'b1;
      clear_issue_q <= 1'b1;
    end else begin
      room_q <= room_d;
      clear_q <= !cur_valid_d && !rmw_valid_next_i;
      clear_issue_q <= (!cur_valid_d || (cur_left_d == '0)) &&
          (!rmw_valid_next_i || (!rmw_multi_next_i && !cur_valid_d));
    end
  end

  // SLOT ARBITRATION
  assign ar_wait_o = arvalid_i && !ar_fire && room_d;
  assign ar_fire_o = ar_fire;
  assign open_o = cur_valid_q;
  assign open_next_o = cur_valid_d;
  assign last_next_o = (cur_left_d == '0);

  // RESULT RING
  // Every slot writes the entry it reads, so a result is due exactly ResultDelay slots later.
  always_comb begin
    ring_kind_in = BeatNone;
    if (issue_beat) begin
      ring_kind_in = cur_error_q ? BeatError : BeatRead;
    end else if (issue_rmw) begin
      ring_kind_in = BeatRmw;
    end
  end

  assign ring_kind = ring_kind_q[ring_ptr_q];
  assign ring_slot = ring_slot_q[ring_ptr_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_ptr_q <= '0;
      for (int i = 0; i < ResultDelay; i++) begin
        ring_kind_q[i] <= BeatNone;
      end
    end else if (active_i) begin
      ring_kind_q[ring_ptr_q] <= ring_kind_in;
      ring_ptr_q <= (ring_ptr_q == RingW'(ResultDelay - 1)) ? '0 : ring_ptr_q + 1'b1;
      // Restart: read results still in flight are forgotten, RMW reads run to the end.
      if (flush_i) begin
        for (int i = 0; i < ResultDelay; i++) begin
          if (ring_kind_q[i] != BeatRmw) begin
            ring_kind_q[i] <= BeatNone;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      ring_index_q[ring_ptr_q] <= rmw_index_i;
      ring_slot_q[ring_ptr_q]  <= req_slot_i;
    end
  end

  // A result from the wrong slot is treated as uncorrectable rather than trusted.
  assign result_match = res_valid_i && (res_kind_i == SlotProc) && (res_tx_slot_i == ring_slot);
  assign result_fail = res_uncorr_i || !result_match;

  assign result_beat = active_i && ((ring_kind == BeatRead) || (ring_kind == BeatError));
  assign rmw_done_fail_o = result_fail;
  assign rmw_done_o = active_i && (ring_kind == BeatRmw);
  assign rmw_done_index_o = ring_index_q[ring_ptr_q];

  // R BUFFER
  always_ff @(posedge clk_i) begin
    if (result_beat) begin
      rbuf_data_q[rbuf_wr_q]  <= ((ring_kind == BeatRead) && !result_fail) ? res_data_i : '0;
      rbuf_error_q[rbuf_wr_q] <= (ring_kind == BeatError) || result_fail;
    end
  end

  assign r_fire = active_i && rvalid_o && rready_i;
  assign entry_pop = r_fire && (!burst_error_q[burst_rd_q] || rlast_o);
  assign burst_pop = r_fire && rlast_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rbuf_wr_q <= '0;
      rbuf_rd_q <= '0;
      rbuf_count_q <= '0;
    end else if (active_i && flush_i) begin
      rbuf_wr_q <= '0;
      rbuf_rd_q <= '0;
      rbuf_count_q <= '0;
    end else if (active_i) begin
      if (result_beat) begin
        rbuf_wr_q <= (rbuf_wr_q == RbufPtrW'(RbufBeats - 1)) ? '0 : rbuf_wr_q + 1'b1;
      end
      if (entry_pop) begin
        rbuf_rd_q <= (rbuf_rd_q == RbufPtrW'(RbufBeats - 1)) ? '0 : rbuf_rd_q + 1'b1;
      end
      rbuf_count_q <= rbuf_count_q + CreditW'(result_beat) - CreditW'(entry_pop);
    end
  end

  // CREDITS
  always_comb begin
    credit_used_d = credit_used_q;
    if (active_i && flush_i) begin
      credit_used_d = '0;
    end else if (active_i) begin
      credit_used_d = credit_used_q + (ar_fire ? ar_credits : '0) - CreditW'(entry_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_used_q <= '0;
    end else begin
      credit_used_q <= credit_used_d;
    end
  end

  // BURST ORDER
  always_ff @(posedge clk_i) begin
    if (active_i && ar_fire) begin
      burst_id_q[burst_wr_q]    <= arid_i;
      burst_len_q[burst_wr_q]   <= arlen_i;
      burst_error_q[burst_wr_q] <= ar_error;
    end
  end

  always_comb begin
    burst_count_d = burst_count_q;
    error_busy_d  = error_busy_q;
    if (active_i && flush_i) begin
      burst_count_d = '0;
      error_busy_d  = 1'b0;
    end else if (active_i) begin
      burst_count_d = burst_count_q + (BurstPtrW + 1)'(ar_fire) - (BurstPtrW + 1)'(burst_pop);
      if (ar_fire && ar_error) begin
        error_busy_d = 1'b1;
      end else if (burst_pop && burst_error_q[burst_rd_q]) begin
        error_busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_count_q <= '0;
      error_busy_q  <= 1'b0;
    end else begin
      burst_count_q <= burst_count_d;
      error_busy_q  <= error_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      beat_q <= '0;
    end else if (active_i && flush_i) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      beat_q <= '0;
    end else if (active_i) begin
      if (ar_fire) begin
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (burst_pop) begin
        burst_rd_q <= burst_rd_q + 1'b1;
      end
      if (r_fire) begin
        beat_q <= rlast_o ? '0 : beat_q + 1'b1;
      end
    end
  end

  // R CHANNEL
  // An error burst has one buffer entry, and the output repeats it for every beat.
  // The cluster is in reset from the flush slot, so RVALID may fall without a handshake.
  assign rvalid_o = rst_ni && !flush_i && (rbuf_count_q != '0);
  assign rid_o = burst_id_q[burst_rd_q];
  assign rdata_o = rbuf_data_q[rbuf_rd_q];
  assign rresp_o = rbuf_error_q[rbuf_rd_q] ? RespSlverr : RespOkay;
  assign rlast_o = (beat_q == burst_len_q[burst_rd_q]);

endmodule
