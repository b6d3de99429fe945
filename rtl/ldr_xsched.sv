// Frame slot schedule, local-share delay line and release of the four shares of a slot.
module ldr_xsched
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    ldr_time_if.dst    tbase,
    ldr_cfg_if.dst     cfg,
    ldr_sched_if.src   sched,
    ldr_shrd_if.xsched share_rd,
    ldr_xtx_if.xsched  tx0,
    ldr_xtx_if.xsched  tx1,
    ldr_xtx_if.xsched  tx2,
    ldr_xrx_if.xsched  rx0,
    ldr_xrx_if.xsched  rx1,
    ldr_xrx_if.xsched  rx2,
    ldr_cmd_if.xsched  cmd,
    ldr_dec_if.xsched  dec
);

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned FrameLog2 = $clog2(FrameCycles);
  localparam int unsigned ScrubPeriod = FrameCycles / ScrubBlocks;
  localparam int unsigned ScrubPeriodLog2 = $clog2(ScrubPeriod);
  localparam int unsigned ScrubLead = 8;  // block b starts at (b + 1) * ScrubPeriod - ScrubLead
  localparam int unsigned RateW = 4;
  localparam int unsigned SumW = SlotW + 1;
  localparam int unsigned LineDepth = ReleaseDelay;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SumW-1:0] slot_sum_t;
  typedef logic [RateW-1:0] rate_t;

  typedef struct packed {
    logic       running;  // sent while the schedule was in force
    logic       valid;    // a share read was made for the slot
    slot_kind_e kind;
  } line_ctrl_t;

  // ELABORATION CHECKS
  function automatic int unsigned count_overlaps();
    int unsigned overlaps;
    overlaps = 0;
    for (int unsigned n = 0; n < NumSlots; n++) begin
      if (((n + ScrubLead) % ScrubPeriod < ScrubBlockSlots) &&
          ((n == MarkerSlot) ||
           (n >= Cmd1First && n < Cmd1First + Cmd1Slots) ||
           (n >= Cmd2First && n < Cmd2First + Cmd2Slots))) begin
        overlaps++;
      end
    end
    return overlaps;
  endfunction

  if (FrameCycles < MinFrameCycles || (FrameCycles & (FrameCycles - 1)) != 0 ||
      FrameCycles > (1 << SlotW)) begin : g_bad_frame
    $fatal(1, "FrameCycles must be a power of two from MinFrameCycles to 2**SlotW");
  end

  if (Cmd2First + Cmd2Slots > NumSlots || Cmd1First + Cmd1Slots > Cmd2First ||
      Cmd1First <= MarkerSlot || count_overlaps() != 0) begin : g_bad_layout
    $fatal(1, "command slots overlap the marker or a scrub block");
  end

  if (ReleaseDelay < 2 || ScrubPeriod < 2 * ScrubLead) begin : g_bad_delay
    $fatal(1, "ReleaseDelay or the scrub period is too short");
  end

  // SCHEDULE FUNCTION
  // Rate r marks the processor slots whose low max(1, FrameLog2 - r) bits are all ones.
  function automatic slot_t rebuild_mask(input rate_t rate);
    logic [RateW-1:0] stride_log2;
    if (rate >= RateW'(FrameLog2 - 1)) begin
      stride_log2 = RateW'(1);
    end else begin
      stride_log2 = RateW'(FrameLog2) - rate;
    end
    return ~({SlotW{1'b1}} << stride_log2);
  endfunction

  function automatic slot_kind_e slot_kind(input slot_t slot, input rate_t rate);
    logic       [ScrubPeriodLog2-1:0] scrub_pos;
    slot_t                            mask;
    slot_kind_e                       kind;
    scrub_pos = slot[ScrubPeriodLog2-1:0] + ScrubPeriodLog2'(ScrubLead);
    mask = rebuild_mask(rate);
    if (slot == SlotW'(MarkerSlot)) begin
      kind = SlotMarker;
    end else if (slot >= SlotW'(Cmd1First) && slot < SlotW'(Cmd1First + Cmd1Slots)) begin
      kind = SlotCmd1;
    end else if (slot >= SlotW'(Cmd2First) && slot < SlotW'(Cmd2First + Cmd2Slots)) begin
      kind = SlotCmd2;
    end else if (scrub_pos < ScrubPeriodLog2'(ScrubBlockSlots)) begin
      kind = SlotScrub;
    end else if (rate != '0 && (slot & mask) == mask) begin
      kind = SlotRebuild;
    end else begin
      kind = SlotProc;
    end
    return kind;
  endfunction

  function automatic logic wraps(input slot_sum_t sum);
    return sum >= SumW'(NumSlots);
  endfunction

  function automatic slot_t wrap_slot(input slot_sum_t sum);
    return wraps(sum) ? SlotW'(sum - SumW'(NumSlots)) : SlotW'(sum);
  endfunction

  // EFFECTIVE REBUILD RATE
  // cfg already changes at a frame edge. Loading it at the last slot adds the second edge,
  // and a lookahead into the next frame reads cfg itself, which is that frame's setting.
  rate_t rate_cur_q;
  logic  last_slot;

  assign last_slot = tbase.slot == SlotW'(NumSlots - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rate_cur_q <= '0;
    end else if (tbase.active && last_slot) begin
      rate_cur_q <= cfg.rebuild_rate;
    end
  end

  function automatic rate_t rate_for(input slot_sum_t sum);
    return wraps(sum) ? cfg.rebuild_rate : rate_cur_q;
  endfunction

  // LOOKAHEAD
  // Every target is one active cycle ahead, so the outputs come straight from flops.
  slot_sum_t  cur_sum;
  slot_sum_t  req_sum;
  slot_sum_t  ar_sum;
  slot_kind_e cur_kind_q;  // kind of the current transmit slot
  slot_kind_e req_kind_q;
  slot_t      req_slot_q;
  slot_kind_e ar_kind_q;

  assign cur_sum = SumW'(tbase.slot) + SumW'(1);
  assign req_sum = SumW'(tbase.slot) + SumW'(1 + ReqToTx);
  assign ar_sum  = SumW'(tbase.slot) + SumW'(1 + ArToTx);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_kind_q <= SlotMarker;
      req_kind_q <= SlotMarker;
      req_slot_q <= '0;
      ar_kind_q  <= SlotMarker;
    end else if (tbase.active) begin
      cur_kind_q <= slot_kind(wrap_slot(cur_sum), rate_for(cur_sum));
      req_kind_q <= slot_kind(wrap_slot(req_sum), rate_for(req_sum));
      req_slot_q <= wrap_slot(req_sum);
      ar_kind_q  <= slot_kind(wrap_slot(ar_sum), rate_for(ar_sum));
    end
  end

  assign sched.req_kind = req_kind_q;
  assign sched.req_slot = req_slot_q;
  assign sched.ar_kind  = ar_kind_q;

  // TRANSMIT PAYLOAD
  logic              cur_is_cmd;
  logic [ShareW-1:0] share_word;

  assign cur_is_cmd  = cur_kind_q inside {SlotCmd1, SlotCmd2};
  assign share_word  = share_rd.valid ? share_rd.data : '0;

  assign tx0.payload = cur_is_cmd ? cmd.tx_word[0] : share_word;
  assign tx1.payload = cur_is_cmd ? cmd.tx_word[1] : share_word;
  assign tx2.payload = cur_is_cmd ? cmd.tx_word[2] : share_word;

  // LOCAL SHARE DELAY LINE
  // Entry i holds the slot sent i + 1 active cycles ago.
  line_ctrl_t [LineDepth-1:0]             line_ctrl_q;
  logic       [LineDepth-1:0][ShareW-1:0] line_share_q;
  line_ctrl_t                             line_ctrl_in;

  assign line_ctrl_in = '{running: tbase.running, valid: share_rd.valid, kind: cur_kind_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_ctrl_q <= {LineDepth{line_ctrl_t'{running: 1'b0, valid: 1'b0, kind: SlotMarker}}};
    end else if (tbase.active) begin
      line_ctrl_q <= {line_ctrl_q[LineDepth-2:0], line_ctrl_in};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbase.active) begin
      line_share_q <= {line_share_q[LineDepth-2:0], share_rd.data};
    end
  end

  // RELEASE REQUEST
  // Slot n is released at local slot n + ReleaseDelay. The request of the next active cycle
  // is prepared now, so the link sees the slot and frame straight from flops.
  slot_t                 rel_slot_d;
  logic  [FrameNumW-1:0] rel_frame_d;
  logic                  rel_en_d;
  slot_t                 rel_slot_q;
  logic  [FrameNumW-1:0] rel_frame_q;
  logic                  rel_en_q;
  logic                  release_en;

  always_comb begin
    if (cur_sum >= SumW'(ReleaseDelay)) begin
      rel_slot_d  = SlotW'(cur_sum - SumW'(ReleaseDelay));
      rel_frame_d = tbase.frame;
    end else begin
      rel_slot_d  = SlotW'(cur_sum + SumW'(NumSlots - ReleaseDelay));
      rel_frame_d = tbase.frame - FrameNumW'(1);
    end
  end

  assign rel_en_d = line_ctrl_q[LineDepth-2].running;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_slot_q  <= '0;
      rel_frame_q <= '0;
      rel_en_q    <= 1'b0;
    end else if (tbase.active) begin
      rel_slot_q  <= rel_slot_d;
      rel_frame_q <= rel_frame_d;
      rel_en_q    <= rel_en_d;
    end
  end

  assign release_en = tbase.active & tbase.running & rel_en_q;

  assign rx0.rd_en = release_en;
  assign rx0.rd_slot = rel_slot_q;
  assign rx0.rd_frame = rel_frame_q;
  assign rx1.rd_en = release_en;
  assign rx1.rd_slot = rel_slot_q;
  assign rx1.rd_frame = rel_frame_q;
  assign rx2.rd_en = release_en;
  assign rx2.rd_slot = rel_slot_q;
  assign rx2.rd_frame = rel_frame_q;

  // DECODER STAGE
  logic                    dec_valid_q;
  slot_kind_e              dec_kind_q;
  slot_t                   dec_slot_q;
  logic       [ShareW-1:0] dec_local_q;
  logic                    released_q;  // the links were asked for this slot
  logic                    line_valid;
  slot_kind_e              line_kind;

  assign line_valid = line_ctrl_q[LineDepth-1].valid;
  assign line_kind  = line_ctrl_q[LineDepth-1].kind;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_kind_q  <= SlotMarker;
      dec_slot_q  <= '0;
      released_q  <= 1'b0;
    end else if (tbase.active) begin
      dec_valid_q <= line_valid & (line_kind inside {SlotProc, SlotScrub, SlotRebuild});
      dec_kind_q  <= line_kind;
      dec_slot_q  <= rel_slot_q;
      released_q  <= release_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbase.active) begin
      dec_local_q <= line_share_q[LineDepth-1];
    end
  end

  // CHANNEL MAPPING
  // Offset k = c - channel_id_i names the source of channel c: 0 is the local share and
  // k > 0 is link k - 1.
  logic [NumChannels-1:0][ShareW-1:0] share_by_offset;
  logic [NumChannels-1:0]             missing_by_offset;
  logic [   NumLinks-1:0]             link_ok;

  assign link_ok = {released_q & rx2.rd_ok, released_q & rx1.rd_ok, released_q & rx0.rd_ok};
  assign share_by_offset = {rx2.rd_data, rx1.rd_data, rx0.rd_data, dec_local_q};
  assign missing_by_offset = {~link_ok, 1'b0};

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    logic [ChanW-1:0] offset;

    assign offset = ChanW'(c) - channel_id_i;
    assign dec.share[c] = share_by_offset[offset];
    assign dec.erase[c] = cfg.exclude[c] | missing_by_offset[offset];
  end

  assign dec.valid = dec_valid_q;
  assign dec.kind = dec_kind_q;
  assign dec.tx_slot = dec_slot_q;

  // COMMAND-PHASE RECEIVE
  assign cmd.rx_valid = dec_kind_q inside {SlotCmd1, SlotCmd2};
  assign cmd.rx_kind = dec_kind_q;
  assign cmd.rx_slot = dec_slot_q;
  assign cmd.rx_word = {rx2.rd_data, rx1.rd_data, rx0.rd_data};
  assign cmd.rx_ok = link_ok;

endmodule
