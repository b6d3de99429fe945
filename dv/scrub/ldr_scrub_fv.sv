// Proof harness of the scrubber with free slot kinds, results and write-queue backpressure.
module ldr_scrub_fv
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = MinFrameCycles,
    parameter int unsigned WordsLog2 = 2,
    parameter int unsigned Latency = 3  // request to result, shorter than in the chip
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic       [       ChanW-1:0] channel_id_i,
    input logic                          active_i,
    input logic       [   FrameNumW-1:0] frame_i,
    input slot_kind_e                    req_kind_i,
    input slot_kind_e                    ar_kind_i,
    input logic                          scrub_en_i,
    input logic       [             1:0] scrub_period_i,
    input logic       [       DataW-1:0] res_data_i,
    input cw_status_e [NumCodewords-1:0] res_status_i,
    input logic       [             1:0] wr_ready_i,
    input logic                          start_i
);

  localparam int unsigned BlockPeriod = FrameCycles / ScrubBlocks;

  logic              first_q = 1'b1;
  logic [       2:0] count_q;  // slot numbers repeat every eight, more than the reads in flight
  logic [ SlotW-1:0] slot_q;
  logic [StampW-1:0] stamp_q;

  // Transmit slots count up by one per active cycle, as in a frame.
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      count_q <= '0;
      stamp_q <= '0;
    end else if (active_i) begin
      count_q <= count_q + 1'b1;
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign slot_q = SlotW'(BlockPeriod - 8) + SlotW'(count_q);

  // RESULT LINE
  // Every share slot returns a result of its own kind and slot Latency active cycles later.
  slot_kind_e             line_kind_q [Latency];
  logic       [SlotW-1:0] line_slot_q [Latency];
  logic                   line_valid_q[Latency];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < Latency; i++) begin
        line_valid_q[i] <= 1'b0;
        line_kind_q[i]  <= SlotMarker;
        line_slot_q[i]  <= '0;
      end
    end else if (active_i) begin
      line_valid_q[0] <= req_kind_i inside {SlotProc, SlotScrub, SlotRebuild};
      line_kind_q[0]  <= req_kind_i;
      line_slot_q[0]  <= slot_q;
      for (int i = 1; i < Latency; i++) begin
        line_valid_q[i] <= line_valid_q[i-1];
        line_kind_q[i]  <= line_kind_q[i-1];
        line_slot_q[i]  <= line_slot_q[i-1];
      end
    end
  end

  logic [1:0] rd_valid;
  logic [1:0] wr_valid;
  logic       busy;
  logic       done;
  logic       error;
  logic [7:0] progress;

  ldr_scrub_wrap #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) u_wrap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .channel_id_i  (channel_id_i),
      .active_i      (active_i),
      .frame_i       (frame_i),
      .req_kind_i    (req_kind_i),
      .ar_kind_i     (ar_kind_i),
      .req_slot_i    (slot_q),
      .scrub_en_i    (scrub_en_i),
      .scrub_period_i(scrub_period_i),
      .res_valid_i   (line_valid_q[Latency-1]),
      .res_kind_i    (line_kind_q[Latency-1]),
      .res_tx_slot_i (line_slot_q[Latency-1]),
      .res_data_i    (res_data_i),
      .res_status_i  (res_status_i),
      .rd_stamp_i    (stamp_q),
      .wr_ready_i    (wr_ready_i),
      .rd_valid_o    (rd_valid),
      .rd_addr_o     (),
      .wr_valid_o    (wr_valid),
      .start_i       (start_i),
      .busy_o        (busy),
      .done_o        (done),
      .error_o       (error),
      .progress_o    (progress),
      .lost_o        (),
      .wb_lost_o     ()
  );

  // SCHEDULE LOOKAHEAD
  // ar_kind is the kind of the next request slot, and the frame number and the scrub
  // settings change only at a frame edge, which no scrub slot borders.
  slot_kind_e                 ar_kind_q;
  logic       [FrameNumW-1:0] frame_q;
  logic                       scrub_en_q;
  logic       [          1:0] scrub_period_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_kind_q <= SlotMarker;
    end else if (active_i) begin
      ar_kind_q      <= ar_kind_i;
      frame_q        <= frame_i;
      scrub_en_q     <= scrub_en_i;
      scrub_period_q <= scrub_period_i;
    end
  end

  // ASSUMPTIONS
  // Scrub kinds fall only on block positions, as in the schedule, and a start only in a slot
  // whose request slot is no rebuild slot.
  always @(posedge clk_i) begin
    assume (rst_ni == !first_q);
    assume (req_kind_i != SlotScrub || ((slot_q + SlotW'(8)) % SlotW'(BlockPeriod)) < SlotW'(4));
    assume (!rst_ni || req_kind_i == ar_kind_q);
    assume (!start_i || req_kind_i != SlotRebuild);
    assume (!rst_ni || ar_kind_q != SlotScrub ||
        (frame_i == frame_q && scrub_en_i == scrub_en_q && scrub_period_i == scrub_period_q));
  end

  logic unused_outputs;
  assign unused_outputs = ^{rd_valid, wr_valid, busy, done, error, progress};

endmodule
