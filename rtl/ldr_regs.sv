// APB4 register file with frame-edge commit, agreed policy settings and agreed status copies.
module ldr_regs
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned Groups      = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    ldr_time_if.dst    tbase,
    ldr_apb_if.target  apb,
    ldr_agree_if.dst   agree,
    ldr_fstat_if.dst   fstat,
    ldr_sstat_if.dst   sstat,
    ldr_regcfg_if.regs regcfg,

    output logic irq_o
);

  localparam int unsigned LastSlot = FrameCycles - 2;
  localparam int unsigned IrqStatusW = IrqW + 5;
  localparam int unsigned SubW = $clog2(NumChannels * ReportSlices);
  localparam logic [ApbDataW-1:0] IdValue = 32'h4c44_5243;
  localparam logic [ApbDataW-1:0] VersionValue = 32'h0001_0002;

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;
  typedef logic [SubW-1:0] sub_t;
  typedef logic [IrqStatusW-1:0] irq_bits_t;

  // OFFSETS
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrVersion = 12'h004;
  localparam addr_t AddrGroups = 12'h008;
  localparam addr_t AddrLinkComp = 12'h040;
  localparam addr_t AddrScrub = 12'h044;
  localparam addr_t AddrRebuildRate = 12'h048;
  localparam addr_t AddrAccuse = 12'h04c;
  localparam addr_t AddrWatchdog = 12'h050;
  localparam addr_t AddrIrqSourceEnable = 12'h054;
  localparam addr_t AddrFrameBand = 12'h058;
  localparam addr_t AddrCmd = 12'h080;
  localparam addr_t AddrCmdStatus = 12'h084;
  localparam addr_t AddrIrqStatus = 12'h0c0;
  localparam addr_t AddrIrqEnable = 12'h0c4;
  localparam addr_t AddrIrqAgreed = 12'h0c8;
  localparam addr_t AddrFaultStatus = 12'h100;
  localparam addr_t AddrRebuildStatus = 12'h104;
  localparam addr_t AddrFrame = 12'h108;
  localparam addr_t AddrDropCount = 12'h110;  // one word per source
  localparam addr_t AddrWbLost = 12'h120;  // one word per channel
  localparam addr_t AddrHealth = 12'h140;  // one word per channel
  localparam addr_t AddrReport = 12'h400;  // 16 slices per channel

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegVersion,
    RegGroups,
    RegLinkComp,
    RegScrub,
    RegRebuildRate,
    RegAccuse,
    RegWatchdog,
    RegIrqSourceEnable,
    RegFrameBand,
    RegCmd,
    RegCmdStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegIrqAgreed,
    RegFaultStatus,
    RegRebuildStatus,
    RegFrame,
    RegDropCount,
    RegWbLost,
    RegHealth,
    RegReport
  } reg_e;

  typedef enum logic [1:0] {
    AccessDecode,
    AccessRead,
    AccessRespond
  } access_stage_e;

  typedef logic [NumLinks-1:0][LinkCompW-1:0] link_comp_t;

  // LINK_COMP is kept apart because a restart leaves it alone.
  typedef struct packed {
    settings_t                        settings;
    logic [NumChannels-1:0][IrqW-1:0] irq_enable;
  } config_t;

  localparam config_t ConfigReset = '{settings: SettingsReset, irq_enable: '1};
  localparam link_comp_t LinkCompResetAll = {NumLinks{LinkCompReset}};

  if (Groups < 1 || Groups > MaxGroups) begin : g_bad_groups
    $fatal(1, "Groups must be from 1 to MaxGroups");
  end

  // ADDRESS DECODE
  typedef struct packed {
    reg_e reg_id;
    sub_t sub;
    logic writable;
  } decode_t;

  function automatic decode_t decode(input addr_t addr);
    decode_t result;
    result = '{reg_id: RegNone, sub: '0, writable: 1'b0};
    if (addr >= AddrReport && addr < AddrReport + addr_t'(4 * NumChannels * ReportSlices)) begin
      result.reg_id = RegReport;
      result.sub = addr[2+:SubW];
    end else if (addr >= AddrHealth && addr < AddrHealth + addr_t'(4 * NumChannels)) begin
      result.reg_id = RegHealth;
      result.sub = sub_t'(addr[2+:ChanW]);
    end else if (addr >= AddrDropCount && addr < AddrDropCount + addr_t'(4 * NumChannels)) begin
      result.reg_id = RegDropCount;
      result.sub = sub_t'(addr[2+:ChanW]);
    end else if (addr >= AddrWbLost && addr < AddrWbLost + addr_t'(4 * NumChannels)) begin
      result.reg_id = RegWbLost;
      result.sub = sub_t'(addr[2+:ChanW]);
    end else begin
      unique case (addr)
        AddrId: result.reg_id = RegId;
        AddrVersion: result.reg_id = RegVersion;
        AddrGroups: result.reg_id = RegGroups;
        AddrLinkComp: result.reg_id = RegLinkComp;
        AddrScrub: result.reg_id = RegScrub;
        AddrRebuildRate: result.reg_id = RegRebuildRate;
        AddrAccuse: result.reg_id = RegAccuse;
        AddrWatchdog: result.reg_id = RegWatchdog;
        AddrIrqSourceEnable: result.reg_id = RegIrqSourceEnable;
        AddrFrameBand: result.reg_id = RegFrameBand;
        AddrCmd: result.reg_id = RegCmd;
        AddrCmdStatus: result.reg_id = RegCmdStatus;
        AddrIrqStatus: result.reg_id = RegIrqStatus;
        AddrIrqEnable: result.reg_id = RegIrqEnable;
        AddrIrqAgreed: result.reg_id = RegIrqAgreed;
        AddrFaultStatus: result.reg_id = RegFaultStatus;
        AddrRebuildStatus: result.reg_id = RegRebuildStatus;
        AddrFrame: result.reg_id = RegFrame;
        default: result.reg_id = RegNone;
      endcase
    end
    if (addr[1:0] != 2'b00) begin
      result.reg_id = RegNone;
    end
    result.writable = result.reg_id inside {RegLinkComp, RegScrub, RegRebuildRate, RegAccuse,
                                            RegWatchdog, RegIrqSourceEnable, RegFrameBand,
                                            RegCmd, RegIrqStatus, RegIrqEnable};
    return result;
  endfunction

  // ACCESS SEQUENCE
  // A transfer steps through decode, read and respond on active cycles of its access phase.
  // Anything that cuts it off (cluster reset, restart, PSEL dropped) starts it over.
  access_stage_e stage_q;
  reg_e          reg_q;
  sub_t          sub_q;
  logic          write_q;
  logic          error_q;
  data_t         rdata_q;
  logic          access;
  logic          live;
  logic          respond;
  logic          ready;
  logic          write_ok;
  decode_t       decoded;
  logic          bad_write;

  assign access = apb.psel & apb.penable;
  assign live = tbase.active & fstat.cluster_run & ~fstat.restart;
  assign respond = live & access & (stage_q == AccessRespond);
  assign ready = live & (stage_q == AccessRespond);
  assign write_ok = respond & write_q & ~error_q;

  assign decoded = decode(apb.paddr);
  assign bad_write = apb.pwrite & (!decoded.writable || apb.pstrb != 4'hf || !apb.pprot[0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_q <= AccessDecode;
      reg_q   <= RegNone;
      sub_q   <= '0;
      write_q <= 1'b0;
      error_q <= 1'b0;
    end else if (tbase.active) begin
      if (!live || !access || stage_q == AccessRespond) begin
        stage_q <= AccessDecode;
      end else if (stage_q == AccessDecode) begin
        stage_q <= AccessRead;
        reg_q   <= decoded.reg_id;
        sub_q   <= decoded.sub;
        write_q <= apb.pwrite;
        error_q <= decoded.reg_id == RegNone || bad_write;
      end else begin
        stage_q <= AccessRespond;
      end
    end
  end

  // CONFIGURATION SHADOWS AND COMMIT
  config_t    shadow_q;
  config_t    committed_q;
  config_t    shadow_next;
  link_comp_t link_shadow_q;
  link_comp_t link_committed_q;
  link_comp_t link_shadow_next;
  logic       last_slot;
  data_t      wdata;

  assign wdata = apb.pwdata;
  assign last_slot = tbase.active && tbase.slot == SlotW'(LastSlot);

  always_comb begin
    shadow_next = shadow_q;
    link_shadow_next = link_shadow_q;
    if (write_ok) begin
      unique case (reg_q)
        RegLinkComp: begin
          for (int l = 0; l < NumLinks; l++) begin
            link_shadow_next[l] = wdata[8*l+:LinkCompW];
          end
        end
        RegScrub: begin
          shadow_next.settings.scrub_en = wdata[0];
          shadow_next.settings.scrub_period = wdata[5:4];
        end
        RegRebuildRate: shadow_next.settings.rebuild_rate = wdata[3:0];
        RegAccuse: begin
          shadow_next.settings.accuse_threshold = wdata[15:0];
          shadow_next.settings.accuse_window = wdata[19:16];
        end
        RegWatchdog: begin
          shadow_next.settings.cmd_watchdog   = wdata[7:0];
          shadow_next.settings.start_watchdog = wdata[15:8];
        end
        RegIrqSourceEnable: shadow_next.irq_enable = wdata;
        RegFrameBand: shadow_next.settings.narrow_band = wdata[0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      shadow_q <= ConfigReset;
      committed_q <= ConfigReset;
    end else if (tbase.active) begin
      shadow_q <= shadow_next;
      if (last_slot) begin
        committed_q <= shadow_next;
      end
    end
  end

  // Only the core reset returns LINK_COMP to its reset value, so a restart never moves a
  // frame edge.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_shadow_q <= LinkCompResetAll;
      link_committed_q <= LinkCompResetAll;
    end else if (tbase.active) begin
      link_shadow_q <= link_shadow_next;
      if (last_slot) begin
        link_committed_q <= link_shadow_next;
      end
    end
  end

  assign regcfg.link_comp = link_committed_q;
  assign regcfg.own_settings = committed_q.settings;
  assign regcfg.irq_enable = committed_q.irq_enable;

  // AGREED SETTINGS
  // Voters are the channels whose agreed health word shows them started, adopted and out of
  // the cluster hold. A joiner stays in the hold until the restart, so its own settings are
  // left out, and no channel votes during a restart hold. Each bit takes the side with more
  // voters and the reset value on a tie, the empty set included.
  settings_t                   vote;
  settings_t                   next_q;  // from the delivery to the edge
  settings_t                   agreed_q;
  logic      [NumChannels-1:0] voter;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      voter[c] = agree.rec[c].health.started & agree.rec[c].health.adopted
               & ~agree.rec[c].health.cluster_hold;
    end
    for (int b = 0; b < $bits(settings_t); b++) begin
      logic [2:0] ones;
      logic [2:0] zeros;
      ones  = '0;
      zeros = '0;
      for (int c = 0; c < NumChannels; c++) begin
        ones  = ones + 3'(voter[c] & agree.rec[c].settings[b]);
        zeros = zeros + 3'(voter[c] & !agree.rec[c].settings[b]);
      end
      if (ones > zeros) begin
        vote[b] = 1'b1;
      end else if (zeros > ones) begin
        vote[b] = 1'b0;
      end else begin
        vote[b] = SettingsReset[b];
      end
    end
    vote.spare = '0;
  end

  // A frame without a delivery votes as an empty set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      next_q   <= SettingsReset;
      agreed_q <= SettingsReset;
    end else if (tbase.active) begin
      if (agree.valid) begin
        next_q <= vote;
      end else if (last_slot) begin
        next_q   <= SettingsReset;
        agreed_q <= next_q;
      end
    end
  end

  assign regcfg.scrub_en = agreed_q.scrub_en;
  assign regcfg.scrub_period = agreed_q.scrub_period;
  assign regcfg.accuse_threshold = agreed_q.accuse_threshold;
  assign regcfg.accuse_window = agreed_q.accuse_window;
  assign regcfg.cmd_watchdog = agreed_q.cmd_watchdog;
  assign regcfg.start_watchdog = agreed_q.start_watchdog;
  assign regcfg.narrow_band = agreed_q.narrow_band;

  // The schedule and the accusation compare look ahead into the next frame at the edge.
  assign regcfg.rebuild_rate = next_q.rebuild_rate;
  assign regcfg.accuse_threshold_next = next_q.accuse_threshold;

  // COMMAND
  cmd_word_t cmd_q;
  logic      cmd_write_q;
  logic      cmd_write;

  assign cmd_write = write_ok && reg_q == RegCmd;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      cmd_q <= '0;
      cmd_write_q <= 1'b0;
    end else if (tbase.active) begin
      cmd_write_q <= cmd_write;
      if (cmd_write) begin
        cmd_q <= '{
            reserved: '0,
            seq: wdata[15:8],
            spare: '0,
            target: wdata[5:4],
            op: cmd_op_e'(wdata[3:0])
        };
      end
    end
  end

  // The pulse waits through slack cycles for the next slot. A pulse that lands on the restart
  // cycle is dropped with the rest of the command state.
  assign regcfg.cmd_write = cmd_write_q & tbase.active & ~fstat.restart;
  assign regcfg.cmd_word  = cmd_q;

  // LOST WRITE-BACK COPIES
  // Each channel sends its count as one nibble a frame, low nibble in frames n mod 4 = 0.
  // A count is taken only when all four nibbles arrived in order, so a channel that starts
  // receiving in the middle of a group shows nothing rather than a torn value.
  localparam int unsigned NibbleIndexW = $clog2(WbLostFrames);

  typedef logic [NibbleIndexW-1:0] nibble_index_t;

  localparam int unsigned PartW = ErrCountW - WbLostNibbleW;

  logic          [NumChannels-1:0][ErrCountW-1:0] wb_lost_q;
  logic          [NumChannels-1:0][    PartW-1:0] wb_part_q;  // nibbles 0 to 2 of the group
  nibble_index_t                                  wb_have_q;  // nibbles of the group so far
  logic                                           wb_rose_q;  // a count rose, event at slot 0
  logic          [NumChannels-1:0][ErrCountW-1:0] wb_count;
  logic                                           wb_rose;
  nibble_index_t                                  nibble;

  assign nibble = tbase.frame[NibbleIndexW-1:0];

  always_comb begin
    wb_rose = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      wb_count[c] = {agree.rec[c].health.wb_lost, wb_part_q[c]};
      if (wb_count[c] > wb_lost_q[c]) begin
        wb_rose = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      wb_lost_q <= '0;
      wb_part_q <= '0;
      wb_have_q <= '0;
      wb_rose_q <= 1'b0;
    end else if (tbase.active) begin
      if (tbase.frame_edge) begin
        wb_rose_q <= 1'b0;
      end
      if (agree.valid) begin
        if (nibble == '1) begin
          if (wb_have_q == '1) begin
            wb_lost_q <= wb_count;
            wb_rose_q <= wb_rose;
          end
          wb_have_q <= '0;
        end else if (nibble == '0 || nibble == wb_have_q) begin
          wb_have_q <= nibble + 1'b1;
          for (int c = 0; c < NumChannels; c++) begin
            wb_part_q[c][WbLostNibbleW*nibble+:WbLostNibbleW] <= agree.rec[c].health.wb_lost;
          end
        end else begin
          wb_have_q <= '0;
        end
      end
    end
  end

  // INTERRUPTS
  irq_bits_t irq_status_q;
  irq_bits_t irq_enable_q;
  irq_bits_t irq_set;
  irq_bits_t irq_clear;
  logic      irq_q;
  logic      delivered_q;

  // The agreed requests are taken one slot after the delivery, because the exchange may load
  // them in the delivery slot itself.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delivered_q <= 1'b0;
    end else if (tbase.active) begin
      delivered_q <= sstat.deliver;
    end
  end

  assign irq_set = {
    wb_rose_q & tbase.frame_edge,
    fstat.ev_cmd_done,
    fstat.ev_rebuild_done,
    fstat.ev_include,
    fstat.ev_exclude,
    delivered_q ? sstat.irq_agreed : IrqW'(0)
  };
  assign irq_clear = (write_ok && reg_q == RegIrqStatus) ? wdata[IrqStatusW-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && (fstat.restart || !fstat.cluster_run))) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else if (tbase.active) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      irq_enable_q <= '0;
    end else if (tbase.active && write_ok && reg_q == RegIrqEnable) begin
      irq_enable_q <= wdata[IrqStatusW-1:0];
    end
  end

  assign irq_o = irq_q & rst_ni & fstat.cluster_run;

  // AGREED HEALTH AND REPORT COPIES
  logic [ NumChannels-1:0][    ApbDataW-1:0]               health_q;
  logic [ NumChannels-1:0][ReportSlices-1:0][ApbDataW-1:0] report_q;
  logic [ReportIndexW-1:0]                                 slice;

  assign slice = tbase.frame[ReportIndexW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tbase.active && fstat.restart)) begin
      health_q <= '0;
      report_q <= '0;
    end else if (tbase.active && agree.valid) begin
      for (int c = 0; c < NumChannels; c++) begin
        health_q[c] <= ApbDataW'(agree.rec[c].health);
        report_q[c][slice] <= agree.rec[c].report;
      end
    end
  end

  // READ DATA
  data_t rdata;

  always_comb begin
    rdata = '0;
    unique case (reg_q)
      RegId: rdata = IdValue;
      RegVersion: rdata = VersionValue;
      RegGroups: rdata[1:0] = 2'(Groups);
      RegLinkComp: begin
        for (int l = 0; l < NumLinks; l++) begin
          rdata[8*l+:LinkCompW] = link_shadow_q[l];
        end
      end
      RegScrub: begin
        rdata[0]   = shadow_q.settings.scrub_en;
        rdata[5:4] = shadow_q.settings.scrub_period;
      end
      RegRebuildRate: rdata[3:0] = shadow_q.settings.rebuild_rate;
      RegAccuse: begin
        rdata[15:0]  = shadow_q.settings.accuse_threshold;
        rdata[19:16] = shadow_q.settings.accuse_window;
      end
      RegWatchdog: begin
        rdata[7:0]  = shadow_q.settings.cmd_watchdog;
        rdata[15:8] = shadow_q.settings.start_watchdog;
      end
      RegIrqSourceEnable: rdata = shadow_q.irq_enable;
      RegFrameBand: rdata[0] = shadow_q.settings.narrow_band;
      RegCmd: rdata = cmd_q;
      RegCmdStatus: begin
        rdata[0] = fstat.cmd_busy;
        rdata[1] = fstat.cmd_failed;
        rdata[15:8] = fstat.cmd_seq;
      end
      RegIrqStatus: rdata[IrqStatusW-1:0] = irq_status_q;
      RegIrqEnable: rdata[IrqStatusW-1:0] = irq_enable_q;
      RegIrqAgreed: rdata[IrqW-1:0] = sstat.irq_agreed;
      RegFaultStatus: begin
        rdata[NumChannels-1:0] = fstat.exclude;
        rdata[4] = |fstat.exclude;
        rdata[5] = fstat.adopted;
        rdata[6] = fstat.cluster_run;
        rdata[9:8] = fstat.start_state;
      end
      RegRebuildStatus: begin
        rdata[0] = fstat.rebuild_active;
        rdata[1] = fstat.rebuild_failed;
        rdata[2] = fstat.rebuild_wb_lost;
        rdata[5:4] = fstat.rebuild_target;
        rdata[15:8] = fstat.rebuild_progress;
      end
      RegFrame: rdata[FrameNumW-1:0] = tbase.frame;
      RegDropCount: rdata[ErrCountW-1:0] = sstat.drop_count[sub_q[ChanW-1:0]];
      RegWbLost: rdata[ErrCountW-1:0] = wb_lost_q[sub_q[ChanW-1:0]];
      RegHealth: rdata = health_q[sub_q[ChanW-1:0]];
      RegReport: rdata = report_q[sub_q[SubW-1:ReportIndexW]][sub_q[ReportIndexW-1:0]];
      default: rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (tbase.active && stage_q == AccessRead) begin
      rdata_q <= error_q ? '0 : rdata;
    end
  end

  // APB RESPONSE
  // PREADY is gated by the reset itself, so it is low from the first reset cycle.
  // PSEL and PENABLE are not in this path. They held the sequence through decode and read,
  // and the APB master must keep them up until PREADY.
  assign apb.pready  = rst_ni & ready;
  assign apb.pslverr = rst_ni & ready & error_q;
  assign apb.prdata  = rdata_q;

  // Every readable value is agreed, so the channel number and the other time-base and
  // record fields are not used.
  logic unused_inputs;
  assign unused_inputs = ^{
    channel_id_i,
    tbase.running,
    tbase.started,
    tbase.tx_ctrl,
    tbase.tx_state,
    tbase.tx_subframe,
    agree.lost,
    agree.rec,
    agreed_q.rebuild_rate,
    agreed_q.spare,
    apb.pprot[2:1]
  };

endmodule
