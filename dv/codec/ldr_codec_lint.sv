// Flat-port wrapper that lets the codec be linted on its own.
module ldr_codec_lint
  import ldr_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      active_i,
    input  logic                                      valid_i,
    input  slot_kind_e                                kind_i,
    input  logic       [       SlotW-1:0]             tx_slot_i,
    input  logic       [ NumChannels-1:0][ShareW-1:0] share_i,
    input  logic       [ NumChannels-1:0]             erase_i,
    input  logic       [       DataW-1:0]             enc_data_i,
    input  logic       [       ChanW-1:0]             channel_id_i,
    output logic       [      ShareW-1:0]             enc_share_o,
    output logic       [ NumChannels-1:0][ShareW-1:0] enc_shares_o,
    output logic                                      valid_o,
    output slot_kind_e                                kind_o,
    output logic       [       SlotW-1:0]             tx_slot_o,
    output logic       [       DataW-1:0]             data_o,
    output cw_status_e [NumCodewords-1:0]             status_o,
    output logic       [NumCodewords-1:0][ ChanW-1:0] bad_chan_o,
    output logic       [NumCodewords-1:0][ SyndW-1:0] syndrome_o,
    output logic       [ NumChannels-1:0]             erase_o
);

  ldr_time_if tbase ();
  ldr_dec_if dec ();
  ldr_res_if res ();

  assign tbase.active = active_i;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  assign dec.valid = valid_i;
  assign dec.kind = kind_i;
  assign dec.tx_slot = tx_slot_i;
  assign dec.share = share_i;
  assign dec.erase = erase_i;

  ldr_enc u_enc (
      .data_i      (enc_data_i),
      .channel_id_i(channel_id_i),
      .share_o     (enc_share_o),
      .shares_o    (enc_shares_o)
  );

  ldr_dec u_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (tbase),
      .dec   (dec),
      .res   (res)
  );

  assign valid_o = res.valid;
  assign kind_o = res.kind;
  assign tx_slot_o = res.tx_slot;
  assign data_o = res.data;
  assign status_o = res.status;
  assign bad_chan_o = res.bad_chan;
  assign syndrome_o = res.syndrome;
  assign erase_o = res.erase;

endmodule
