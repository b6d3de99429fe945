// Flat-port wrapper of the exchange for lint.
module ldr_scx_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // TIME BASE
    input logic                 active_i,
    input logic [    SlotW-1:0] slot_i,
    input logic [FrameNumW-1:0] frame_i,
    input logic                 frame_edge_i,
    input logic                 running_i,

    // COMMAND PHASE
    output logic       [NumLinks-1:0][PayloadW-1:0] tx_word_o,
    input  logic                                    rx_valid_i,
    input  slot_kind_e                              rx_kind_i,
    input  logic       [   SlotW-1:0]               rx_slot_i,
    input  logic       [NumLinks-1:0][PayloadW-1:0] rx_word_i,
    input  logic       [NumLinks-1:0]               rx_ok_i,

    // LOCAL FIELDS, FAULT STATE AND CONFIGURATION
    input health_t                               health_i,
    input logic      [   PayloadW-1:0]           report_i,
    input cmd_word_t                             command_i,
    input logic      [NumChannels-1:0]           exclude_i,
    input logic                                  cluster_run_i,
    input logic                                  restart_i,
    input logic      [NumChannels-1:0][IrqW-1:0] irq_enable_i,
    input settings_t                             own_settings_i,

    // AGREED RECORDS AND STATUS
    output logic                                     agree_valid_o,
    output record_t [NumChannels-1:0]                agree_rec_o,
    output logic    [   NumLinks-1:0]                agree_lost_o,
    output logic    [NumChannels-1:0][ErrCountW-1:0] drop_count_o,
    output logic                                     deliver_o,

    // STREAMS
    input  logic [DataW-1:0] s_tdata_i,
    input  logic [StrbW-1:0] s_tkeep_i,
    input  logic             s_tlast_i,
    input  logic             s_tvalid_i,
    output logic             s_tready_o,
    output logic [DataW-1:0] m_tdata_o,
    output logic [StrbW-1:0] m_tkeep_o,
    output logic             m_tlast_o,
    output logic [ChanW-1:0] m_tid_o,
    output logic             m_tvalid_o,
    input  logic             m_tready_i,

    input  logic [IrqW-1:0] irq_req_i,
    output logic [IrqW-1:0] irq_agreed_o
);

  ldr_time_if tbase ();
  ldr_cmd_if cmd ();
  ldr_local_if own ();
  ldr_fstat_if fstat ();
  ldr_regcfg_if regcfg ();
  ldr_agree_if agree ();
  ldr_sstat_if sstat ();
  ldr_axis_if s_axis ();
  ldr_axis_if m_axis ();

  // INPUTS
  assign tbase.active = active_i;
  assign tbase.slot = slot_i;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = frame_edge_i;
  assign tbase.running = running_i;
  assign tbase.started = 1'b0;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;
  assign cmd.rx_valid = rx_valid_i;
  assign cmd.rx_kind = rx_kind_i;
  assign cmd.rx_slot = rx_slot_i;
  assign cmd.rx_word = rx_word_i;
  assign cmd.rx_ok = rx_ok_i;
  assign own.health = health_i;
  assign own.report = report_i;
  assign own.command = command_i;
  assign fstat.exclude = exclude_i;
  assign fstat.adopted = 1'b1;
  assign fstat.cluster_run = cluster_run_i;
  assign fstat.rebuild_active = 1'b0;
  assign fstat.rebuild_target = '0;
  assign fstat.rebuild_progress = '0;
  assign fstat.rebuild_failed = 1'b0;
  assign fstat.rebuild_wb_lost = 1'b0;
  assign fstat.cmd_busy = 1'b0;
  assign fstat.cmd_seq = '0;
  assign fstat.cmd_failed = 1'b0;
  assign fstat.start_state = '0;
  assign fstat.restart = restart_i;
  assign fstat.ev_exclude = 1'b0;
  assign fstat.ev_include = 1'b0;
  assign fstat.ev_rebuild_done = 1'b0;
  assign fstat.ev_cmd_done = 1'b0;
  assign regcfg.link_comp = '0;
  assign regcfg.own_settings = own_settings_i;
  assign regcfg.scrub_en = 1'b0;
  assign regcfg.scrub_period = '0;
  assign regcfg.rebuild_rate = '0;
  assign regcfg.accuse_threshold = '0;
  assign regcfg.accuse_threshold_next = '0;
  assign regcfg.accuse_window = '0;
  assign regcfg.cmd_watchdog = '0;
  assign regcfg.start_watchdog = '0;
  assign regcfg.narrow_band = 1'b0;
  assign regcfg.irq_enable = irq_enable_i;
  assign regcfg.cmd_write = 1'b0;
  assign regcfg.cmd_word = '0;
  assign s_axis.tdata = s_tdata_i;
  assign s_axis.tkeep = s_tkeep_i;
  assign s_axis.tlast = s_tlast_i;
  assign s_axis.tid = '0;
  assign s_axis.tvalid = s_tvalid_i;
  assign m_axis.tready = m_tready_i;

  ldr_scx #(
      .FrameCycles(FrameCycles)
  ) u_scx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .cmd         (cmd),
      .own         (own),
      .fstat       (fstat),
      .regcfg      (regcfg),
      .agree       (agree),
      .sstat       (sstat),
      .s_axis      (s_axis),
      .m_axis      (m_axis),
      .irq_req_i   (irq_req_i),
      .irq_agreed_o(irq_agreed_o)
  );

  // OUTPUTS
  assign tx_word_o = cmd.tx_word;
  assign agree_valid_o = agree.valid;
  assign agree_rec_o = agree.rec;
  assign agree_lost_o = agree.lost;
  assign drop_count_o = sstat.drop_count;
  assign deliver_o = sstat.deliver;
  assign s_tready_o = s_axis.tready;
  assign m_tdata_o = m_axis.tdata;
  assign m_tkeep_o = m_axis.tkeep;
  assign m_tlast_o = m_axis.tlast;
  assign m_tid_o = m_axis.tid;
  assign m_tvalid_o = m_axis.tvalid;

  // sstat.irq_agreed mirrors irq_agreed_o
  logic unused_irq;
  assign unused_irq = ^sstat.irq_agreed;

  // The exchange does not read the outcome of a rebuild pass.
  logic unused_rebuild;
  assign unused_rebuild = fstat.rebuild_wb_lost;

endmodule
