// Flat-port wrapper of the register file for lint and proofs.
module ldr_regs_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned Groups      = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // TIME BASE
    input logic                 active_i,
    input logic [    SlotW-1:0] slot_i,
    input logic [FrameNumW-1:0] frame_i,

    // APB
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // AGREED STATE
    input logic                                     agree_valid_i,
    input record_t [NumChannels-1:0]                agree_rec_i,
    input logic    [NumChannels-1:0]                exclude_i,
    input logic                                     adopted_i,
    input logic                                     cluster_run_i,
    input logic                                     rebuild_active_i,
    input logic    [      ChanW-1:0]                rebuild_target_i,
    input logic    [            7:0]                rebuild_progress_i,
    input logic                                     rebuild_failed_i,
    input logic                                     rebuild_wb_lost_i,
    input logic                                     cmd_busy_i,
    input logic    [            7:0]                cmd_seq_i,
    input logic                                     cmd_failed_i,
    input logic    [            1:0]                start_state_i,
    input logic                                     restart_i,
    input logic    [            3:0]                events_i,
    input logic    [NumChannels-1:0][ErrCountW-1:0] drop_count_i,
    input logic    [       IrqW-1:0]                irq_agreed_i,
    input logic                                     deliver_i,

    // CONFIGURATION
    output logic      [   NumLinks-1:0][LinkCompW-1:0] link_comp_o,
    output settings_t                                  own_settings_o,
    output logic                                       scrub_en_o,
    output logic      [            1:0]                scrub_period_o,
    output logic      [            3:0]                rebuild_rate_o,
    output logic      [  ErrCountW-1:0]                accuse_threshold_o,
    output logic      [            3:0]                accuse_window_o,
    output logic      [            7:0]                cmd_watchdog_o,
    output logic      [            7:0]                start_watchdog_o,
    output logic                                       narrow_band_o,
    output logic      [NumChannels-1:0][     IrqW-1:0] irq_enable_o,
    output logic                                       cmd_write_o,
    output cmd_word_t                                  cmd_word_o,
    output logic                                       irq_o
);

  ldr_time_if tbase ();
  ldr_apb_if apb ();
  ldr_agree_if agree ();
  ldr_fstat_if fstat ();
  ldr_sstat_if sstat ();
  ldr_regcfg_if regcfg ();

  // INPUTS
  assign tbase.active = active_i;
  assign tbase.slot = slot_i;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = active_i && slot_i == '0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  assign apb.paddr = paddr_i;
  assign apb.psel = psel_i;
  assign apb.penable = penable_i;
  assign apb.pwrite = pwrite_i;
  assign apb.pwdata = pwdata_i;
  assign apb.pstrb = pstrb_i;
  assign apb.pprot = pprot_i;

  assign agree.valid = agree_valid_i;
  assign agree.rec = agree_rec_i;
  assign agree.lost = '0;

  assign fstat.exclude = exclude_i;
  assign fstat.adopted = adopted_i;
  assign fstat.cluster_run = cluster_run_i;
  assign fstat.rebuild_active = rebuild_active_i;
  assign fstat.rebuild_target = rebuild_target_i;
  assign fstat.rebuild_progress = rebuild_progress_i;
  assign fstat.rebuild_failed = rebuild_failed_i;
  assign fstat.rebuild_wb_lost = rebuild_wb_lost_i;
  assign fstat.cmd_busy = cmd_busy_i;
  assign fstat.cmd_seq = cmd_seq_i;
  assign fstat.cmd_failed = cmd_failed_i;
  assign fstat.start_state = start_state_i;
  assign fstat.restart = restart_i;
  assign fstat.ev_exclude = events_i[0];
  assign fstat.ev_include = events_i[1];
  assign fstat.ev_rebuild_done = events_i[2];
  assign fstat.ev_cmd_done = events_i[3];

  assign sstat.drop_count = drop_count_i;
  assign sstat.irq_agreed = irq_agreed_i;
  assign sstat.deliver = deliver_i;

  ldr_regs #(
      .FrameCycles(FrameCycles),
      .Groups     (Groups)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .apb         (apb),
      .agree       (agree),
      .fstat       (fstat),
      .sstat       (sstat),
      .regcfg      (regcfg),
      .irq_o       (irq_o)
  );

  // OUTPUTS
  assign prdata_o = apb.prdata;
  assign pready_o = apb.pready;
  assign pslverr_o = apb.pslverr;
  assign link_comp_o = regcfg.link_comp;
  assign own_settings_o = regcfg.own_settings;
  assign scrub_en_o = regcfg.scrub_en;
  assign scrub_period_o = regcfg.scrub_period;
  assign rebuild_rate_o = regcfg.rebuild_rate;
  assign accuse_threshold_o = regcfg.accuse_threshold;
  assign accuse_window_o = regcfg.accuse_window;
  assign cmd_watchdog_o = regcfg.cmd_watchdog;
  assign start_watchdog_o = regcfg.start_watchdog;
  assign narrow_band_o = regcfg.narrow_band;
  assign irq_enable_o = regcfg.irq_enable;
  assign cmd_write_o = regcfg.cmd_write;
  assign cmd_word_o = regcfg.cmd_word;

  // The look-ahead threshold is checked through the fault unit.
  logic unused_outputs;
  assign unused_outputs = ^regcfg.accuse_threshold_next;

endmodule
