// Flat-port wrapper of the group arbiter for lint and layout.
module ldr_arb_wrap
  import ldr_pkg::*;
  import ldr_axi_pkg::WordSlots;
  import ldr_axi_pkg::word_addr_t;
#(
    parameter int unsigned Groups = MaxGroups
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic flush_i,

    // SCHEDULE
    input  slot_kind_e                         req_kind_i,
    input  logic       [ SlotW-1:0]            req_slot_i,
    input  slot_kind_e                         ar_kind_i,
    output slot_kind_e [Groups-1:0]            group_req_kind_o,
    output logic       [Groups-1:0][SlotW-1:0] group_req_slot_o,
    output slot_kind_e [Groups-1:0]            group_ar_kind_o,

    // GROUP SLOT CLAIMS
    input  logic       [Groups-1:0]                ar_wait_i,
    input  logic       [Groups-1:0]                ar_fire_i,
    input  logic       [Groups-1:0]                open_i,
    input  logic       [Groups-1:0]                open_next_i,
    input  logic       [Groups-1:0]                last_next_i,
    input  logic       [Groups-1:0]                rmw_next_i,
    input  word_addr_t [Groups-1:0]                rmw_addr_i,
    input  word_addr_t [Groups-1:0]                rmw_addr_next_i,
    input  word_addr_t [Groups-1:0][WordSlots-1:0] word_addr_i,
    input  logic       [Groups-1:0][WordSlots-1:0] word_flight_i,
    output logic       [Groups-1:0][WordSlots-1:0] push_blocked_o,
    output logic       [Groups-1:0]                rmw_hold_o,

    // GROUP SHARE REQUESTS
    input  logic       [Groups-1:0]             rd_valid_i,
    input  word_addr_t [Groups-1:0]             rd_addr_i,
    input  logic       [Groups-1:0]             wr_valid_i,
    output logic       [Groups-1:0]             wr_ready_o,
    input  word_addr_t [Groups-1:0]             wr_addr_i,
    input  logic       [Groups-1:0][ShareW-1:0] wr_share_i,

    // SHARE PORT
    output logic                    rd_valid_o,
    output word_addr_t              rd_addr_o,
    output logic       [GroupW-1:0] rd_group_o,
    input  logic       [StampW-1:0] rd_stamp_i,
    output logic                    wr_valid_o,
    input  logic                    wr_ready_i,
    output word_addr_t              wr_addr_o,
    output logic       [ShareW-1:0] wr_share_o,
    output logic                    wr_writeback_o
);

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_sched_if group_sched[Groups] ();
  ldr_slot_if slot[Groups] ();
  ldr_shreq_if group_req[Groups] ();
  ldr_shreq_if proc ();

  assign tbase.active = active_i;
  assign tbase.started = 1'b1;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  assign sched.req_kind = req_kind_i;
  assign sched.req_slot = req_slot_i;
  assign sched.ar_kind = ar_kind_i;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_req_kind_o[g] = group_sched[g].req_kind;
    assign group_req_slot_o[g] = group_sched[g].req_slot;
    assign group_ar_kind_o[g] = group_sched[g].ar_kind;

    assign slot[g].ar_wait = ar_wait_i[g];
    assign slot[g].ar_fire = ar_fire_i[g];
    assign slot[g].open = open_i[g];
    assign slot[g].open_next = open_next_i[g];
    assign slot[g].last_next = last_next_i[g];
    assign slot[g].rmw_next = rmw_next_i[g];
    assign slot[g].rmw_addr = rmw_addr_i[g];
    assign slot[g].rmw_addr_next = rmw_addr_next_i[g];
    assign slot[g].word_addr = word_addr_i[g];
    assign slot[g].word_flight = word_flight_i[g];
    assign push_blocked_o[g] = slot[g].push_blocked;
    assign rmw_hold_o[g] = slot[g].rmw_hold;

    assign group_req[g].rd_valid = rd_valid_i[g];
    assign group_req[g].rd_addr = rd_addr_i[g];
    assign group_req[g].rd_group = '0;
    assign group_req[g].wr_valid = wr_valid_i[g];
    assign wr_ready_o[g] = group_req[g].wr_ready;
    assign group_req[g].wr_addr = wr_addr_i[g];
    assign group_req[g].wr_share = wr_share_i[g];
    assign group_req[g].wr_writeback = 1'b0;
    assign group_req[g].wr_stamp = '0;
  end

  assign rd_valid_o = proc.rd_valid;
  assign rd_addr_o = proc.rd_addr;
  assign rd_group_o = proc.rd_group;
  assign proc.rd_stamp = rd_stamp_i;
  assign wr_valid_o = proc.wr_valid;
  assign proc.wr_ready = wr_ready_i;
  assign wr_addr_o = proc.wr_addr;
  assign wr_share_o = proc.wr_share;
  assign wr_writeback_o = proc.wr_writeback;

  /* verilator lint_off UNUSEDSIGNAL */
  // Fields that other units of the channel read.
  logic unused_fields;
  assign unused_fields = ^{
    tbase.started,
    tbase.slot,
    tbase.frame,
    tbase.frame_edge,
    tbase.running,
    tbase.tx_ctrl,
    tbase.tx_state,
    tbase.tx_subframe,
    proc.wr_stamp
  };
  /* verilator lint_on UNUSEDSIGNAL */

  ldr_arb #(
      .Groups(Groups)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .tbase      (tbase),
      .sched      (sched),
      .group_sched(group_sched),
      .slot       (slot),
      .group_req  (group_req),
      .proc       (proc)
  );

endmodule
