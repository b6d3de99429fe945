// Slot and push behaviour of one processing group's AXI front end, driven from free inputs.
module ldr_arb_group
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic flush_i,

    ldr_sched_if.dst       sched,
    ldr_slot_if.group      slot,
    ldr_shreq_if.requester req,

    // STIMULUS
    input  logic                        arvalid_i,
    input  logic       [     BeatW-1:0] arlen_i,
    input  logic                        room_i,        // R buffer room in the next cycle
    input  logic                        rmw_next_i,
    input  logic                        rmw_multi_i,
    input  logic       [WordIndexW-1:0] rmw_entry_i,   // oldest RMW once the head moves
    input  logic                        push_want_i,
    input  logic       [WordIndexW-1:0] push_entry_i,
    input  logic       [ WordSlots-1:0] retire_i,      // RMWs that retire without a push
    input  word_addr_t [ WordSlots-1:0] word_addr_i,   // table words from the next cycle
    output logic                        arready_o,
    output logic                        ar_fire_o,
    output logic                        rmw_valid_o,
    output logic       [ WordSlots-1:0] busy_o         // entries whose word must stay
);

  // OPEN BURST
  logic open_q;
  logic [BeatW-1:0] left_q;
  logic open_d;
  logic [BeatW-1:0] left_d;
  logic issue_slot;
  logic issue_beat;
  logic issue_rmw;
  logic rmw_valid_q;
  logic rmw_next;
  logic [WordIndexW-1:0] rmw_entry_q;  // oldest RMW, kept until its read starts

  // AR GATE
  logic room_q;
  logic clear_q;
  logic clear_issue_q;

  // TABLE
  // An entry takes a new word only while it is free, as a table entry is reallocated, and
  // the group shows the new word a cycle ahead, as ldr_axi_wr does.
  word_addr_t [WordSlots-1:0] table_q;

  // PUSH
  logic held_q;
  logic [WordIndexW-1:0] held_entry_q;
  logic [WordIndexW-1:0] push_entry;
  logic push_fire;
  logic [WordSlots-1:0] flight_q;

  assign issue_slot = active_i && !flush_i && (sched.req_kind == SlotProc);
  assign issue_beat = issue_slot && open_q;
  assign issue_rmw = issue_slot && !open_q && rmw_valid_q && !slot.rmw_hold;
  assign rmw_next = !flush_i && rmw_next_i;

  assign arready_o = rst_ni && active_i && !flush_i && (sched.ar_kind == SlotProc) && room_q &&
      (clear_q || ((sched.req_kind == SlotProc) && clear_issue_q));
  assign ar_fire_o = arvalid_i && arready_o;
  assign rmw_valid_o = rmw_valid_q;

  always_comb begin
    open_d = open_q;
    left_d = left_q;
    if (active_i && flush_i) begin
      open_d = 1'b0;
    end else if (active_i && ar_fire_o) begin
      open_d = 1'b1;
      left_d = arlen_i;
    end else if (issue_beat) begin
      open_d = (left_q != '0);
      left_d = left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      left_q        <= '0;
      rmw_valid_q   <= 1'b0;
      rmw_entry_q   <= '0;
      room_q        <= 1'b1;
      clear_q       <= 1'b1;
      clear_issue_q <= 1'b1;
    end else begin
      open_q        <= open_d;
      left_q        <= left_d;
      rmw_valid_q   <= rmw_next;
      rmw_entry_q   <= (rmw_valid_q && !issue_rmw) ? rmw_entry_q : rmw_entry_i;
      room_q        <= room_i;
      clear_q       <= !open_d && !rmw_next;
      clear_issue_q <= (!open_d || (left_d == '0)) && (!rmw_next || (!rmw_multi_i && !open_d));
    end
  end

  // SLOT ARBITRATION
  assign slot.ar_wait = arvalid_i && !ar_fire_o && room_i;
  assign slot.ar_fire = ar_fire_o;
  assign slot.open = open_q;
  assign slot.open_next = open_d;
  assign slot.last_next = (left_d == '0);
  assign slot.rmw_next = rmw_next;
  assign slot.rmw_addr = rmw_valid_q ? table_q[rmw_entry_q] : word_addr_i[rmw_entry_i];
  assign slot.rmw_addr_next = word_addr_i[rmw_entry_i];
  assign slot.word_addr = word_addr_i;
  assign slot.word_flight = flight_q;

  assign req.rd_valid = rst_ni && (issue_beat || issue_rmw);
  assign req.rd_addr = open_q ? '0 : table_q[rmw_entry_q];
  assign req.rd_group = '0;

  // PUSH
  // A push that is not taken stays presented, inactive cycles included, as the table does
  // not change then. A new one is presented only when the arbiter does not hold its word
  // back.
  assign push_entry = held_q ? held_entry_q : push_entry_i;
  assign req.wr_valid = rst_ni && !flush_i &&
      (held_q || (push_want_i && !slot.push_blocked[push_entry_i]));
  assign req.wr_addr = table_q[push_entry];
  assign req.wr_share = ShareW'(push_entry);
  assign req.wr_writeback = 1'b0;
  assign req.wr_stamp = '0;
  assign push_fire = active_i && req.wr_valid && req.wr_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= req.wr_valid && !(active_i && req.wr_ready);
    end
  end

  always_ff @(posedge clk_i) begin
    held_entry_q <= push_entry;
  end

  // TABLE
  always_ff @(posedge clk_i) begin
    table_q <= word_addr_i;
  end

  for (genvar i = 0; i < WordSlots; i++) begin : g_busy
    assign busy_o[i] = flight_q[i] || (held_q && (held_entry_q == WordIndexW'(i))) ||
        (rmw_valid_q && (rmw_entry_q == WordIndexW'(i)));
  end

  // RMWs IN FLIGHT
  // Reads issued before a restart run to the end, so the flush leaves them.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int i = 0; i < WordSlots; i++) begin
        if (issue_rmw && (rmw_entry_q == WordIndexW'(i))) begin
          flight_q[i] <= 1'b1;
        end else if ((active_i && retire_i[i]) || (push_fire && (push_entry == WordIndexW'(i)))) begin
          flight_q[i] <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_stamp;
  assign unused_stamp = ^req.rd_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
