// Assertions on the tier-2 manager handshakes, buffers and landing deadlines.
module ldr_t2_chk
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
#(
    parameter int unsigned PwbLeaveSlots = PwbLeaveSlotsFull,
    localparam int unsigned Entries = T2LandingEntries,
    localparam int unsigned EntryW = T2LandingIndexW,
    localparam int unsigned Beats = MaxBurstBeats,
    localparam int unsigned WriteCountW = $clog2(MgrMaxWrites + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                active,
    input logic [T2StampW-1:0] now,

    // MANAGER
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] aw,
    input logic        wvalid,
    input logic        wready,
    input logic [36:0] w,
    input logic        bvalid,
    input logic        arvalid,
    input logic        arready,
    input logic [63:0] ar,
    input logic        rvalid,
    input logic        stray,
    input logic        r_known,
    input logic [MgrReadCountW-1:0] reads_out,
    input logic [WriteCountW-1:0] writes_out,

    // PENDING-WRITE BUFFER
    input logic [2:0][3:0]                 pool_count,
    input logic [PwbPlaces-1:0]            used,
    input logic [PwbPlaces-1:0]            closed,
    input logic [PwbPlaces-1:0]            leave,
    input logic [PwbPlaces-1:0][T2StampW-1:0] close_stamp,
    input logic [2:0]                      opened,  // a push opened a request, per source
    input logic [2:0][PwbPlaceW-1:0]           opened_phys,
    input logic [1:0]                      wq_full_drop,
    input logic                            rq_full_drop,

    // LANDING BUFFER
    input logic                            l0_first,  // request slot of a first beat
    input logic [EntryW-1:0]               l0_entry,
    input logic [Entries-1:0][T2StampW-1:0] launch,
    input logic [Entries-1:0]              busy,
    input logic [Entries-1:0][Beats-1:0]   closed_beat,
    input logic [Entries-1:0][Beats-1:0]   ovr,
    input logic [Entries-1:0][Beats-1:0][PwbPlaceW-1:0] ovr_phys,
    input logic                            landed_late  // an R beat written after its landing read
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // MANAGER HANDSHAKES
  a_aw_held: assert property (awvalid && !awready |=> awvalid && $stable(aw));
  a_w_held: assert property (wvalid && !wready |=> wvalid && $stable(w));
  a_ar_held: assert property (arvalid && !arready |=> arvalid && $stable(ar));
  a_reads_bound :
  assert property (reads_out <= MgrReadCountW'(MgrMaxReads));
  a_writes_bound: assert property (writes_out <= WriteCountW'(MgrMaxWrites));
  a_b_outstanding: assert property (bvalid |-> writes_out != 0 || stray);
  a_r_outstanding: assert property (rvalid |-> r_known || stray);

  // BUFFERS
  a_proc_room: assert property (pool_count[0] <= 4'(PwbProcRequests));
  a_scrub_room: assert property (pool_count[1] <= 4'(PwbScrubRequests));
  a_rebuild_room: assert property (pool_count[2] <= 4'(PwbRebuildRequests));
  a_push_queue: assert property (wq_full_drop == '0);
  a_r_queue: assert property (!rq_full_drop);

  for (genvar x = 0; x < PwbPlaces; x++) begin : gen_phys
    // A closed request leaves exactly PwbLeaveSlots after its last push, never later.
    a_leave_exact: assert property (leave[x] |-> now - close_stamp[x] == T2StampW'(PwbLeaveSlots));
    a_leave_not_missed: assert property (
        used[x] && closed[x] |-> (now - close_stamp[x]) <= T2StampW'(PwbLeaveSlots));
  end

  // A landing beat that points into the buffer keeps its data until its landing read.
  for (genvar s = 0; s < 3; s++) begin : gen_source
    for (genvar e = 0; e < Entries; e++) begin : gen_entry
      for (genvar b = 0; b < Beats; b++) begin : gen_beat
        a_pointer_kept: assert property (
            opened[s] && busy[e] && ovr[e][b] && !closed_beat[e][b] |->
            ovr_phys[e][b] != opened_phys[s]);
      end
    end
  end

  // LANDING DEADLINES
  a_first_beat: assert property (active && l0_first |-> launch[l0_entry] == now + T2StampW'(ReqToTx));
  a_no_late_landing: assert property (!landed_late);

endmodule

bind ldr_t2 ldr_t2_chk #(
    .PwbLeaveSlots(PwbLeaveSlots)
) u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active       (tbase.active),
    .now          (now_q),
    .awvalid      (m_axi_awvalid_o),
    .awready      (m_axi_awready_i),
    .aw           (64'({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
                        m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o})),
    .wvalid       (m_axi_wvalid_o),
    .wready       (m_axi_wready_i),
    .w            ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}),
    .bvalid       (m_axi_bvalid_i),
    .arvalid      (m_axi_arvalid_o),
    .arready      (m_axi_arready_i),
    .ar           (64'({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
                        m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o})),
    .rvalid       (m_axi_rvalid_i),
    .stray        (stat.stray),
    .r_known      (u_rd.r_known),
    .reads_out    (u_rd.outstanding_q),
    .writes_out   (u_wr.bq_count_q),
    .pool_count   (u_wr.count_q),
    .used         (u_wr.used_q),
    .closed       (u_wr.closed_q),
    .leave        (u_wr.leave),
    .close_stamp  (u_wr.close_stamp),
    .opened       (u_wr.push & ~u_wr.push_join),
    .opened_phys  (u_wr.alloc_q),
    .wq_full_drop (u_wr.wq_full_drop),
    .rq_full_drop (u_rd.rq_full_drop),
    .l0_first     (u_rd.l0.valid && u_rd.l0.beat == '0),
    .l0_entry     (u_rd.l0.entry),
    .launch       (u_rd.launch_q),
    .busy         (u_rd.busy_q),
    .closed_beat  (u_rd.closed_q),
    .ovr          (u_rd.ovr_q),
    .ovr_phys     (u_rd.ovr_phys_q),
    .landed_late  (u_rd.rq_push && u_rd.closed_q[u_rd.r_entry][u_rd.r_beat])
);
