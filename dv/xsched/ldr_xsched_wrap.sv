// Flat-port wrapper of the slot schedule for lint and proofs.
module ldr_xsched_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // TIME BASE AND CONFIGURATION
    input logic                   active_i,
    input logic [      SlotW-1:0] slot_i,
    input logic [  FrameNumW-1:0] frame_i,
    input logic                   running_i,
    input logic [NumChannels-1:0] exclude_i,
    input logic [            3:0] rebuild_rate_i,

    // SCHEDULE
    output slot_kind_e             req_kind_o,
    output logic       [SlotW-1:0] req_slot_o,
    output slot_kind_e             ar_kind_o,

    // TRANSMIT
    input  logic                              share_valid_i,
    input  logic [  ShareW-1:0]               share_i,
    input  logic [NumLinks-1:0][PayloadW-1:0] cmd_tx_word_i,
    output logic [NumLinks-1:0][PayloadW-1:0] payload_o,

    // RELEASE
    output logic [NumLinks-1:0]                rd_en_o,
    output logic [NumLinks-1:0][    SlotW-1:0] rd_slot_o,
    output logic [NumLinks-1:0][FrameNumW-1:0] rd_frame_o,
    input  logic [NumLinks-1:0][ PayloadW-1:0] rd_data_i,
    input  logic [NumLinks-1:0]                rd_ok_i,

    // DECODER AND COMMAND PHASE
    output logic                                       dec_valid_o,
    output slot_kind_e                                 dec_kind_o,
    output logic       [      SlotW-1:0]               dec_tx_slot_o,
    output logic       [NumChannels-1:0][  ShareW-1:0] dec_share_o,
    output logic       [NumChannels-1:0]               dec_erase_o,
    output logic                                       cmd_rx_valid_o,
    output slot_kind_e                                 cmd_rx_kind_o,
    output logic       [      SlotW-1:0]               cmd_rx_slot_o,
    output logic       [   NumLinks-1:0][PayloadW-1:0] cmd_rx_word_o,
    output logic       [   NumLinks-1:0]               cmd_rx_ok_o
);

  ldr_time_if tbase ();
  ldr_cfg_if cfg ();
  ldr_sched_if sched ();
  ldr_shrd_if share_rd ();
  ldr_xtx_if tx0 ();
  ldr_xtx_if tx1 ();
  ldr_xtx_if tx2 ();
  ldr_xrx_if rx0 ();
  ldr_xrx_if rx1 ();
  ldr_xrx_if rx2 ();
  ldr_cmd_if cmd ();
  ldr_dec_if dec ();

  // INPUTS
  assign tbase.active = active_i;
  assign tbase.slot = slot_i;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = running_i;
  assign tbase.started = 1'b0;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;
  assign cfg.exclude = exclude_i;
  assign cfg.link_comp = '0;
  assign cfg.scrub_en = 1'b0;
  assign cfg.rebuild_rate = rebuild_rate_i;
  assign cfg.narrow_band = 1'b0;
  assign share_rd.valid = share_valid_i;
  assign share_rd.data = share_i;
  assign cmd.tx_word = cmd_tx_word_i;
  assign rx0.rd_data = rd_data_i[0];
  assign rx0.rd_ok = rd_ok_i[0];
  assign rx1.rd_data = rd_data_i[1];
  assign rx1.rd_ok = rd_ok_i[1];
  assign rx2.rd_data = rd_data_i[2];
  assign rx2.rd_ok = rd_ok_i[2];

  // members the schedule does not read
  logic unused_members;
  assign unused_members = ^{tbase.frame_edge, tbase.started, tbase.tx_ctrl, tbase.tx_state,
                            tbase.tx_subframe, cfg.link_comp, cfg.scrub_en, cfg.narrow_band};

  ldr_xsched #(
      .FrameCycles(FrameCycles)
  ) u_xsched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .cfg         (cfg),
      .sched       (sched),
      .share_rd    (share_rd),
      .tx0         (tx0),
      .tx1         (tx1),
      .tx2         (tx2),
      .rx0         (rx0),
      .rx1         (rx1),
      .rx2         (rx2),
      .cmd         (cmd),
      .dec         (dec)
  );

  // OUTPUTS
  assign req_kind_o = sched.req_kind;
  assign req_slot_o = sched.req_slot;
  assign ar_kind_o = sched.ar_kind;
  assign payload_o = {tx2.payload, tx1.payload, tx0.payload};
  assign rd_en_o = {rx2.rd_en, rx1.rd_en, rx0.rd_en};
  assign rd_slot_o = {rx2.rd_slot, rx1.rd_slot, rx0.rd_slot};
  assign rd_frame_o = {rx2.rd_frame, rx1.rd_frame, rx0.rd_frame};
  assign dec_valid_o = dec.valid;
  assign dec_kind_o = dec.kind;
  assign dec_tx_slot_o = dec.tx_slot;
  assign dec_share_o = dec.share;
  assign dec_erase_o = dec.erase;
  assign cmd_rx_valid_o = cmd.rx_valid;
  assign cmd_rx_kind_o = cmd.rx_kind;
  assign cmd_rx_slot_o = cmd.rx_slot;
  assign cmd_rx_word_o = cmd.rx_word;
  assign cmd_rx_ok_o = cmd.rx_ok;

endmodule
