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

  logic head_match;
  logic flight_late;

  // A result is ours when its kind and transmit slot match the oldest read. Fillers of
  // unused slots of the same kind are skipped this way.
  assign head_match = res_valid_i && (res_kind_i == Kind) && (flight_count_q != '0) &&
      (res_tx_slot_i == flight_slot_q[flight_rd_q]);
  assign match_o = active_i && head_match;

  // The ages are taken from a copy of the share stamp registered one cycle ahead, which
  // keeps the stamp input off the path to the loss count. The share stamp is reset with
  // this unit and advances by exactly one per active cycle, so the copy always equals it.
  logic [StampW-1:0] stamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= rd_stamp_i + StampW'(active_i);
    end
  end

  // A read that the share array did not take (zeroing pass) never returns a result, so its
  // entry is dropped once it is overdue to keep the later reads paired.
  assign flight_age = stamp_q - flight_stamp_q[flight_rd_q];
  assign flight_late = (flight_count_q != '0) && (flight_age > StampW'(ResultAge));
  assign expire = flight_late && active_i && !match_o;
  assign flight_pop = match_o || expire;
  assign match_uncorr_o = res_uncorr_i;
  assign match_last_o = flight_last_q[flight_rd_q];
  assign match_pass_o = flight_pass_q[flight_rd_q];

  always_ff @(posedge clk_i) begin
    if (flight_push) begin
      flight_addr_q[flight_wr_q] <= rd_addr_i;
      flight_slot_q[flight_wr_q] <= rd_slot_i;
      flight_last_q[flight_wr_q] <= rd_last_i;
    end
  end

  // The stamps are reset because the gates of the age compares pass an unknown stamp of an
  // empty slot into lost_o in a gate-level run, where the RTL masks it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_stamp_q <= '{default: '0};
    end else if (flight_push) begin
      flight_stamp_q[flight_wr_q] <= rd_stamp_i;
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
      queue_share_q[queue_wr_q] <= keep_share;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_stamp_q <= '{default: '0};
    end else if (queue_push) begin
      queue_stamp_q[queue_wr_q] <= keep_stamp_q;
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
  // The losses are formed from registers first and only then selected by the inputs, with
  // active_i last, because the count reaches the unit's output in the same cycle.
  logic       keep_lost;
  logic       pop_lost;
  logic       push_lost;
  logic [1:0] active_lost;

  assign queue_age = stamp_q - queue_stamp_q[queue_rd_q];
  assign keep_lost = keep_q && queue_full;
  assign pop_lost = wr_valid_o ? (queue_age >= StampW'(WindowSlots)) : keep_lost;
  assign push_lost = wr_ready_i ? pop_lost : keep_lost;
  assign active_lost = head_match ? 2'(push_lost) : 2'(flight_late) + 2'(push_lost);
  assign lost_o = active_i ? active_lost : 2'd0;

endmodule
