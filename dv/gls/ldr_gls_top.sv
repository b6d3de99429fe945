// Four channels of the synthesized netlist wired through PHY models, with a lockstep AXI test.
`timescale 1ps / 1fs

// The netlist is synthesized with the parameters below and has none of its own.
`ifdef LDR_GLS_NETLIST
`define LDR_GLS_PARAMS
`else
`define LDR_GLS_PARAMS #(.WordsLog2(WordsLog2), .FrameCycles(FrameCycles))
`endif

module ldr_gls_top
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = 512,
    parameter int unsigned WordsLog2 = 12
);

  localparam realtime Period = 1.0e6 / 480.0;  // ps
  localparam int unsigned PhyLatency = 12;
  localparam int unsigned Bursts = 6;
  localparam int unsigned Beats = 4;
  localparam int unsigned StartCycle = 64;  // first cluster cycle of the test
  localparam int unsigned TimeoutFrames = 300;
  localparam logic [AxiAddrW-1:0] BaseAddr = 22'h01_2340;

  // Rate offset of each core clock, in ppm
  function automatic real clock_ppm(input int ch);
    case (ch)
      1: return 40.0;
      2: return -30.0;
      3: return 70.0;
      default: return 0.0;
    endcase
  endfunction

  // CLOCKS AND RESETS
  logic clk[NumChannels];
  logic rst_n[NumChannels];
  logic [NumLinks-1:0] rx_rst_n[NumChannels];
  bit released = 1'b0;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_clock
    initial begin
      clk[ch] = 1'b0;
      #(ch * 517.0);
      forever #(Period / 2.0 / (1.0 + clock_ppm(ch) * 1.0e-6)) clk[ch] = ~clk[ch];
    end
  end

  // LINKS
  logic [NumLinks-1:0][FlitW-1:0] tx_data[NumChannels];
  wire phy_clk[NumChannels][NumLinks];  // indexed by receiving channel and link
  wire phy_valid[NumChannels][NumLinks];
  wire [FlitW-1:0] phy_data[NumChannels][NumLinks];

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

  // RESULTS
  int errors = 0;
  bit [NumChannels-1:0] done = '0;
  longint first_beat_cc[NumChannels][Bursts];

  function automatic logic [DataW-1:0] pattern(input int unsigned word);
    return {32'hC0DE_0000 | 32'(word), ~32'(word * 32'h9E37_79B9)};
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("%t ERROR %s", $realtime, text);
  endtask

  typedef enum logic [2:0] {
    Wait,
    WriteAddress,
    WriteData,
    WriteResponse,
    ReadAddress,
    ReadData
  } step_e;

  // CHANNELS
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    logic [3:0] awid;
    logic [AxiAddrW-1:0] awaddr;
    logic awvalid;
    logic awready;
    logic [DataW-1:0] wdata;
    logic wlast;
    logic wvalid;
    logic wready;
    logic [3:0] bid;
    logic [1:0] bresp;
    logic bvalid;
    logic [3:0] arid;
    logic [AxiAddrW-1:0] araddr;
    logic arvalid;
    logic arready;
    logic [3:0] rid;
    logic [DataW-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
    logic [ApbDataW-1:0] prdata;
    logic pready;
    logic pslverr;
    logic s_axis_tready;
    logic [DataW-1:0] m_axis_tdata;
    logic [StrbW-1:0] m_axis_tkeep;
    logic m_axis_tlast;
    logic [ChanW-1:0] m_axis_tid;
    logic m_axis_tvalid;
    logic cluster_ce;
    logic cluster_rst;
    logic [IrqW-1:0] irq_agreed;
    logic irq;
    logic [NumLinks-1:0] rx_clk;
    logic [NumLinks-1:0] rx_valid;
    logic [NumLinks-1:0][FlitW-1:0] rx_data;

    for (genvar l = 0; l < NumLinks; l++) begin : g_rx
      assign rx_clk[l]   = phy_clk[ch][l];
      assign rx_valid[l] = phy_valid[ch][l];
      assign rx_data[l]  = phy_data[ch][l];
    end

    ldr_top `LDR_GLS_PARAMS u_dut (
        .clk_i(clk[ch]),
        .rst_ni(rst_n[ch]),
        .channel_id_i(ChanW'(ch)),
        .s_axi_awid_i(awid),
        .s_axi_awaddr_i(awaddr),
        .s_axi_awlen_i(8'(Beats - 1)),
        .s_axi_awsize_i(3'd3),
        .s_axi_awburst_i(2'b01),
        .s_axi_awlock_i(1'b0),
        .s_axi_awcache_i(4'd0),
        .s_axi_awprot_i(3'd0),
        .s_axi_awvalid_i(awvalid),
        .s_axi_awready_o(awready),
        .s_axi_wdata_i(wdata),
        .s_axi_wstrb_i('1),
        .s_axi_wlast_i(wlast),
        .s_axi_wvalid_i(wvalid),
        .s_axi_wready_o(wready),
        .s_axi_bid_o(bid),
        .s_axi_bresp_o(bresp),
        .s_axi_bvalid_o(bvalid),
        .s_axi_bready_i(1'b1),
        .s_axi_arid_i(arid),
        .s_axi_araddr_i(araddr),
        .s_axi_arlen_i(8'(Beats - 1)),
        .s_axi_arsize_i(3'd3),
        .s_axi_arburst_i(2'b01),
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
        .s_axi_rready_i(1'b1),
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
        .cluster_ce_o(cluster_ce),
        .cluster_rst_o(cluster_rst),
        .irq_req_i('0),
        .irq_agreed_o(irq_agreed),
        .irq_o(irq),
        .tx_data_o(tx_data[ch]),
        .rx_clk_i(rx_clk),
        .rx_rst_ni(rx_rst_n[ch]),
        .rx_valid_i(rx_valid),
        .rx_data_i(rx_data)
    );

    // CLUSTER RESET MONITOR
    // A cluster reset that is neither high nor low never resolves in a gate-level run, so it
    // ends the test at once instead of at the time-out. The output is flushed because a
    // netlist run is often stopped by hand.
    longint core_cycles = 0;
    bit held = 1'b1;
    bit rst_unknown = 1'b0;

    always @(posedge clk[ch]) begin
      if (rst_n[ch] === 1'b1) begin
        core_cycles <= core_cycles + 1;
        if ($isunknown(cluster_rst) && !rst_unknown) begin
          rst_unknown <= 1'b1;
          $display("%t ch%0d cluster reset unknown %0d cycles after the core reset", $realtime, ch,
                   core_cycles);
          $fflush();
        end
        if (held && cluster_rst === 1'b0) begin
          held <= 1'b0;
          $display("%t ch%0d leaves cluster reset %0d cycles (%0d frames) after the core reset",
                   $realtime, ch, core_cycles, core_cycles / FrameCycles);
          $fflush();
        end
      end
    end

    // CLUSTER
    // The stimulus moves only in cluster cycles, as a cluster clocked through cluster_ce_o
    // would, so that the four channels see identical request streams. Every burst is
    // written and acknowledged in turn, then all are read back to back.
    step_e step;
    longint cc;
    int burst;
    int beat;
    int check_burst;
    int check_beat;
    longint ar_cc[Bursts];

    assign awvalid = step == WriteAddress;
    assign wvalid = step == WriteData;
    assign wlast = beat == Beats - 1;
    assign wdata = pattern(burst * Beats + beat);
    assign awid = 4'(burst);
    assign awaddr = BaseAddr + AxiAddrW'(burst * Beats * StrbW);
    assign arvalid = step == ReadAddress;
    assign arid = 4'(burst);
    assign araddr = BaseAddr + AxiAddrW'(burst * Beats * StrbW);

    always @(posedge clk[ch]) begin
      if (!rst_n[ch] || cluster_rst) begin
        step <= Wait;
        cc <= 0;
        burst <= 0;
        beat <= 0;
        check_burst <= 0;
        check_beat <= 0;
      end else if (cluster_ce) begin
        cc <= cc + 1;

        // requests
        case (step)
          Wait: if (cc == StartCycle) step <= WriteAddress;
          WriteAddress: if (awready) step <= WriteData;
          WriteData:
          if (wready) begin
            beat <= beat + 1;
            if (beat == Beats - 1) step <= WriteResponse;
          end
          WriteResponse:
          if (bvalid) begin
            if (bresp != RespOkay || bid != 4'(burst)) begin
              fail($sformatf("ch%0d burst %0d B response %0d ID %0d", ch, burst, bresp, bid));
            end
            beat <= 0;
            burst <= burst == Bursts - 1 ? 0 : burst + 1;
            step <= burst == Bursts - 1 ? ReadAddress : WriteAddress;
          end
          ReadAddress:
          if (arready) begin
            ar_cc[burst] <= cc;
            burst <= burst + 1;
            if (burst == Bursts - 1) step <= ReadData;
          end
          default: ;
        endcase

        // read data against the written pattern
        if (rvalid) begin
          if (check_beat == 0) begin
            first_beat_cc[ch][check_burst] = cc - ar_cc[check_burst];
            if (cc - ar_cc[check_burst] != longint'(ReadLatency)) begin
              fail($sformatf("ch%0d burst %0d first beat %0d cycles after AR", ch, check_burst,
                             cc - ar_cc[check_burst]));
            end
          end
          if (rdata != pattern(check_burst * Beats + check_beat) || rresp != RespOkay ||
              rid != 4'(check_burst) || rlast != (check_beat == Beats - 1)) begin
            fail($sformatf("ch%0d burst %0d beat %0d: data %h resp %0d id %0d last %0d",
                           ch, check_burst, check_beat, rdata, rresp, rid, rlast));
          end
          if (check_beat == Beats - 1) begin
            check_beat <= 0;
            check_burst <= check_burst + 1;
            if (check_burst == Bursts - 1) done[ch] <= 1'b1;
          end else begin
            check_beat <= check_beat + 1;
          end
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      rst_n[ch] = 1'b0;
      rx_rst_n[ch] = '0;
    end
    repeat (24) @(posedge clk[0]);
    for (int ch = 0; ch < NumChannels; ch++) rx_rst_n[ch] = '1;
    repeat (4) @(posedge clk[0]);
    for (int ch = 0; ch < NumChannels; ch++) rst_n[ch] = 1'b1;

    fork
      begin
        wait (!g_chan[0].held && !g_chan[1].held && !g_chan[2].held && !g_chan[3].held);
        $display("%t clusters released", $realtime);
        $fflush();
        wait (done == '1);
      end
`ifdef LDR_GLS_NETLIST
      begin
        wait (g_chan[0].rst_unknown || g_chan[1].rst_unknown || g_chan[2].rst_unknown ||
              g_chan[3].rst_unknown);
        fail("unknown cluster reset");
      end
`endif
      begin
        repeat (TimeoutFrames * FrameCycles) @(posedge clk[0]);
        fail("time-out");
      end
    join_any

    for (int burst = 0; burst < Bursts; burst++) begin
      for (int ch = 1; ch < NumChannels; ch++) begin
        if (first_beat_cc[ch][burst] != first_beat_cc[0][burst]) begin
          fail($sformatf("burst %0d latency differs between channels", burst));
        end
      end
    end
    if (errors == 0) $display("PASS ldr_gls_top: %0d bursts written and read back", Bursts);
    else $display("FAIL ldr_gls_top: %0d errors", errors);
    $finish;
  end

endmodule
