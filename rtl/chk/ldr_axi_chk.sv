// Bound checker of the AXI front end: read latency, handshakes, credits and write order.
module ldr_axi_chk
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned IdW = 4,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RbufBeats = ldr_pkg::RbufBeats,
    parameter int unsigned BurstSlots = ldr_axi_pkg::BurstSlots,
    parameter int unsigned MaxBurstBeats = ldr_pkg::MaxBurstBeats,
    parameter int unsigned ResultDelay = ldr_axi_pkg::ResultDelay,
    localparam int unsigned ReadLatency = ResultDelay + ArToReq + 1,
    localparam int unsigned BeatW = $clog2(MaxBurstBeats),
    localparam int unsigned RingW = $clog2(ResultDelay),
    localparam int unsigned CreditW = $clog2(RbufBeats + 1),
    localparam int unsigned BurstPtrW = $clog2(BurstSlots)
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       active,
    input logic       started,
    input logic       flush,
    input slot_kind_e ar_kind,
    input slot_kind_e req_kind,

    input logic [     IdW-1:0] awid,
    input logic [AxiAddrW-1:0] awaddr,
    input logic [    LenW-1:0] awlen,
    input logic [   SizeW-1:0] awsize,
    input logic [  BurstW-1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    input logic                wvalid,
    input logic                wready,
    input logic [     IdW-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [     IdW-1:0] arid,
    input logic [AxiAddrW-1:0] araddr,
    input logic [    LenW-1:0] arlen,
    input logic [   SizeW-1:0] arsize,
    input logic [  BurstW-1:0] arburst,
    input logic                arvalid,
    input logic                arready,
    input logic [     IdW-1:0] rid,
    input logic [   DataW-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready,

    input logic                 rd_valid,
    input logic                 wr_valid,
    input logic                 wr_ready,
    input logic [WordAddrW-1:0] wr_addr,
    input logic [   ShareW-1:0] wr_share,

    input logic       rmw_next,
    input word_addr_t rmw_addr,
    input word_addr_t ask_addr,

    // READ FRONT END STATE
    input logic                       issue_beat,
    input logic                       result_beat,
    input logic       [          1:0] ring_kind,                  // beat kind of the result due now
    input logic                       result_match,
    input logic                       cur_valid,
    input logic                       cur_error,
    input logic       [    BeatW-1:0] cur_left,
    input logic       [  CreditW-1:0] credit_used,
    input logic       [  CreditW-1:0] rbuf_count,
    input logic       [  BurstPtrW:0] burst_count,
    input logic                       error_busy,
    input logic                       room,
    input logic                       clear,
    input logic                       clear_issue,
    input logic       [BurstPtrW-1:0] burst_rd,
    input logic       [BurstPtrW-1:0] burst_wr,
    input logic       [     LenW-1:0] beat,
    input logic       [     LenW-1:0] burst_len   [ BurstSlots],
    input logic                       burst_err   [ BurstSlots],
    input beat_kind_e                 ring_kinds  [ResultDelay],
    input logic       [    RingW-1:0] ring_ptr,

    // WRITE FRONT END STATE
    input logic       [WordSlots-1:0] word_valid,
    input word_addr_t                 word_addr [WordSlots],
    input logic       [ WordIndexW:0] rmw_count,
    input logic       [  WriteTagW:0] aw_ptr,
    input logic       [  WriteTagW:0] w_ptr,
    input logic       [  WriteTagW:0] b_ptr,
    input logic                       w_first,
    input logic                       bvalid_reg
);

  localparam int unsigned AgeW = 6;
  localparam int unsigned WideW = CreditW + 3;  // sums of credits that cannot wrap
  localparam logic [AgeW-1:0] AgeMax = '1;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;
  assign ar_fire = active && arvalid && arready;
  assign r_fire  = active && rvalid && rready;
  assign aw_fire = active && awvalid && awready;
  assign b_fire  = active && bvalid && bready;

  // LATENCY MONITOR
  // Each accepted burst ages in slots. The first beat of the oldest burst must be on R exactly
  // when the burst is ReadLatency slots old, or at once if older beats held it back.
  logic [AgeW-1:0] mon_age_q[BurstSlots];
  logic [LenW-1:0] mon_len_q[BurstSlots];
  logic [BurstPtrW-1:0] mon_wr_q;
  logic [BurstPtrW-1:0] mon_rd_q;
  logic [BurstPtrW:0] mon_count_q;
  logic [LenW-1:0] mon_beat_q;
  logic mon_head;
  logic mon_first;
  logic mon_due;
  logic latency_ok;

  logic r_clean_q;  // R has not stalled since no burst was outstanding
  logic mon_late;
  logic on_time;

  assign mon_head = (mon_count_q != '0);
  assign mon_first = mon_head && (mon_beat_q == '0);
  assign mon_due = (mon_age_q[mon_rd_q] >= AgeW'(ReadLatency));
  assign mon_late = (mon_age_q[mon_rd_q] > AgeW'(ReadLatency));
  assign latency_ok = !active || flush ||
      (mon_head ? (!mon_first || (rvalid == mon_due)) : !rvalid);

  // With R never stalled, older beats have always left in time, so the first beat of the
  // oldest burst is never late, which makes its latency exactly ReadLatency.
  assign on_time = !active || flush || !mon_first || !mon_late;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_clean_q <= 1'b1;
    end else if (active) begin
      if (flush || !mon_head) begin
        r_clean_q <= 1'b1;
      end else if (rvalid && !rready) begin
        r_clean_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mon_wr_q <= '0;
      mon_rd_q <= '0;
      mon_count_q <= '0;
      mon_beat_q <= '0;
    end else if (active && flush) begin
      mon_wr_q <= '0;
      mon_rd_q <= '0;
      mon_count_q <= '0;
      mon_beat_q <= '0;
    end else if (active) begin
      if (ar_fire) begin
        mon_wr_q <= mon_wr_q + 1'b1;
      end
      if (r_fire && rlast) begin
        mon_rd_q <= mon_rd_q + 1'b1;
      end
      mon_count_q <= mon_count_q + (BurstPtrW + 1)'(ar_fire) - (BurstPtrW + 1)'(r_fire && rlast);
      if (r_fire) begin
        mon_beat_q <= rlast ? '0 : mon_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BurstSlots; i++) begin
      if (!rst_ni) begin
        mon_age_q[i] <= '0;
      end else if (active) begin
        if (ar_fire && (mon_wr_q == BurstPtrW'(i))) begin
          mon_age_q[i] <= AgeW'(1);
          mon_len_q[i] <= arlen;
        end else if (mon_age_q[i] != AgeMax) begin
          mon_age_q[i] <= mon_age_q[i] + 1'b1;
        end
      end
    end
  end

  // SHADOW COUNTS
  logic [CreditW-1:0] ring_beats_q;  // issued beats whose result is not yet in the R buffer
  logic [CreditW-1:0] pending_beats;
  logic credit_ok;
  logic rlast_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_beats_q <= '0;
    end else if (active && flush) begin
      ring_beats_q <= '0;
    end else if (active) begin
      ring_beats_q <= ring_beats_q + CreditW'(issue_beat) - CreditW'(result_beat);
    end
  end

  assign pending_beats = !cur_valid ? '0 : cur_error ? CreditW'(1) : CreditW'(cur_left) + 1'b1;
  assign credit_ok = (credit_used <= CreditW'(RbufBeats)) &&
      (credit_used == rbuf_count + ring_beats_q + pending_beats) &&
      (burst_count <= (BurstPtrW + 1)'(BurstSlots)) && (burst_count == mon_count_q);
  assign rlast_ok = !rvalid || !mon_head || (rlast == (mon_beat_q == mon_len_q[mon_rd_q]));

  // HANDSHAKE HOLD
  // The proof leaves RDATA out, which keeps the R buffer data outside its cone of influence.
`ifdef FORMAL
  localparam int unsigned RPayloadW = IdW + 3;
  logic [RPayloadW-1:0] r_payload;
  assign r_payload = {rid, rresp, rlast};
`else
  localparam int unsigned RPayloadW = IdW + DataW + 3;
  logic [RPayloadW-1:0] r_payload;
  assign r_payload = {rid, rdata, rresp, rlast};
`endif
  logic                 r_hold_q;
  logic [RPayloadW-1:0] r_payload_q;
  logic                 b_hold_q;
  logic [      IdW+1:0] b_payload_q;
  logic                 hold_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
    end else begin
      r_hold_q <= rvalid && !r_fire;
      b_hold_q <= bvalid && !b_fire;
    end
    r_payload_q <= r_payload;
    b_payload_q <= {bid, bresp};
  end

  // RVALID and BVALID may fall at a flush, because the cluster is in reset from that slot.
  assign hold_ok = flush || ((!r_hold_q || (rvalid && (r_payload_q == r_payload))) &&
      (!b_hold_q || (bvalid && (b_payload_q == {bid, bresp}))));

  // WRITE PUSH HOLD
  // A refused push stays on the port, inactive cycles included, until the write queue takes
  // it. Only the flush may withdraw it, since it drops the words of a partly received burst.
  logic                        push_hold_q;
  logic [WordAddrW+ShareW-1:0] push_payload_q;
  logic                        push_hold_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_hold_q <= 1'b0;
    end else begin
      push_hold_q <= wr_valid && !(active && wr_ready);
    end
    push_payload_q <= {wr_addr, wr_share};
  end

  assign push_hold_ok = flush || !push_hold_q ||
      (wr_valid && (push_payload_q == {wr_addr, wr_share}));

  // WRITE ORDER
  // At most one table entry per word, so writes to a word are pushed in AXI order.
  logic word_unique;

  always_comb begin
    word_unique = 1'b1;
    for (int i = 0; i < WordSlots; i++) begin
      for (int j = i + 1; j < WordSlots; j++) begin
        if (word_valid[i] && word_valid[j] && (word_addr[i] == word_addr[j])) begin
          word_unique = 1'b0;
        end
      end
    end
  end

  // ARREADY REFERENCE
  // The plain form of the AR gate from the state of this cycle, with room for the longest
  // burst whatever the request. ARREADY must match it on every cycle.
  function automatic logic ref_burst_error(input logic [PageW-1:0] offset,
                                           input logic [LenW-1:0] len, input logic [SizeW-1:0] size,
                                           input logic [BurstW-1:0] burst);
    logic [PageW:0] aligned;
    logic [PageW:0] page_end;
    if (burst != BurstIncr || len >= LenW'(MaxBurstBeats) || size > SizeW'(MaxSize)) begin
      return 1'b1;
    end
    aligned  = (PageW + 1)'(offset >> size) << size;
    page_end = aligned + (((PageW + 1)'(len[BeatW-1:0]) + 1'b1) << size);
    return page_end > (PageW + 1)'(1 << PageW);
  endfunction

  logic ref_error;
  logic ref_issue_slot;
  logic ref_rmw_valid;
  logic ref_rmw_multi;
  logic ref_queue_clear;
  logic arready_ref;
  logic rule_ok;

  assign ref_error = ref_burst_error(araddr[PageW-1:0], arlen, arsize, arburst);
  assign ref_issue_slot = active && !flush && (req_kind == SlotProc);
  assign ref_rmw_valid = (rmw_count != '0);
  assign ref_rmw_multi = (rmw_count > (WordIndexW + 1)'(1));
  assign ref_queue_clear = (!cur_valid || (ref_issue_slot && (cur_left == '0))) &&
      (!ref_rmw_valid || (!ref_rmw_multi && ref_issue_slot && !cur_valid));
  assign arready_ref = rst_ni && active && started && !flush && (ar_kind == SlotProc) &&
      ref_queue_clear && (burst_count < (BurstPtrW + 1)'(BurstSlots)) &&
      ((CreditW'(RbufBeats) - credit_used) >= CreditW'(MaxBurstBeats)) && !error_busy;

  // The write front end registers the same rule at the AW handshake.
  logic ar_rule;
  logic aw_rule;
  logic aw_ref_error;

  assign ar_rule = burst_error(araddr[PageW-1:0], arlen, arsize, arburst);
  assign aw_rule = burst_error(awaddr[PageW-1:0], awlen, awsize, awburst);
  assign aw_ref_error = ref_burst_error(awaddr[PageW-1:0], awlen, awsize, awburst);
  assign rule_ok = (ar_rule == ref_error) && (aw_rule == aw_ref_error);

  // INDUCTION INVARIANTS
  // The monitor and the design must agree on every outstanding burst, and the lookahead
  // flops on the state they anticipate. The unbounded latency proof rests on them.
  logic mon_err_q[BurstSlots];
  logic [CreditW-1:0] ring_reads;
  logic [WideW-1:0] owed_credits;  // credits still held by the outstanding bursts
  logic list_ok;
  logic lookahead_ok;
  logic [BurstPtrW-1:0] youngest;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BurstSlots; i++) begin
      if (active && ar_fire && (mon_wr_q == BurstPtrW'(i))) begin
        mon_err_q[i] <= ref_error;
      end
    end
  end

  always_comb begin
    ring_reads = '0;
    for (int i = 0; i < ResultDelay; i++) begin
      if ((ring_kinds[i] == BeatRead) || (ring_kinds[i] == BeatError)) begin
        ring_reads = ring_reads + 1'b1;
      end
    end
  end

  assign youngest = mon_wr_q - 1'b1;

  // The first beat of a burst issues in the slot after its handshake, the only one in
  // which the burst is one slot old.
  logic open_ok;
  assign open_ok = !mon_head || (cur_valid ? ((mon_age_q[youngest] == AgeW'(1)) ==
      (mon_err_q[youngest] || (LenW'(cur_left) == mon_len_q[youngest]))) :
      (mon_age_q[youngest] != AgeW'(1))) &&
      ((mon_age_q[youngest] != AgeW'(1)) || (req_kind == SlotProc));

  logic [WideW-1:0] owed_of[BurstSlots];

  always_comb begin
    owed_credits = '0;
    for (int i = 0; i < BurstSlots; i++) begin
      if (mon_err_q[i]) begin
        owed_of[i] = WideW'(1);
      end else if (BurstPtrW'(i) == mon_rd_q) begin
        owed_of[i] = WideW'(mon_len_q[i][BeatW-1:0]) + 1'b1 - WideW'(mon_beat_q);
      end else begin
        owed_of[i] = WideW'(mon_len_q[i][BeatW-1:0]) + 1'b1;
      end
      if ((BurstPtrW + 1)'(BurstPtrW'(BurstPtrW'(i) - mon_rd_q)) < mon_count_q) begin
        owed_credits = owed_credits + owed_of[i];
      end
    end
  end

  always_comb begin
    list_ok = (mon_count_q <= (BurstPtrW + 1)'(BurstSlots)) && (owed_credits == WideW'(credit_used)) &&
        (WideW'(credit_used) == WideW'(rbuf_count) + WideW'(ring_beats_q) + WideW'(pending_beats)) &&
        (BurstPtrW'(mon_count_q) == BurstPtrW'(mon_wr_q - mon_rd_q)) &&
        (ring_ptr < RingW'(ResultDelay)) &&
        (burst_rd == mon_rd_q) && (burst_wr == mon_wr_q) && (beat == mon_beat_q) &&
        (ring_reads == ring_beats_q) && (mon_head || (beat == '0)) &&
        (!mon_head || (beat <= mon_len_q[mon_rd_q])) &&
        (error_busy == (mon_head && mon_err_q[youngest])) &&
        (!cur_valid || (mon_head && (cur_error == mon_err_q[youngest]) &&
        (cur_error ? (cur_left == '0) : (LenW'(cur_left) <= mon_len_q[youngest]))));
    for (int i = 0; i < BurstSlots; i++) begin
      logic [BurstPtrW:0] offset;
      offset = (BurstPtrW + 1)'(BurstPtrW'(BurstPtrW'(i) - mon_rd_q));
      if (offset < mon_count_q) begin
        if ((burst_len[i] != mon_len_q[i]) || (burst_err[i] != mon_err_q[i]) ||
            (mon_age_q[i] == '0) || (!mon_err_q[i] && (mon_len_q[i] >= LenW'(MaxBurstBeats)))) begin
          list_ok = 1'b0;
        end
        // only the youngest burst can be an error burst
        if (mon_err_q[i] && (BurstPtrW'(i) != youngest)) begin
          list_ok = 1'b0;
        end
        // older bursts are older, until the ages saturate
        if ((offset != '0) && (mon_age_q[BurstPtrW'(i)-1'b1] <= mon_age_q[i]) &&
            (mon_age_q[i] != AgeMax)) begin
          list_ok = 1'b0;
        end
      end
    end
  end

  // Results arrive in issue order, so the beats owed by the bursts older than a burst whose
  // first result has not arrived are exactly the buffered beats and the ring entries due
  // before that result, and a burst whose first result has arrived finds them all buffered.
  // This holds under any RREADY. The first beat of a burst sits at the ring entry written in
  // the slot after its handshake. While R is clean, the buffer holds at most one beat as well.
  logic arrival_ok;
  logic pipe_ok;
  logic ring_due[ResultDelay];  // entry read j slots from now holds a read or error beat
  logic [WideW-1:0] due_before[ResultDelay+1];  // such entries read in the next n slots

  always_comb begin
    logic [RingW:0] index;
    for (int j = 0; j < ResultDelay; j++) begin
      index = (RingW + 1)'(ring_ptr) + (RingW + 1)'(j);
      if (index >= (RingW + 1)'(ResultDelay)) begin
        index = index - (RingW + 1)'(ResultDelay);
      end
      ring_due[j] = (ring_kinds[RingW'(index)] == BeatRead) ||
          (ring_kinds[RingW'(index)] == BeatError);
    end
    due_before[0] = '0;
    for (int n = 0; n < ResultDelay; n++) begin
      due_before[n+1] = due_before[n] + WideW'(ring_due[n]);
    end
  end

  always_comb begin
    logic [WideW-1:0] older;
    logic [BurstPtrW-1:0] slot;
    logic [AgeW-1:0] age;
    logic [RingW-1:0] wait_slots;  // slots until the first result of the burst is due
    pipe_ok = (rbuf_count <= CreditW'(1));
    arrival_ok = 1'b1;
    older = '0;
    for (int k = 0; k < BurstSlots; k++) begin
      slot = mon_rd_q + BurstPtrW'(k);
      age = mon_age_q[slot];
      wait_slots = RingW'(AgeW'(ReadLatency - 1) - age);
      if ((BurstPtrW + 1)'(k) < mon_count_q) begin
        if ((k != 0) && (age > AgeW'(ReadLatency - 1))) begin
          pipe_ok = 1'b0;
        end
        if ((k == 0) && (mon_beat_q == '0) && (age > AgeW'(ReadLatency))) begin
          pipe_ok = 1'b0;
        end
        if ((k == 0) && (mon_beat_q == '0) && (age == AgeW'(ReadLatency)) &&
            (rbuf_count != CreditW'(1))) begin
          pipe_ok = 1'b0;
        end
        if ((age >= AgeW'(1)) && (age <= AgeW'(ReadLatency - 1))) begin
          if (older != WideW'(rbuf_count) + due_before[wait_slots]) begin
            arrival_ok = 1'b0;
          end
        end
        if ((age >= AgeW'(2)) && (age <= AgeW'(ReadLatency - 1)) && !ring_due[wait_slots]) begin
          arrival_ok = 1'b0;
        end
        if ((age >= AgeW'(ReadLatency)) && ((k != 0) || (mon_beat_q == '0)) &&
            (WideW'(rbuf_count) <= older)) begin
          arrival_ok = 1'b0;
        end
        older = older + owed_of[slot];
      end
    end
  end

  assign lookahead_ok = open_ok && (room == ((burst_count < (BurstPtrW + 1)'(BurstSlots)) &&
      (credit_used <= CreditW'(RbufBeats - MaxBurstBeats)) && !error_busy)) &&
      (clear == (!cur_valid && (rmw_count == '0))) &&
      (clear_issue == ((!cur_valid || (cur_left == '0)) &&
      ((rmw_count == '0) || ((rmw_count == (WordIndexW + 1)'(1)) && !cur_valid))));

  // PORT RULES
  // Ring kinds 1 and 3 are share reads and RMW reads, which expect a result of their own slot.
  logic result_due;
  logic quiet_ok;
  logic slot_ok;

  assign quiet_ok = (started || (!arready && !awready && !wready)) &&
      (active || (!arready && !awready && !wready && !rd_valid));
  assign result_due = (ring_kind == 2'd1) || (ring_kind == 2'd3);
  assign slot_ok = !rd_valid || (active && (req_kind == SlotProc));

  // RESTART FLUSH
  // In the active cycle after a flush nothing of the requests accepted before it is left.
  logic flushed_q;
  logic flush_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else if (active) begin
      flushed_q <= flush;
    end
  end

  assign flush_ok = !active || !flushed_q || ((credit_used == '0) && (rbuf_count == '0) &&
      (burst_count == '0) && !cur_valid && (ring_beats_q == '0) && (rmw_count == '0) &&
      (aw_ptr == '0) && (w_ptr == '0) && (b_ptr == '0) && w_first && !bvalid_reg && !rvalid);

  // RMW ASK
  // The arbiter gives the turn of the next slot from the head shown now, or from the word
  // behind it when the oldest read starts now, so that word must be the head that the next
  // cycle shows.
  logic       ask_q;
  word_addr_t ask_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ask_q <= 1'b0;
    end else begin
      ask_q <= rmw_next;
    end
  end

  always_ff @(posedge clk_i) begin
    ask_addr_q <= (rd_valid && !cur_valid) ? ask_addr : rmw_addr;
  end

  // PROOF PROPERTIES
  // One expression each, so that the proof front end and the simulator read the same text.
  a_latency :
  assert property (@(posedge clk_i) !rst_ni || latency_ok);
  a_on_time :
  assert property (@(posedge clk_i) !rst_ni || !r_clean_q || (latency_ok && on_time));
  a_credit :
  assert property (@(posedge clk_i) !rst_ni || credit_ok);
  a_rlast :
  assert property (@(posedge clk_i) !rst_ni || rlast_ok);
  a_hold :
  assert property (@(posedge clk_i) !rst_ni || hold_ok);
  a_push_hold :
  assert property (@(posedge clk_i) !rst_ni || push_hold_ok);
  a_word_unique :
  assert property (@(posedge clk_i) !rst_ni || word_unique);
  a_rmw_count :
  assert property (@(posedge clk_i) !rst_ni || (rmw_count <= (WordIndexW + 1)'(WordSlots)));
  a_quiet :
  assert property (@(posedge clk_i) !rst_ni || quiet_ok);
  a_slot :
  assert property (@(posedge clk_i) !rst_ni || slot_ok);
  a_result_match :
  assert property (@(posedge clk_i) !rst_ni || !active || !result_due || result_match);
  a_flush_clean :
  assert property (@(posedge clk_i) !rst_ni || flush_ok);
  a_flush_quiet :
  assert property (@(posedge clk_i) !rst_ni || !active || !flush ||
      (!arready && !awready && !wready && !rvalid && !bvalid && !rd_valid && !wr_valid));
  a_arready :
  assert property (@(posedge clk_i) arready == arready_ref);
  a_list :
  assert property (@(posedge clk_i) !rst_ni || list_ok);
  a_lookahead :
  assert property (@(posedge clk_i) !rst_ni || lookahead_ok);
  a_pipe :
  assert property (@(posedge clk_i) !rst_ni || !r_clean_q || pipe_ok);
  a_arrival :
  assert property (@(posedge clk_i) !rst_ni || arrival_ok);
  a_burst_rule :
  assert property (@(posedge clk_i) rule_ok);
  a_reset_quiet :
  assert property (@(posedge clk_i) rst_ni ||
      (!arready && !awready && !wready && !rvalid && !bvalid && !rd_valid && !wr_valid));

`ifndef FORMAL

  // SEQUENCE FORMS FOR SIMULATION
  a_rmw_ask :
  assert property (@(posedge clk_i) !rst_ni ||
      ((ask_q == (rmw_count != '0)) && (!ask_q || (rmw_addr == ask_addr_q))));

  property p_first_beat;
    @(posedge clk_i) disable iff (!rst_ni || flush) (active && mon_first) |-> (rvalid == mon_due);
  endproperty
  a_first_beat :
  assert property (p_first_beat);

  property p_constant_latency;
    @(posedge clk_i) disable iff (!rst_ni || flush)
        (active && r_clean_q && mon_first) |-> (rvalid == mon_due) && !mon_late;
  endproperty
  a_constant_latency :
  assert property (p_constant_latency);

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rvalid && !r_fire) |=>
      flush || (rvalid && $stable(
      {rid, rdata, rresp, rlast}
  )));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bvalid && !b_fire) |=>
      flush || (bvalid && $stable(
      {bid, bresp}
  )));
  a_r_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!mon_head) |-> !rvalid);
  a_rbuf_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_beat |->
      (rbuf_count < CreditW'(RbufBeats)));

  // Environment rules that the testbench must keep.
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arvalid && !ar_fire) |=>
      flush || (arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  )));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (awvalid && !aw_fire) |=>
      flush || (awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  )));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wvalid && !(active && wready)) |=>
      flush || wvalid);
`endif

endmodule

bind ldr_axi ldr_axi_chk #(
    .IdW          (IdW),
    .RbufBeats    (RbufBeats),
    .BurstSlots   (BurstSlots),
    .MaxBurstBeats(MaxBurstBeats),
    .ResultDelay  (ResultDelay)
) u_axi_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active      (tbase.active),
    .started     (tbase.started),
    .flush       (flush_i),
    .ar_kind     (sched.ar_kind),
    .req_kind    (sched.req_kind),
    .awid        (axi.awid),
    .awaddr      (axi.awaddr),
    .awlen       (axi.awlen),
    .awsize      (axi.awsize),
    .awburst     (axi.awburst),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .wvalid      (axi.wvalid),
    .wready      (axi.wready),
    .bid         (axi.bid),
    .bresp       (axi.bresp),
    .bvalid      (axi.bvalid),
    .bready      (axi.bready),
    .arid        (axi.arid),
    .araddr      (axi.araddr),
    .arlen       (axi.arlen),
    .arsize      (axi.arsize),
    .arburst     (axi.arburst),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .rid         (axi.rid),
    .rdata       (axi.rdata),
    .rresp       (axi.rresp),
    .rlast       (axi.rlast),
    .rvalid      (axi.rvalid),
    .rready      (axi.rready),
    .rd_valid    (shreq.rd_valid),
    .wr_valid    (shreq.wr_valid),
    .wr_ready    (shreq.wr_ready),
    .wr_addr     (shreq.wr_addr),
    .wr_share    (shreq.wr_share),
    .rmw_next    (slot.rmw_next),
    .rmw_addr    (slot.rmw_addr),
    .ask_addr    (slot.rmw_addr_next),
    .issue_beat  (u_rd.issue_beat),
    .result_beat (u_rd.result_beat),
    .ring_kind   (u_rd.ring_kind),
    .result_match(u_rd.result_match),
    .cur_valid   (u_rd.cur_valid_q),
    .cur_error   (u_rd.cur_error_q),
    .cur_left    (u_rd.cur_left_q),
    .credit_used (u_rd.credit_used_q),
    .rbuf_count  (u_rd.rbuf_count_q),
    .burst_count (u_rd.burst_count_q),
    .error_busy  (u_rd.error_busy_q),
    .room        (u_rd.room_q),
    .clear       (u_rd.clear_q),
    .clear_issue (u_rd.clear_issue_q),
    .burst_rd    (u_rd.burst_rd_q),
    .burst_wr    (u_rd.burst_wr_q),
    .beat        (u_rd.beat_q),
    .burst_len   (u_rd.burst_len_q),
    .burst_err   (u_rd.burst_error_q),
    .ring_kinds  (u_rd.ring_kind_q),
    .ring_ptr    (u_rd.ring_ptr_q),
    .word_valid  (u_wr.word_valid_q),
    .word_addr   (u_wr.word_addr_q),
    .rmw_count   (u_wr.rmw_count_q),
    .aw_ptr      (u_wr.aw_ptr_q),
    .w_ptr       (u_wr.w_ptr_q),
    .b_ptr       (u_wr.b_ptr_q),
    .w_first     (u_wr.w_first_q),
    .bvalid_reg  (u_wr.bvalid_q)
);
