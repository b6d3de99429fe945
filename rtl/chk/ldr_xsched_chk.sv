// Bound assertions of the slot schedule and share release.
module ldr_xsched_chk
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      active_i,
    input logic       [    SlotW-1:0]                slot_i,
    input logic       [FrameNumW-1:0]                frame_i,
    input logic                                      running_i,
    input logic       [          3:0]                rebuild_rate_i,
    input slot_kind_e                                cur_kind_i,
    input slot_kind_e                                req_kind_i,
    input logic       [    SlotW-1:0]                req_slot_i,
    input slot_kind_e                                ar_kind_i,
    input logic                                      share_valid_i,
    input logic       [ NumLinks-1:0]                rd_en_i,
    input logic       [ NumLinks-1:0][    SlotW-1:0] rd_slot_i,
    input logic       [ NumLinks-1:0][FrameNumW-1:0] rd_frame_i,
    input logic                                      dec_valid_i,
    input slot_kind_e                                dec_kind_i,
    input logic       [    SlotW-1:0]                dec_slot_i,
    input logic                                      cmd_rx_valid_i
);

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned RunMax = ReleaseDelay + 2;
  localparam int unsigned CountW = SlotW;
  localparam int unsigned NumScrubSlots = ScrubBlocks * ScrubBlockSlots;
  localparam int unsigned RateSteadySlot = CmdDeliverySlot + 2;  // rate voted and settled
  localparam int unsigned RunW = $clog2(RunMax + 1);
  localparam int unsigned HeldW = 3 * $bits(slot_kind_e) + 3 * SlotW + FrameNumW + 2;

  typedef logic [SlotW-1:0] slot_t;

  // CONSECUTIVE ACTIVE CYCLES
  // run_len counts active cycles since reset whose slots follow each other. The registered
  // outputs of the unit are defined from the second of them on.
  logic  [RunW-1:0] run_q;
  logic  [RunW-1:0] run_len;
  slot_t            last_slot_q;
  slot_t            next_slot;
  logic             consecutive;

  assign next_slot   = (last_slot_q == slot_t'(NumSlots - 1)) ? '0 : last_slot_q + slot_t'(1);
  assign consecutive = run_q != '0 && slot_i == next_slot;

  always_comb begin
    if (!consecutive) begin
      run_len = 1;
    end else if (run_q == RunW'(RunMax)) begin
      run_len = run_q;
    end else begin
      run_len = run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q <= '0;
      last_slot_q <= '0;
    end else if (active_i) begin
      run_q <= run_len;
      last_slot_q <= slot_i;
    end
  end

  // ACTIVE-CYCLE HISTORY
  // Entry i holds the value of i + 1 active cycles ago.
  slot_kind_e [ArToTx-1:0] req_kind_hist;
  slot_t [ArToTx-1:0] req_slot_hist;
  slot_kind_e [ArToTx-1:0] ar_kind_hist;
  logic [ReleaseDelay:0] read_hist;
  logic [ReleaseDelay:0] running_hist;
  slot_t [ReleaseDelay:0] slot_hist;
  slot_kind_e [ReleaseDelay:0] kind_hist;
  logic read_now;

  assign read_now = share_valid_i & (cur_kind_i inside {SlotProc, SlotScrub, SlotRebuild});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_hist <= '0;
      running_hist <= '0;
    end else if (active_i) begin
      read_hist <= {read_hist[ReleaseDelay-1:0], read_now};
      running_hist <= {running_hist[ReleaseDelay-1:0], running_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      req_kind_hist <= {req_kind_hist[ArToTx-2:0], req_kind_i};
      req_slot_hist <= {req_slot_hist[ArToTx-2:0], req_slot_i};
      ar_kind_hist <= {ar_kind_hist[ArToTx-2:0], ar_kind_i};
      slot_hist <= {slot_hist[ReleaseDelay-1:0], slot_i};
      kind_hist <= {kind_hist[ReleaseDelay-1:0], cur_kind_i};
    end
  end

  // FRAME COUNTS
  logic [CountW-1:0] marker_count_q;
  logic [CountW-1:0] cmd_count_q;
  logic [CountW-1:0] scrub_count_q;
  logic [CountW-1:0] marker_count;
  logic [CountW-1:0] cmd_count;
  logic [CountW-1:0] scrub_count;
  logic              whole_frame_q;  // counting since slot 0 with a valid kind
  logic              whole_frame;

  always_comb begin
    if (slot_i == '0) begin
      marker_count = '0;
      cmd_count = '0;
      scrub_count = '0;
      whole_frame = run_len >= RunW'(2);
    end else begin
      marker_count = marker_count_q;
      cmd_count = cmd_count_q;
      scrub_count = scrub_count_q;
      whole_frame = whole_frame_q & consecutive;
    end
    marker_count += CountW'(cur_kind_i == SlotMarker);
    cmd_count += CountW'(cur_kind_i inside {SlotCmd1, SlotCmd2});
    scrub_count += CountW'(cur_kind_i == SlotScrub);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      marker_count_q <= '0;
      cmd_count_q <= '0;
      scrub_count_q <= '0;
      whole_frame_q <= 1'b0;
    end else if (active_i) begin
      marker_count_q <= marker_count;
      cmd_count_q <= cmd_count;
      scrub_count_q <= scrub_count;
      whole_frame_q <= whole_frame;
    end
  end

  // PREVIOUS CYCLE
  logic prev_live_q;  // previous cycle out of reset and not active
  logic [HeldW-1:0] held;
  logic [HeldW-1:0] held_q;
  logic [3:0] prev_rate_q;
  logic prev_active_q;

  assign held = {
    req_kind_i,
    req_slot_i,
    ar_kind_i,
    dec_valid_i,
    dec_kind_i,
    dec_slot_i,
    rd_slot_i[0],
    rd_frame_i[0],
    cmd_rx_valid_i
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_live_q   <= 1'b0;
      prev_active_q <= 1'b0;
    end else begin
      prev_live_q   <= !active_i;
      prev_active_q <= active_i;
    end
    held_q <= held;
    prev_rate_q <= rebuild_rate_i;
  end

  // EXPECTED RELEASE
  slot_t                 expect_rd_slot;
  logic  [FrameNumW-1:0] expect_rd_frame;

  always_comb begin
    if (slot_i >= slot_t'(ReleaseDelay)) begin
      expect_rd_slot  = slot_i - slot_t'(ReleaseDelay);
      expect_rd_frame = frame_i;
    end else begin
      expect_rd_slot  = slot_i + slot_t'(NumSlots - ReleaseDelay);
      expect_rd_frame = frame_i - 1'b1;
    end
  end

  // CHECK TERMS
  // Each term is one expression, so the formal build can use it directly.
  logic frame_done;
  logic counts_ok;
  logic lookahead_due;
  logic lookahead_ok;
  logic release_due;
  logic release_ok;
  logic rd_en_ok;
  logic dec_due;
  logic dec_ok;
  logic dec_valid_ok;
  logic cmd_ok;
  logic hold_ok;
  logic rate_steady_due;

  assign frame_done = active_i && slot_i == slot_t'(NumSlots - 1) && whole_frame;
  assign counts_ok = marker_count == 1 && cmd_count == CountW'(Cmd1Slots + Cmd2Slots) &&
      scrub_count == CountW'(NumScrubSlots);

  assign lookahead_due = active_i && run_len >= RunW'(ArToTx + 2);
  assign lookahead_ok = req_kind_hist[ReqToTx-1] == cur_kind_i &&
      req_slot_hist[ReqToTx-1] == slot_i && ar_kind_hist[ArToTx-1] == cur_kind_i;

  assign release_due = active_i && run_len >= RunW'(2);
  assign release_ok = rd_slot_i[0] == expect_rd_slot && rd_frame_i[0] == expect_rd_frame &&
      rd_slot_i[1] == rd_slot_i[0] && rd_slot_i[2] == rd_slot_i[0] &&
      rd_frame_i[1] == rd_frame_i[0] && rd_frame_i[2] == rd_frame_i[0];
  assign rd_en_ok = rd_en_i == {NumLinks{active_i & running_i & running_hist[ReleaseDelay-1]}};

  assign dec_due = active_i && run_len >= RunW'(ReleaseDelay + 2);
  assign dec_ok = dec_slot_i == slot_hist[ReleaseDelay] && dec_kind_i == kind_hist[ReleaseDelay];
  assign dec_valid_ok = dec_valid_i == read_hist[ReleaseDelay];
  assign cmd_ok = cmd_rx_valid_i == (dec_kind_i inside {SlotCmd1, SlotCmd2}) &&
      !(cmd_rx_valid_i && dec_valid_i);

  assign hold_ok = !prev_live_q || held == held_q;

  assign rate_steady_due = active_i && prev_active_q && slot_i >= slot_t'(RateSteadySlot);

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_counts : assert (!frame_done || counts_ok);
      a_lookahead : assert (!lookahead_due || lookahead_ok);
      a_release : assert (!release_due || release_ok);
      a_rd_en : assert (rd_en_ok);
      a_dec : assert (!dec_due || dec_ok);
      a_dec_valid : assert (dec_valid_ok);
      a_cmd : assert (cmd_ok);
      a_hold : assert (hold_ok);
    end
  end
`else
  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_done |-> counts_ok)
  else
    $error(
        "frame kind counts: marker %0d command %0d scrub %0d", marker_count, cmd_count, scrub_count
    );

  a_lookahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookahead_due |-> lookahead_ok)
  else $error("lookahead kind disagrees with the transmit slot %0d", slot_i);

  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_due |-> release_ok)
  else
    $error("release of slot %0d frame %0d at local slot %0d", rd_slot_i[0], rd_frame_i[0], slot_i);

  a_rd_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_ok)
  else $error("rd_en outside a running slot sent while running");

  a_dec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_due |-> dec_ok)
  else $error("decoder slot %0d or kind does not match the slot sent", dec_slot_i);

  a_dec_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_ok)
  else $error("dec.valid differs from the read made in slot %0d", slot_hist[ReleaseDelay]);

  a_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ok)
  else $error("command receive and decoder valid overlap");

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok)
  else $error("registered output moved in a slack cycle");

  // The next frame's rate is voted at the delivery slot and must then hold to the edge.
  a_rate_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rate_steady_due |->
                   rebuild_rate_i == prev_rate_q)
  else $error("rebuild rate changed after the delivery slot");

  // Slots follow each other while the schedule is in force.
  a_time_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i && running_i && run_q != '0
                   |-> consecutive)
  else $error("slot jump from %0d to %0d while running", last_slot_q, slot_i);
`endif

endmodule

bind ldr_xsched ldr_xsched_chk #(
    .FrameCycles(FrameCycles)
) u_xsched_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .active_i      (tbase.active),
    .slot_i        (tbase.slot),
    .frame_i       (tbase.frame),
    .running_i     (tbase.running),
    .rebuild_rate_i(cfg.rebuild_rate),
    .cur_kind_i    (cur_kind_q),
    .req_kind_i    (sched.req_kind),
    .req_slot_i    (sched.req_slot),
    .ar_kind_i     (sched.ar_kind),
    .share_valid_i (share_rd.valid),
    .rd_en_i       ({rx2.rd_en, rx1.rd_en, rx0.rd_en}),
    .rd_slot_i     ({rx2.rd_slot, rx1.rd_slot, rx0.rd_slot}),
    .rd_frame_i    ({rx2.rd_frame, rx1.rd_frame, rx0.rd_frame}),
    .dec_valid_i   (dec.valid),
    .dec_kind_i    (dec.kind),
    .dec_slot_i    (dec.tx_slot),
    .cmd_rx_valid_i(cmd.rx_valid)
);
