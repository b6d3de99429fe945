// Reads in flight and write-back queue of one scrub or rebuild requester.
module ldr_scrub_wb
  import ldr_pkg::*;
#(
    parameter slot_kind_e  Kind        = SlotScrub,
    parameter int unsigned WordsLog2   = WordAddrW,
    parameter int unsigned FlightSlots = 8,
    parameter int unsigned QueueSlots  = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             active_i,
    input logic [ChanW-1:0] channel_id_i,

    // READ ISSUED
    input logic                 rd_fire_i,
    input logic [WordsLog2-1:0] rd_addr_i,
    input logic [   StampW-1:0] rd_stamp_i,
    input logic [    SlotW-1:0] rd_slot_i,
    input logic                 rd_last_i,
    input logic                 forget_i,    // reads in flight no longer count for the pass

    // DECODED WORD
    input logic                   res_valid_i,
    input slot_kind_e             res_kind_i,
    input logic       [SlotW-1:0] res_tx_slot_i,
    input logic       [DataW-1:0] res_data_i,
    input logic                   res_uncorr_i,

    // RESULT OF THE OLDEST READ
    output logic match_o,
    output logic match_uncorr_o,
    output logic match_last_o,
    output logic match_pass_o,

    // WRITE-BACK PUSH
    output logic                 wr_valid_o,
    input  logic                 wr_ready_i,
    output logic [WordsLog2-1:0] wr_addr_o,
    output logic [   ShareW-1:0] wr_share_o,
    output logic [   StampW-1:0] wr_stamp_o,

    output logic [1:0] lost_o  // clean results whose write-back is lost this cycle
);

  localparam int unsigned FlightW = $clog2(FlightSlots);
  localparam int unsigned QueueW = $clog2(QueueSlots);
  localparam int unsigned WindowSlots = 64;  // age at which the share array drops a write-back
  localparam int unsigned ResultAge = ReadLatency - ArToReq - 1;  // request to res, in slots

  // READS IN FLIGHT
  logic [  WordsLog2-1:0] flight_addr_q                                      [FlightSlots];
  logic [     StampW-1:0] flight_stamp_q                                     [FlightSlots];
  logic [      SlotW-1:0] flight_slot_q                                      [FlightSlots];
  logic                   flight_last_q                                      [FlightSlots];
  logic [FlightSlots-1:0] flight_pass_q;  // read belongs to the current pass
  logic [    FlightW-1:0] flight_wr_q;
  logic [    FlightW-1:0] flight_rd_q;
  logic [      FlightW:0] flight_count_q;
  logic                   flight_push;
  logic                   flight_pop;
  logic                   expire;
  logic [     StampW-1:0] flight_age;

  assign flight_push = active_i && rd_fire_i;

  // A result is ours when its kind and transmit slot match the oldest read. Fillers of
  // unused slots of the same kind are skipped this way.
  assign match_o = active_i && res_valid_i && (res_kind_i == Kind) && (flight_count_q != '0) &&
      (res_tx_slot_i == flight_slot_q[flight_rd_q]);

  // A read that the share array did not take (zeroing pass) never returns a result, so its
  // entry is dropped once it is overdue to keep the later reads paired.
  assign flight_age = rd_stamp_i - flight_stamp_q[flight_rd_q];
  assign expire = active_i && (flight_count_q != '0) && !match_o &&
      (flight_age > StampW'(ResultAge));
  assign flight_pop = match_o || expire;
  assign match_uncorr_o = res_uncorr_i;
  assign match_last_o = flight_last_q[flight_rd_q];
  assign match_pass_o = flight_pass_q[flight_rd_q];

  always_ff @(posedge clk_i) begin
    if (flight_push) begin
      flight_addr_q[flight_wr_q]  <= rd_addr_i;
      flight_stamp_q[flight_wr_q] <= rd_stamp_i;
      flight_slot_q[flight_wr_q]  <= rd_slot_i;
      flight_last_q[flight_wr_q]  <= rd_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_pass_q <= '0;
    end else if (active_i) begin
      if (forget_i) begin
        flight_pass_q <= '0;
      end
      if (flight_push) begin
        flight_pass_q[flight_wr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_wr_q <= '0;
      flight_rd_q <= '0;
      flight_count_q <= '0;
    end else if (active_i) begin
      if (flight_push) begin
        flight_wr_q <= (flight_wr_q == FlightW'(FlightSlots - 1)) ? '0 : flight_wr_q + 1'b1;
      end
      if (flight_pop) begin
        flight_rd_q <= (flight_rd_q == FlightW'(FlightSlots - 1)) ? '0 : flight_rd_q + 1'b1;
      end
      flight_count_q <= flight_count_q + (FlightW + 1)'(flight_push) - (FlightW + 1)'(flight_pop);
    end
  end

  // RESULT STAGE
  logic                 keep_q;
  logic [WordsLog2-1:0] keep_addr_q;
  logic [   StampW-1:0] keep_stamp_q;
  logic [    DataW-1:0] keep_data_q;
  logic [   ShareW-1:0] keep_share;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      keep_q <= 1'b0;
    end else if (active_i) begin
      keep_q <= match_o && !res_uncorr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_o && !res_uncorr_i) begin
      keep_addr_q  <= flight_addr_q[flight_rd_q];
      keep_stamp_q <= flight_stamp_q[flight_rd_q];
      keep_data_q  <= res_data_i;
    end
  end

  ldr_enc u_enc (
      .data_i      (keep_data_q),
      .channel_id_i(channel_id_i),
      .share_o     (keep_share),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the local share is written back.
      .shares_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // WRITE-BACK QUEUE
  logic [WordsLog2-1:0] queue_addr_q  [QueueSlots];
  logic [   StampW-1:0] queue_stamp_q [QueueSlots];
  logic [   ShareW-1:0] queue_share_q [QueueSlots];
  logic [   QueueW-1:0] queue_wr_q;
  logic [   QueueW-1:0] queue_rd_q;
  logic [     QueueW:0] queue_count_q;
  logic                 queue_full;
  logic                 queue_push;
  logic                 queue_pop;
  logic [   StampW-1:0] queue_age;

  assign queue_full = (queue_count_q == (QueueW + 1)'(QueueSlots));
  assign queue_pop  = active_i && wr_valid_o && wr_ready_i;
  assign queue_push = active_i && keep_q && (!queue_full || queue_pop);

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_addr_q[queue_wr_q]  <= keep_addr_q;
      queue_stamp_q[queue_wr_q] <= keep_stamp_q;
      queue_share_q[queue_wr_q] <= keep_share;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else if (active_i) begin
      if (queue_push) begin
        queue_wr_q <= (queue_wr_q == QueueW'(QueueSlots - 1)) ? '0 : queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= (queue_rd_q == QueueW'(QueueSlots - 1)) ? '0 : queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueW + 1)'(queue_push) - (QueueW + 1)'(queue_pop);
    end
  end

  assign wr_valid_o = rst_ni && (queue_count_q != '0);
  assign wr_addr_o  = queue_addr_q[queue_rd_q];
  assign wr_share_o = queue_share_q[queue_rd_q];
  assign wr_stamp_o = queue_stamp_q[queue_rd_q];

  // LOST WRITE-BACKS
  // A full queue, a push past the drop window or a read with no result leaves the word
  // unrepaired. An overdue read and a lost push are two words and can meet in one cycle.
  logic lost_push;

  assign queue_age = rd_stamp_i - queue_stamp_q[queue_rd_q];
  assign lost_push = (active_i && keep_q && queue_full && !queue_pop) ||
      (queue_pop && (queue_age >= StampW'(WindowSlots)));
  assign lost_o = 2'(expire) + 2'(lost_push);

endmodule
