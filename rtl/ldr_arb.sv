// Processor slots and write-queue pushes shared among the processing groups.
module ldr_arb
  import ldr_pkg::*;
  import ldr_axi_pkg::WordSlots;
  import ldr_axi_pkg::word_addr_t;
#(
    parameter int unsigned Groups = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i, // restart, one active cycle in slot 0

    ldr_time_if.dst        tbase,
    ldr_sched_if.dst       sched,
    ldr_sched_if.src       group_sched[Groups],
    ldr_slot_if.arb        slot       [Groups],
    ldr_shreq_if.share     group_req  [Groups],
    ldr_shreq_if.requester proc
);

  typedef logic [Groups-1:0] group_mask_t;
  typedef logic [GroupW-1:0] group_t;

  // one group's RMWs as the hazard registers see them
  typedef struct packed {
    logic                       start;
    word_addr_t                 start_addr;
    logic [WordSlots-1:0]       flight;      // in flight now and not ended by a push now
    word_addr_t [WordSlots-1:0] words;
  } rmw_view_t;

  // GROUP REQUESTS
  group_mask_t                 ar_wait;
  group_mask_t                 ar_fire;
  group_mask_t                 open;
  group_mask_t                 open_next;
  group_mask_t                 last_next;
  group_mask_t                 rmw_next;
  word_addr_t                  rmw_addr                                              [Groups];
  word_addr_t                  rmw_addr_next                                         [Groups];
  word_addr_t  [WordSlots-1:0] word_addr                                             [Groups];
  logic        [WordSlots-1:0] word_flight                                           [Groups];
  group_mask_t                 rd_valid;
  word_addr_t                  rd_addr                                               [Groups];
  group_mask_t                 wr_valid;
  word_addr_t                  wr_addr                                               [Groups];
  logic        [   ShareW-1:0] wr_share                                              [Groups];

  // HAZARDS
  rmw_view_t                   rmw_view                                              [Groups];
  group_mask_t                 rmw_start;
  word_addr_t                  rmw_head_next                                         [Groups];
  group_mask_t                 rmw_blocked;
  group_mask_t                 ask_stay_blocked;  // the head stays in the next cycle
  group_mask_t                 ask_pop_blocked;  // the head moves on
  group_mask_t                 ask_blocked;
  group_mask_t                 rmw_flight_d;
  group_mask_t                 rmw_flight_q;
  logic        [WordSlots-1:0] push_blocked_d                                        [Groups];
  logic        [WordSlots-1:0] push_blocked_q                                        [Groups];

  // SLOT OWNER
  group_t                      owner_q;
  logic                        turn_done_q;  // the owner has started its burst
  group_mask_t                 request;
  group_mask_t                 owner_mask;
  group_t                      next_owner;
  logic                        next_found;
  logic                        owner_keeps;
  group_mask_t                 others_clear_q;  // no other group issues a burst
  group_mask_t                 others_last_q;  // another group's burst ends now
  group_mask_t                 rmw_clear_q;
  logic                        any_open;
  group_mask_t                 req_ok;
  group_mask_t                 ar_ok;

  // SHARE PORT
  group_t                      rd_select;
  group_t                      push_select;
  group_t                      push_group_q;
  group_t                      push_last_q;
  logic                        push_hold_q;  // the presented push was refused
  logic                        push_fire;

  // GROUP PORTS
  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign ar_wait[g] = slot[g].ar_wait;
    assign ar_fire[g] = slot[g].ar_fire;
    assign open[g] = slot[g].open;
    assign open_next[g] = slot[g].open_next;
    assign last_next[g] = slot[g].last_next;
    assign rmw_next[g] = slot[g].rmw_next;
    assign rmw_addr[g] = slot[g].rmw_addr;
    assign rmw_addr_next[g] = slot[g].rmw_addr_next;
    assign word_addr[g] = slot[g].word_addr;
    assign word_flight[g] = slot[g].word_flight;
    assign slot[g].push_blocked = push_blocked_q[g];
    assign slot[g].rmw_hold = rmw_blocked[g];

    assign rd_valid[g] = group_req[g].rd_valid;
    assign rd_addr[g] = group_req[g].rd_addr;
    assign wr_valid[g] = group_req[g].wr_valid;
    assign wr_addr[g] = group_req[g].wr_addr;
    assign wr_share[g] = group_req[g].wr_share;
    assign group_req[g].rd_stamp = proc.rd_stamp;
    assign group_req[g].wr_ready = proc.wr_ready && (push_select == group_t'(g));

    assign group_sched[g].req_kind = req_ok[g] ? sched.req_kind : SlotMarker;
    assign group_sched[g].req_slot = sched.req_slot;
    assign group_sched[g].ar_kind = ar_ok[g] ? sched.ar_kind : SlotMarker;
  end

  // HAZARDS
  // An RMW read waits for another group's push to its word that is presented and not yet
  // queued, and for another group's RMW on its word whose read is issued. A push waits for
  // another group's RMW in flight on its word. A presented push is never blocked afterwards,
  // because the first rule keeps every such RMW read from starting while it waits.
  // The RMW part of both waits is registered from the table of the next cycle. A group shows
  // the word that a free entry will take, and the head of its RMW queue in the next cycle,
  // so neither table compare lies between the group's table and the share array.
  function automatic logic flight_next(rmw_view_t view, word_addr_t addr);
    logic hit;
    hit = view.start && (view.start_addr == addr);
    for (int j = 0; j < WordSlots; j++) begin
      if (view.flight[j] && (view.words[j] == addr)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // A group holds a word in one table entry at most, so a push it has queued on the word of
  // an RMW ends that RMW. An RMW that retires uncorrectable is not seen and ends a cycle late.
  // A starting RMW read is taken from the read port, which keeps the compares off the
  // fan-out of rmw_addr and so off the path to rmw_hold.
  for (genvar g = 0; g < Groups; g++) begin : g_view
    assign rmw_start[g] = rd_valid[g] && !open[g];
    assign rmw_view[g].start = rmw_start[g];
    assign rmw_view[g].start_addr = rd_addr[g];
    assign rmw_view[g].words = word_addr[g];
    for (genvar j = 0; j < WordSlots; j++) begin : g_entry
      assign rmw_view[g].flight[j] = word_flight[g][j] &&
          !(push_fire && (push_select == group_t'(g)) && (wr_addr[g] == word_addr[g][j]));
    end
  end

  // The group shows the head of the next cycle for both outcomes of its oldest read, and the
  // read seen on its port picks one. The ask is compared against both, so that rmw_hold
  // reaches the turn through a select only, and not through the queue head and a second
  // compare.
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      rmw_head_next[g] = rmw_start[g] ? rmw_addr_next[g] : rmw_addr[g];
    end
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      rmw_blocked[g]      = rmw_flight_q[g];
      ask_stay_blocked[g] = 1'b0;
      ask_pop_blocked[g]  = 1'b0;
      rmw_flight_d[g]     = 1'b0;
      push_blocked_d[g]   = '0;
      for (int h = 0; h < Groups; h++) begin
        if (h != g) begin
          if (wr_valid[h] && (wr_addr[h] == rmw_addr[g])) begin
            rmw_blocked[g]      = 1'b1;
            ask_stay_blocked[g] = 1'b1;
          end
          if (wr_valid[h] && (wr_addr[h] == rmw_addr_next[g])) begin
            ask_pop_blocked[g] = 1'b1;
          end
          for (int j = 0; j < WordSlots; j++) begin
            if (word_flight[h][j] && (word_addr[h][j] == rmw_addr[g])) begin
              ask_stay_blocked[g] = 1'b1;
            end
            if (word_flight[h][j] && (word_addr[h][j] == rmw_addr_next[g])) begin
              ask_pop_blocked[g] = 1'b1;
            end
          end
          if (flight_next(rmw_view[h], rmw_head_next[g])) begin
            rmw_flight_d[g] = 1'b1;
          end
          for (int i = 0; i < WordSlots; i++) begin
            if (flight_next(rmw_view[h], word_addr[g][i])) begin
              push_blocked_d[g][i] = 1'b1;
            end
          end
        end
      end
      ask_blocked[g] = rmw_start[g] ? ask_pop_blocked[g] : ask_stay_blocked[g];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_flight_q <= '0;
      for (int g = 0; g < Groups; g++) begin
        push_blocked_q[g] <= '0;
      end
    end else begin
      rmw_flight_q <= rmw_flight_d;
      for (int g = 0; g < Groups; g++) begin
        push_blocked_q[g] <= push_blocked_d[g];
      end
    end
  end

  // SLOT OWNER
  // The owner may start a burst or an RMW read. It keeps the turn while it still asks,
  // until its burst is accepted, and then hands it to the next group that asks.
  // The RMW ask is checked against the read that waits in the next slot.
  assign request = ar_wait | (rmw_next & ~ask_blocked);
  assign owner_mask = group_mask_t'(1) << owner_q;
  assign owner_keeps = |(owner_mask & request) && !turn_done_q && !(|(owner_mask & ar_fire));

  always_comb begin
    next_owner = owner_q;
    next_found = 1'b0;
    for (int k = Groups - 1; k >= 1; k--) begin
      if (request[(int'(owner_q)+k)%Groups]) begin
        next_owner = group_t'((int'(owner_q) + k) % Groups);
        next_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q     <= '0;
      turn_done_q <= 1'b0;
    end else if (tbase.active && flush_i) begin
      owner_q     <= '0;
      turn_done_q <= 1'b0;
    end else if (tbase.active) begin
      if (!owner_keeps && next_found) begin
        owner_q     <= next_owner;
        turn_done_q <= 1'b0;
      end else if (|(owner_mask & ar_fire)) begin
        turn_done_q <= 1'b1;
      end
    end
  end

  // SLOT LOOKAHEAD
  // Registered from the next state of every group, like the AR gate of the group itself.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      others_clear_q <= '1;
      others_last_q  <= '1;
      rmw_clear_q    <= '1;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        others_clear_q[g] <= ((open_next & ~(group_mask_t'(1) << g)) == '0);
        others_last_q[g]  <= ((open_next & ~last_next & ~(group_mask_t'(1) << g)) == '0);
        rmw_clear_q[g]    <= !rmw_next[g];
      end
    end
  end

  // GROUP SCHEDULES
  // A slot that belongs to another group is shown as a marker slot, which no processor
  // request takes. An open burst keeps its slots, and otherwise only the owner issues.
  // A held RMW read is stopped in the group instead, which keeps the hazard compares off
  // the ARREADY path. The owner may then take a burst in the slot its RMW read was
  // counted on, and the read waits behind it.
  // The AR gate adds to the group's own gate that the slot after next is free of the
  // other groups: none issues, or one issues its last beat now and the owner has no RMW.
  assign any_open = |open;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      req_ok[g] = open[g] || (!any_open && (owner_q == group_t'(g)));
      ar_ok[g] = (owner_q == group_t'(g)) && (others_clear_q[g] ||
          ((sched.req_kind == SlotProc) && others_last_q[g] && rmw_clear_q[g]));
    end
  end

  // SHARE READ
  always_comb begin
    rd_select = '0;
    proc.rd_addr = rd_addr[0];
    for (int g = Groups - 1; g >= 0; g--) begin
      if (rd_valid[g]) begin
        rd_select = group_t'(g);
        proc.rd_addr = rd_addr[g];
      end
    end
  end

  assign proc.rd_valid = |rd_valid;
  assign proc.rd_group = rd_select;

  // WRITE PUSH
  // Round robin after the group pushed last. A refused push keeps its group selected until
  // the write queue takes it, so it is presented again unchanged.
  always_comb begin
    push_select = push_last_q;
    for (int k = Groups; k >= 1; k--) begin
      if (wr_valid[(int'(push_last_q)+k)%Groups]) begin
        push_select = group_t'((int'(push_last_q) + k) % Groups);
      end
    end
    if (push_hold_q) begin
      push_select = push_group_q;
    end
  end

  always_comb begin
    proc.wr_valid = wr_valid[0];
    proc.wr_addr  = wr_addr[0];
    proc.wr_share = wr_share[0];
    for (int g = 1; g < Groups; g++) begin
      if (push_select == group_t'(g)) begin
        proc.wr_valid = wr_valid[g];
        proc.wr_addr  = wr_addr[g];
        proc.wr_share = wr_share[g];
      end
    end
  end

  assign proc.wr_writeback = 1'b0;
  assign proc.wr_stamp = '0;
  assign push_fire = tbase.active && proc.wr_valid && proc.wr_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_hold_q  <= 1'b0;
      push_group_q <= '0;
      push_last_q  <= '0;
    end else if (tbase.active && flush_i) begin
      push_hold_q  <= 1'b0;
      push_group_q <= '0;
      push_last_q  <= '0;
    end else begin
      push_hold_q  <= proc.wr_valid && !(tbase.active && proc.wr_ready);
      push_group_q <= push_select;
      if (push_fire) begin
        push_last_q <= push_select;
      end
    end
  end

endmodule
