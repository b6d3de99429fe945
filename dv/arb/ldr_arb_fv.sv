// Proof harness of ldr_arb with two modelled groups and free requests, words and pushes.
module ldr_arb_fv
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter  int unsigned Groups  = 2,
    localparam int unsigned WordW   = 2,  // words the groups meet on
    localparam int unsigned Entries = 2   // table entries that take part
) (
    input logic clk_i,
    input logic active_i,
    input logic flush_i,
    input slot_kind_e ar_kind_i,
    input logic [SlotW-1:0] req_slot_i,
    input logic wr_ready_i,

    input logic [Groups-1:0]                            arvalid_i,
    input logic [Groups-1:0][     BeatW-1:0]            arlen_i,
    input logic [Groups-1:0]                            room_i,
    input logic [Groups-1:0]                            rmw_next_i,
    input logic [Groups-1:0]                            rmw_multi_i,
    input logic [Groups-1:0][WordIndexW-1:0]            rmw_entry_i,
    input logic [Groups-1:0]                            push_want_i,
    input logic [Groups-1:0][WordIndexW-1:0]            push_entry_i,
    input logic [Groups-1:0][ WordSlots-1:0]            retire_i,
    input logic [Groups-1:0][ WordSlots-1:0][WordW-1:0] word_i
);

  // RESET
  // The harness alone uses an initial value, to hold reset in the first cycle.
  /* verilator lint_off PROCASSINIT */
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // SCHEDULE
  // The request kind of a slot is the AR kind of the slot before it.
  slot_kind_e req_kind_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      req_kind_q <= SlotMarker;
    end else if (active_i) begin
      req_kind_q <= ar_kind_i;
    end
  end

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

  assign sched.ar_kind = ar_kind_i;
  assign sched.req_kind = req_kind_q;
  assign sched.req_slot = req_slot_i;

  assign proc.rd_stamp = '0;
  assign proc.wr_ready = wr_ready_i;

  // GROUPS
  // Two table entries per group on two words, so the groups meet on every word. A free
  // entry may take a new word. The other entries never take part.
  logic [Groups-1:0] ar_fire;
  logic [Groups-1:0][WordSlots-1:0] busy;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    word_addr_t [WordSlots-1:0] word_addr;

    for (genvar i = 0; i < WordSlots; i++) begin : g_word
      assign word_addr[i] = word_addr_t'(word_i[g][i]);
    end

    ldr_arb_group u_group (
        .clk_i       (clk_i),
        .rst_ni      (rst_n_q),
        .active_i    (active_i),
        .flush_i     (flush_i),
        .sched       (group_sched[g]),
        .slot        (slot[g]),
        .req         (group_req[g]),
        .arvalid_i   (arvalid_i[g]),
        .arlen_i     (arlen_i[g]),
        .room_i      (room_i[g]),
        .rmw_next_i  (rmw_next_i[g]),
        .rmw_multi_i (rmw_multi_i[g]),
        .rmw_entry_i (rmw_entry_i[g]),
        .push_want_i (push_want_i[g]),
        .push_entry_i(push_entry_i[g]),
        .retire_i    (retire_i[g]),
        .word_addr_i (word_addr),
        .arready_o   (),
        .ar_fire_o   (ar_fire[g]),
        .rmw_valid_o (),
        .busy_o      (busy[g])
    );
  end

  ldr_arb #(
      .Groups(Groups)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n_q),
      .flush_i    (flush_i),
      .tbase      (tbase),
      .sched      (sched),
      .group_sched(group_sched),
      .slot       (slot),
      .group_req  (group_req),
      .proc       (proc)
  );

  // ENVIRONMENT
  // A restart is one active cycle. ARVALID is held until the handshake, and the schedule
  // stays put outside active cycles. A table word changes only in an active cycle, in an
  // entry that is free and not chosen for a push.
  logic [Groups-1:0] arvalid_q;
  logic [Groups-1:0] ar_fire_q;
  logic [Groups-1:0][WordSlots-1:0][WordW-1:0] word_q;
  logic active_q;
  logic flush_q;
  /* verilator lint_off PROCASSINIT */
  logic first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    arvalid_q <= arvalid_i;
    ar_fire_q <= ar_fire;
    word_q    <= word_i;
    active_q  <= active_i;
    flush_q   <= flush_i;
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    assume (!flush_i || active_i);
    for (int g = 0; g < Groups; g++) begin
      assume (word_i[g][0] != word_i[g][1]);
      for (int i = 0; i < WordSlots; i++) begin
        if (!first_q && (word_i[g][i] != word_q[g][i])) begin
          assume (active_i && (i < Entries) && !busy[g][i] &&
                  !(push_want_i[g] && (push_entry_i[g] == WordIndexW'(i))));
        end
      end
      assume (rmw_entry_i[g] < WordIndexW'(Entries));
      assume (push_entry_i[g] < WordIndexW'(Entries));
      if (!first_q && arvalid_q[g] && !ar_fire_q[g] && !flush_q) begin
        assume (arvalid_i[g]);
      end
      if (!first_q && !active_q) begin
        assume (arvalid_i[g] == arvalid_q[g]);
      end
    end
  end
`endif

endmodule
