// Proof harness of the decoder: free data, error positions, error values and slack.
module ldr_codec_formal
  import ldr_pkg::*;
#(
    parameter int FreeCodeword = -1  // the only codeword left free, or -1 for all four
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      active,
    input logic                                      valid,
    input slot_kind_e                                kind,
    input logic       [       SlotW-1:0]             tx_slot,
    input logic       [       DataW-1:0]             data_i,
    input logic       [NumCodewords-1:0][ ChanW-1:0] error_chan,
    input logic       [NumCodewords-1:0][  SymW-1:0] error_value_i,
    input logic       [ NumChannels-1:0]             erase,
    input logic       [ NumChannels-1:0][ShareW-1:0] raw_share_i
);

  localparam int unsigned MaxSlack = 2;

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
  // A proof run can tie all but one codeword to zero. The four codewords are copies of
  // one generate block, and the solver takes far longer on all four at once.
  logic [DataW-1:0] data;
  logic [NumCodewords-1:0][SymW-1:0] error_value;
  logic [NumChannels-1:0][ShareW-1:0] raw_share;

  for (genvar j = 0; j < NumCodewords; j++) begin : g_free
    localparam bit Free = FreeCodeword < 0 || FreeCodeword == j;

    assign data[16*j+:16] = Free ? data_i[16*j+:16] : '0;
    assign error_value[j] = Free ? error_value_i[j] : '0;
    for (genvar k = 0; k < NumChannels; k++) begin : g_channel
      assign raw_share[k][j*SymW+:SymW] = Free ? raw_share_i[k][j*SymW+:SymW] : '0;
    end
  end

  logic [NumChannels-1:0][ShareW-1:0] codeword_shares;
  logic [NumChannels-1:0][ShareW-1:0] error_shares;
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

  assign dec.valid = valid;
  assign dec.kind = kind;
  assign dec.tx_slot = tx_slot;
  assign dec.erase = erase;

`ifdef CODEC_FREE
  assign dec.share = raw_share;
`else
  for (genvar k = 0; k < NumChannels; k++) begin : g_share
    assign dec.share[k] = erase[k] ? raw_share[k] : codeword_shares[k] ^ error_shares[k];
  end
`endif

  ldr_dec u_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (tbase),
      .dec   (dec),
      .res   (res)
  );

  // ENVIRONMENT
  logic first = 1'b1;
  logic [1:0] idle_run = '0;
  logic [1:0] filled = '0;
  logic [DataW-1:0] data_d1;
  logic [DataW-1:0] data_d2;
  logic [NumCodewords-1:0] hit_d1;
  logic [NumCodewords-1:0] hit_d2;
  logic [NumCodewords-1:0][ChanW-1:0] chan_d1;
  logic [NumCodewords-1:0][ChanW-1:0] chan_d2;
  logic [NumCodewords-1:0] hit;

  always_comb begin
    for (int j = 0; j < NumCodewords; j++) begin
      hit[j] = error_value[j] != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
    idle_run <= active ? 2'd0 : idle_run + 2'd1;
    if (!rst_ni) begin
      filled <= '0;
    end else if (active && filled != 2'd2) begin
      filled <= filled + 2'd1;
    end
    if (active) begin
      data_d1 <= data;
      data_d2 <= data_d1;
      hit_d1  <= hit;
      hit_d2  <= hit_d1;
      chan_d1 <= error_chan;
      chan_d2 <= chan_d1;
    end
  end

  m_reset :
  assume property (@(posedge clk_i) !first || !rst_ni);
  m_slack :
  assume property (@(posedge clk_i) active || idle_run < 2'(MaxSlack));

  // PROPERTIES
  logic checking;
  logic any_hit;

  assign checking = rst_ni && filled == 2'd2;
  assign any_hit  = hit_d2 != '0;

`ifdef CODEC_SINGLE
  // Any single symbol error per codeword is corrected, for all data.
  logic single_ok;

  always_comb begin
    single_ok = res.data == data_d2;
    for (int j = 0; j < NumCodewords; j++) begin
      single_ok &= hit_d2[j] ? (res.status[j] == CwCorrected && res.bad_chan[j] == chan_d2[j])
          : res.status[j] == CwClean;
    end
  end

  m_no_erase :
  assume property (@(posedge clk_i) erase == '0);
  p_single :
  assert property (@(posedge clk_i) !checking || single_ok);
`endif

`ifdef CODEC_ERASURE
  // With one erasure, any further error is flagged and never returned as data.
  logic erasure_ok;
  logic chan_live;

  always_comb begin
    chan_live = 1'b1;
    for (int j = 0; j < NumCodewords; j++) begin
      chan_live &= !erase[error_chan[j]];
    end
    erasure_ok = any_hit ? res.data == '0 : res.data == data_d2;
    for (int j = 0; j < NumCodewords; j++) begin
      erasure_ok &= hit_d2[j] ? res.status[j] == CwUncorr : res.status[j] == CwErased;
    end
  end

  m_one_erasure :
  assume property (@(posedge clk_i) erase != '0 && (erase & (erase - 1'b1)) == '0 && chan_live);
  p_erasure :
  assert property (@(posedge clk_i) !checking || erasure_ok);
`endif

endmodule
