module ldr_codec_formal
  import ldr_pkg::*;
  import ldr_gf_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     active,
    input logic                                     valid,
    input slot_kind_e                               kind,
    input logic       [       SlotW-1:0]            tx_slot,
    input logic       [       DataW-1:0]            data,
    input logic       [NumCodewords-1:0][ChanW-1:0] error_chan,
    input logic       [NumCodewords-1:0][ SymW-1:0] error_value,
    input logic       [       ChanW-1:0]            erase_chan,
    input logic       [      ShareW-1:0]            erase_share
);

  localparam int unsigned LaneW = DataW / NumCodewords;

  ldr_time_if tbase ();
  ldr_dec_if dec ();
  ldr_res_if res ();

  assign tbase.active = active;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  // STIMULUS
  logic [NumChannels-1:0][ShareW-1:0] codeword_shares;
  logic [NumChannels-1:0][ShareW-1:0] error_shares;
  logic [NumChannels-1:0] erase;
  logic [ShareW-1:0] unused_share;

  ldr_enc u_enc (
      .data_i      (data),
      .channel_id_i('0),
      .share_o     (unused_share),
      .shares_o    (codeword_shares)
  );

  always_comb begin
    error_shares = '0;
    for (int j = 0; j < NumCodewords; j++) begin
      error_shares[error_chan[j]][j*SymW+:SymW] = error_value[j];
    end
  end

`ifdef CODEC_ERASURE
  assign erase = NumChannels'(1) << erase_chan;
`else
  assign erase = '0;
`endif

  assign dec.valid = valid;
  assign dec.kind = kind;
  assign dec.tx_slot = tx_slot;
  assign dec.erase = erase;

  for (genvar k = 0; k < NumChannels; k++) begin : g_share
    assign dec.share[k] = erase[k] ? erase_share : codeword_shares[k] ^ error_shares[k];
  end

  ldr_dec u_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (tbase),
      .dec   (dec),
      .res   (res)
  );

  // INPUTS HELD WITH THE PIPELINE
  logic first = 1'b1;
  logic [1:0] filled = '0;
  logic [DataW-1:0] data_d1;
  logic [DataW-1:0] data_d2;
  logic [NumCodewords-1:0][SymW-1:0] value_d1;
  logic [NumCodewords-1:0][SymW-1:0] value_d2;
  logic [NumCodewords-1:0][ChanW-1:0] chan_d1;
  logic [NumCodewords-1:0][ChanW-1:0] chan_d2;
  logic [ChanW-1:0] erase_chan_d1;
  logic [NumChannels-1:0] erase_d1;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
    if (!rst_ni) begin
      filled <= '0;
    end else if (active && filled != 2'd2) begin
      filled <= filled + 2'd1;
    end
    if (active) begin
      data_d1       <= data;
      data_d2       <= data_d1;
      value_d1      <= error_value;
      value_d2      <= value_d1;
      chan_d1       <= error_chan;
      chan_d2       <= chan_d1;
      erase_chan_d1 <= erase_chan;
    end
  end

`ifdef CODEC_ERASURE
  assign erase_d1 = NumChannels'(1) << erase_chan_d1;
`else
  assign erase_d1 = '0;
`endif

  m_reset :
  assume property (@(posedge clk_i) !first || !rst_ni);

  // SYNDROME OF THE ERROR ALONE
  // The decoder reads an erased symbol as zero, which is the same as adding the codeword
  // symbol as a second error. The expected stage 1 state is rebuilt from the held inputs.
  logic [NumChannels-1:0][ShareW-1:0] codeword_d1;
  logic [ShareW-1:0] unused_share_d1;
  logic [NumCodewords-1:0] stage1_ok;

  ldr_enc u_enc_d1 (
      .data_i      (data_d1),
      .channel_id_i('0),
      .share_o     (unused_share_d1),
      .shares_o    (codeword_d1)
  );

  for (genvar j = 0; j < NumCodewords; j++) begin : g_lane
    sym_t [NumChannels-1:0] delta;
    sym_t [NumChannels-1:0] term1;
    sym_t [NumChannels-1:0] term2;
    sym_t [NumMsgSyms-1:0] message;
    sym_t [NumChannels-1:0] error;
    sym_t synd1;
    sym_t synd2;

    for (genvar k = 0; k < NumChannels; k++) begin : g_error
      assign error[k] = chan_d1[j] == ChanW'(k) ? value_d1[j] : '0;
    end

    for (genvar k = 0; k < NumChannels; k++) begin : g_symbol
      localparam gf_matrix_t Locator = gf_matrix(locator(k));
      localparam gf_matrix_t LocatorSq = gf_matrix(gf_mul(locator(k), locator(k)));

      assign delta[k] = erase_d1[k] ? codeword_d1[k][j*SymW+:SymW] : error[k];
      assign term1[k] = gf_apply(delta[k], Locator);
      assign term2[k] = gf_apply(delta[k], LocatorSq);
    end

    for (genvar k = 0; k < NumMsgSyms; k++) begin : g_message
      assign message[k] = erase_d1[k] ? '0 : data_d1[j*LaneW+k*SymW+:SymW] ^ delta[k];
    end

    assign synd1 = term1[0] ^ term1[1] ^ term1[2] ^ term1[3];
    assign synd2 = term2[0] ^ term2[1] ^ term2[2] ^ term2[3];

    assign stage1_ok[j] = u_dec.synd1_q1[j] == synd1 && u_dec.synd2_q1[j] == synd2 &&
        u_dec.message_q1[j] == message && !(erase_d1[chan_d1[j]] && value_d1[j] != '0);
  end

  // STAGE 1 LEMMA
  // Stage 2 is then proved from the syndrome of the error pattern, so the solver never
  // has to cancel the codeword out of the syndrome and decode in the same step.
  logic lemma_ok;

  assign lemma_ok = u_dec.erase_q1 == erase_d1 &&
      u_dec.mode_q1 == (erase_d1 == '0 ? 2'd0 : 2'd1) && stage1_ok == '1;

  p_stage1 :
  assert property (@(posedge clk_i) !(rst_ni && filled != '0) || lemma_ok);

  // CHECKER LEMMA
  // The bound checker keeps its own copy of the inputs and its own fill count. They are
  // tied to the decoder and the held inputs here, so that its rules are inductive. The
  // checker ignores erased symbols, and so does this lemma.
  logic [NumChannels-1:0] share_ok;
  logic checker_ok;

  for (genvar k = 0; k < NumChannels; k++) begin : g_checker_share
    logic [ShareW-1:0] error_share;

    for (genvar j = 0; j < NumCodewords; j++) begin : g_lane_error
      assign error_share[j*SymW+:SymW] = g_lane[j].error[k];
    end

    assign share_ok[k] = erase_d1[k] ||
        u_dec.u_codec_chk.share_d1[k] == (codeword_d1[k] ^ error_share);
  end

  assign checker_ok = u_dec.u_codec_chk.valid_d1 == u_dec.valid_q1 &&
      u_dec.u_codec_chk.kind_d1 == u_dec.kind_q1 &&
      u_dec.u_codec_chk.tx_slot_d1 == u_dec.tx_slot_q1 &&
      u_dec.u_codec_chk.erase_d1 == u_dec.erase_q1 && share_ok == '1;

  p_checker :
  assert property (@(posedge clk_i) !(rst_ni && filled != '0) || checker_ok);
  p_checker_filled :
  assert property (@(posedge clk_i) first || u_dec.u_codec_chk.filled == filled);

  // RESULT
  logic checking;
  logic [NumCodewords-1:0] hit;

  assign checking = rst_ni && filled == 2'd2;

  always_comb begin
    for (int j = 0; j < NumCodewords; j++) begin
      hit[j] = value_d2[j] != '0;
    end
  end

`ifdef CODEC_RANDOM
  logic random_ok;

  always_comb begin
    random_ok = res.data == data_d2;
    for (int j = 0; j < NumCodewords; j++) begin
      random_ok &= hit[j] ?
          res.status[j] == CwCorrected && res.bad_chan[j] == chan_d2[j] :
          res.status[j] == CwClean && res.bad_chan[j] == '0;
    end
  end

  p_random :
  assert property (@(posedge clk_i) !checking || random_ok);
`endif

`ifdef CODEC_ERASURE
  logic erasure_ok;
  logic error_live;

  always_comb begin
    error_live = 1'b1;
    for (int j = 0; j < NumCodewords; j++) begin
      error_live &= error_chan[j] != erase_chan;
    end
  end

  always_comb begin
    erasure_ok = res.data == (hit != '0 ? '0 : data_d2) && res.bad_chan == '0;
    for (int j = 0; j < NumCodewords; j++) begin
      erasure_ok &= res.status[j] == (hit[j] ? CwUncorr : CwErased);
    end
  end

  m_error_live :
  assume property (@(posedge clk_i) error_live);
  p_erasure :
  assert property (@(posedge clk_i) !checking || erasure_ok);
`endif

endmodule
