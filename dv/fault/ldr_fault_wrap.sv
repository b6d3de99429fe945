// Flat-port wrapper of the fault policy for lint and proofs.
module ldr_fault_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned WordsLog2   = WordAddrW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             init_busy_i,

    // TIME BASE
    input logic                 active_i,
    input logic [    SlotW-1:0] slot_i,
    input logic [FrameNumW-1:0] frame_i,
    input logic                 frame_edge_i,
    input logic                 running_i,

    // DECODED WORDS AND SHARE READS
    input logic res_valid_i,
    input cw_status_e [NumCodewords-1:0] res_status_i,
    input logic [NumCodewords-1:0][ChanW-1:0] res_bad_chan_i,
    input logic [NumCodewords-1:0][SyndW-1:0] res_syndrome_i,
    input logic [NumLinks-1:0] rd_valid_i,  // processor, scrub, rebuild
    input logic [NumLinks-1:0][WordAddrW-1:0] rd_addr_i,
    input logic [GroupW-1:0] proc_rd_group_i,

    // LINKS AND EXCHANGE
    input logic    [   NumLinks-1:0] crc_error_i,
    input logic    [   NumLinks-1:0] missing_i,
    input logic                      agree_valid_i,
    input record_t [NumChannels-1:0] agree_rec_i,
    input logic    [   NumLinks-1:0] agree_lost_i,

    // CONFIGURATION
    input logic                      scrub_en_i,
    input logic      [          1:0] scrub_period_i,
    input logic      [ErrCountW-1:0] accuse_threshold_i,
    input logic      [ErrCountW-1:0] accuse_threshold_next_i,
    input logic      [          3:0] accuse_window_i,
    input logic      [          7:0] cmd_watchdog_i,
    input logic      [          7:0] start_watchdog_i,
    input logic                      cmd_write_i,
    input cmd_word_t                 cmd_word_i,

    // REBUILD
    input  logic             rebuild_busy_i,
    input  logic             rebuild_done_i,
    input  logic             rebuild_error_i,
    input  logic [      7:0] rebuild_progress_i,
    input  logic             rebuild_lost_i,
    input  logic [      2:0] wb_lost_i,
    output logic             rebuild_start_o,
    output logic [ChanW-1:0] rebuild_target_o,

    // OWN RECORD FIELDS
    output health_t                  own_health_o,
    output logic      [PayloadW-1:0] own_report_o,
    output cmd_word_t                own_command_o,

    // AGREED STATUS
    output logic [NumChannels-1:0] exclude_o,
    output logic                   adopted_o,
    output logic                   cluster_run_o,
    output logic                   rebuild_active_o,
    output logic [      ChanW-1:0] rebuild_target_state_o,
    output logic [            7:0] rebuild_progress_o,
    output logic                   rebuild_failed_o,
    output logic                   rebuild_wb_lost_o,
    output logic                   cmd_busy_o,
    output logic [            7:0] cmd_seq_o,
    output logic                   cmd_failed_o,
    output logic [            1:0] start_state_o,
    output logic                   restart_o,
    output logic                   ev_exclude_o,
    output logic                   ev_include_o,
    output logic                   ev_rebuild_done_o,
    output logic                   ev_cmd_done_o
);

  ldr_time_if tbase ();
  ldr_res_if res ();
  ldr_shreq_if proc_mon ();
  ldr_shreq_if scrub_mon ();
  ldr_shreq_if rebuild_mon ();
  ldr_linkstat_if link_stat0 ();
  ldr_linkstat_if link_stat1 ();
  ldr_linkstat_if link_stat2 ();
  ldr_agree_if agree ();
  ldr_regcfg_if regcfg ();
  ldr_local_if own ();
  ldr_fstat_if fstat ();
  ldr_rebuild_if rebuild ();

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

  assign res.valid = res_valid_i;
  assign res.kind = SlotProc;
  assign res.tx_slot = '0;
  assign res.data = '0;
  assign res.status = res_status_i;
  assign res.bad_chan = res_bad_chan_i;
  assign res.syndrome = res_syndrome_i;
  assign res.erase = '0;

  assign proc_mon.rd_valid = rd_valid_i[0];
  assign proc_mon.rd_addr = rd_addr_i[0];
  assign proc_mon.rd_group = proc_rd_group_i;
  assign scrub_mon.rd_valid = rd_valid_i[1];
  assign scrub_mon.rd_addr = rd_addr_i[1];
  assign scrub_mon.rd_group = '0;
  assign rebuild_mon.rd_valid = rd_valid_i[2];
  assign rebuild_mon.rd_addr = rd_addr_i[2];
  assign rebuild_mon.rd_group = '0;

  assign link_stat0.aligned = 1'b1;
  assign link_stat0.crc_error = crc_error_i[0];
  assign link_stat0.missing = missing_i[0];
  assign link_stat1.aligned = 1'b1;
  assign link_stat1.crc_error = crc_error_i[1];
  assign link_stat1.missing = missing_i[1];
  assign link_stat2.aligned = 1'b1;
  assign link_stat2.crc_error = crc_error_i[2];
  assign link_stat2.missing = missing_i[2];

  assign agree.valid = agree_valid_i;
  assign agree.rec = agree_rec_i;
  assign agree.lost = agree_lost_i;

  assign regcfg.link_comp = '0;
  assign regcfg.own_settings = '0;
  assign regcfg.scrub_en = scrub_en_i;
  assign regcfg.scrub_period = scrub_period_i;
  assign regcfg.rebuild_rate = '0;
  assign regcfg.narrow_band = 1'b0;
  assign regcfg.accuse_threshold = accuse_threshold_i;
  assign regcfg.accuse_threshold_next = accuse_threshold_next_i;
  assign regcfg.accuse_window = accuse_window_i;
  assign regcfg.cmd_watchdog = cmd_watchdog_i;
  assign regcfg.start_watchdog = start_watchdog_i;
  assign regcfg.irq_enable = '0;
  assign regcfg.cmd_write = cmd_write_i;
  assign regcfg.cmd_word = cmd_word_i;

  assign rebuild.busy = rebuild_busy_i;
  assign rebuild.done = rebuild_done_i;
  assign rebuild.error = rebuild_error_i;
  assign rebuild.progress = rebuild_progress_i;
  assign rebuild.lost = rebuild_lost_i;
  assign rebuild.wb_lost = wb_lost_i;

  // write side of the monitored requesters, not read by the policy
  assign proc_mon.rd_stamp = '0;
  assign proc_mon.wr_valid = 1'b0;
  assign proc_mon.wr_ready = 1'b0;
  assign proc_mon.wr_addr = '0;
  assign proc_mon.wr_share = '0;
  assign proc_mon.wr_writeback = 1'b0;
  assign proc_mon.wr_stamp = '0;
  assign scrub_mon.rd_stamp = '0;
  assign scrub_mon.wr_valid = 1'b0;
  assign scrub_mon.wr_ready = 1'b0;
  assign scrub_mon.wr_addr = '0;
  assign scrub_mon.wr_share = '0;
  assign scrub_mon.wr_writeback = 1'b0;
  assign scrub_mon.wr_stamp = '0;
  assign rebuild_mon.rd_stamp = '0;
  assign rebuild_mon.wr_valid = 1'b0;
  assign rebuild_mon.wr_ready = 1'b0;
  assign rebuild_mon.wr_addr = '0;
  assign rebuild_mon.wr_share = '0;
  assign rebuild_mon.wr_writeback = 1'b0;
  assign rebuild_mon.wr_stamp = '0;

  logic unused_members;
  assign unused_members = ^{proc_mon.rd_stamp, proc_mon.wr_valid, proc_mon.wr_ready,
                            proc_mon.wr_addr, proc_mon.wr_share, proc_mon.wr_writeback,
                            proc_mon.wr_stamp, scrub_mon.rd_stamp, scrub_mon.wr_valid,
                            scrub_mon.wr_ready, scrub_mon.wr_addr, scrub_mon.wr_share,
                            scrub_mon.wr_writeback, scrub_mon.wr_stamp, rebuild_mon.rd_stamp,
                            rebuild_mon.wr_valid, rebuild_mon.wr_ready, rebuild_mon.wr_addr,
                            rebuild_mon.wr_share, rebuild_mon.wr_writeback, rebuild_mon.wr_stamp};

  ldr_fault #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) u_fault (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .init_busy_i (init_busy_i),
      .tbase       (tbase),
      .res         (res),
      .proc_mon    (proc_mon),
      .scrub_mon   (scrub_mon),
      .rebuild_mon (rebuild_mon),
      .link_stat0  (link_stat0),
      .link_stat1  (link_stat1),
      .link_stat2  (link_stat2),
      .agree       (agree),
      .regcfg      (regcfg),
      .own         (own),
      .fstat       (fstat),
      .rebuild     (rebuild)
  );

  // OUTPUTS
  assign rebuild_start_o = rebuild.start;
  assign rebuild_target_o = rebuild.target;
  assign own_health_o = own.health;
  assign own_report_o = own.report;
  assign own_command_o = own.command;
  assign exclude_o = fstat.exclude;
  assign adopted_o = fstat.adopted;
  assign cluster_run_o = fstat.cluster_run;
  assign rebuild_active_o = fstat.rebuild_active;
  assign rebuild_target_state_o = fstat.rebuild_target;
  assign rebuild_progress_o = fstat.rebuild_progress;
  assign rebuild_failed_o = fstat.rebuild_failed;
  assign rebuild_wb_lost_o = fstat.rebuild_wb_lost;
  assign cmd_busy_o = fstat.cmd_busy;
  assign cmd_seq_o = fstat.cmd_seq;
  assign cmd_failed_o = fstat.cmd_failed;
  assign start_state_o = fstat.start_state;
  assign restart_o = fstat.restart;
  assign ev_exclude_o = fstat.ev_exclude;
  assign ev_include_o = fstat.ev_include;
  assign ev_rebuild_done_o = fstat.ev_rebuild_done;
  assign ev_cmd_done_o = fstat.ev_cmd_done;

endmodule
