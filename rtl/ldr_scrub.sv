// Block scrub and rebuild pass over the share array.
module ldr_scrub
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned WordsLog2   = WordAddrW
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                  [ChanW-1:0] channel_id_i,
          ldr_time_if.dst                    tbase,
          ldr_sched_if.dst                   sched,
          ldr_regcfg_if.dst                  regcfg,
          ldr_res_if.dst                     res,
          ldr_shreq_if.requester             scrub,
          ldr_shreq_if.requester             rebuild,
          ldr_rebuild_if.scrub               ctl
);

  localparam int unsigned BlockPeriod = FrameCycles / ScrubBlocks;
  localparam int unsigned BlockPeriodLog2 = $clog2(BlockPeriod);
  localparam int unsigned BlockLead = 8;  // block b starts at transmit slot (b + 1) * S - 8
  localparam int unsigned BlockW = $clog2(ScrubBlocks);
  localparam int unsigned IndexW = $clog2(ScrubBlockSlots);
  localparam int unsigned FrameWordsW = BlockW + IndexW;
  localparam int unsigned ScrubAddrW = FrameNumW + FrameWordsW;
  localparam int unsigned ProgressW = 8;
  localparam int unsigned ScrubFlight = 8;
  localparam int unsigned RebuildFlight = 16;
  localparam int unsigned QueueSlots = 8;

  typedef logic [WordsLog2-1:0] word_t;

  // The frame number is read one slot before the request slot, which must still lie in
  // the frame of the transmit slot.
  if (BlockPeriod != 2 ** BlockPeriodLog2 || BlockPeriod < 2 * BlockLead ||
      BlockLead <= ReqToTx + 1 || WordsLog2 > WordAddrW) begin : g_bad_size
    $error("ldr_scrub: unsupported FrameCycles or WordsLog2");
  end

  // DECODE STATUS
  logic res_uncorr;

  always_comb begin
    res_uncorr = 1'b0;
    for (int j = 0; j < NumCodewords; j++) begin
      if (res.status[j] == CwUncorr) begin
        res_uncorr = 1'b1;
      end
    end
  end

  // SCRUB ADDRESS
  // Both read requests are formed one active cycle ahead and leave from flops, so no path
  // runs from the schedule or the time base to the share array through this unit.
  // sched.ar_kind is the kind of the next request slot. Scrub slots never border a frame
  // edge, so the frame number and the settings of this cycle hold for the next one.
  localparam int unsigned FrameLog2 = $clog2(FrameCycles);

  logic  [     SlotW-1:0] next_slot;
  logic  [    BlockW-1:0] block;
  logic  [    IndexW-1:0] index;
  logic  [ FrameNumW-1:0] frame_pass;
  logic  [ScrubAddrW-1:0] scrub_wide;
  logic                   scrub_frame;
  logic                   scrub_next;
  logic                   scrub_valid_q;
  logic                   scrub_fire;
  word_t                  scrub_addr;
  word_t                  scrub_addr_q;

  assign next_slot = SlotW'(FrameLog2'(sched.req_slot + 1'b1));
  assign block = BlockW'((next_slot + SlotW'(BlockLead)) >> BlockPeriodLog2) - 1'b1;
  assign index = next_slot[IndexW-1:0];
  assign frame_pass = tbase.frame >> regcfg.scrub_period;
  assign scrub_wide = {frame_pass, block, index};
  assign scrub_addr = scrub_wide[WordsLog2-1:0];

  always_comb begin
    unique case (regcfg.scrub_period)
      2'd0: scrub_frame = 1'b1;
      2'd1: scrub_frame = (tbase.frame[0] == 1'b0);
      2'd2: scrub_frame = (tbase.frame[1:0] == 2'd0);
      default: scrub_frame = (tbase.frame[2:0] == 3'd0);
    endcase
  end

  // The scrub waits for the cluster start, because the share array takes no reads while it
  // is zeroed after a core reset.
  assign scrub_next = tbase.started && (sched.ar_kind == SlotScrub) && regcfg.scrub_en &&
      scrub_frame;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_valid_q <= 1'b0;
      scrub_addr_q  <= '0;
    end else if (tbase.active) begin
      scrub_valid_q <= scrub_next;
      scrub_addr_q  <= scrub_addr;
    end
  end

  assign scrub_fire = tbase.active && scrub_valid_q;

  assign scrub.rd_valid = rst_ni && scrub_valid_q;
  assign scrub.rd_addr = WordAddrW'(scrub_addr_q);
  assign scrub.rd_group = '0;

  // REBUILD POINTER
  // A start comes only in slot 0, whose request slot is never a rebuild slot.
  logic  busy_q;
  logic  issue_q;  // words left to request
  logic  issue_d;
  word_t pointer_q;
  word_t pointer_d;
  logic  pointer_last;
  logic  start;
  logic  rebuild_valid_q;
  logic  rebuild_fire;
  logic  error_q;
  logic  lost_q;
  logic  done_q;

  assign start = tbase.active && ctl.start;
  assign pointer_last = (pointer_q == '1);
  assign rebuild_fire = tbase.active && rebuild_valid_q;

  always_comb begin
    issue_d   = issue_q;
    pointer_d = pointer_q;
    if (start) begin
      issue_d   = 1'b1;
      pointer_d = '0;
    end else if (rebuild_fire) begin
      if (pointer_last) begin
        issue_d = 1'b0;
      end else begin
        pointer_d = pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_q         <= 1'b0;
      pointer_q       <= '0;
      rebuild_valid_q <= 1'b0;
    end else if (tbase.active) begin
      issue_q         <= issue_d;
      pointer_q       <= pointer_d;
      rebuild_valid_q <= issue_d && (sched.ar_kind == SlotRebuild);
    end
  end

  assign rebuild.rd_valid = rst_ni && rebuild_valid_q;
  assign rebuild.rd_addr  = WordAddrW'(pointer_q);
  assign rebuild.rd_group = '0;

  // RESULTS AND WRITE-BACKS
  logic scrub_match;
  logic scrub_match_uncorr;
  logic scrub_match_last;
  logic scrub_match_pass;
  logic rebuild_match_pass;
  logic pass_match;
  logic [1:0] scrub_lost;
  logic rebuild_match;
  logic rebuild_match_uncorr;
  logic rebuild_match_last;
  logic [1:0] rebuild_lost;
  word_t scrub_wr_addr;
  word_t rebuild_wr_addr;

  ldr_scrub_wb #(
      .Kind       (SlotScrub),
      .WordsLog2  (WordsLog2),
      .FlightSlots(ScrubFlight),
      .QueueSlots (QueueSlots)
  ) u_scrub_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (tbase.active),
      .channel_id_i  (channel_id_i),
      .rd_fire_i     (scrub_fire),
      .rd_addr_i     (scrub_addr_q),
      .rd_stamp_i    (scrub.rd_stamp),
      .rd_slot_i     (sched.req_slot),
      .rd_last_i     (1'b0),
      .forget_i      (1'b0),
      .res_valid_i   (res.valid),
      .res_kind_i    (res.kind),
      .res_tx_slot_i (res.tx_slot),
      .res_data_i    (res.data),
      .res_uncorr_i  (res_uncorr),
      .match_o       (scrub_match),
      .match_uncorr_o(scrub_match_uncorr),
      .match_last_o  (scrub_match_last),
      .match_pass_o  (scrub_match_pass),
      .wr_valid_o    (scrub.wr_valid),
      .wr_ready_i    (scrub.wr_ready),
      .wr_addr_o     (scrub_wr_addr),
      .wr_share_o    (scrub.wr_share),
      .wr_stamp_o    (scrub.wr_stamp),
      .lost_o        (scrub_lost)
  );

  ldr_scrub_wb #(
      .Kind       (SlotRebuild),
      .WordsLog2  (WordsLog2),
      .FlightSlots(RebuildFlight),
      .QueueSlots (QueueSlots)
  ) u_rebuild_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (tbase.active),
      .channel_id_i  (channel_id_i),
      .rd_fire_i     (rebuild_fire),
      .rd_addr_i     (pointer_q),
      .rd_stamp_i    (rebuild.rd_stamp),
      .rd_slot_i     (sched.req_slot),
      .rd_last_i     (pointer_last),
      .forget_i      (start),
      .res_valid_i   (res.valid),
      .res_kind_i    (res.kind),
      .res_tx_slot_i (res.tx_slot),
      .res_data_i    (res.data),
      .res_uncorr_i  (res_uncorr),
      .match_o       (rebuild_match),
      .match_uncorr_o(rebuild_match_uncorr),
      .match_last_o  (rebuild_match_last),
      .match_pass_o  (rebuild_match_pass),
      .wr_valid_o    (rebuild.wr_valid),
      .wr_ready_i    (rebuild.wr_ready),
      .wr_addr_o     (rebuild_wr_addr),
      .wr_share_o    (rebuild.wr_share),
      .wr_stamp_o    (rebuild.wr_stamp),
      .lost_o        (rebuild_lost)
  );

  assign scrub.wr_addr = WordAddrW'(scrub_wr_addr);
  assign scrub.wr_writeback = 1'b1;
  assign rebuild.wr_addr = WordAddrW'(rebuild_wr_addr);
  assign rebuild.wr_writeback = 1'b1;

  // PASS STATUS
  // A restarted pass ignores the results of the reads it abandoned.
  assign pass_match = rebuild_match && rebuild_match_pass;

  // A lost rebuild write-back leaves the target share stale, so it fails the pass like an
  // uncorrectable word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      error_q <= 1'b0;
      lost_q  <= 1'b0;
      done_q  <= 1'b0;
    end else if (tbase.active) begin
      done_q <= busy_q && !start && pass_match && rebuild_match_last;
      if (start) begin
        busy_q  <= 1'b1;
        error_q <= 1'b0;
        lost_q  <= 1'b0;
      end else begin
        if (done_q) begin
          busy_q <= 1'b0;
        end
        if ((pass_match && rebuild_match_uncorr) || rebuild_lost != '0) begin
          error_q <= 1'b1;
        end
        if (rebuild_lost != '0) begin
          lost_q <= 1'b1;
        end
      end
    end
  end

  // LOSS COUNT
  // The count is registered to keep the result compare off the fault policy's counter, so
  // it shows the losses of the cycle before. It is a pulse and does not wait for an
  // active cycle, because the fault policy adds it in every cycle.
  logic [2:0] wb_lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_lost_q <= '0;
    end else begin
      wb_lost_q <= 3'(scrub_lost) + 3'(rebuild_lost);
    end
  end

  // PASS OUTPUTS
  // done_q holds through slack cycles, and is taken only in an active cycle.
  assign ctl.busy = busy_q;
  assign ctl.done = done_q;
  assign ctl.error = error_q;
  assign ctl.lost = lost_q;
  assign ctl.wb_lost = wb_lost_q;
  assign ctl.progress = ProgressW'({pointer_q, ProgressW'(0)} >> WordsLog2);

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
          ctl.target,
          scrub_wide,
          scrub_match,
          scrub_match_uncorr,
          scrub_match_last,
          scrub_match_pass,
          tbase.slot,
          sched.req_kind,
          tbase.frame_edge,
          tbase.running,
          tbase.tx_ctrl,
          tbase.tx_state,
          tbase.tx_subframe,
          res.bad_chan,
          res.syndrome,
          res.erase,
          regcfg.link_comp,
          regcfg.narrow_band,
          regcfg.rebuild_rate,
          regcfg.accuse_threshold,
          regcfg.accuse_threshold_next,
          regcfg.accuse_window,
          regcfg.cmd_watchdog,
          regcfg.start_watchdog,
          regcfg.irq_enable,
          regcfg.cmd_write,
          regcfg.cmd_word
      };

endmodule
