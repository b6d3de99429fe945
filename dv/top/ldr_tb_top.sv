// Four Ladder-CCDL channels wired through PHY models, with lockstep AXI stimulus.
`timescale 1ps / 1fs

module ldr_tb_top
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
#(
    parameter int unsigned FrameCycles = 512,
    parameter int unsigned WordsLog2 = 12
);

  localparam int unsigned PhyLatency = 12;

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

  // CHANNELS
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    logic [TbIdW-1:0] awid;
    logic [AxiAddrW-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awvalid;
    logic awready;
    logic [DataW-1:0] wdata;
    logic [StrbW-1:0] wstrb;
    logic wlast;
    logic wvalid;
    logic wready;
    logic [TbIdW-1:0] bid;
    logic [1:0] bresp;
    logic bvalid;
    logic bready;
    logic [TbIdW-1:0] arid;
    logic [AxiAddrW-1:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arvalid;
    logic arready;
    logic [TbIdW-1:0] rid;
    logic [DataW-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
    logic rready;

    logic [ApbDataW-1:0] prdata;
    logic pready;
    logic pslverr;
    logic s_axis_tready;
    logic [DataW-1:0] m_axis_tdata;
    logic [StrbW-1:0] m_axis_tkeep;
    logic m_axis_tlast;
    logic [ChanW-1:0] m_axis_tid;
    logic m_axis_tvalid;
    logic [IrqW-1:0] irq_agreed;
    logic irq;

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
        .s_axi_awlock_i(1'b0),
        .s_axi_awcache_i(4'd0),
        .s_axi_awprot_i(3'd0),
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
        .s_axi_arlock_i(1'b0),
        .s_axi_arcache_i(4'd0),
        .s_axi_arprot_i(3'd0),
        .s_axi_arvalid_i(arvalid),
        .s_axi_arready_o(arready),
        .s_axi_rid_o(rid),
        .s_axi_rdata_o(rdata),
        .s_axi_rresp_o(rresp),
        .s_axi_rlast_o(rlast),
        .s_axi_rvalid_o(rvalid),
        .s_axi_rready_i(rready),
        .apb_paddr_i('0),
        .apb_psel_i(1'b0),
        .apb_penable_i(1'b0),
        .apb_pwrite_i(1'b0),
        .apb_pwdata_i('0),
        .apb_pstrb_i('0),
        .apb_pprot_i('0),
        .apb_prdata_o(prdata),
        .apb_pready_o(pready),
        .apb_pslverr_o(pslverr),
        .s_axis_tdata_i('0),
        .s_axis_tkeep_i('0),
        .s_axis_tlast_i(1'b0),
        .s_axis_tvalid_i(1'b0),
        .s_axis_tready_o(s_axis_tready),
        .m_axis_tdata_o(m_axis_tdata),
        .m_axis_tkeep_o(m_axis_tkeep),
        .m_axis_tlast_o(m_axis_tlast),
        .m_axis_tid_o(m_axis_tid),
        .m_axis_tvalid_o(m_axis_tvalid),
        .m_axis_tready_i(1'b1),
        .cluster_ce_o(cluster_ce[ch]),
        .cluster_rst_o(cluster_rst[ch]),
        .irq_req_i('0),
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
        .FrameCycles(FrameCycles)
    ) u_bfm (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .cluster_ce_i(cluster_ce[ch]),
        .cluster_rst_i(cluster_rst[ch]),
        .tx_flit_i(tx_data[ch][0]),
        .awid_o(awid),
        .awaddr_o(awaddr),
        .awlen_o(awlen),
        .awsize_o(awsize),
        .awburst_o(awburst),
        .awvalid_o(awvalid),
        .awready_i(awready),
        .wdata_o(wdata),
        .wstrb_o(wstrb),
        .wlast_o(wlast),
        .wvalid_o(wvalid),
        .wready_i(wready),
        .bid_i(bid),
        .bresp_i(bresp),
        .bvalid_i(bvalid),
        .bready_o(bready),
        .arid_o(arid),
        .araddr_o(araddr),
        .arlen_o(arlen),
        .arsize_o(arsize),
        .arburst_o(arburst),
        .arvalid_o(arvalid),
        .arready_i(arready),
        .rid_i(rid),
        .rdata_i(rdata),
        .rresp_i(rresp),
        .rlast_i(rlast),
        .rvalid_i(rvalid),
        .rready_o(rready)
    );

    ldr_tb_frame_mon #(
        .Chan(ch)
    ) u_mon (
        .clk_i (clk[ch]),
        .flit_i(tx_data[ch][0])
    );

    // Ports of units not built yet stay quiet, and a channel in reset sends zero flits.
    int reset_cycles;

    always @(posedge clk[ch]) begin
      reset_cycles = rst_n[ch] ? 0 : reset_cycles + 1;
      if (rst_n[ch] && (s_axis_tready || m_axis_tvalid || irq || irq_agreed != '0)) begin
        fail($sformatf("ch%0d stream or interrupt output active", ch));
      end
      if (reset_cycles > 1 && tx_data[ch] != '0) begin
        fail($sformatf("ch%0d sends a nonzero flit in core reset", ch));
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
          .Latency(PhyLatency)
      ) u_phy (
          .tx_clk_i  (clk[k]),
          .tx_data_i (tx_data[k][l]),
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

  `include "ldr_tb_backdoor.svh"
  `include "ldr_tb_tests_scx.svh"
  `include "ldr_tb_tests_fault.svh"
  `include "ldr_tb_tests.svh"

endmodule
