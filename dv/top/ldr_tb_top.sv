// Four Ladder-CCDL channels wired through PHY models, with lockstep AXI stimulus.
`timescale 1ps / 1fs

module ldr_tb_top
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
  import ldr_tb_fault_pkg::*;
#(
    parameter int unsigned FrameCycles = 512,
    parameter int unsigned WordsLog2 = 12,
    parameter int unsigned Groups = 1
);

  localparam int unsigned PhyLatency = 12;
  localparam int unsigned LinkLossFlits = 4;
  localparam int unsigned RealignCycles = 64;  // hunt over 40 offsets, then presync

  // CLOCKS AND RESETS
  logic clk[NumChannels];
  // Resets start asserted, so that no assertion samples the random state before them.
  logic rst_n[NumChannels] = '{default: 1'b0};
  bit core_rst_req[NumChannels];
  logic [NumLinks-1:0] rx_rst_n[NumChannels] = '{default: '0};
  bit rx_rst_req[NumChannels][NumLinks];
  realtime last_release;

  // LINKS
  logic [NumLinks-1:0][FlitW-1:0] tx_data[NumChannels];
  logic [NumLinks-1:0] rx_clk[NumChannels];
  logic [NumLinks-1:0] rx_valid[NumChannels];
  logic [NumLinks-1:0][FlitW-1:0] rx_data[NumChannels];
  wire phy_clk[NumChannels][NumLinks];  // indexed by receiving channel and link
  wire phy_valid[NumChannels][NumLinks];
  wire [FlitW-1:0] phy_data[NumChannels][NumLinks];

  // CLUSTER
  logic cluster_ce[NumChannels];
  logic cluster_rst[NumChannels];
  bit [NumChannels-1:0] lockstep_set = '1;  // run the cluster workload and are compared
  logic [IrqW-1:0] irq_req_drive[NumChannels] = '{default: '0};

  // LINE SIDE OF THE PHYS
  // Command-phase and control flits are corrupted here, between the channel and its PHY.
  logic [FlitW-1:0] tx_line[NumChannels][NumLinks];
  logic [PayloadW-1:0] cmd_keys[CmdSlots];

  initial for (int slot = 0; slot < int'(CmdSlots); slot++) cmd_keys[slot] = key_word(slot);

  initial begin
    if (Groups < 1 || Groups > TbMaxGroups) $fatal(1, "Groups = %0d, the testbench takes 1 to %0d", Groups, TbMaxGroups);
    tb_groups = Groups;
  end

  // CHANNELS
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    logic [Groups-1:0][TbIdW-1:0] awid;
    logic [Groups-1:0][AxiAddrW-1:0] awaddr;
    logic [Groups-1:0][7:0] awlen;
    logic [Groups-1:0][2:0] awsize;
    logic [Groups-1:0][1:0] awburst;
    logic [Groups-1:0] awvalid;
    logic [Groups-1:0] awready;
    logic [Groups-1:0][DataW-1:0] wdata;
    logic [Groups-1:0][StrbW-1:0] wstrb;
    logic [Groups-1:0] wlast;
    logic [Groups-1:0] wvalid;
    logic [Groups-1:0] wready;
    logic [Groups-1:0][TbIdW-1:0] bid;
    logic [Groups-1:0][1:0] bresp;
    logic [Groups-1:0] bvalid;
    logic [Groups-1:0] bready;
    logic [Groups-1:0][TbIdW-1:0] arid;
    logic [Groups-1:0][AxiAddrW-1:0] araddr;
    logic [Groups-1:0][7:0] arlen;
    logic [Groups-1:0][2:0] arsize;
    logic [Groups-1:0][1:0] arburst;
    logic [Groups-1:0] arvalid;
    logic [Groups-1:0] arready;
    logic [Groups-1:0][TbIdW-1:0] rid;
    logic [Groups-1:0][DataW-1:0] rdata;
    logic [Groups-1:0][1:0] rresp;
    logic [Groups-1:0] rlast;
    logic [Groups-1:0] rvalid;
    logic [Groups-1:0] rready;

    logic [ApbAddrW-1:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    logic [ApbDataW-1:0] prdata;
    logic pready;
    logic pslverr;
    logic [DataW-1:0] s_axis_tdata;
    logic [StrbW-1:0] s_axis_tkeep;
    logic s_axis_tlast;
    logic s_axis_tvalid;
    logic s_axis_tready;
    logic [DataW-1:0] m_axis_tdata;
    logic [StrbW-1:0] m_axis_tkeep;
    logic m_axis_tlast;
    logic [ChanW-1:0] m_axis_tid;
    logic m_axis_tvalid;
    logic m_axis_tready;
    logic [IrqW-1:0] irq_req;
    logic [IrqW-1:0] irq_agreed;
    logic irq;
    longint axis_cc;
    bit axis_run;

    ldr_tb_clock u_clock (.clk_o(clk[ch]));

    // resets are synchronous to their own clock
    always @(posedge clk[ch]) begin
      rst_n[ch] <= !core_rst_req[ch];
      if (!rst_n[ch] && !core_rst_req[ch]) last_release = $realtime;
    end

    for (genvar l = 0; l < NumLinks; l++) begin : g_rx
      assign rx_clk[ch][l]   = phy_clk[ch][l];
      assign rx_valid[ch][l] = phy_valid[ch][l];
      assign rx_data[ch][l]  = phy_data[ch][l];

      always @(posedge rx_clk[ch][l]) begin
        rx_rst_n[ch][l] <= !rx_rst_req[ch][l];
      end

      ldr_tb_link_probe u_probe (
          .rx_clk_i  (rx_clk[ch][l]),
          .rx_valid_i(rx_valid[ch][l]),
          .rx_data_i (rx_data[ch][l])
      );
    end

    ldr_top #(
        .Groups(Groups),
        .IdW(TbIdW),
        .WordsLog2(WordsLog2),
        .FrameCycles(FrameCycles)
    ) u_dut (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .channel_id_i(ChanW'(ch)),
        .s_axi_awid_i(awid),
        .s_axi_awaddr_i(awaddr),
        .s_axi_awlen_i(awlen),
        .s_axi_awsize_i(awsize),
        .s_axi_awburst_i(awburst),
        .s_axi_awlock_i('0),
        .s_axi_awcache_i('0),
        .s_axi_awprot_i('0),
        .s_axi_awvalid_i(awvalid),
        .s_axi_awready_o(awready),
        .s_axi_wdata_i(wdata),
        .s_axi_wstrb_i(wstrb),
        .s_axi_wlast_i(wlast),
        .s_axi_wvalid_i(wvalid),
        .s_axi_wready_o(wready),
        .s_axi_bid_o(bid),
        .s_axi_bresp_o(bresp),
        .s_axi_bvalid_o(bvalid),
        .s_axi_bready_i(bready),
        .s_axi_arid_i(arid),
        .s_axi_araddr_i(araddr),
        .s_axi_arlen_i(arlen),
        .s_axi_arsize_i(arsize),
        .s_axi_arburst_i(arburst),
        .s_axi_arlock_i('0),
        .s_axi_arcache_i('0),
        .s_axi_arprot_i('0),
        .s_axi_arvalid_i(arvalid),
        .s_axi_arready_o(arready),
        .s_axi_rid_o(rid),
        .s_axi_rdata_o(rdata),
        .s_axi_rresp_o(rresp),
        .s_axi_rlast_o(rlast),
        .s_axi_rvalid_o(rvalid),
        .s_axi_rready_i(rready),
        .apb_paddr_i(paddr),
        .apb_psel_i(psel),
        .apb_penable_i(penable),
        .apb_pwrite_i(pwrite),
        .apb_pwdata_i(pwdata),
        .apb_pstrb_i(pstrb),
        .apb_pprot_i(pprot),
        .apb_prdata_o(prdata),
        .apb_pready_o(pready),
        .apb_pslverr_o(pslverr),
        .s_axis_tdata_i(s_axis_tdata),
        .s_axis_tkeep_i(s_axis_tkeep),
        .s_axis_tlast_i(s_axis_tlast),
        .s_axis_tvalid_i(s_axis_tvalid),
        .s_axis_tready_o(s_axis_tready),
        .m_axis_tdata_o(m_axis_tdata),
        .m_axis_tkeep_o(m_axis_tkeep),
        .m_axis_tlast_o(m_axis_tlast),
        .m_axis_tid_o(m_axis_tid),
        .m_axis_tvalid_o(m_axis_tvalid),
        .m_axis_tready_i(m_axis_tready),
        .cluster_ce_o(cluster_ce[ch]),
        .cluster_rst_o(cluster_rst[ch]),
        .irq_req_i(irq_req),
        .irq_agreed_o(irq_agreed),
        .irq_o(irq),
        .tx_data_o(tx_data[ch]),
        .rx_clk_i(rx_clk[ch]),
        .rx_rst_ni(rx_rst_n[ch]),
        .rx_valid_i(rx_valid[ch]),
        .rx_data_i(rx_data[ch])
    );

    ldr_tb_axi_bfm #(
        .Chan(ch),
        .Group(0),
        .FrameCycles(FrameCycles)
    ) u_bfm (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .cluster_ce_i(cluster_ce[ch]),
        .cluster_rst_i(cluster_rst[ch]),
        .tx_flit_i(tx_data[ch][0]),
        .awid_o(awid[0]),
        .awaddr_o(awaddr[0]),
        .awlen_o(awlen[0]),
        .awsize_o(awsize[0]),
        .awburst_o(awburst[0]),
        .awvalid_o(awvalid[0]),
        .awready_i(awready[0]),
        .wdata_o(wdata[0]),
        .wstrb_o(wstrb[0]),
        .wlast_o(wlast[0]),
        .wvalid_o(wvalid[0]),
        .wready_i(wready[0]),
        .bid_i(bid[0]),
        .bresp_i(bresp[0]),
        .bvalid_i(bvalid[0]),
        .bready_o(bready[0]),
        .arid_o(arid[0]),
        .araddr_o(araddr[0]),
        .arlen_o(arlen[0]),
        .arsize_o(arsize[0]),
        .arburst_o(arburst[0]),
        .arvalid_o(arvalid[0]),
        .arready_i(arready[0]),
        .rid_i(rid[0]),
        .rdata_i(rdata[0]),
        .rresp_i(rresp[0]),
        .rlast_i(rlast[0]),
        .rvalid_i(rvalid[0]),
        .rready_o(rready[0])
    );

    // Group 0 keeps the instance name of a one-group channel.
    for (genvar g = 1; g < Groups; g++) begin : g_group
      ldr_tb_axi_bfm #(
          .Chan(ch),
          .Group(g),
          .FrameCycles(FrameCycles)
      ) u_bfm (
          .clk_i(clk[ch]),
          .rst_ni(rst_n[ch]),
          .cluster_ce_i(cluster_ce[ch]),
          .cluster_rst_i(cluster_rst[ch]),
          .tx_flit_i(tx_data[ch][0]),
          .awid_o(awid[g]),
          .awaddr_o(awaddr[g]),
          .awlen_o(awlen[g]),
          .awsize_o(awsize[g]),
          .awburst_o(awburst[g]),
          .awvalid_o(awvalid[g]),
          .awready_i(awready[g]),
          .wdata_o(wdata[g]),
          .wstrb_o(wstrb[g]),
          .wlast_o(wlast[g]),
          .wvalid_o(wvalid[g]),
          .wready_i(wready[g]),
          .bid_i(bid[g]),
          .bresp_i(bresp[g]),
          .bvalid_i(bvalid[g]),
          .bready_o(bready[g]),
          .arid_o(arid[g]),
          .araddr_o(araddr[g]),
          .arlen_o(arlen[g]),
          .arsize_o(arsize[g]),
          .arburst_o(arburst[g]),
          .arvalid_o(arvalid[g]),
          .arready_i(arready[g]),
          .rid_i(rid[g]),
          .rdata_i(rdata[g]),
          .rresp_i(rresp[g]),
          .rlast_i(rlast[g]),
          .rvalid_i(rvalid[g]),
          .rready_o(rready[g])
      );
    end

    ldr_tb_frame_mon #(
        .Chan(ch)
    ) u_mon (
        .clk_i (clk[ch]),
        .flit_i(tx_data[ch][0])
    );

    ldr_tb_axis_bfm #(
        .Chan(ch),
        .FrameCycles(FrameCycles)
    ) u_axis (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .cluster_ce_i(cluster_ce[ch]),
        .cluster_rst_i(cluster_rst[ch]),
        .tx_flit_i(tx_data[ch][0]),
        .s_tdata_o(s_axis_tdata),
        .s_tkeep_o(s_axis_tkeep),
        .s_tlast_o(s_axis_tlast),
        .s_tvalid_o(s_axis_tvalid),
        .s_tready_i(s_axis_tready),
        .m_tdata_i(m_axis_tdata),
        .m_tkeep_i(m_axis_tkeep),
        .m_tlast_i(m_axis_tlast),
        .m_tid_i(m_axis_tid),
        .m_tvalid_i(m_axis_tvalid),
        .m_tready_o(m_axis_tready),
        .irq_req_drive_i(irq_req_drive[ch]),
        .irq_req_o(irq_req),
        .irq_agreed_i(irq_agreed),
        .irq_i(irq),
        .cc_o(axis_cc),
        .run_o(axis_run)
    );

    ldr_tb_apb_bfm #(
        .Chan(ch),
        .FrameCycles(FrameCycles)
    ) u_apb (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .cluster_ce_i(cluster_ce[ch]),
        .cluster_rst_i(cluster_rst[ch]),
        .tx_flit_i(tx_data[ch][0]),
        .paddr_o(paddr),
        .psel_o(psel),
        .penable_o(penable),
        .pwrite_o(pwrite),
        .pwdata_o(pwdata),
        .pstrb_o(pstrb),
        .pprot_o(pprot),
        .prdata_i(prdata),
        .pready_i(pready),
        .pslverr_i(pslverr)
    );

    // A channel in core reset sends zero flits.
    int reset_cycles;

    always @(posedge clk[ch]) begin
      reset_cycles = rst_n[ch] ? 0 : reset_cycles + 1;
      if (reset_cycles > 1 && tx_data[ch] != '0) begin
        fail($sformatf("ch%0d sends a nonzero flit in core reset", ch));
      end
    end

    // COMMAND-PHASE LOG AND FAULTS
    // The flit is taken at the falling edge, when the channel's output is stable, and
    // the PHY samples the line at the next rising edge, so the latency is unchanged.
    for (genvar l = 0; l < NumLinks; l++) begin : g_tx
      int position = -1;
      cmd_frame_t entry;

      initial tx_line[ch][l] = '0;

      always @(negedge clk[ch]) begin
        logic [FlitW-1:0] flit;
        logic [FlitW-1:0] line;
        bit ctrl;
        bit data;
        bit line_failed;
        ctrl_kind_e kind;
        link_since_loss[ch][l]++;
        flit = tx_data[ch][l];
        line = flit;
        ctrl = flit == make_flit(flit[FlitW-1-:PayloadW], 1'b1);
        data = is_data_flit(flit);
        kind = ctrl_kind_e'(flit[FlitW-1-:4]);

        if (ctrl && kind == CtrlMarker) begin
          if (link_unaligned[ch][l] && link_since_loss[ch][l] >= RealignCycles) link_unaligned[ch][l] = 1'b0;
          position = 0;
          entry.frame = longint'(flit[FlitW-5-:FrameNumW]);
          entry.seen = '0;
          entry.lost = '1;
          entry.sent = '0;
          entry.line = '0;
          foreach (cmd_faults[i]) begin
            if (cmd_faults[i].from_chan == ch && link_of(ch, cmd_faults[i].to_chan) == l) cmd_faults[i].active = 1'b1;
          end
        end else if (!(ctrl && kind == CtrlSlack) && position >= 0) begin
          position++;
        end

        if (data && position >= 0 && position < int'(CmdSlots) && is_cmd_slot(position)) begin
          logic [PayloadW-1:0] payload;
          bit bad_crc;
          payload = flit[FlitW-1-:PayloadW] ^ cmd_keys[position];
          bad_crc = 1'b0;
          foreach (cmd_faults[i]) begin
            if (cmd_faults[i].active && cmd_faults[i].from_chan == ch && link_of(ch, cmd_faults[i].to_chan) == l &&
                (cmd_faults[i].word < 0 ? is_cmd_slot(position) && (position < int'(Cmd2First)) == (cmd_faults[i].round == 1)
                                         : position == cmd_slot_of(cmd_faults[i].round, cmd_faults[i].word))) begin
              payload ^= cmd_faults[i].value_xor;
              bad_crc |= cmd_faults[i].crc_error;
              cmd_faults_applied++;
            end
          end
          line = make_flit(payload ^ cmd_keys[position], 1'b0, SlotCosetW'(position)) ^ FlitW'(bad_crc);
          line_failed = bad_crc;
          count_failure(ch, l, line_failed);
          entry.sent[position] = flit[FlitW-1-:PayloadW] ^ cmd_keys[position];
          entry.line[position] = payload;
          entry.seen[position] = 1'b1;
          entry.lost[position] = bad_crc || link_unaligned[ch][l];

          // A core reset can cut a frame short after its round-1 words went out, and
          // the peers still relay those words, so the frame is logged flit by flit.
          cmd_log[ch][l][entry.frame] = entry;
        end else begin
          count_failure(ch, l, (!ctrl && !data) || (ctrl && ctrl_fault_kind[ch][l] == kind && kind != CtrlNone));
        end

        if (ctrl && ctrl_fault_kind[ch][l] == kind && kind != CtrlNone) begin
          line = flit ^ FlitW'(1);
          ctrl_fault_kind[ch][l] = CtrlNone;
          if (ctrl_faults_applied.exists(kind)) ctrl_faults_applied[kind]++;
          else ctrl_faults_applied[kind] = 1;
        end

        tx_line[ch][l] <= line;
      end
    end
  end

  // PHYS
  // Link l of channel k reaches channel (k + 1 + l) mod 4 on that channel's link
  // (k - m - 1) mod 4.
  for (genvar k = 0; k < NumChannels; k++) begin : g_phy
    for (genvar l = 0; l < NumLinks; l++) begin : g_link
      localparam int Dest = (k + 1 + l) % NumChannels;
      localparam int DestLink = (k - Dest + 3) % NumChannels;

      ldr_phy_model #(
          .Latency   (PhyLatency),
          .ExactPhase(1'b1)
      ) u_phy (
          .tx_clk_i  (clk[k]),
          .tx_data_i (tx_line[k][l]),
          .rx_clk_o  (phy_clk[Dest][DestLink]),
          .rx_valid_o(phy_valid[Dest][DestLink]),
          .rx_data_o (phy_data[Dest][DestLink])
      );
    end
  end

  // CONTROL DISPATCH
  `define LDR_TB_PHY_CALL(CALL) \
    case (sender * NumLinks + link) \
      0: g_phy[0].g_link[0].u_phy.CALL; \
      1: g_phy[0].g_link[1].u_phy.CALL; \
      2: g_phy[0].g_link[2].u_phy.CALL; \
      3: g_phy[1].g_link[0].u_phy.CALL; \
      4: g_phy[1].g_link[1].u_phy.CALL; \
      5: g_phy[1].g_link[2].u_phy.CALL; \
      6: g_phy[2].g_link[0].u_phy.CALL; \
      7: g_phy[2].g_link[1].u_phy.CALL; \
      8: g_phy[2].g_link[2].u_phy.CALL; \
      9: g_phy[3].g_link[0].u_phy.CALL; \
      10: g_phy[3].g_link[1].u_phy.CALL; \
      11: g_phy[3].g_link[2].u_phy.CALL; \
      default: $fatal(1, "no PHY from channel %0d link %0d", sender, link); \
    endcase

  `define LDR_TB_CHAN_CALL(PATH) \
    case (chan) \
      0: g_chan[0].PATH; \
      1: g_chan[1].PATH; \
      2: g_chan[2].PATH; \
      3: g_chan[3].PATH; \
      default: $fatal(1, "no channel %0d", chan); \
    endcase

  // link of channel sender that reaches channel dest
  function automatic int link_to(input int sender, input int dest);
    return (dest - sender + 3) % NumChannels;
  endfunction

  task automatic phy_relock(input int sender, input int link, input int rotation);
    `LDR_TB_PHY_CALL(relock(rotation))
  endtask

  task automatic phy_drop(input int sender, input int link, input bit on);
    `LDR_TB_PHY_CALL(set_drop(on))
  endtask

  task automatic phy_flip(input int sender, input int link, input logic [FlitW-1:0] mask);
    `LDR_TB_PHY_CALL(flip_bits(mask))
  endtask

  task automatic phy_tamper(input int sender, input int link, input logic [PayloadW-1:0] mask);
    `LDR_TB_PHY_CALL(tamper_payload(mask))
  endtask

  task automatic phy_delay(input int sender, input int link, input int cycles);
    `LDR_TB_PHY_CALL(set_extra_delay(cycles))
  endtask

  task automatic phy_phase(input int sender, input int link, input realtime offset);
    `LDR_TB_PHY_CALL(set_phase(offset))
  endtask

  task automatic clock_setup(input int chan, input real ppm, input realtime delay);
    `LDR_TB_CHAN_CALL(u_clock.configure(ppm, delay))
  endtask

  task automatic clock_start(input int chan);
    `LDR_TB_CHAN_CALL(u_clock.start())
  endtask

  function automatic longint chan_cc(input int chan);
    case (chan)
      0: return g_chan[0].u_bfm.cc;
      1: return g_chan[1].u_bfm.cc;
      2: return g_chan[2].u_bfm.cc;
      default: return g_chan[3].u_bfm.cc;
    endcase
  endfunction

  function automatic bit chan_released(input int chan);
    case (chan)
      0: return g_chan[0].u_bfm.released;
      1: return g_chan[1].u_bfm.released;
      2: return g_chan[2].u_bfm.released;
      default: return g_chan[3].u_bfm.released;
    endcase
  endfunction

  function automatic bit chan_done(input int chan);
    for (int g = 1; g < int'(Groups); g++) if (!group_done[chan][g]) return 1'b0;
    case (chan)
      0: return g_chan[0].u_bfm.outstanding_done();
      1: return g_chan[1].u_bfm.outstanding_done();
      2: return g_chan[2].u_bfm.outstanding_done();
      default: return g_chan[3].u_bfm.outstanding_done();
    endcase
  endfunction

  function automatic longint chan_slot0(input int chan);
    case (chan)
      0: return g_chan[0].u_bfm.slot0_cc;
      1: return g_chan[1].u_bfm.slot0_cc;
      2: return g_chan[2].u_bfm.slot0_cc;
      default: return g_chan[3].u_bfm.slot0_cc;
    endcase
  endfunction

  function automatic longint probe_count(input int chan, input int link, input int kind);
    `define LDR_TB_PROBE(C, L) \
      if (chan == C && link == L) begin \
        case (kind) \
          0: return g_chan[C].g_rx[L].u_probe.good_data; \
          1: return g_chan[C].g_rx[L].u_probe.good_ctrl; \
          2: return g_chan[C].g_rx[L].u_probe.beacons; \
          default: return g_chan[C].g_rx[L].u_probe.markers; \
        endcase \
      end
    `LDR_TB_PROBE(0, 0)
    `LDR_TB_PROBE(0, 1)
    `LDR_TB_PROBE(0, 2)
    `LDR_TB_PROBE(1, 0)
    `LDR_TB_PROBE(1, 1)
    `LDR_TB_PROBE(1, 2)
    `LDR_TB_PROBE(2, 0)
    `LDR_TB_PROBE(2, 1)
    `LDR_TB_PROBE(2, 2)
    `LDR_TB_PROBE(3, 0)
    `LDR_TB_PROBE(3, 1)
    `LDR_TB_PROBE(3, 2)
    return -1;
  endfunction


  // LOCKSTEP APB
  int apb_tag = 0;

  function automatic longint axis_cc(input int chan);
    case (chan)
      0: return g_chan[0].u_axis.cc;
      1: return g_chan[1].u_axis.cc;
      2: return g_chan[2].u_axis.cc;
      default: return g_chan[3].u_axis.cc;
    endcase
  endfunction

  function automatic bit axis_running(input int chan);
    case (chan)
      0: return g_chan[0].u_axis.run;
      1: return g_chan[1].u_axis.run;
      2: return g_chan[2].u_axis.run;
      default: return g_chan[3].u_axis.run;
    endcase
  endfunction

  // Every lockstep access runs in the one process below, because Verilator inlines a
  // timed task at each call site and the access body is large.
  int apb_ticket = 0;  // next ticket handed out
  int apb_turn = 0;  // ticket being served
  bit apb_start = 1'b0;
  bit apb_op_write;
  logic [ApbAddrW-1:0] apb_op_addr;
  logic [31:0] apb_op_wdata;
  logic [3:0] apb_op_strb;
  logic [2:0] apb_op_prot;
  logic [31:0] apb_op_rdata;
  bit apb_op_slverr;

  initial begin
    forever begin
      wait (apb_start);
      apb_run(apb_op_write, apb_op_addr, apb_op_wdata, apb_op_strb, apb_op_prot, apb_op_rdata, apb_op_slverr);
      apb_start = 1'b0;
    end
  end

  task automatic apb_access_ext(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                                input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                                output bit slverr);
    int ticket;
    ticket = apb_ticket++;
    wait (apb_turn == ticket && !apb_start);
    apb_op_write = write;
    apb_op_addr = addr;
    apb_op_wdata = wdata;
    apb_op_strb = strb;
    apb_op_prot = prot;
    apb_start = 1'b1;
    wait (!apb_start);
    rdata = apb_op_rdata;
    slverr = apb_op_slverr;
    apb_turn++;
  endtask

  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    apb_access_ext(write, addr, wdata, write ? 4'hf : 4'h0, 3'b001, rdata, slverr);
  endtask

  task automatic apb_run(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                         output bit slverr);
    longint issue;
    int tag;
    int reference;
    int guard;
    bit all;
    apb_rsp_t answer[NumChannels];
    rdata = '0;
    slverr = 1'b1;
    issue = 0;
    reference = -1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!lockstep_set[ch]) continue;
      if (reference < 0) reference = ch;
      if (axis_cc(ch) > issue) issue = axis_cc(ch);
    end
    if (reference < 0) begin
      fail("APB access with an empty lockstep set");
      return;
    end
    issue += 8;
    tag = ++apb_tag;
    apb_attr[tag] = '{strb: strb, prot: prot};
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (lockstep_set[ch]) apb_queue[ch].push_back('{issue_cc: issue, addr: addr, data: wdata, write: write, tag: tag});
    end

    guard = 0;
    do begin
      @(posedge clk[reference]);
      all = 1'b1;
      for (int ch = 0; ch < NumChannels; ch++) begin
        bit found;
        if (!lockstep_set[ch]) continue;
        found = 1'b0;
        foreach (apb_done[ch][i]) begin
          if (apb_done[ch][i].tag == tag) begin
            answer[ch] = apb_done[ch][i];
            found = 1'b1;
          end
        end
        if (!found) all = 1'b0;
      end
      if (++guard > 8 * FrameCycles) begin
        fail($sformatf("APB %s of %03h issued at cc %0d never completed", write ? "write" : "read", addr, issue));
        for (int ch = 0; ch < NumChannels; ch++) apb_queue[ch] = {};
        apb_attr.delete(tag);
        return;
      end
    end while (!all);

    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!lockstep_set[ch] || ch == reference) continue;
      if (answer[ch].cc != answer[reference].cc || answer[ch].slverr != answer[reference].slverr ||
          (!write && answer[ch].data !== answer[reference].data)) begin
        fail($sformatf("APB %s of %03h: ch%0d completed at cc %0d with %08h slverr %0b, ch%0d at cc %0d with %08h slverr %0b",
                       write ? "write" : "read", addr, reference, answer[reference].cc, answer[reference].data,
                       answer[reference].slverr, ch, answer[ch].cc, answer[ch].data, answer[ch].slverr));
      end
    end
    apb_attr.delete(tag);
    rdata = answer[reference].data;
    slverr = answer[reference].slverr;
    apb_last_cc = answer[reference].cc;
    hit(write ? "APB write" : "APB read");
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, slverr);
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data, output bit slverr);
    apb_access(1'b0, addr, '0, data, slverr);
  endtask

  // STREAMS AND INTERRUPTS
  task automatic stream_push(input int chan, input logic [63:0] data, input logic [7:0] keep, input bit last);
    s_axis_queue[chan].push_back('{data: data, keep: keep, last: last});
  endtask

  function automatic axis_queue_t stream_received(input int chan);
    return m_log[chan];
  endfunction

  function automatic logic [IrqW:0] irq_at(input int chan, input longint cc);
    logic [IrqW:0] value;
    value = 'x;
    foreach (irq_log[chan][i]) begin
      if (irq_log[chan][i].cc > cc) break;
      value = {irq_log[chan][i].irq, irq_log[chan][i].value};
    end
    return value;
  endfunction

  // m_axis words and interrupt outputs of every lockstep channel must match, cycle for
  // cycle, over the cluster cycles from first_cc up to the horizon.
  function automatic void compare_exchange(input longint first_cc, input longint horizon);
    int reference;
    reference = -1;
    for (int ch = 0; ch < NumChannels; ch++) if (lockstep_set[ch] && reference < 0) reference = ch;
    if (reference < 0) return;
    for (int ch = 0; ch < NumChannels; ch++) begin
      axis_rec_t ref_words[$];
      axis_rec_t words[$];
      longint changes[$];
      if (!lockstep_set[ch] || ch == reference) continue;

      foreach (m_log[reference][i]) if (m_log[reference][i].cc >= first_cc && m_log[reference][i].cc < horizon) ref_words.push_back(m_log[reference][i]);
      foreach (m_log[ch][i]) if (m_log[ch][i].cc >= first_cc && m_log[ch][i].cc < horizon) words.push_back(m_log[ch][i]);
      if (ref_words.size() != words.size()) begin
        fail($sformatf("ch%0d and ch%0d delivered %0d and %0d m_axis words", reference, ch, ref_words.size(),
                       words.size()));
      end
      foreach (words[i]) begin
        if (i >= ref_words.size()) break;
        if (words[i] != ref_words[i]) begin
          fail($sformatf("m_axis word %0d: ch%0d cc %0d %016h/%02h/%0b id %0d, ch%0d cc %0d %016h/%02h/%0b id %0d", i,
                         reference, ref_words[i].cc, ref_words[i].data, ref_words[i].keep, ref_words[i].last,
                         ref_words[i].tid, ch, words[i].cc, words[i].data, words[i].keep, words[i].last,
                         words[i].tid));
          break;
        end
      end

      foreach (irq_log[reference][i]) if (irq_log[reference][i].cc >= first_cc && irq_log[reference][i].cc < horizon) changes.push_back(irq_log[reference][i].cc);
      foreach (irq_log[ch][i]) if (irq_log[ch][i].cc >= first_cc && irq_log[ch][i].cc < horizon) changes.push_back(irq_log[ch][i].cc);
      changes.push_back(first_cc);
      foreach (changes[i]) begin
        if (irq_at(reference, changes[i]) !== irq_at(ch, changes[i])) begin
          fail($sformatf("cc %0d: ch%0d shows irq_o %0b irq_agreed_o %02h, ch%0d shows %0b %02h", changes[i],
                         reference, irq_at(reference, changes[i]) >> IrqW, IrqW'(irq_at(reference, changes[i])),
                         ch, irq_at(ch, changes[i]) >> IrqW, IrqW'(irq_at(ch, changes[i]))));
          break;
        end
      end
    end
  endfunction

  // First cluster cycle that every lockstep channel has logged.
  function automatic longint exchange_start();
    longint first;
    first = 0;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (lockstep_set[ch] && frame_log[ch].size() != 0 && frame_log[ch][0].cc > first) first = frame_log[ch][0].cc;
    end
    return first;
  endfunction

  function automatic longint exchange_horizon();
    longint horizon;
    horizon = NoCycle;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (lockstep_set[ch] && axis_cc(ch) < horizon) horizon = axis_cc(ch);
    end
    return horizon;
  endfunction

  // A peer drops to hunt after LinkLossFlits failed flits in a row and takes no slot
  // until it has realigned and seen a marker, so the flits of that gap are lost.
  // The state is kept at module level, because Verilator turned a per-block copy into a
  // local of the always block and lost it between flits.
  int link_failed_run[NumChannels][NumLinks] = '{default: 0};  // failed flits in a row
  bit link_unaligned[NumChannels][NumLinks] = '{default: 1'b0};  // the peer has dropped to hunt
  int link_since_loss[NumChannels][NumLinks] = '{default: 0};

  function automatic void count_failure(input int chan, input int link, input bit failed);
    if (!failed) begin
      link_failed_run[chan][link] = 0;
      return;
    end
    link_failed_run[chan][link]++;
    if (link_failed_run[chan][link] >= int'(LinkLossFlits) && !link_unaligned[chan][link]) begin
      link_unaligned[chan][link] = 1'b1;
      link_since_loss[chan][link] = 0;
      hit("link alignment lost");
    end
  endfunction

  // COMMAND-PHASE FAULTS
  // round 1, word 0 to 9, or round 2, word 0 to 19 (relay slot minus Cmd2First); word -1
  // covers the whole round. The fault applies from the sender's next marker on.
  task automatic cmd_fault(input int from_chan, input int to_chan, input int round, input int word,
                           input logic [31:0] value_xor, input bit crc_error);
    cmd_faults.push_back('{from_chan: from_chan, to_chan: to_chan, round: round, word: word,
                           value_xor: value_xor, crc_error: crc_error, active: 1'b0});
  endtask

  task automatic cmd_fault_clear(input int from_chan, input int to_chan);
    for (int i = cmd_faults.size() - 1; i >= 0; i--) begin
      if (cmd_faults[i].from_chan == from_chan && (to_chan < 0 || cmd_faults[i].to_chan == to_chan)) cmd_faults.delete(i);
    end
  endtask

  task automatic cmd_fault_clear_all();
    cmd_faults = {};
  endtask

  // One CRC error on the next control flit of the given kind from one channel to another.
  task automatic ctrl_fault(input int from_chan, input int to_chan, input ctrl_kind_e kind);
    ctrl_fault_kind[from_chan][link_of(from_chan, to_chan)] = kind;
  endtask

  // WATCHDOG
  longint tick = 0;
  longint watchdog_limit = 200000;

  always @(posedge clk[0]) begin
    tick++;
    if (tick > watchdog_limit) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        int markers;
        int beacons;
        markers = 0;
        beacons = 0;
        foreach (mark_log[ch][i]) begin
          if (mark_log[ch][i].kind == CtrlMarker) markers++;
          else beacons++;
        end
        for (int l = 0; l < NumLinks; l++) begin
          $display("ch%0d link %0d probe: %0d data, %0d control, %0d beacons, %0d markers", ch, l,
                   probe_count(ch, l, 0), probe_count(ch, l, 1), probe_count(ch, l, 2), probe_count(ch, l, 3));
        end
        $display("ch%0d: cluster_rst %b, cc %0d, %0d markers, %0d beacons%s", ch, cluster_rst[ch], chan_cc(ch),
                 markers, beacons, mark_log[ch].size() == 0 ? "" :
                 $sformatf(", last frame %0d state %0h", mark_log[ch][$].frame, mark_log[ch][$].state));
      end
      $fatal(1, "watchdog: %0d cycles of channel 0 without finishing", tick);
    end
  end

  `include "ldr_tb_tests.svh"
  `include "ldr_tb_backdoor.svh"
  `include "ldr_tb_tests_scx.svh"
  `include "ldr_tb_tests_fault.svh"
  `include "ldr_tb_tests_release.svh"
  `include "ldr_tb_tests_review.svh"
  `include "ldr_tb_tests_groups.svh"

endmodule
