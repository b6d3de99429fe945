// Flat-port wrapper of ldr_share for standalone lint at any size.
module ldr_share_wrap
  import ldr_pkg::*;
#(
    parameter  int unsigned WordsLog2 = WordAddrW,
    localparam int unsigned NumPorts  = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     active_i,
    input  slot_kind_e                               req_kind_i,
    input  logic       [NumPorts-1:0]                rd_valid_i,
    input  logic       [NumPorts-1:0][WordAddrW-1:0] rd_addr_i,
    output logic       [NumPorts-1:0][   StampW-1:0] rd_stamp_o,
    input  logic       [NumPorts-1:0]                wr_valid_i,
    output logic       [NumPorts-1:0]                wr_ready_o,
    input  logic       [NumPorts-1:0][WordAddrW-1:0] wr_addr_i,
    input  logic       [NumPorts-1:0][   ShareW-1:0] wr_share_i,
    input  logic       [NumPorts-1:0]                wr_writeback_i,
    input  logic       [NumPorts-1:0][   StampW-1:0] wr_stamp_i,
    output logic                                     share_valid_o,
    output logic       [  ShareW-1:0]                share_data_o,
    output logic                                     init_busy_o
);

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_shreq_if proc_req ();
  ldr_shreq_if scrub_req ();
  ldr_shreq_if rebuild_req ();
  ldr_shrd_if share_rd ();

  // TIME BASE AND SCHEDULE
  assign tbase.active = active_i;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;
  assign sched.req_kind = req_kind_i;
  assign sched.req_slot = '0;
  assign sched.ar_kind = req_kind_i;

  // REQUESTERS
  assign proc_req.rd_valid = rd_valid_i[0];
  assign proc_req.rd_addr = rd_addr_i[0];
  assign proc_req.rd_group = '0;
  assign proc_req.wr_valid = wr_valid_i[0];
  assign proc_req.wr_addr = wr_addr_i[0];
  assign proc_req.wr_share = wr_share_i[0];
  assign proc_req.wr_writeback = wr_writeback_i[0];
  assign proc_req.wr_stamp = wr_stamp_i[0];
  assign scrub_req.rd_valid = rd_valid_i[1];
  assign scrub_req.rd_addr = rd_addr_i[1];
  assign scrub_req.rd_group = '0;
  assign scrub_req.wr_valid = wr_valid_i[1];
  assign scrub_req.wr_addr = wr_addr_i[1];
  assign scrub_req.wr_share = wr_share_i[1];
  assign scrub_req.wr_writeback = wr_writeback_i[1];
  assign scrub_req.wr_stamp = wr_stamp_i[1];
  assign rebuild_req.rd_valid = rd_valid_i[2];
  assign rebuild_req.rd_addr = rd_addr_i[2];
  assign rebuild_req.rd_group = '0;
  assign rebuild_req.wr_valid = wr_valid_i[2];
  assign rebuild_req.wr_addr = wr_addr_i[2];
  assign rebuild_req.wr_share = wr_share_i[2];
  assign rebuild_req.wr_writeback = wr_writeback_i[2];
  assign rebuild_req.wr_stamp = wr_stamp_i[2];

  assign rd_stamp_o[0] = proc_req.rd_stamp;
  assign rd_stamp_o[1] = scrub_req.rd_stamp;
  assign rd_stamp_o[2] = rebuild_req.rd_stamp;
  assign wr_ready_o[0] = proc_req.wr_ready;
  assign wr_ready_o[1] = scrub_req.wr_ready;
  assign wr_ready_o[2] = rebuild_req.wr_ready;
  assign share_valid_o = share_rd.valid;
  assign share_data_o = share_rd.data;

  ldr_share #(
      .WordsLog2(WordsLog2)
  ) u_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .tbase      (tbase),
      .sched      (sched),
      .proc       (proc_req),
      .scrub      (scrub_req),
      .rebuild    (rebuild_req),
      .rd         (share_rd),
      .init_busy_o(init_busy_o)
  );

  // Groups matter only to the fault captures.
  logic unused_groups;
  assign unused_groups = ^{proc_req.rd_group, scrub_req.rd_group, rebuild_req.rd_group};

endmodule
