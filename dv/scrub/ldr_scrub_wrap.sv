// Flat-port wrapper of the scrubber for lint and proofs.
module ldr_scrub_wrap
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned WordsLog2   = WordAddrW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    input logic                       active_i,
    input logic       [FrameNumW-1:0] frame_i,
    input slot_kind_e                 req_kind_i,
    input slot_kind_e                 ar_kind_i,
    input logic       [    SlotW-1:0] req_slot_i,
    input logic                       scrub_en_i,
    input logic       [          1:0] scrub_period_i,

    input logic                          res_valid_i,
    input slot_kind_e                    res_kind_i,
    input logic       [       SlotW-1:0] res_tx_slot_i,
    input logic       [       DataW-1:0] res_data_i,
    input cw_status_e [NumCodewords-1:0] res_status_i,

    input  logic [StampW-1:0]                rd_stamp_i,
    input  logic [       1:0]                wr_ready_i,
    output logic [       1:0]                rd_valid_o,
    output logic [       1:0][WordAddrW-1:0] rd_addr_o,
    output logic [       1:0]                wr_valid_o,

    input  logic       start_i,
    output logic       busy_o,
    output logic       done_o,
    output logic       error_o,
    output logic [7:0] progress_o,
    output logic       lost_o,
    output logic [2:0] wb_lost_o
);

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_regcfg_if regcfg ();
  ldr_res_if res ();
  ldr_shreq_if scrub ();
  ldr_shreq_if rebuild ();
  ldr_rebuild_if ctl ();

  // TIME BASE AND SCHEDULE
  assign tbase.active = active_i;
  assign tbase.slot = '0;
  assign tbase.frame = frame_i;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;
  assign sched.req_kind = req_kind_i;
  assign sched.req_slot = req_slot_i;
  assign sched.ar_kind = ar_kind_i;

  // CONFIGURATION
  assign regcfg.link_comp = '0;
  assign regcfg.own_settings = '0;
  assign regcfg.scrub_en = scrub_en_i;
  assign regcfg.scrub_period = scrub_period_i;
  assign regcfg.rebuild_rate = '0;
  assign regcfg.accuse_threshold = '0;
  assign regcfg.accuse_threshold_next = '0;
  assign regcfg.accuse_window = '0;
  assign regcfg.cmd_watchdog = '0;
  assign regcfg.start_watchdog = '0;
  assign regcfg.narrow_band = 1'b0;
  assign regcfg.irq_enable = '0;
  assign regcfg.cmd_write = 1'b0;
  assign regcfg.cmd_word = '0;

  // RESULTS
  assign res.valid = res_valid_i;
  assign res.kind = res_kind_i;
  assign res.tx_slot = res_tx_slot_i;
  assign res.data = res_data_i;
  assign res.status = res_status_i;
  assign res.bad_chan = '0;
  assign res.syndrome = '0;
  assign res.erase = '0;

  // SHARE PORTS
  assign scrub.rd_stamp = rd_stamp_i;
  assign rebuild.rd_stamp = rd_stamp_i;
  assign scrub.wr_ready = wr_ready_i[0];
  assign rebuild.wr_ready = wr_ready_i[1];
  assign rd_valid_o = {rebuild.rd_valid, scrub.rd_valid};
  assign rd_addr_o = {rebuild.rd_addr, scrub.rd_addr};
  assign wr_valid_o = {rebuild.wr_valid, scrub.wr_valid};

  // PASS CONTROL
  assign ctl.start = start_i;
  assign ctl.target = '0;
  assign busy_o = ctl.busy;
  assign done_o = ctl.done;
  assign error_o = ctl.error;
  assign progress_o = ctl.progress;
  assign lost_o = ctl.lost;
  assign wb_lost_o = ctl.wb_lost;

  ldr_scrub #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .sched       (sched),
      .regcfg      (regcfg),
      .res         (res),
      .scrub       (scrub),
      .rebuild     (rebuild),
      .ctl         (ctl)
  );

  // Addresses, shares and stamps are watched by the bound checker.
  logic unused_outputs;
  assign unused_outputs = ^{scrub.rd_addr, scrub.wr_addr, scrub.wr_share, scrub.wr_writeback,
                            scrub.wr_stamp, rebuild.rd_addr, rebuild.wr_addr, rebuild.wr_share,
                            rebuild.wr_writeback, rebuild.wr_stamp, scrub.rd_group,
                            rebuild.rd_group, regcfg.own_settings};

endmodule
