// Local error counters, captures, report slices and count-based accusations of one channel.
module ldr_fault_cap
  import ldr_pkg::*;
#(
    parameter int unsigned WordsLog2 = WordAddrW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             init_busy_i,

    // TIME BASE
    input logic                 active_i,
    input logic                 edge_load_i,  // active cycle of the last slot
    input logic [FrameNumW-1:0] frame_i,

    // SHARE READS AND DECODED WORDS
    input logic                                     proc_rd_valid_i,
    input logic       [   WordsLog2-1:0]            proc_rd_addr_i,
    input logic       [      GroupW-1:0]            proc_rd_group_i,
    input logic                                     scrub_rd_valid_i,
    input logic       [   WordsLog2-1:0]            scrub_rd_addr_i,
    input logic                                     rebuild_rd_valid_i,
    input logic       [   WordsLog2-1:0]            rebuild_rd_addr_i,
    input logic                                     res_valid_i,
    input cw_status_e [NumCodewords-1:0]            res_status_i,
    input logic       [NumCodewords-1:0][ChanW-1:0] res_bad_chan_i,
    input logic       [NumCodewords-1:0][SyndW-1:0] res_syndrome_i,

    // LINK AND EXCHANGE EVENTS
    input logic [NumLinks-1:0] crc_error_i,
    input logic [NumLinks-1:0] missing_i,
    input logic [NumLinks-1:0] lost_i,

    // CONFIGURATION
    input logic [ErrCountW-1:0] accuse_threshold_i,
    input logic [ErrCountW-1:0] accuse_threshold_next_i,  // in force from the coming edge
    input logic [          3:0] accuse_window_i,
    input logic                 scrub_en_i,
    input logic [          1:0] scrub_period_i,

    // CONTROL FROM THE POLICY
    input logic clear_i,  // clear command or restart
    input logic pass_start_i,  // rebuild pass starts

    // OUTPUTS
    output logic [   PayloadW-1:0] report_o,    // slice of the next frame, registered
    output logic [NumChannels-1:0] accuse_o,    // registered for the next slot 0
    output logic                   req_valid_o  // request seen ReqToRes active cycles ago
);

  localparam int unsigned ReqToRes = ReqToTx + ReleaseDelay + DecodeStages;  // 30 active cycles
  localparam int unsigned CapAddrW = 19;
  localparam int unsigned PassBits = WordsLog2 - 6;  // 64 scrub reads a frame
  localparam int unsigned NumCounters = 14;
  localparam int unsigned NumCaptures = 4;

  typedef logic [ErrCountW-1:0] count_t;

  typedef struct packed {
    logic                 valid;
    requester_e           requester;
    logic [GroupW-1:0]    group;      // processor reads only
    logic [WordsLog2-1:0] addr;
  } req_t;

  // Counter index of each slice half, slices 0 to 6.
  typedef enum int unsigned {
    CntSym0   = 0,
    CntSym1   = 1,
    CntSym2   = 2,
    CntSym3   = 3,
    CntCrc0   = 4,
    CntCrc1   = 5,
    CntCrc2   = 6,
    CntMiss0  = 7,
    CntMiss1  = 8,
    CntMiss2  = 9,
    CntLost0  = 10,
    CntLost1  = 11,
    CntLost2  = 12,
    CntUncorr = 13
  } counter_e;

  typedef enum int unsigned {
    CapFirstCorr = 0,
    CapLastCorr = 1,
    CapFirstUncorr = 2,
    CapLastUncorr = 3
  } capture_e;

  if (WordsLog2 < 6 || WordsLog2 > CapAddrW) begin : g_bad_words
    $fatal(1, "WordsLog2 must be from 6 to 19");
  end

  function automatic count_t sat_add(input count_t value, input logic [2:0] step);
    logic [ErrCountW:0] sum;
    sum = {1'b0, value} + (ErrCountW + 1)'(step);
    return sum[ErrCountW] ? '1 : sum[ErrCountW-1:0];
  endfunction

  // REQUEST DELAY LINE
  // The decoded word of a share read appears ReqToRes active cycles after its request slot.
  req_t                req_in;
  req_t [ReqToRes-1:0] req_line_q;
  req_t                req_out;

  always_comb begin
    req_in = '{valid: 1'b0, requester: ReqProc, group: proc_rd_group_i, addr: proc_rd_addr_i};
    if (proc_rd_valid_i) begin
      req_in.valid = ~init_busy_i;
    end else if (scrub_rd_valid_i) begin
      req_in = '{valid: ~init_busy_i, requester: ReqScrub, group: '0, addr: scrub_rd_addr_i};
    end else if (rebuild_rd_valid_i) begin
      req_in = '{
          valid: ~init_busy_i,
          requester: ReqRebuild,
          group: '0,
          addr: rebuild_rd_addr_i
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_line_q <= '0;
    end else if (active_i) begin
      req_line_q <= {req_line_q[ReqToRes-2:0], req_in};
    end
  end

  assign req_out = req_line_q[ReqToRes-1];
  assign req_valid_o = req_out.valid;

  // WORD CLASSIFICATION
  logic                   word_valid;
  logic [NumChannels-1:0] named;
  logic                   any_corr;
  logic                   any_uncorr;
  logic [      ChanW-1:0] corr_index;
  logic [      ChanW-1:0] uncorr_index;

  assign word_valid = active_i & res_valid_i;

  always_comb begin
    named = '0;
    any_corr = 1'b0;
    any_uncorr = 1'b0;
    corr_index = '0;
    uncorr_index = '0;
    for (int j = NumCodewords - 1; j >= 0; j--) begin
      if (res_status_i[j] == CwCorrected) begin
        named[res_bad_chan_i[j]] = 1'b1;
        any_corr = 1'b1;
        corr_index = ChanW'(j);
      end
      if (res_status_i[j] == CwUncorr) begin
        any_uncorr   = 1'b1;
        uncorr_index = ChanW'(j);
      end
    end
  end

  // LOCAL COUNTERS
  // Counters, captures and pass counts have their next state apart, since the report slice
  // is taken from it at the edge.
  count_t [NumCounters-1:0] count_q;
  count_t [NumCounters-1:0] count_d;
  logic   [NumCounters-1:0] count_step;

  assign count_step = {
    word_valid & any_uncorr, lost_i, missing_i, crc_error_i, {NumChannels{word_valid}} & named
  };

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      count_d[i] = clear_i ? '0 : sat_add(count_q[i], {2'b00, count_step[i]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // CAPTURES
  logic [NumCaptures-1:0][PayloadW-1:0] cap_addr_q;
  logic [NumCaptures-1:0][PayloadW-1:0] cap_synd_q;
  logic [NumCaptures-1:0][PayloadW-1:0] cap_addr_d;
  logic [NumCaptures-1:0][PayloadW-1:0] cap_synd_d;
  logic [   PayloadW-1:0]               corr_addr;
  logic [   PayloadW-1:0]               corr_synd;
  logic [   PayloadW-1:0]               uncorr_addr;
  logic [   PayloadW-1:0]               uncorr_synd;
  logic                                 take_corr;
  logic                                 take_uncorr;

  assign take_corr = word_valid & any_corr & ~any_uncorr;
  assign take_uncorr = word_valid & any_uncorr;

  assign corr_addr = {
    1'b1,
    4'd0,
    req_out.group,
    corr_index,
    res_bad_chan_i[corr_index],
    req_out.requester,
    CapAddrW'(req_out.addr)
  };
  assign uncorr_addr = {
    1'b1, 4'd0, req_out.group, uncorr_index, ChanW'(0), req_out.requester, CapAddrW'(req_out.addr)
  };
  assign corr_synd = {1'b1, 15'd0, res_syndrome_i[corr_index]};
  assign uncorr_synd = {1'b1, 15'd0, res_syndrome_i[uncorr_index]};

  always_comb begin
    cap_addr_d = cap_addr_q;
    cap_synd_d = cap_synd_q;
    if (clear_i) begin
      cap_addr_d = '0;
      cap_synd_d = '0;
    end else begin
      if (take_corr && !cap_addr_q[CapFirstCorr][PayloadW-1]) begin
        cap_addr_d[CapFirstCorr] = corr_addr;
        cap_synd_d[CapFirstCorr] = corr_synd;
      end
      if (take_corr) begin
        cap_addr_d[CapLastCorr] = corr_addr;
        cap_synd_d[CapLastCorr] = corr_synd;
      end
      if (take_uncorr && !cap_addr_q[CapFirstUncorr][PayloadW-1]) begin
        cap_addr_d[CapFirstUncorr] = uncorr_addr;
        cap_synd_d[CapFirstUncorr] = uncorr_synd;
      end
      if (take_uncorr) begin
        cap_addr_d[CapLastUncorr] = uncorr_addr;
        cap_synd_d[CapLastUncorr] = uncorr_synd;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cap_addr_q <= '0;
      cap_synd_q <= '0;
    end else begin
      cap_addr_q <= cap_addr_d;
      cap_synd_q <= cap_synd_d;
    end
  end

  // PASS COUNTS
  // A scrub pass completes with the frame that reads the top 64 words, so the frame index
  // n >> p has its low WordsLog2 - 6 bits all ones.
  count_t                 pass_uncorr_q;
  count_t                 pass_uncorr_d;
  count_t                 scrub_passes_q;
  count_t                 scrub_passes_d;
  logic   [FrameNumW-1:0] scrub_index;
  logic                   scrub_frame;
  logic                   pass_wraps;

  assign scrub_index = frame_i >> scrub_period_i;
  assign scrub_frame = scrub_en_i & ((frame_i & ~({FrameNumW{1'b1}} << scrub_period_i)) == '0);

  if (PassBits == 0) begin : g_pass_every
    assign pass_wraps = 1'b1;
  end else begin : g_pass_wrap
    assign pass_wraps = &scrub_index[PassBits-1:0];
  end

  // The top bits of the index matter only at larger word counts.
  logic unused_index;
  assign unused_index = ^scrub_index;

  always_comb begin
    pass_uncorr_d  = pass_uncorr_q;
    scrub_passes_d = scrub_passes_q;
    if (clear_i) begin
      pass_uncorr_d  = '0;
      scrub_passes_d = '0;
    end else begin
      if (pass_start_i) begin
        pass_uncorr_d = '0;
      end else if (take_uncorr && req_out.requester == ReqRebuild) begin
        pass_uncorr_d = sat_add(pass_uncorr_q, 3'd1);
      end
      if (edge_load_i && scrub_frame && pass_wraps) begin
        scrub_passes_d = sat_add(scrub_passes_q, 3'd1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_uncorr_q  <= '0;
      scrub_passes_q <= '0;
    end else begin
      pass_uncorr_q  <= pass_uncorr_d;
      scrub_passes_q <= scrub_passes_d;
    end
  end

  // REPORT SLICE
  // The record is built in slot 0 from registers, so the slice of the next frame is loaded
  // from the next state at the edge and in every slack cycle after it. Slot 0 then sees the
  // same counts as a direct read would.
  logic [ReportSlices-1:0][PayloadW-1:0] slices;
  logic [    PayloadW-1:0]               report_q;
  logic [   FrameNumW-1:0]               next_frame;
  logic                                  snap;

  assign next_frame = frame_i + 1'b1;
  assign snap = edge_load_i | ~active_i;
  assign slices = {
    scrub_passes_d,
    pass_uncorr_d,
    cap_synd_d[CapLastUncorr],
    cap_addr_d[CapLastUncorr],
    cap_synd_d[CapFirstUncorr],
    cap_addr_d[CapFirstUncorr],
    cap_synd_d[CapLastCorr],
    cap_addr_d[CapLastCorr],
    cap_synd_d[CapFirstCorr],
    cap_addr_d[CapFirstCorr],
    count_d[CntUncorr],
    count_d[CntLost2],
    count_d[CntLost1],
    count_d[CntLost0],
    count_d[CntMiss2],
    count_d[CntMiss1],
    count_d[CntMiss0],
    count_d[CntCrc2],
    count_d[CntCrc1],
    count_d[CntCrc0],
    count_d[CntSym3],
    count_d[CntSym2],
    count_d[CntSym1],
    count_d[CntSym0]
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else if (snap) begin
      report_q <= slices[next_frame[ReportIndexW-1:0]];
    end
  end

  assign report_o = report_q;

  // ACCUSATION WINDOWS
  // Channel d is reached over link (d - channel_id_i - 1) mod 4. Both window counts are kept
  // and compared with the threshold of the next frame, so a threshold that changes at an edge
  // applies at once to the window that has just ended. The edge cycle's own errors close its
  // window. The compare is registered like the report slice. At the edge the threshold comes
  // from the voted value, because the agreed one changes only with the edge.
  count_t [NumChannels-1:0] window_q;
  count_t [NumChannels-1:0] window_prev_q;
  count_t [NumChannels-1:0] window_d;
  count_t [NumChannels-1:0] window_prev_d;
  logic   [NumChannels-1:0] reached;
  logic   [NumChannels-1:0] accuse_q;
  logic                     window_end;
  count_t                   threshold;

  logic   [NumChannels-1:0] link_crc;
  logic   [NumChannels-1:0] link_missing;
  logic   [NumChannels-1:0] link_lost;

  assign link_crc = {1'b0, crc_error_i};
  assign link_missing = {1'b0, missing_i};
  assign link_lost = {1'b0, lost_i};
  assign threshold = edge_load_i ? accuse_threshold_next_i : accuse_threshold_i;
  assign window_end = edge_load_i & ((next_frame & ~({FrameNumW{1'b1}} << accuse_window_i)) == '0);

  for (genvar d = 0; d < NumChannels; d++) begin : g_window
    logic [ChanW-1:0] link;
    logic [      2:0] step;

    // The local channel maps to the padding bit, so it counts symbol errors only.
    assign link = ChanW'(d) - channel_id_i - 1'b1;
    assign step = 3'(word_valid & named[d]) + 3'(link_crc[link]) + 3'(link_missing[link])
        + 3'(link_lost[link]);
    assign window_d[d] = window_end ? '0 : sat_add(window_q[d], step);
    assign window_prev_d[d] = window_end ? sat_add(window_q[d], step) : window_prev_q[d];
    assign reached[d] = (ChanW'(d) != channel_id_i) && threshold != '0
        && (window_d[d] >= threshold || window_prev_d[d] >= threshold);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        window_q[d] <= '0;
        window_prev_q[d] <= '0;
      end else begin
        window_q[d] <= window_d[d];
        window_prev_q[d] <= window_prev_d[d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accuse_q <= '0;
    end else if (snap) begin
      accuse_q <= reached;
    end
  end

  assign accuse_o = accuse_q;

endmodule
