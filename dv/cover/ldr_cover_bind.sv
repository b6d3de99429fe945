// AXI PORTS OF EVERY CHANNEL
bind ldr_tb_top ldr_cover_axi #(
    .WordsLog2(WordsLog2)
) u_cover_axi0 (
    .clk(clk[0]),
    .ce(cluster_ce[0]),
    .rst(cluster_rst[0]),
    .awaddr(g_chan[0].awaddr),
    .awlen(g_chan[0].awlen),
    .awburst(g_chan[0].awburst),
    .awvalid(g_chan[0].awvalid),
    .awready(g_chan[0].awready),
    .wlast(g_chan[0].wlast),
    .wvalid(g_chan[0].wvalid),
    .wready(g_chan[0].wready),
    .bvalid(g_chan[0].bvalid),
    .bready(g_chan[0].bready),
    .araddr(g_chan[0].araddr),
    .arvalid(g_chan[0].arvalid),
    .arready(g_chan[0].arready),
    .rlast(g_chan[0].rlast),
    .rvalid(g_chan[0].rvalid),
    .rready(g_chan[0].rready)
);

bind ldr_tb_top ldr_cover_axi #(
    .WordsLog2(WordsLog2)
) u_cover_axi1 (
    .clk(clk[1]),
    .ce(cluster_ce[1]),
    .rst(cluster_rst[1]),
    .awaddr(g_chan[1].awaddr),
    .awlen(g_chan[1].awlen),
    .awburst(g_chan[1].awburst),
    .awvalid(g_chan[1].awvalid),
    .awready(g_chan[1].awready),
    .wlast(g_chan[1].wlast),
    .wvalid(g_chan[1].wvalid),
    .wready(g_chan[1].wready),
    .bvalid(g_chan[1].bvalid),
    .bready(g_chan[1].bready),
    .araddr(g_chan[1].araddr),
    .arvalid(g_chan[1].arvalid),
    .arready(g_chan[1].arready),
    .rlast(g_chan[1].rlast),
    .rvalid(g_chan[1].rvalid),
    .rready(g_chan[1].rready)
);

bind ldr_tb_top ldr_cover_axi #(
    .WordsLog2(WordsLog2)
) u_cover_axi2 (
    .clk(clk[2]),
    .ce(cluster_ce[2]),
    .rst(cluster_rst[2]),
    .awaddr(g_chan[2].awaddr),
    .awlen(g_chan[2].awlen),
    .awburst(g_chan[2].awburst),
    .awvalid(g_chan[2].awvalid),
    .awready(g_chan[2].awready),
    .wlast(g_chan[2].wlast),
    .wvalid(g_chan[2].wvalid),
    .wready(g_chan[2].wready),
    .bvalid(g_chan[2].bvalid),
    .bready(g_chan[2].bready),
    .araddr(g_chan[2].araddr),
    .arvalid(g_chan[2].arvalid),
    .arready(g_chan[2].arready),
    .rlast(g_chan[2].rlast),
    .rvalid(g_chan[2].rvalid),
    .rready(g_chan[2].rready)
);

bind ldr_tb_top ldr_cover_axi #(
    .WordsLog2(WordsLog2)
) u_cover_axi3 (
    .clk(clk[3]),
    .ce(cluster_ce[3]),
    .rst(cluster_rst[3]),
    .awaddr(g_chan[3].awaddr),
    .awlen(g_chan[3].awlen),
    .awburst(g_chan[3].awburst),
    .awvalid(g_chan[3].awvalid),
    .awready(g_chan[3].awready),
    .wlast(g_chan[3].wlast),
    .wvalid(g_chan[3].wvalid),
    .wready(g_chan[3].wready),
    .bvalid(g_chan[3].bvalid),
    .bready(g_chan[3].bready),
    .araddr(g_chan[3].araddr),
    .arvalid(g_chan[3].arvalid),
    .arready(g_chan[3].arready),
    .rlast(g_chan[3].rlast),
    .rvalid(g_chan[3].rvalid),
    .rready(g_chan[3].rready)
);

// SCRUB REQUESTS OF EVERY CHANNEL
bind ldr_tb_top ldr_cover_scrub #(
    .WordsLog2(WordsLog2)
) u_cover_scrub0 (
    .clk(clk[0]),
    .rd_valid(g_chan[0].u_dut.scrub_req.rd_valid),
    .rd_addr(g_chan[0].u_dut.scrub_req.rd_addr),
    .wr_valid(g_chan[0].u_dut.scrub_req.wr_valid),
    .wr_ready(g_chan[0].u_dut.scrub_req.wr_ready)
);

bind ldr_tb_top ldr_cover_scrub #(
    .WordsLog2(WordsLog2)
) u_cover_scrub1 (
    .clk(clk[1]),
    .rd_valid(g_chan[1].u_dut.scrub_req.rd_valid),
    .rd_addr(g_chan[1].u_dut.scrub_req.rd_addr),
    .wr_valid(g_chan[1].u_dut.scrub_req.wr_valid),
    .wr_ready(g_chan[1].u_dut.scrub_req.wr_ready)
);

bind ldr_tb_top ldr_cover_scrub #(
    .WordsLog2(WordsLog2)
) u_cover_scrub2 (
    .clk(clk[2]),
    .rd_valid(g_chan[2].u_dut.scrub_req.rd_valid),
    .rd_addr(g_chan[2].u_dut.scrub_req.rd_addr),
    .wr_valid(g_chan[2].u_dut.scrub_req.wr_valid),
    .wr_ready(g_chan[2].u_dut.scrub_req.wr_ready)
);

bind ldr_tb_top ldr_cover_scrub #(
    .WordsLog2(WordsLog2)
) u_cover_scrub3 (
    .clk(clk[3]),
    .rd_valid(g_chan[3].u_dut.scrub_req.rd_valid),
    .rd_addr(g_chan[3].u_dut.scrub_req.rd_addr),
    .wr_valid(g_chan[3].u_dut.scrub_req.wr_valid),
    .wr_ready(g_chan[3].u_dut.scrub_req.wr_ready)
);

// SHARE ARRAYS
bind ldr_sram ldr_cover_sram #(
    .Depth(Depth),
    .Width(Width),
    .MacroRows(MacroRows)
) u_cover_sram (
    .clk(clk_i),
    .en(en_i),
    .we(we_i),
    .clear(clear_i),
    .addr(addr_i),
    .wdata(wdata_i),
    .stored(mem[addr_i])
);
