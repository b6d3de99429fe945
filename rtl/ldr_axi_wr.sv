// AXI write front end: beat merge, word table with RMW, ordered pushes and B responses.
module ldr_axi_wr
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned IdW = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // TIME BASE
    input logic active_i,
    input logic started_i,
    input logic flush_i,

    // AW CHANNEL
    input  logic [     IdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [    LenW-1:0] awlen_i,
    input  logic [   SizeW-1:0] awsize_i,
    input  logic [  BurstW-1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,

    // W CHANNEL
    input  logic [DataW-1:0] wdata_i,
    input  logic [StrbW-1:0] wstrb_i,
    input  logic             wlast_i,
    input  logic             wvalid_i,
    output logic             wready_o,

    // B CHANNEL
    output logic [IdW-1:0] bid_o,
    output logic [    1:0] bresp_o,
    output logic           bvalid_o,
    input  logic           bready_i,

    // RMW READS THROUGH THE READ FRONT END
    output logic                        rmw_valid_o,
    output logic                        rmw_valid_next_o,
    output logic                        rmw_multi_next_o,
    output word_addr_t                  rmw_addr_o,
    output word_addr_t                  rmw_addr_next_o,
    output logic       [WordIndexW-1:0] rmw_index_o,
    input  logic                        rmw_pop_i,
    input  logic                        rmw_done_i,
    input  logic       [WordIndexW-1:0] rmw_done_index_i,
    input  logic       [     DataW-1:0] rmw_done_data_i,
    input  logic                        rmw_done_uncorr_i,

    // WRITE QUEUE
    output logic                    wr_valid_o,
    input  logic                    wr_ready_i,
    output word_addr_t              wr_addr_o,
    output logic       [ShareW-1:0] wr_share_o,

    // CROSS-GROUP HAZARDS
    output word_addr_t [WordSlots-1:0] word_addr_o,
    output logic       [WordSlots-1:0] word_flight_o,
    input  logic       [WordSlots-1:0] push_blocked_i
);

  // WRITE BURSTS
  logic [IdW-1:0] burst_id_q[WriteBursts];
  logic [AxiAddrW-1:0] burst_addr_q[WriteBursts];
  logic [SizeW-1:0] burst_size_q[WriteBursts];
  logic burst_error_q[WriteBursts];
  logic burst_slverr_q[WriteBursts];  // an RMW read was uncorrectable
  logic burst_done_q[WriteBursts];  // every word has left the merge stage
  logic [WriteTagW:0] aw_ptr_q;
  logic [WriteTagW:0] w_ptr_q;
  logic [WriteTagW:0] b_ptr_q;
  logic aw_fire;

  // W BEAT
  logic [WriteTagW-1:0] w_tag;
  logic w_open;  // an accepted AW still takes W beats
  logic w_first_q;
  logic [AxiAddrW-1:0] w_addr_q;
  logic [AxiAddrW-1:0] w_addr;
  logic [SizeW-1:0] w_size;
  logic w_error;
  word_addr_t w_word;
  logic [StrbW-1:0] w_strb;
  logic w_fire;

  // MERGE STAGE
  logic merge_valid_q;
  logic merge_closed_q;  // last beat of its burst is in
  word_addr_t merge_addr_q;
  logic [DataW-1:0] merge_data_q;
  logic [StrbW-1:0] merge_strb_q;
  logic [WriteTagW-1:0] merge_tag_q;
  logic merge_hit;
  logic merge_full;
  logic hazard;
  logic emit_ok;
  logic emit;
  logic alloc;
  logic [ShareW-1:0] full_share;

  // WORD TABLE
  logic [WordSlots-1:0] word_valid_q;
  logic [WordSlots-1:0] word_push_q;  // share encoded, waiting for the write queue
  logic [WordSlots-1:0] word_read_q;  // RMW read issued
  word_addr_t word_addr_q[WordSlots];
  logic [DataW-1:0] word_data_q[WordSlots];
  logic [StrbW-1:0] word_strb_q[WordSlots];
  logic [ShareW-1:0] word_share_q[WordSlots];
  logic [WriteTagW-1:0] word_tag_q[WordSlots];
  logic [WordSlots-1:0] word_match;
  logic free_any;
  logic [WordIndexW-1:0] free_index;
  logic push_any;
  logic [WordIndexW-1:0] push_index;
  logic [WordIndexW-1:0] push_lowest;
  logic push_held_q;  // the presented entry was refused and stays selected
  logic [WordIndexW-1:0] push_held_index_q;
  logic push_fire;
  logic [DataW-1:0] rmw_merged;
  logic [ShareW-1:0] rmw_share;
  logic rmw_fail;

  // RMW READ QUEUE
  logic [WordIndexW-1:0] rmw_fifo_q[WordSlots];
  logic [WordIndexW-1:0] rmw_wr_q;
  logic [WordIndexW-1:0] rmw_rd_q;
  logic [WordIndexW:0] rmw_count_q;
  logic [WordIndexW:0] rmw_count_d;
  logic [WordIndexW:0] rmw_count_up;  // count with the push of this cycle
  logic rmw_push;

  // RESTART FLUSH
  logic [WordSlots-1:0] rmw_waiting;  // RMWs whose exchange read is not yet issued
  logic [WordSlots-1:0] flush_drop;
  logic w_partial;

  // B RESPONSE
  logic [WriteBursts-1:0] burst_busy;
  logic [WriteTagW-1:0] b_tag;
  logic b_ready;
  logic b_fire;
  logic bvalid_q;
  logic [IdW-1:0] bid_q;
  logic [1:0] bresp_q;

  // AW HANDSHAKE
  assign awready_o = rst_ni && active_i && started_i && !flush_i &&
      ((aw_ptr_q - b_ptr_q) != (WriteTagW + 1)'(WriteBursts));
  assign aw_fire = awvalid_i && awready_o;

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      burst_id_q[aw_ptr_q[WriteTagW-1:0]] <= awid_i;
      burst_addr_q[aw_ptr_q[WriteTagW-1:0]] <= awaddr_i;
      burst_size_q[aw_ptr_q[WriteTagW-1:0]] <= awsize_i;
      burst_error_q[aw_ptr_q[WriteTagW-1:0]] <= burst_error(
          awaddr_i[PageW-1:0], awlen_i, awsize_i, awburst_i
      );
    end
  end

  // W BEAT
  assign w_tag = w_ptr_q[WriteTagW-1:0];
  assign w_open = (w_ptr_q != aw_ptr_q);
  assign w_addr = w_first_q ? burst_addr_q[w_tag] : w_addr_q;
  assign w_size = burst_size_q[w_tag];
  assign w_error = burst_error_q[w_tag];
  assign w_word = w_addr[AxiAddrW-1:WordOffsetW];
  assign w_strb = wstrb_i & lane_mask(w_addr[WordOffsetW-1:0], w_size);

  assign merge_hit = merge_valid_q && !merge_closed_q && (merge_addr_q == w_word);

  // Error bursts are drained without touching the merge stage.
  assign wready_o = rst_ni && active_i && started_i && !flush_i && w_open &&
      (w_error || !merge_valid_q || merge_hit || emit_ok);
  assign w_fire = wvalid_i && wready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
    end else if (active_i && flush_i) begin
      w_first_q <= 1'b1;
    end else if (w_fire) begin
      w_first_q <= wlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      w_addr_q <= next_addr(w_addr, w_size);
    end
  end

  // MERGE STAGE
  for (genvar i = 0; i < WordSlots; i++) begin : g_match
    assign word_match[i] = word_valid_q[i] && (word_addr_q[i] == merge_addr_q);
  end

  assign hazard = |word_match;
  assign merge_full = &merge_strb_q;
  // A word waits while any table entry holds the same word, so that the writes to one word
  // reach the write queue in AXI order.
  assign emit_ok = (merge_strb_q == '0) || (!hazard && free_any);
  assign emit = active_i && !flush_i && merge_valid_q && emit_ok &&
      (merge_closed_q || (w_fire && !w_error && !merge_hit));
  assign alloc = emit && (merge_strb_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else if (active_i && flush_i && !merge_closed_q) begin
      merge_valid_q <= 1'b0;
    end else if (w_fire && !w_error) begin
      merge_valid_q <= 1'b1;
    end else if (emit) begin
      merge_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire && !w_error) begin
      merge_closed_q <= wlast_i;
      if (merge_hit) begin
        for (int b = 0; b < StrbW; b++) begin
          if (w_strb[b]) begin
            merge_data_q[8*b+:8] <= wdata_i[8*b+:8];
          end
        end
        merge_strb_q <= merge_strb_q | w_strb;
      end else begin
        merge_addr_q <= w_word;
        merge_data_q <= wdata_i;
        merge_strb_q <= w_strb;
        merge_tag_q  <= w_tag;
      end
    end
  end

  ldr_enc u_full_enc (
      .data_i      (merge_data_q),
      .channel_id_i(channel_id_i),
      .share_o     (full_share),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the local share is stored.
      .shares_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // WORD TABLE
  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int i = WordSlots - 1; i >= 0; i--) begin
      if (!word_valid_q[i]) begin
        free_any   = 1'b1;
        free_index = WordIndexW'(i);
      end
    end
  end

  always_comb begin
    push_any    = 1'b0;
    push_lowest = '0;
    for (int i = WordSlots - 1; i >= 0; i--) begin
      if (word_valid_q[i] && word_push_q[i] && !push_blocked_i[i]) begin
        push_any    = 1'b1;
        push_lowest = WordIndexW'(i);
      end
    end
  end

  // A refused push must be presented again unchanged, so the selection is frozen until the
  // write queue takes it. Otherwise a word that turns ready in a lower entry would replace it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_held_q <= 1'b0;
    end else if (active_i) begin
      push_held_q <= wr_valid_o && !wr_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i && wr_valid_o && !wr_ready_i) begin
      push_held_index_q <= push_index;
    end
  end

  assign push_index = push_held_q ? push_held_index_q : push_lowest;

  // RMW merge: new bytes over the decoded word.
  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      rmw_merged[8*b+:8] = word_strb_q[rmw_done_index_i][b] ? word_data_q[rmw_done_index_i][8*b+:8] :
          rmw_done_data_i[8*b+:8];
    end
  end

  ldr_enc u_rmw_enc (
      .data_i      (rmw_merged),
      .channel_id_i(channel_id_i),
      .share_o     (rmw_share),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the local share is stored.
      .shares_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rmw_fail  = rmw_done_i && rmw_done_uncorr_i;
  assign push_fire = active_i && wr_valid_o && wr_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      word_push_q  <= '0;
    end else if (active_i) begin
      if (alloc) begin
        word_valid_q[free_index] <= 1'b1;
        word_push_q[free_index]  <= merge_full;
      end
      if (rmw_done_i) begin
        if (rmw_done_uncorr_i) begin
          word_valid_q[rmw_done_index_i] <= 1'b0;
        end else begin
          word_push_q[rmw_done_index_i] <= 1'b1;
        end
      end
      if (push_fire) begin
        word_valid_q[push_index] <= 1'b0;
      end
      for (int i = 0; i < WordSlots; i++) begin
        if (flush_i && flush_drop[i]) begin
          word_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      word_read_q[free_index] <= 1'b0;
      word_addr_q[free_index] <= merge_addr_q;
      word_data_q[free_index] <= merge_data_q;
      word_strb_q[free_index] <= merge_strb_q;
      word_tag_q[free_index]  <= merge_tag_q;
    end
    if (alloc && merge_full) begin
      word_share_q[free_index] <= full_share;
    end
    if (rmw_done_i) begin
      word_share_q[rmw_done_index_i] <= rmw_share;
    end
    if (rmw_pop_i) begin
      word_read_q[rmw_index_o] <= 1'b1;
    end
  end

  // CROSS-GROUP HAZARDS
  // A free entry shows the word in the merge stage, which it holds from the next cycle if it
  // is allocated now. The arbiter registers its push hazard from these words.
  for (genvar i = 0; i < WordSlots; i++) begin : g_export
    assign word_addr_o[i]   = word_valid_q[i] ? word_addr_q[i] : merge_addr_q;
    assign word_flight_o[i] = word_valid_q[i] && word_read_q[i];
  end

  // The request stays up through inactive cycles, as the write queue expects of a held write.
  assign wr_valid_o = rst_ni && !flush_i && push_any;
  assign wr_addr_o  = word_addr_q[push_index];
  assign wr_share_o = word_share_q[push_index];

  // RMW READ QUEUE
  assign rmw_push   = alloc && !merge_full;

  always_ff @(posedge clk_i) begin
    if (rmw_push) begin
      rmw_fifo_q[rmw_wr_q] <= free_index;
    end
  end

  // The read front end registers its AR gate from the next count.
  always_comb begin
    rmw_count_d = rmw_count_q;
    if (active_i && flush_i) begin
      rmw_count_d = '0;
    end else if (active_i) begin
      rmw_count_d = rmw_count_q + (WordIndexW + 1)'(rmw_push) - (WordIndexW + 1)'(rmw_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_wr_q <= '0;
      rmw_rd_q <= '0;
      rmw_count_q <= '0;
    end else begin
      rmw_count_q <= rmw_count_d;
      if (active_i && flush_i) begin
        rmw_wr_q <= '0;
        rmw_rd_q <= '0;
      end else if (active_i) begin
        if (rmw_push) begin
          rmw_wr_q <= rmw_wr_q + 1'b1;
        end
        if (rmw_pop_i) begin
          rmw_rd_q <= rmw_rd_q + 1'b1;
        end
      end
    end
  end

  assign rmw_valid_o = (rmw_count_q != '0);
  assign rmw_multi_next_o = (rmw_count_d > (WordIndexW + 1)'(1));
  assign rmw_index_o = rmw_fifo_q[rmw_rd_q];

  // The arbiter hands out the next slot's turn from the head of the next cycle. The pop
  // comes late, through another group's push and rmw_hold, so both possible heads are
  // shown and the arbiter picks one by the read it sees start. While the queue is empty
  // the head entry is stale or was never written, so a read queued now is shown from the
  // merge stage instead.
  assign rmw_count_up = rmw_count_q + (WordIndexW + 1)'(active_i && rmw_push);
  assign rmw_valid_next_o = !(active_i && flush_i) &&
      (rmw_pop_i ? (rmw_count_up != (WordIndexW + 1)'(1)) : (rmw_count_up != '0));
  assign rmw_addr_o = rmw_valid_o ? word_addr_q[rmw_fifo_q[rmw_rd_q]] : merge_addr_q;
  assign rmw_addr_next_o = (rmw_count_q > (WordIndexW + 1)'(1)) ?
      word_addr_q[rmw_fifo_q[rmw_rd_q+1'b1]] : merge_addr_q;

  // RESTART FLUSH
  // RMWs still waiting for their exchange read and the words of a partly received burst are
  // dropped. RMWs whose read is in flight and the full words of complete bursts are pushed.
  always_comb begin
    rmw_waiting = '0;
    for (int i = 0; i < WordSlots; i++) begin
      if ((WordIndexW + 1)'(i) < rmw_count_q) begin
        rmw_waiting[rmw_fifo_q[WordIndexW'(rmw_rd_q+WordIndexW'(i))]] = 1'b1;
      end
    end
  end

  assign w_partial = w_open && !w_first_q;

  for (genvar i = 0; i < WordSlots; i++) begin : g_flush
    assign flush_drop[i] = rmw_waiting[i] ||
        (w_partial && (word_tag_q[i] == w_tag) && (word_strb_q[i] == '1));
  end

  // BURST POINTERS
  assign b_tag = b_ptr_q[WriteTagW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ptr_q <= '0;
      w_ptr_q  <= '0;
      b_ptr_q  <= '0;
    end else if (active_i && flush_i) begin
      aw_ptr_q <= '0;
      w_ptr_q  <= '0;
      b_ptr_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_fire && wlast_i) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (active_i && b_ready && (!bvalid_q || b_fire)) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < WriteBursts; b++) begin
        burst_done_q[b]   <= 1'b0;
        burst_slverr_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < WriteBursts; b++) begin
        if (aw_fire && (aw_ptr_q[WriteTagW-1:0] == WriteTagW'(b))) begin
          burst_done_q[b]   <= 1'b0;
          burst_slverr_q[b] <= 1'b0;
        end else begin
          if ((w_fire && wlast_i && w_error && (w_tag == WriteTagW'(b))) ||
              (emit && merge_closed_q && (merge_tag_q == WriteTagW'(b)))) begin
            burst_done_q[b] <= 1'b1;
          end
          if (rmw_fail && (word_tag_q[rmw_done_index_i] == WriteTagW'(b))) begin
            burst_slverr_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // B RESPONSE
  // A burst answers once its last word has been pushed or dropped.
  always_comb begin
    burst_busy = '0;
    for (int i = 0; i < WordSlots; i++) begin
      if (word_valid_q[i]) begin
        burst_busy[word_tag_q[i]] = 1'b1;
      end
    end
  end

  assign b_ready = (b_ptr_q != aw_ptr_q) && burst_done_q[b_tag] && !burst_busy[b_tag];
  assign b_fire  = active_i && bvalid_o && bready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
    end else if (active_i && flush_i) begin
      bvalid_q <= 1'b0;
    end else if (active_i) begin
      if (b_ready && (!bvalid_q || b_fire)) begin
        bvalid_q <= 1'b1;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i && b_ready && (!bvalid_q || b_fire)) begin
      bid_q   <= burst_id_q[b_tag];
      bresp_q <= (burst_error_q[b_tag] || burst_slverr_q[b_tag]) ? RespSlverr : RespOkay;
    end
  end

  assign bvalid_o = rst_ni && !flush_i && bvalid_q;
  assign bid_o = bid_q;
  assign bresp_o = bresp_q;

endmodule
