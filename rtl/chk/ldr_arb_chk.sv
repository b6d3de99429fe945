// Bound checker of the group arbiter: slot ownership, turn order, push hold and hazards.
module ldr_arb_chk
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned Groups = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active,
    input logic flush,

    input logic       [   Groups-1:0] ar_fire,
    input logic       [   Groups-1:0] open,
    input logic       [   Groups-1:0] rd_valid,
    input logic       [   Groups-1:0] wr_valid,
    input word_addr_t                 wr_addr      [Groups],
    input word_addr_t                 rmw_addr     [Groups],
    input word_addr_t                 rmw_head_next[Groups],
    input word_addr_t [WordSlots-1:0] word_addr    [Groups],
    input logic       [WordSlots-1:0] word_flight  [Groups],
    input logic       [WordSlots-1:0] push_blocked [Groups],
    input logic       [   Groups-1:0] rmw_hold,
    input logic       [   Groups-1:0] request,
    input logic       [   Groups-1:0] req_ok,
    input logic       [   Groups-1:0] ar_ok,
    input logic       [   GroupW-1:0] owner,
    input logic       [   GroupW-1:0] push_select,
    input slot_kind_e                 req_kind,

    input logic                 proc_rd_valid,
    input logic [   GroupW-1:0] proc_rd_group,
    input logic                 proc_wr_valid,
    input logic                 proc_wr_ready,
    input logic [WordAddrW-1:0] proc_wr_addr,
    input logic [   ShareW-1:0] proc_wr_share
);

  localparam int unsigned CountW = $clog2(MaxGroups + 1);

  // ONE GROUP PER SLOT
  logic one_slot;
  logic slot_ok;

  assign one_slot = ((rd_valid & (rd_valid - 1'b1)) == '0) && ((open & (open - 1'b1)) == '0);

  always_comb begin
    slot_ok = 1'b1;
    for (int g = 0; g < Groups; g++) begin
      if (rd_valid[g] && (!active || (req_kind != SlotProc) || !req_ok[g] ||
          (proc_rd_group != GroupW'(g)))) begin
        slot_ok = 1'b0;
      end
    end
  end

  // TURN ORDER
  // The owner changes only to a group that asked in the active cycle before, or to group 0
  // at a restart. Only the owner has its AR gate open.
  logic [GroupW-1:0] owner_q;
  logic [Groups-1:0] request_q;
  logic flush_q;
  logic owner_ok;
  logic grant_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q   <= '0;
      request_q <= '0;
      flush_q   <= 1'b0;
    end else if (active) begin
      owner_q   <= owner;
      request_q <= request;
      flush_q   <= flush;
    end
  end

  assign owner_ok = (owner == owner_q) || (flush_q && (owner == '0)) ||
      (request_q[owner] && !flush_q);

  always_comb begin
    grant_ok = 1'b1;
    for (int g = 0; g < Groups; g++) begin
      if ((ar_ok[g] || ar_fire[g]) && (owner != GroupW'(g))) begin
        grant_ok = 1'b0;
      end
    end
  end

  // WAIT BOUND
  // While a group asks without owning the turn, the other groups start at most Groups - 1
  // bursts.
  logic [CountW-1:0] starts_q[Groups];
  logic wait_ok;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      if (!rst_ni || (active && flush)) begin
        starts_q[g] <= '0;
      end else if (active) begin
        if (!request[g] || (owner == GroupW'(g))) begin
          starts_q[g] <= '0;
        end else if ((ar_fire & ~(Groups'(1) << g)) != '0) begin
          starts_q[g] <= starts_q[g] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    wait_ok = 1'b1;
    for (int g = 0; g < Groups; g++) begin
      if (starts_q[g] > CountW'(Groups - 1)) begin
        wait_ok = 1'b0;
      end
    end
  end

  // HAZARDS
  // A push that is taken meets no RMW of another group in flight on its word. An RMW read
  // that starts meets no presented push and no RMW in flight of another group on its word.
  logic push_ok;
  logic rmw_ok;
  logic flight_ok;

  always_comb begin
    push_ok = 1'b1;
    rmw_ok = 1'b1;
    flight_ok = 1'b1;
    for (int g = 0; g < Groups; g++) begin
      for (int h = 0; h < Groups; h++) begin
        if (h != g) begin
          if (rd_valid[g] && !open[g] && wr_valid[h] && (wr_addr[h] == rmw_addr[g])) begin
            rmw_ok = 1'b0;
          end
          for (int j = 0; j < WordSlots; j++) begin
            if (word_flight[h][j]) begin
              if (rd_valid[g] && !open[g] && (word_addr[h][j] == rmw_addr[g])) begin
                rmw_ok = 1'b0;
              end
              if (active && proc_wr_valid && proc_wr_ready && (push_select == GroupW'(g)) &&
                  (word_addr[h][j] == proc_wr_addr)) begin
                push_ok = 1'b0;
              end
              for (int i = 0; i < WordSlots; i++) begin
                if (word_flight[g][i] && (word_addr[g][i] == word_addr[h][j])) begin
                  flight_ok = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // REGISTERED HAZARDS
  // The arbiter registers the RMW part of its waits from the table words of the cycle
  // before, which are the words of the next cycle. Against those words, an RMW of another
  // group in flight now must be seen. One that was in flight in the last cycle may still
  // be seen, unless its group's push to the word was taken then.
  logic prev_ok_q;
  word_addr_t [WordSlots-1:0] word_addr_q[Groups];
  logic [WordSlots-1:0] word_flight_q[Groups];
  word_addr_t rmw_head_next_q[Groups];
  logic taken_q;
  logic [GroupW-1:0] taken_group_q;
  logic [WordAddrW-1:0] taken_addr_q;
  logic [WordSlots-1:0] ended[Groups];
  logic early_ok;
  logic cause_ok;
  logic presented_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_ok_q <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      prev_ok_q <= 1'b1;
      taken_q   <= active && proc_wr_valid && proc_wr_ready;
    end
    word_addr_q     <= word_addr;
    word_flight_q   <= word_flight;
    rmw_head_next_q <= rmw_head_next;
    taken_group_q   <= push_select;
    taken_addr_q    <= proc_wr_addr;
  end

  always_comb begin
    for (int h = 0; h < Groups; h++) begin
      for (int j = 0; j < WordSlots; j++) begin
        ended[h][j] = !word_flight_q[h][j] || (taken_q && (taken_group_q == GroupW'(h)) &&
            (taken_addr_q == word_addr_q[h][j]));
      end
    end
  end

  always_comb begin
    early_ok = 1'b1;
    cause_ok = 1'b1;
    presented_ok = 1'b1;
    for (int g = 0; g < Groups; g++) begin
      logic [WordSlots-1:0] flight_now;
      logic [WordSlots-1:0] flight_last;
      logic rmw_flight_now;
      logic rmw_flight_last;
      logic pushed_on;
      flight_now = '0;
      flight_last = '0;
      rmw_flight_now = 1'b0;
      rmw_flight_last = 1'b0;
      pushed_on = 1'b0;
      for (int h = 0; h < Groups; h++) begin
        if (h != g) begin
          if (wr_valid[h] && (wr_addr[h] == rmw_addr[g])) begin
            pushed_on = 1'b1;
          end
          for (int j = 0; j < WordSlots; j++) begin
            if (wr_valid[g] && word_flight[h][j] && (word_addr[h][j] == wr_addr[g])) begin
              presented_ok = 1'b0;
            end
            if (word_flight[h][j] && (word_addr[h][j] == rmw_head_next_q[g])) begin
              rmw_flight_now = 1'b1;
            end
            if (!ended[h][j] && (word_addr_q[h][j] == rmw_head_next_q[g])) begin
              rmw_flight_last = 1'b1;
            end
            for (int i = 0; i < WordSlots; i++) begin
              if (word_flight[h][j] && (word_addr[h][j] == word_addr_q[g][i])) begin
                flight_now[i] = 1'b1;
              end
              if (!ended[h][j] && (word_addr_q[h][j] == word_addr_q[g][i])) begin
                flight_last[i] = 1'b1;
              end
            end
          end
        end
      end
      if (((flight_now & ~push_blocked[g]) != '0) || (rmw_flight_now && !rmw_hold[g])) begin
        early_ok = 1'b0;
      end
      if (((push_blocked[g] & ~flight_now & ~flight_last) != '0) ||
          (rmw_hold[g] && !pushed_on && !rmw_flight_now && !rmw_flight_last)) begin
        cause_ok = 1'b0;
      end
    end
  end

  // PUSH HOLD
  // A refused push stays on the port, from the same group, until it is taken or a restart
  // withdraws it.
  logic push_hold_q;
  logic [GroupW-1:0] push_group_q;
  logic [WordAddrW+ShareW-1:0] push_payload_q;
  logic hold_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_hold_q <= 1'b0;
    end else begin
      push_hold_q <= proc_wr_valid && !(active && proc_wr_ready);
    end
    push_group_q   <= push_select;
    push_payload_q <= {proc_wr_addr, proc_wr_share};
  end

  assign hold_ok = flush || !push_hold_q || (proc_wr_valid && (push_select == push_group_q) &&
      (push_payload_q == {proc_wr_addr, proc_wr_share}));

  // PROPERTIES
  // One expression each, so that the proof front end and the simulator read the same text.
  a_one_slot :
  assert property (@(posedge clk_i) !rst_ni || one_slot);
  a_slot :
  assert property (@(posedge clk_i) !rst_ni || slot_ok);
  a_read_valid :
  assert property (@(posedge clk_i) !rst_ni || (proc_rd_valid == (rd_valid != '0)));
  a_owner :
  assert property (@(posedge clk_i) !rst_ni || !active || owner_ok);
  a_grant :
  assert property (@(posedge clk_i) !rst_ni || grant_ok);
  a_wait :
  assert property (@(posedge clk_i) !rst_ni || wait_ok);
  a_push_hazard :
  assert property (@(posedge clk_i) !rst_ni || push_ok);
  a_rmw_hazard :
  assert property (@(posedge clk_i) !rst_ni || !active || rmw_ok);
  a_flight_unique :
  assert property (@(posedge clk_i) !rst_ni || flight_ok);
  a_push_presented :
  assert property (@(posedge clk_i) !rst_ni || presented_ok);
  a_hazard_early :
  assert property (@(posedge clk_i) !rst_ni || !prev_ok_q || early_ok);
  a_hazard_cause :
  assert property (@(posedge clk_i) !rst_ni || !prev_ok_q || cause_ok);
  a_push_hold :
  assert property (@(posedge clk_i) !rst_ni || hold_ok);

endmodule

bind ldr_arb ldr_arb_chk #(
    .Groups(Groups)
) u_arb_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active       (tbase.active),
    .flush        (flush_i),
    .ar_fire      (ar_fire),
    .open         (open),
    .rd_valid     (rd_valid),
    .wr_valid     (wr_valid),
    .wr_addr      (wr_addr),
    .rmw_addr     (rmw_addr),
    .rmw_head_next(rmw_head_next),
    .word_addr    (word_addr),
    .word_flight  (word_flight),
    .push_blocked (push_blocked_q),
    .rmw_hold     (rmw_blocked),
    .request      (request),
    .req_ok       (req_ok),
    .ar_ok        (ar_ok),
    .owner        (owner_q),
    .push_select  (push_select),
    .req_kind     (sched.req_kind),
    .proc_rd_valid(proc.rd_valid),
    .proc_rd_group(proc.rd_group),
    .proc_wr_valid(proc.wr_valid),
    .proc_wr_ready(proc.wr_ready),
    .proc_wr_addr (proc.wr_addr),
    .proc_wr_share(proc.wr_share)
);
