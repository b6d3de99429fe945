// Assertions on the decoder: timing, pass-through and the decoding rules.
module ldr_codec_chk
  import ldr_pkg::*;
  import ldr_gf_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      active,
    input logic                                      dec_valid,
    input slot_kind_e                                dec_kind,
    input logic       [       SlotW-1:0]             dec_tx_slot,
    input logic       [ NumChannels-1:0][ShareW-1:0] dec_share,
    input logic       [ NumChannels-1:0]             dec_erase,
    input logic                                      res_valid,
    input slot_kind_e                                res_kind,
    input logic       [       SlotW-1:0]             res_tx_slot,
    input logic       [       DataW-1:0]             res_data,
    input cw_status_e [NumCodewords-1:0]             res_status,
    input logic       [NumCodewords-1:0][ ChanW-1:0] res_bad_chan,
    input logic       [NumCodewords-1:0][ SyndW-1:0] res_syndrome,
    input logic       [ NumChannels-1:0]             res_erase
);

  localparam int unsigned NumPairs = 6;
  localparam int unsigned Latency = 2;
  localparam int unsigned FillW = 2;

  // Pairs in a fixed priority order.
  function automatic int unsigned pair_member(input logic [2:0] pair, input int unsigned member);
    int unsigned first [NumPairs] = '{0, 0, 0, 1, 1, 2};
    int unsigned second[NumPairs] = '{1, 2, 3, 2, 3, 3};
    return (member == 0) ? first[pair] : second[pair];
  endfunction

  // Coefficient of known symbol `from` when symbol c is rebuilt from positions a and b.
  // It inverts the 2x2 generator submatrix of (a, b), so it does not use the syndromes.
  function automatic sym_t rebuild_coeff(input int unsigned a, input int unsigned b,
                                         input int unsigned c, input int unsigned from);
    sym_t det_inv;
    sym_t msg0;
    sym_t msg1;
    det_inv =
        gf_inv(gf_mul(generator(a, 0), generator(b, 1)) ^ gf_mul(generator(a, 1), generator(b, 0)));
    if (from == a) begin
      msg0 = gf_mul(generator(b, 1), det_inv);
      msg1 = gf_mul(generator(b, 0), det_inv);
    end else begin
      msg0 = gf_mul(generator(a, 1), det_inv);
      msg1 = gf_mul(generator(a, 0), det_inv);
    end
    return gf_mul(generator(c, 0), msg0) ^ gf_mul(generator(c, 1), msg1);
  endfunction

  // INPUTS CARRIED TWO SLOTS
  logic                                     valid_d1;
  logic                                     valid_d2;
  slot_kind_e                               kind_d1;
  slot_kind_e                               kind_d2;
  logic       [      SlotW-1:0]             tx_slot_d1;
  logic       [      SlotW-1:0]             tx_slot_d2;
  logic       [NumChannels-1:0][ShareW-1:0] share_d1;
  logic       [NumChannels-1:0][ShareW-1:0] share_d2;
  logic       [NumChannels-1:0]             erase_d1;
  logic       [NumChannels-1:0]             erase_d2;
  logic       [      FillW-1:0]             filled;  // slots since reset, saturating

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
      filled   <= '0;
    end else if (active) begin
      valid_d1 <= dec_valid;
      valid_d2 <= valid_d1;
      if (filled != FillW'(Latency)) begin
        filled <= filled + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active) begin
      kind_d1    <= dec_kind;
      kind_d2    <= kind_d1;
      tx_slot_d1 <= dec_tx_slot;
      tx_slot_d2 <= tx_slot_d1;
      share_d1   <= dec_share;
      share_d2   <= share_d1;
      erase_d1   <= dec_erase;
      erase_d2   <= erase_d1;
    end
  end

  // REFERENCE DECODE
  // A codeword is decodable when a pair of live symbols rebuilds a codeword that
  // disagrees with the live symbols in at most one place (no erasure) or nowhere.
  logic [2:0] live_count;
  logic [NumCodewords-1:0] decodable;
  logic [NumCodewords-1:0] codeword_ok;
  logic [NumCodewords-1:0] syndrome_ok;
  logic [DataW-1:0] expect_data;
  logic data_ok;

  always_comb begin
    live_count = '0;
    for (int k = 0; k < NumChannels; k++) begin
      live_count += {2'b00, !erase_d2[k]};
    end
  end

  for (genvar j = 0; j < NumCodewords; j++) begin : g_codeword
    sym_t [NumChannels-1:0] received;
    sym_t [NumPairs-1:0][NumChannels-1:0] candidate;
    logic [NumPairs-1:0][NumChannels-1:0] differs;
    logic [NumPairs-1:0] fits;
    sym_t [NumMsgSyms-1:0] chosen;
    logic [NumChannels-1:0] chosen_differs;
    cw_status_e expect_status;
    logic [ChanW-1:0] expect_bad;

    for (genvar k = 0; k < NumChannels; k++) begin : g_received
      assign received[k] = share_d2[k][j*SymW+:SymW];
    end

    // Horner evaluation at alpha and alpha^2 with erased symbols as zero. It shifts by x
    // instead of using the locator constants, so it is independent of the decoder.
    sym_t synd1;
    sym_t synd2;

    always_comb begin
      synd1 = '0;
      synd2 = '0;
      for (int k = 0; k < NumChannels; k++) begin
        synd1 = gf_xtime(synd1) ^ (erase_d2[k] ? '0 : received[k]);
        synd2 = gf_xtime(gf_xtime(synd2)) ^ (erase_d2[k] ? '0 : received[k]);
      end
    end

    assign syndrome_ok[j] = res_syndrome[j] == {synd2, synd1};

    for (genvar p = 0; p < NumPairs; p++) begin : g_pair
      localparam int unsigned A = pair_member(p, 0);
      localparam int unsigned B = pair_member(p, 1);
      for (genvar c = 0; c < NumChannels; c++) begin : g_symbol
        if (c == A || c == B) begin : g_known
          assign candidate[p][c] = received[c];
        end else begin : g_rebuilt
          localparam gf_matrix_t FromA = gf_matrix(rebuild_coeff(A, B, c, A));
          localparam gf_matrix_t FromB = gf_matrix(rebuild_coeff(A, B, c, B));

          assign candidate[p][c] = gf_apply(received[A], FromA) ^ gf_apply(received[B], FromB);
        end
        assign differs[p][c] = !erase_d2[c] && (candidate[p][c] != received[c]);
      end
      assign fits[p] = !erase_d2[A] && !erase_d2[B] && ((erase_d2 == '0) ? ($countones(
          differs[p]
      ) <= 1) : (differs[p] == '0));
    end

    always_comb begin
      chosen = candidate[0][NumMsgSyms-1:0];
      chosen_differs = differs[0];
      for (int p = NumPairs - 1; p >= 0; p--) begin
        if (fits[p]) begin
          chosen = candidate[p][NumMsgSyms-1:0];
          chosen_differs = differs[p];
        end
      end
    end

    assign decodable[j] = |fits;
    assign expect_data[16*j+:16] = {chosen[1], chosen[0]};

    always_comb begin
      expect_bad = '0;
      for (int k = 0; k < NumChannels; k++) begin
        if (chosen_differs[k]) begin
          expect_bad = ChanW'(k);
        end
      end
      if (!decodable[j]) begin
        expect_status = CwUncorr;
      end else if (erase_d2 != '0) begin
        expect_status = CwErased;
      end else if (chosen_differs != '0) begin
        expect_status = CwCorrected;
      end else begin
        expect_status = CwClean;
      end
    end

    assign codeword_ok[j] = (res_status[j] == expect_status) &&
        (expect_status != CwCorrected || res_bad_chan[j] == expect_bad);
  end

  // A word with any uncorrectable codeword reads as zero.
  assign data_ok = (decodable == '1) ? res_data == expect_data : res_data == '0;

  // UNCORRECTABLE WORD
  logic any_uncorr;

  always_comb begin
    any_uncorr = 1'b0;
    for (int j = 0; j < NumCodewords; j++) begin
      any_uncorr |= res_status[j] == CwUncorr;
    end
  end

`ifdef FORMAL
  // PROOF FORMS
  // The proof flow takes one expression per property, so each implication is folded
  // by hand and the previous cycle is kept in registers. Their initial values only
  // cover the first step of a proof, before the harness reset. The decode rules have
  // no proof form, because the harness states them from the injected error.
  logic                                     active_q = 1'b1;
  logic                                     reset_q = 1'b0;
  logic                                     res_valid_q;
  logic       [       DataW-1:0]            res_data_q;
  cw_status_e [NumCodewords-1:0]            res_status_q;
  logic       [NumCodewords-1:0][SyndW-1:0] res_syndrome_q;
  logic       [NumCodewords-1:0][ChanW-1:0] res_bad_chan_q;

  logic                                     checking;
  logic                                     zero_ok;
  logic                                     syndrome_all_ok;
  logic                                     pass_ok;
  logic                                     hold_ok;

  always_ff @(posedge clk_i) begin
    active_q       <= active;
    reset_q        <= !rst_ni;
    res_valid_q    <= res_valid;
    res_data_q     <= res_data;
    res_status_q   <= res_status;
    res_syndrome_q <= res_syndrome;
    res_bad_chan_q <= res_bad_chan;
  end

  assign checking = rst_ni && filled == FillW'(Latency);
  assign zero_ok = !(rst_ni && any_uncorr) || res_data == '0;
  assign syndrome_all_ok = !checking || syndrome_ok == '1;
  assign pass_ok = !checking || (res_valid == valid_d2 && res_kind == kind_d2 &&
      res_tx_slot == tx_slot_d2 && res_erase == erase_d2);
  assign hold_ok = !(rst_ni && !reset_q && !active_q) || (res_valid == res_valid_q &&
      res_data == res_data_q && res_status == res_status_q &&
      res_syndrome == res_syndrome_q && res_bad_chan == res_bad_chan_q);

  f_zero :
  assert property (@(posedge clk_i) zero_ok);
  f_syndrome :
  assert property (@(posedge clk_i) syndrome_all_ok);
  f_pass :
  assert property (@(posedge clk_i) pass_ok);
  f_hold :
  assert property (@(posedge clk_i) hold_ok);
  f_reset_valid :
  assert property (@(posedge clk_i) !reset_q || !res_valid);
`else
  logic [DataW+NumCodewords*(2+SyndW+ChanW):0] res_stable;

  assign res_stable = {res_valid, res_data, res_status, res_syndrome, res_bad_chan};

  // RANDOM MODE
  a_random_correct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) && erase_d2 == '0 |-> codeword_ok == '1 && data_ok);

  // ERASURE MODE
  a_erasure_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) && live_count == 3'd3 && decodable != '1
    |-> any_uncorr && res_data == '0);

  a_erasure_rebuild :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) && live_count == 3'd3 && decodable == '1
    |-> res_status == {NumCodewords{CwErased}} && res_data == expect_data);

  // EVERY MODE
  a_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) |-> codeword_ok == '1 && data_ok)
  else
    $error(
        "decode: status %p, expected %p %p %p %p, data %h, expected %h, shares %h, erase %b",
        res_status,
        g_codeword[0].expect_status,
        g_codeword[1].expect_status,
        g_codeword[2].expect_status,
        g_codeword[3].expect_status,
        res_data,
        expect_data,
        share_d2,
        erase_d2
    );
  a_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) |-> syndrome_ok == '1);
  a_zero_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_uncorr |-> res_data == '0);

  // TIMING AND PASS-THROUGH
  a_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled == FillW'(Latency) |-> res_valid == valid_d2 && res_kind == kind_d2 &&
    res_tx_slot == tx_slot_d2 && res_erase == erase_d2);
  // verilog_format: off
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && $past(rst_ni) && !$past(active) |-> $stable(res_stable));
  // verilog_format: on
  a_reset_valid :
  assert property (@(posedge clk_i) !rst_ni |=> !res_valid);
`endif

endmodule

bind ldr_dec ldr_codec_chk u_codec_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active      (tbase.active),
    .dec_valid   (dec.valid),
    .dec_kind    (dec.kind),
    .dec_tx_slot (dec.tx_slot),
    .dec_share   (dec.share),
    .dec_erase   (dec.erase),
    .res_valid   (res.valid),
    .res_kind    (res.kind),
    .res_tx_slot (res.tx_slot),
    .res_data    (res.data),
    .res_status  (res.status),
    .res_bad_chan(res.bad_chan),
    .res_syndrome(res.syndrome),
    .res_erase   (res.erase)
);
