// One netlist channel started from unknown state, checking that its outputs are known out of reset.
`timescale 1ps / 1ps

module ldr_gls_reset;

  parameter ResetCycles = 20;
  parameter RunCycles = 1200;
  parameter Period = 2084;

  // CLOCKS AND RESET
  reg clk = 1'b0;
  reg rx_clk = 1'b0;
  reg rst_n = 1'b0;
  reg rx_rst_n = 1'b0;
  integer cycle = 0;

  always #(Period / 2) clk = ~clk;

  // The receive clocks run at a different phase, as they would behind a PHY.
  initial begin
    #(Period / 3);
    forever #(Period / 2) rx_clk = ~rx_clk;
  end

  // OUTPUTS
  wire         awready;
  wire         wready;
  wire [  3:0] bid;
  wire [  1:0] bresp;
  wire         bvalid;
  wire         arready;
  wire [  3:0] rid;
  wire [ 63:0] rdata;
  wire [  1:0] rresp;
  wire         rlast;
  wire         rvalid;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         s_tready;
  wire [ 63:0] m_tdata;
  wire [  7:0] m_tkeep;
  wire         m_tlast;
  wire [  1:0] m_tid;
  wire         m_tvalid;
  wire         cluster_ce;
  wire         cluster_rst;
  wire [  7:0] irq_agreed;
  wire         irq;
  wire [119:0] tx_data;

  ldr_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .channel_id_i(2'd1),
      .s_axi_awid_i(4'd0),
      .s_axi_awaddr_i(22'd0),
      .s_axi_awlen_i(8'd0),
      .s_axi_awsize_i(3'd3),
      .s_axi_awburst_i(2'd1),
      .s_axi_awlock_i(1'b0),
      .s_axi_awcache_i(4'd0),
      .s_axi_awprot_i(3'd0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i(64'd0),
      .s_axi_wstrb_i(8'hff),
      .s_axi_wlast_i(1'b0),
      .s_axi_wvalid_i(1'b0),
      .s_axi_wready_o(wready),
      .s_axi_bid_o(bid),
      .s_axi_bresp_o(bresp),
      .s_axi_bvalid_o(bvalid),
      .s_axi_bready_i(1'b1),
      .s_axi_arid_i(4'd0),
      .s_axi_araddr_i(22'd0),
      .s_axi_arlen_i(8'd0),
      .s_axi_arsize_i(3'd3),
      .s_axi_arburst_i(2'd1),
      .s_axi_arlock_i(1'b0),
      .s_axi_arcache_i(4'd0),
      .s_axi_arprot_i(3'd0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(arready),
      .s_axi_rid_o(rid),
      .s_axi_rdata_o(rdata),
      .s_axi_rresp_o(rresp),
      .s_axi_rlast_o(rlast),
      .s_axi_rvalid_o(rvalid),
      .s_axi_rready_i(1'b1),
      .apb_paddr_i(12'd0),
      .apb_psel_i(1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i(1'b0),
      .apb_pwdata_i(32'd0),
      .apb_pstrb_i(4'd0),
      .apb_pprot_i(3'd0),
      .apb_prdata_o(prdata),
      .apb_pready_o(pready),
      .apb_pslverr_o(pslverr),
      .s_axis_tdata_i(64'd0),
      .s_axis_tkeep_i(8'd0),
      .s_axis_tlast_i(1'b0),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_tready),
      .m_axis_tdata_o(m_tdata),
      .m_axis_tkeep_o(m_tkeep),
      .m_axis_tlast_o(m_tlast),
      .m_axis_tid_o(m_tid),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(1'b1),
      .cluster_ce_o(cluster_ce),
      .cluster_rst_o(cluster_rst),
      .irq_req_i(8'd0),
      .irq_agreed_o(irq_agreed),
      .irq_o(irq),
      .tx_data_o(tx_data),
      .rx_clk_i({3{rx_clk}}),
      .rx_rst_ni({3{rx_rst_n}}),
      .rx_valid_i(3'b000),
      .rx_data_i(120'd0)
  );

  // CHECKS
  // Handshake, reset and interrupt outputs and the link lines must be known from the
  // second reset cycle on. A payload, last flags included, must be known whenever its
  // valid or ready is high, and is only counted otherwise.
  wire [13:0] control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    pready,
    s_tready,
    m_tvalid,
    cluster_ce,
    cluster_rst,
    irq,
    ^irq_agreed,
    ^tx_data,
    pslverr
  };
  wire payload_due = (bvalid && ^{bid, bresp} === 1'bx) ||
                     (rvalid && ^{rid, rdata, rresp, rlast} === 1'bx) ||
                     (pready && ^prdata === 1'bx) ||
                     (m_tvalid && ^{m_tdata, m_tkeep, m_tlast, m_tid} === 1'bx);
  integer unknown_control = 0;
  integer unknown_data = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      if ((^control) === 1'bx || payload_due) begin
        unknown_control = unknown_control + 1;
        if (unknown_control <= 10) begin
          $display("cycle %0d: unknown control output %b", cycle, control);
        end
      end
      if ((^{bid, bresp, rid, rdata, rresp, rlast, prdata, m_tdata, m_tkeep, m_tlast,
             m_tid}) === 1'bx) begin
        unknown_data = unknown_data + 1;
      end
    end
  end

  // SEQUENCE
  initial begin
    repeat (ResetCycles) @(posedge clk);
    #1 rx_rst_n = 1'b1;
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    $display("cluster_rst %b cluster_ce %b tx_data %h", cluster_rst, cluster_ce, tx_data);
    $display("%0d cycles with an unknown payload while its valid was low", unknown_data);
    if (unknown_control == 0) begin
      $display("PASS ldr_gls_reset: every control output known from reset cycle 2 to cycle %0d",
               cycle);
    end else begin
      $display("FAIL ldr_gls_reset: %0d cycles with an unknown control output", unknown_control);
    end
    $finish;
  end

endmodule
