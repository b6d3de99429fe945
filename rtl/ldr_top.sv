// One Ladder-CCDL channel: share memory, exchange links and frame clock.
module ldr_top
  import ldr_pkg::*;
#(
    parameter int unsigned IdW = 4,
    parameter int unsigned WordsLog2 = WordAddrW,
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned Groups = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    // AXI4 TARGET
    input logic [Groups-1:0][IdW-1:0] s_axi_awid_i,
    input logic [Groups-1:0][AxiAddrW-1:0] s_axi_awaddr_i,
    input logic [Groups-1:0][7:0] s_axi_awlen_i,
    input logic [Groups-1:0][2:0] s_axi_awsize_i,
    input logic [Groups-1:0][1:0] s_axi_awburst_i,
    input logic [Groups-1:0] s_axi_awlock_i,
    input logic [Groups-1:0][3:0] s_axi_awcache_i,
    input logic [Groups-1:0][2:0] s_axi_awprot_i,
    input logic [Groups-1:0] s_axi_awvalid_i,
    output logic [Groups-1:0] s_axi_awready_o,
    input logic [Groups-1:0][DataW-1:0] s_axi_wdata_i,
    input logic [Groups-1:0][StrbW-1:0] s_axi_wstrb_i,
    input logic [Groups-1:0] s_axi_wlast_i,
    input logic [Groups-1:0] s_axi_wvalid_i,
    output logic [Groups-1:0] s_axi_wready_o,
    output logic [Groups-1:0][IdW-1:0] s_axi_bid_o,
    output logic [Groups-1:0][1:0] s_axi_bresp_o,
    output logic [Groups-1:0] s_axi_bvalid_o,
    input logic [Groups-1:0] s_axi_bready_i,
    input logic [Groups-1:0][IdW-1:0] s_axi_arid_i,
    input logic [Groups-1:0][AxiAddrW-1:0] s_axi_araddr_i,
    input logic [Groups-1:0][7:0] s_axi_arlen_i,
    input logic [Groups-1:0][2:0] s_axi_arsize_i,
    input logic [Groups-1:0][1:0] s_axi_arburst_i,
    input logic [Groups-1:0] s_axi_arlock_i,
    input logic [Groups-1:0][3:0] s_axi_arcache_i,
    input logic [Groups-1:0][2:0] s_axi_arprot_i,
    input logic [Groups-1:0] s_axi_arvalid_i,
    output logic [Groups-1:0] s_axi_arready_o,
    output logic [Groups-1:0][IdW-1:0] s_axi_rid_o,
    output logic [Groups-1:0][DataW-1:0] s_axi_rdata_o,
    output logic [Groups-1:0][1:0] s_axi_rresp_o,
    output logic [Groups-1:0] s_axi_rlast_o,
    output logic [Groups-1:0] s_axi_rvalid_o,
    input logic [Groups-1:0] s_axi_rready_i,

    // APB4 REGISTERS
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // INPUT STREAM
    input  logic [DataW-1:0] s_axis_tdata_i,
    input  logic [StrbW-1:0] s_axis_tkeep_i,
    input  logic             s_axis_tlast_i,
    input  logic             s_axis_tvalid_i,
    output logic             s_axis_tready_o,

    // OUTPUT STREAM
    output logic [DataW-1:0] m_axis_tdata_o,
    output logic [StrbW-1:0] m_axis_tkeep_o,
    output logic             m_axis_tlast_o,
    output logic [ChanW-1:0] m_axis_tid_o,
    output logic             m_axis_tvalid_o,
    input  logic             m_axis_tready_i,

    // CLUSTER
    output logic            cluster_ce_o,
    output logic            cluster_rst_o,
    input  logic [IrqW-1:0] irq_req_i,
    output logic [IrqW-1:0] irq_agreed_o,
    output logic            irq_o,

    // LINKS
    output logic [NumLinks-1:0][FlitW-1:0] tx_data_o,
    input  logic [NumLinks-1:0]            rx_clk_i,
    input  logic [NumLinks-1:0]            rx_rst_ni,
    input  logic [NumLinks-1:0]            rx_valid_i,
    input  logic [NumLinks-1:0][FlitW-1:0] rx_data_i
);

  // UNIT INTERCONNECT
  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_cfg_if cfg ();
  ldr_axi_if #(.IdW(IdW)) axi[Groups] ();
  ldr_sched_if group_sched[Groups] ();
  ldr_slot_if slot[Groups] ();
  ldr_shreq_if group_req[Groups] ();
  ldr_shreq_if proc_req ();
  ldr_shreq_if scrub_req ();
  ldr_shreq_if rebuild_req ();
  ldr_shrd_if share_rd ();
  ldr_dec_if dec ();
  ldr_res_if res ();
  ldr_cmd_if cmd ();
  ldr_xtx_if link_tx0 ();
  ldr_xtx_if link_tx1 ();
  ldr_xtx_if link_tx2 ();
  ldr_xrx_if link_rx0 ();
  ldr_xrx_if link_rx1 ();
  ldr_xrx_if link_rx2 ();
  ldr_marker_if marker0 ();
  ldr_marker_if marker1 ();
  ldr_marker_if marker2 ();
  ldr_linkstat_if link_stat0 ();
  ldr_linkstat_if link_stat1 ();
  ldr_linkstat_if link_stat2 ();
  ldr_axis_if s_axis ();
  ldr_axis_if m_axis ();
  ldr_apb_if apb ();
  ldr_agree_if agree ();
  ldr_local_if own_rec ();
  ldr_regcfg_if regcfg ();
  ldr_fstat_if fstat ();
  ldr_sstat_if sstat ();
  ldr_rebuild_if rebuild_ctl ();

  logic init_busy;

  if ((Groups < 1) || (Groups > MaxGroups)) begin : g_group_count
    $error("Groups must be 1 to %0d", MaxGroups);
  end

  // FRAME CLOCK
  ldr_frame #(
      .FrameCycles(FrameCycles)
  ) u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .channel_id_i (channel_id_i),
      .cluster_run_i(fstat.cluster_run),
      .cfg          (cfg),
      .marker0      (marker0),
      .marker1      (marker1),
      .marker2      (marker2),
      .tbase        (tbase)
  );

  assign cluster_ce_o = tbase.active;

  // SLOT SCHEDULE AND EXCHANGE
  ldr_xsched #(
      .FrameCycles(FrameCycles)
  ) u_xsched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .cfg         (cfg),
      .sched       (sched),
      .share_rd    (share_rd),
      .tx0         (link_tx0),
      .tx1         (link_tx1),
      .tx2         (link_tx2),
      .rx0         (link_rx0),
      .rx1         (link_rx1),
      .rx2         (link_rx2),
      .cmd         (cmd),
      .dec         (dec)
  );

  // LINKS
  ldr_link #(
      .FrameCycles(FrameCycles)
  ) u_link0 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_clk_i  (rx_clk_i[0]),
      .rx_rst_ni (rx_rst_ni[0]),
      .tbase     (tbase),
      .tx        (link_tx0),
      .rx        (link_rx0),
      .marker    (marker0),
      .stat      (link_stat0),
      .tx_data_o (tx_data_o[0]),
      .rx_valid_i(rx_valid_i[0]),
      .rx_data_i (rx_data_i[0])
  );

  ldr_link #(
      .FrameCycles(FrameCycles)
  ) u_link1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_clk_i  (rx_clk_i[1]),
      .rx_rst_ni (rx_rst_ni[1]),
      .tbase     (tbase),
      .tx        (link_tx1),
      .rx        (link_rx1),
      .marker    (marker1),
      .stat      (link_stat1),
      .tx_data_o (tx_data_o[1]),
      .rx_valid_i(rx_valid_i[1]),
      .rx_data_i (rx_data_i[1])
  );

  ldr_link #(
      .FrameCycles(FrameCycles)
  ) u_link2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_clk_i  (rx_clk_i[2]),
      .rx_rst_ni (rx_rst_ni[2]),
      .tbase     (tbase),
      .tx        (link_tx2),
      .rx        (link_rx2),
      .marker    (marker2),
      .stat      (link_stat2),
      .tx_data_o (tx_data_o[2]),
      .rx_valid_i(rx_valid_i[2]),
      .rx_data_i (rx_data_i[2])
  );

  // SHARE MEMORY
  ldr_share #(
      .WordsLog2(WordsLog2)
  ) u_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fstat.restart),
      .tbase      (tbase),
      .sched      (sched),
      .proc       (proc_req),
      .scrub      (scrub_req),
      .rebuild    (rebuild_req),
      .rd         (share_rd),
      .init_busy_o(init_busy)
  );

  // DECODER
  ldr_dec u_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (tbase),
      .dec   (dec),
      .res   (res)
  );

  // PROCESSING GROUPS
  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign axi[g].awid = s_axi_awid_i[g];
    assign axi[g].awaddr = s_axi_awaddr_i[g];
    assign axi[g].awlen = s_axi_awlen_i[g];
    assign axi[g].awsize = s_axi_awsize_i[g];
    assign axi[g].awburst = s_axi_awburst_i[g];
    assign axi[g].awvalid = s_axi_awvalid_i[g];
    assign s_axi_awready_o[g] = axi[g].awready;
    assign axi[g].wdata = s_axi_wdata_i[g];
    assign axi[g].wstrb = s_axi_wstrb_i[g];
    assign axi[g].wlast = s_axi_wlast_i[g];
    assign axi[g].wvalid = s_axi_wvalid_i[g];
    assign s_axi_wready_o[g] = axi[g].wready;
    assign s_axi_bid_o[g] = axi[g].bid;
    assign s_axi_bresp_o[g] = axi[g].bresp;
    assign s_axi_bvalid_o[g] = axi[g].bvalid;
    assign axi[g].bready = s_axi_bready_i[g];
    assign axi[g].arid = s_axi_arid_i[g];
    assign axi[g].araddr = s_axi_araddr_i[g];
    assign axi[g].arlen = s_axi_arlen_i[g];
    assign axi[g].arsize = s_axi_arsize_i[g];
    assign axi[g].arburst = s_axi_arburst_i[g];
    assign axi[g].arvalid = s_axi_arvalid_i[g];
    assign s_axi_arready_o[g] = axi[g].arready;
    assign s_axi_rid_o[g] = axi[g].rid;
    assign s_axi_rdata_o[g] = axi[g].rdata;
    assign s_axi_rresp_o[g] = axi[g].rresp;
    assign s_axi_rlast_o[g] = axi[g].rlast;
    assign s_axi_rvalid_o[g] = axi[g].rvalid;
    assign axi[g].rready = s_axi_rready_i[g];

    ldr_axi #(
        .IdW(IdW)
    ) u_axi (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .channel_id_i(channel_id_i),
        .flush_i     (fstat.restart),
        .tbase       (tbase),
        .sched       (group_sched[g]),
        .axi         (axi[g]),
        .shreq       (group_req[g]),
        .res         (res),
        .slot        (slot[g])
    );
  end

  ldr_arb #(
      .Groups(Groups)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fstat.restart),
      .tbase      (tbase),
      .sched      (sched),
      .group_sched(group_sched),
      .slot       (slot),
      .group_req  (group_req),
      .proc       (proc_req)
  );

  // CONFIGURATION INTO THE DATAPATH
  // Rebuild slots are scheduled only while a pass runs.
  assign cfg.exclude = fstat.exclude;
  assign cfg.link_comp = regcfg.link_comp;
  assign cfg.scrub_en = regcfg.scrub_en;
  assign cfg.narrow_band = regcfg.narrow_band;
  assign cfg.rebuild_rate = fstat.rebuild_active ? regcfg.rebuild_rate : '0;

  // SCRUB AND REBUILD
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
      .scrub       (scrub_req),
      .rebuild     (rebuild_req),
      .ctl         (rebuild_ctl)
  );

  // FAULT POLICY
  ldr_fault #(
      .FrameCycles(FrameCycles),
      .WordsLog2  (WordsLog2)
  ) u_fault (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .init_busy_i (init_busy),
      .tbase       (tbase),
      .res         (res),
      .proc_mon    (proc_req),
      .scrub_mon   (scrub_req),
      .rebuild_mon (rebuild_req),
      .link_stat0  (link_stat0),
      .link_stat1  (link_stat1),
      .link_stat2  (link_stat2),
      .agree       (agree),
      .regcfg      (regcfg),
      .own         (own_rec),
      .fstat       (fstat),
      .rebuild     (rebuild_ctl)
  );

  assign cluster_rst_o = ~rst_ni | ~fstat.cluster_run;

  // SOURCE-CONGRUENT EXCHANGE
  ldr_scx #(
      .FrameCycles(FrameCycles)
  ) u_scx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_id_i(channel_id_i),
      .tbase       (tbase),
      .cmd         (cmd),
      .own         (own_rec),
      .fstat       (fstat),
      .regcfg      (regcfg),
      .agree       (agree),
      .sstat       (sstat),
      .s_axis      (s_axis),
      .m_axis      (m_axis),
      .irq_req_i   (irq_req_i),
      .irq_agreed_o(irq_agreed_o)
  );

  // REGISTERS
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

  // STREAM AND APB PORTS
  assign s_axis.tdata = s_axis_tdata_i;
  assign s_axis.tkeep = s_axis_tkeep_i;
  assign s_axis.tlast = s_axis_tlast_i;
  assign s_axis.tid = '0;
  assign s_axis.tvalid = s_axis_tvalid_i;
  assign s_axis_tready_o = s_axis.tready;

  assign m_axis_tdata_o = m_axis.tdata;
  assign m_axis_tkeep_o = m_axis.tkeep;
  assign m_axis_tlast_o = m_axis.tlast;
  assign m_axis_tid_o = m_axis.tid;
  assign m_axis_tvalid_o = m_axis.tvalid;
  assign m_axis.tready = m_axis_tready_i;

  assign apb.paddr = apb_paddr_i;
  assign apb.psel = apb_psel_i;
  assign apb.penable = apb_penable_i;
  assign apb.pwrite = apb_pwrite_i;
  assign apb.pwdata = apb_pwdata_i;
  assign apb.pstrb = apb_pstrb_i;
  assign apb.pprot = apb_pprot_i;
  assign apb_prdata_o = apb.prdata;
  assign apb_pready_o = apb.pready;
  assign apb_pslverr_o = apb.pslverr;

  // AXI attributes that are accepted and ignored.
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_arlock_i,
                           s_axi_arcache_i, s_axi_arprot_i};

endmodule
