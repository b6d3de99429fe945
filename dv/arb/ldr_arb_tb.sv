// Unit testbench of ldr_arb: modelled groups against the turn and push rules.
module ldr_arb_tb
  import ldr_pkg::*;
  import ldr_axi_pkg::*;
#(
    parameter int unsigned Groups = 3
);

  localparam int unsigned Cycles = 200000;
  localparam int unsigned WaitLimit = 4000;
  localparam int unsigned Words = 12;  // words the tables draw from

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic active;
  logic flush;
  slot_kind_e ar_kind;
  slot_kind_e req_kind_q;
  logic wr_ready;

  // test knobs, in percent
  int unsigned p_active = 95;
  int unsigned p_proc = 85;
  int unsigned p_ar = 20;
  int unsigned p_rmw = 20;
  int unsigned p_push = 30;
  int unsigned p_ready = 70;
  int unsigned p_retire = 2;
  int unsigned p_room = 95;
  int unsigned p_rename = 5;
  int unsigned flush_period = 3000;
  int errors = 0;

  always #2 clk = ~clk;

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_sched_if group_sched[Groups] ();
  ldr_slot_if slot[Groups] ();
  ldr_shreq_if group_req[Groups] ();
  ldr_shreq_if proc ();

  assign tbase.active = active;
  assign tbase.started = 1'b1;
  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  assign sched.ar_kind = ar_kind;
  assign sched.req_kind = req_kind_q;
  assign sched.req_slot = '0;
  assign proc.rd_stamp = '0;
  assign proc.wr_ready = wr_ready;

  // GROUP STIMULUS
  logic [Groups-1:0] arvalid;
  logic [Groups-1:0][BeatW-1:0] arlen;
  logic [Groups-1:0] room;
  logic [Groups-1:0] rmw_next;
  logic [Groups-1:0] rmw_multi;
  logic [Groups-1:0][WordIndexW-1:0] rmw_entry;
  logic [Groups-1:0] push_want;
  logic [Groups-1:0][WordIndexW-1:0] push_entry;
  logic [Groups-1:0][WordSlots-1:0] retire;
  word_addr_t [Groups-1:0][WordSlots-1:0] words;  // table words from the next cycle
  logic [Groups-1:0] arready;
  logic [Groups-1:0] ar_fire;
  logic [Groups-1:0] rmw_valid;
  logic [Groups-1:0][WordSlots-1:0] busy;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    ldr_arb_group u_group (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .active_i    (active),
        .flush_i     (flush),
        .sched       (group_sched[g]),
        .slot        (slot[g]),
        .req         (group_req[g]),
        .arvalid_i   (arvalid[g]),
        .arlen_i     (arlen[g]),
        .room_i      (room[g]),
        .rmw_next_i  (rmw_next[g]),
        .rmw_multi_i (rmw_multi[g]),
        .rmw_entry_i (rmw_entry[g]),
        .push_want_i (push_want[g]),
        .push_entry_i(push_entry[g]),
        .retire_i    (retire[g]),
        .word_addr_i (words[g]),
        .arready_o   (arready[g]),
        .ar_fire_o   (ar_fire[g]),
        .rmw_valid_o (rmw_valid[g]),
        .busy_o      (busy[g])
    );
  end

  ldr_arb #(
      .Groups(Groups)
  ) u_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .tbase      (tbase),
      .sched      (sched),
      .group_sched(group_sched),
      .slot       (slot),
      .group_req  (group_req),
      .proc       (proc)
  );

  // OBSERVED SIGNALS
  logic [Groups-1:0] open;
  logic [Groups-1:0] rd_valid;
  logic [Groups-1:0] wr_valid;
  logic [Groups-1:0] wr_ready_group;
  logic [Groups-1:0] req_proc;
  logic [Groups-1:0] ar_proc;
  logic [Groups-1:0] ar_wait;
  logic [Groups-1:0] rmw_ask;
  logic [Groups-1:0] open_next;
  logic [Groups-1:0] last_next;
  word_addr_t wr_addr[Groups];
  word_addr_t rd_addr[Groups];
  word_addr_t rmw_addr[Groups];
  word_addr_t rmw_addr_next[Groups];
  logic [WordSlots-1:0] flight[Groups];
  logic [WordSlots-1:0] blocked[Groups];
  logic [Groups-1:0] rmw_hold;

  for (genvar g = 0; g < Groups; g++) begin : g_observe
    assign open[g] = slot[g].open;
    assign rd_valid[g] = group_req[g].rd_valid;
    assign wr_valid[g] = group_req[g].wr_valid;
    assign wr_ready_group[g] = group_req[g].wr_ready;
    assign wr_addr[g] = group_req[g].wr_addr;
    assign rd_addr[g] = group_req[g].rd_addr;
    assign rmw_addr[g] = slot[g].rmw_addr;
    assign rmw_addr_next[g] = slot[g].rmw_addr_next;
    assign flight[g] = slot[g].word_flight;
    assign blocked[g] = slot[g].push_blocked;
    assign rmw_hold[g] = slot[g].rmw_hold;
    assign req_proc[g] = (group_sched[g].req_kind == SlotProc);
    assign ar_proc[g] = (group_sched[g].ar_kind == SlotProc);
    assign ar_wait[g] = slot[g].ar_wait;
    assign rmw_ask[g] = slot[g].rmw_next;
    assign open_next[g] = slot[g].open_next;
    assign last_next[g] = slot[g].last_next;
  end

  // REFERENCE RULES
  // The turn, the AR gate, the slot owner, the push rotation and the hazards as the
  // specification states them, from what the groups show.
  int unsigned exp_owner;
  logic exp_done;
  int unsigned exp_last_push;
  logic exp_hold;
  int unsigned exp_hold_group;
  logic [Groups-1:0] exp_others_clear;
  logic [Groups-1:0] exp_others_last;
  logic [Groups-1:0] exp_rmw_clear;
  word_addr_t [Groups-1:0][WordSlots-1:0] table_words;  // as the groups hold them now
  logic [WordSlots-1:0] retired[Groups];  // RMWs that retired uncorrectable last cycle

  // The waits of a push and of an RMW read are registered, and do not see an uncorrectable
  // retire until a cycle later. The ask for the turn sees only this cycle.
  function automatic logic flight_on(int unsigned g, word_addr_t addr, logic late);
    for (int unsigned h = 0; h < Groups; h++) begin
      if (h != g) begin
        for (int j = 0; j < WordSlots; j++) begin
          if ((flight[h][j] || (late && retired[h][j])) && (table_words[h][j] == addr)) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic pushed_on(int unsigned g, word_addr_t addr);
    for (int unsigned h = 0; h < Groups; h++) begin
      if ((h != g) && wr_valid[h] && (wr_addr[h] == addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The ask is for the read that waits in the next slot. That is the present oldest read
  // unless it starts now, and the group shows the read behind it for that case.
  function automatic word_addr_t ask_word(int unsigned g);
    return (rd_valid[g] && !open[g]) ? rmw_addr_next[g] : rmw_addr[g];
  endfunction

  function automatic logic ask_held(int unsigned g);
    return pushed_on(g, ask_word(g)) || flight_on(g, ask_word(g), 1'b0);
  endfunction

  function automatic logic asks(int unsigned g);
    return ar_wait[g] || (rmw_ask[g] && !ask_held(g));
  endfunction

  function automatic int unsigned push_choice();
    if (exp_hold) return exp_hold_group;
    for (int unsigned k = 1; k <= Groups; k++) begin
      if (wr_valid[(exp_last_push+k)%Groups]) return (exp_last_push + k) % Groups;
    end
    return exp_last_push;
  endfunction

  // COUNTS
  int unsigned n_fire[Groups];
  int unsigned n_rmw[Groups];
  int unsigned n_push[Groups];
  int unsigned n_rmw_held;
  int unsigned n_push_held;
  int unsigned n_handover;
  int unsigned n_refused;
  int unsigned n_busy_slots;
  int unsigned n_proc_slots;
  int unsigned wait_cycles[Groups];
  int unsigned push_wait[Groups];

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, what);
  endtask

  // CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned choice;
      logic any_open;
      any_open = |open;
      choice   = push_choice();
      for (int unsigned g = 0; g < Groups; g++) begin
        logic exp_ar;
        logic exp_req;
        exp_ar = (exp_owner == g) && (exp_others_clear[g] ||
            ((req_kind_q == SlotProc) && exp_others_last[g] && exp_rmw_clear[g]));
        exp_req = open[g] || (!any_open && (exp_owner == g));
        if (ar_proc[g] != (exp_ar && (ar_kind == SlotProc))) begin
          fail($sformatf("group %0d AR kind %0d, expected gate %0d", g, ar_proc[g], exp_ar));
        end
        if (req_proc[g] != (exp_req && (req_kind_q == SlotProc))) begin
          fail($sformatf("group %0d request kind %0d, expected %0d", g, req_proc[g], exp_req));
        end
        if (wr_ready_group[g] != (wr_ready && (choice == g))) begin
          fail($sformatf(
               "group %0d WREADY %0d, expected push group %0d", g, wr_ready_group[g], choice));
        end
        for (int i = 0; i < WordSlots; i++) begin
          if (blocked[g][i] != flight_on(g, table_words[g][i], 1'b1)) begin
            fail($sformatf("group %0d entry %0d held back %0d", g, i, blocked[g][i]));
          end
        end
        // An empty queue shows the word a read queued now will have, which the hold has not
        // been registered for, and no read is held then.
        if (rmw_valid[g] && (rmw_hold[g] != (pushed_on(
                g, rmw_addr[g]
            ) || flight_on(
                g, rmw_addr[g], 1'b1
            )))) begin
          fail($sformatf("group %0d RMW hold %0d", g, rmw_hold[g]));
        end
        if (rd_valid[g] && ((proc.rd_group != GroupW'(g)) || (proc.rd_addr != rd_addr[g]))) begin
          fail($sformatf("read of group %0d shown as group %0d", g, proc.rd_group));
        end
      end
      if (proc.rd_valid != (rd_valid != '0)) fail("share read valid");
      if (proc.wr_valid != wr_valid[choice]) fail("share push valid");
      if (wr_valid[choice] && (proc.wr_addr != wr_addr[choice])) fail("share push word");
    end
    advance();
  end

  // REFERENCE STATE AND COUNTS
  // Taken after the checks of a cycle, from the same settled values the design registers.
  task automatic advance();
    if (!rst_n) begin
      exp_owner = 0;
      exp_done = 1'b0;
      exp_last_push = 0;
      exp_hold = 1'b0;
      exp_hold_group = 0;
      exp_others_clear = '1;
      exp_others_last = '1;
      exp_rmw_clear = '1;
      table_words = words;
      for (int unsigned h = 0; h < Groups; h++) retired[h] = '0;
    end else begin
      int unsigned choice;
      logic [Groups-1:0] ask;
      choice = push_choice();
      for (int unsigned g = 0; g < Groups; g++) begin
        ask[g] = asks(g);
        if (active && ask[g] && (exp_owner != g)) wait_cycles[g]++;
        else if (active) wait_cycles[g] = 0;
        if (wait_cycles[g] > WaitLimit) fail($sformatf("group %0d waits for its turn", g));
        if (active && wr_valid[g] && !(wr_ready && (choice == g))) push_wait[g]++;
        else if (active) push_wait[g] = 0;
        if (push_wait[g] > WaitLimit) fail($sformatf("push of group %0d never taken", g));
        if (active && ar_fire[g]) n_fire[g]++;
        if (rd_valid[g] && !open[g]) n_rmw[g]++;
        if (active && rmw_ask[g] && ask_held(g)) n_rmw_held++;
        if (active && wr_ready_group[g] && wr_valid[g]) n_push[g]++;
        for (int i = 0; i < WordSlots; i++) begin
          if (blocked[g][i]) n_push_held++;
        end
      end
      if (active && (req_kind_q == SlotProc)) begin
        n_proc_slots++;
        if (rd_valid != '0) n_busy_slots++;
      end
      if (active && proc.wr_valid && !wr_ready) n_refused++;

      // retires as the groups take them, and the table of the next cycle
      for (int unsigned h = 0; h < Groups; h++) begin
        for (int j = 0; j < WordSlots; j++) begin
          retired[h][j] = active && flight[h][j] && retire[h][j] &&
              !(wr_valid[h] && wr_ready_group[h] && (wr_addr[h] == table_words[h][j])) &&
              !(rd_valid[h] && !open[h] && (rmw_addr[h] == table_words[h][j]));
        end
      end
      table_words = words;

      // next turn
      for (int unsigned g = 0; g < Groups; g++) begin
        exp_others_clear[g] = 1'b1;
        exp_others_last[g]  = 1'b1;
        for (int unsigned h = 0; h < Groups; h++) begin
          if ((h != g) && open_next[h]) begin
            exp_others_clear[g] = 1'b0;
            if (!last_next[h]) exp_others_last[g] = 1'b0;
          end
        end
        exp_rmw_clear[g] = !rmw_ask[g];
      end
      if (active && flush) begin
        exp_owner = 0;
        exp_done = 1'b0;
        exp_last_push = 0;
        exp_hold = 1'b0;
      end else if (active) begin
        logic keeps;
        int unsigned next;
        logic found;
        keeps = ask[exp_owner] && !exp_done && !ar_fire[exp_owner];
        found = 1'b0;
        next  = exp_owner;
        for (int unsigned k = Groups - 1; k >= 1; k--) begin
          if (ask[(exp_owner+k)%Groups]) begin
            next  = (exp_owner + k) % Groups;
            found = 1'b1;
          end
        end
        if (!keeps && found) begin
          n_handover++;
          exp_owner = next;
          exp_done  = 1'b0;
        end else if (ar_fire[exp_owner]) begin
          exp_done = 1'b1;
        end
        if (proc.wr_valid && wr_ready) exp_last_push = choice;
        exp_hold = proc.wr_valid && !wr_ready;
        exp_hold_group = choice;
      end else begin
        exp_hold = proc.wr_valid;
        exp_hold_group = choice;
      end
    end
  endtask

  // STIMULUS
  // ARVALID is held until its handshake. A restart comes in an active cycle.
  task automatic drive();
    active = ($urandom_range(99) < p_active);
    flush  = active && (flush_period != 0) && ($urandom_range(flush_period - 1) == 0);
    if (active) ar_kind = ($urandom_range(99) < p_proc) ? SlotProc : SlotScrub;
    wr_ready = ($urandom_range(99) < p_ready);
    for (int g = 0; g < Groups; g++) begin
      if (!arvalid[g] || ar_fire[g] || flush) begin
        arvalid[g] = (($urandom_range(99) < p_ar) && !flush) ? 1'b1 : 1'b0;
        arlen[g]   = BeatW'($urandom);
      end
      room[g] = ($urandom_range(99) < p_room);
      rmw_next[g] = ($urandom_range(99) < p_rmw);
      rmw_multi[g] = $urandom_range(1);
      rmw_entry[g] = WordIndexW'($urandom);
      push_want[g] = ($urandom_range(99) < p_push);
      push_entry[g] = WordIndexW'($urandom);
      for (int i = 0; i < WordSlots; i++) begin
        retire[g][i] = ($urandom_range(99) < p_retire);
      end
      if (active && ($urandom_range(99) < p_rename)) rename(g);
    end
  endtask

  // A free entry that is not chosen for a push takes a word that its group does not hold.
  task automatic rename(int g);
    int i;
    word_addr_t pool[$];
    i = $urandom_range(WordSlots - 1);
    if (busy[g][i] || (push_entry[g] == WordIndexW'(i))) return;
    for (int k = 0; k < Words; k++) begin
      logic held;
      held = 1'b0;
      for (int j = 0; j < WordSlots; j++) begin
        if (words[g][j] == word_addr_t'(k * 37 + 5)) held = 1'b1;
      end
      if (!held) pool.push_back(word_addr_t'(k * 37 + 5));
    end
    pool.shuffle();
    words[g][i] = pool[0];
  endtask

  // The groups' tables start with the same eight words in their own orders.
  task automatic shuffle_words();
    for (int g = 0; g < Groups; g++) begin
      word_addr_t pool[$];
      for (int i = 0; i < WordSlots; i++) pool.push_back(word_addr_t'(i * 37 + 5));
      pool.shuffle();
      for (int i = 0; i < WordSlots; i++) words[g][i] = pool[i];
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "arb_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    case (test)
      "arb_random": ;
      "arb_stream": begin
        p_ar = 100;
        p_rmw = 5;
        p_push = 10;
        p_room = 100;
        flush_period = 0;
      end
      "arb_hazard": begin
        p_ar = 5;
        p_rmw = 60;
        p_push = 70;
        p_ready = 40;
        p_retire = 5;
      end
      "arb_full_queue": begin
        p_rmw   = 50;
        p_push  = 90;
        p_ready = 10;
      end
      default: begin
        $display("FAIL unknown test %s", test);
        $finish;
      end
    endcase

    arvalid = '0;
    ar_kind = SlotProc;
    active  = 1'b1;
    flush   = 1'b0;
    shuffle_words();
    drive();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1;
      drive();
    end

    for (int g = 0; g < Groups; g++) begin
      $display("group %0d: %0d bursts, %0d RMW reads, %0d pushes", g, n_fire[g], n_rmw[g],
               n_push[g]);
      if ((n_fire[g] == 0) || (n_push[g] == 0)) fail($sformatf("group %0d never served", g));
      if ((test != "arb_stream") && (n_rmw[g] == 0)) fail($sformatf("group %0d no RMW", g));
    end
    $display("%0d handovers, %0d RMW cycles held, %0d entry cycles held, %0d refused pushes",
             n_handover, n_rmw_held, n_push_held, n_refused);
    $display("%0d of %0d processor slots used", n_busy_slots, n_proc_slots);
    if ((test == "arb_hazard") && ((n_rmw_held == 0) || (n_push_held == 0))) fail("no hazard met");
    if ((test == "arb_stream") && (n_busy_slots * 100 < n_proc_slots * 97)) fail("slots left free");
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s with %0d errors", test, errors);
    $finish;
  end

  // SCHEDULE
  always @(posedge clk) begin
    if (!rst_n) req_kind_q <= SlotMarker;
    else if (active) req_kind_q <= ar_kind;
  end

endmodule
