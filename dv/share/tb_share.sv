// Self-checking testbench of ldr_share against a slot-level model of the share array.
module tb_share
  import ldr_pkg::*;
#(
    parameter int unsigned WordsLog2 = 10
);

  localparam int unsigned Words = 2 ** WordsLog2;
  localparam int unsigned BankRows = Words / 4;
  localparam int unsigned ClearCycles = (BankRows < 2048) ? BankRows : 2048;
  localparam int unsigned Window = 64;
  localparam int unsigned NumPorts = 3;
  localparam int unsigned Latency = 4;
  localparam longint MaxCycles = 400_000;
  localparam longint Never = -(64'sd1 <<< 40);

  typedef enum int {
    ModeSweep,
    ModeRandom,
    ModePressure,
    ModeStream,
    ModeDrain
  } mode_e;

  typedef struct {
    bit                 valid;
    bit [WordAddrW-1:0] addr;
    bit [ShareW-1:0]    share;
    bit                 writeback;
    bit [StampW-1:0]    stamp;
    longint             read_slot;
  } write_t;

  typedef struct {
    bit              valid;
    bit [ShareW-1:0] share;
  } expect_t;

  // DUT
  logic clk;
  logic rst_n;
  logic flush;
  logic init_busy;

  ldr_time_if tbase ();
  ldr_sched_if sched ();
  ldr_shreq_if proc_req ();
  ldr_shreq_if scrub_req ();
  ldr_shreq_if rebuild_req ();

  assign proc_req.rd_group = '0;
  assign scrub_req.rd_group = '0;
  assign rebuild_req.rd_group = '0;

  logic unused_groups;
  assign unused_groups = ^{proc_req.rd_group, scrub_req.rd_group, rebuild_req.rd_group};
  ldr_shrd_if share_rd ();

  ldr_share #(
      .WordsLog2(WordsLog2)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .tbase      (tbase),
      .sched      (sched),
      .proc       (proc_req),
      .scrub      (scrub_req),
      .rebuild    (rebuild_req),
      .rd         (share_rd),
      .init_busy_o(init_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL STATE
  bit [ShareW-1:0] model_mem[Words];
  longint last_proc[Words];
  expect_t expect_pipe[Latency];
  write_t pending[NumPorts];
  bit fired[NumPorts];
  longint slot_now;
  longint cycle;
  mode_e mode;
  int unsigned sweep_word;
  int unsigned stream_read;
  int unsigned stream_write;
  bit sweep_done;
  bit zero_sweep;
  bit stamp_known;
  bit [StampW-1:0] stamp_expect;
  bit was_busy;
  bit prev_slack;
  bit prev_valid;
  bit [ShareW-1:0] prev_data;
  int unsigned busy_cycles;
  int unsigned first_access;  // slots left of the access after the zeroing pass
  bit [WordAddrW-1:0] first_addr;
  bit [WordAddrW-1:0] hot[8];
  bit restart_now;  // the next slot is a restart slot
  bit proc_refused;  // the processor write was refused in the last slot

  // COVERAGE COUNTERS
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_same_slot;
  int unsigned n_next_slot;
  int unsigned n_forward;
  int unsigned n_stall;
  int unsigned n_kept_wb;
  int unsigned n_drop_window;
  int unsigned n_drop_proc;
  int unsigned n_drop_same;
  int unsigned n_first_access;
  int unsigned n_resets;
  int unsigned n_slack;
  int unsigned n_withdrawn;
  int unsigned n_kept_at_restart;
  longint last_push_slot[Words];

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int unsigned word_of(bit [WordAddrW-1:0] addr);
    return int'(32'(addr) & (Words - 1));
  endfunction

  // Addresses carry random bits above the array size, which must be ignored.
  function automatic bit [WordAddrW-1:0] pick_addr();
    bit [WordAddrW-1:0] addr;
    addr = WordAddrW'($urandom);
    if (mode == ModePressure) begin
      addr[1:0] = 2'd0;
      if (chance(50)) addr[WordsLog2-1:0] = WordsLog2'(hot[$urandom_range(3)] & ~WordAddrW'(3));
    end else if (chance(60)) begin
      addr[WordsLog2-1:0] = hot[$urandom_range(7)][WordsLog2-1:0];
    end
    return addr;
  endfunction

  task automatic model_reset();
    for (int unsigned w = 0; w < Words; w++) begin
      model_mem[w] = '0;
      last_proc[w] = Never;
      last_push_slot[w] = Never;
    end
    for (int unsigned i = 0; i < Latency; i++) expect_pipe[i] = '{valid: 1'b0, share: '0};
    for (int unsigned p = 0; p < NumPorts; p++) pending[p].valid = 1'b0;
    stamp_known = 1'b0;
  endtask

  task automatic drive_idle();
    tbase.active = 1'b0;
    sched.req_kind = SlotMarker;
    proc_req.rd_valid = 1'b0;
    scrub_req.rd_valid = 1'b0;
    rebuild_req.rd_valid = 1'b0;
  endtask

  // New write on a port with no write waiting
  task automatic make_write(int unsigned p, bit [StampW-1:0] stamp);
    int unsigned age;
    pending[p].valid = 1'b1;
    pending[p].addr  = pick_addr();
    if (mode == ModeStream) begin
      pending[p].addr[WordsLog2-1:0] = WordsLog2'(stream_write);
      stream_write++;
    end
    pending[p].share = $urandom;
    pending[p].writeback = (p == 0) ? chance(10) : chance(90);
    age = chance(70) ? $urandom_range(40) :
        chance(70) ? $urandom_range(70, 41) : $urandom_range(150, 71);
    pending[p].stamp = stamp - StampW'(age);
    pending[p].read_slot = slot_now - longint'(age);
  endtask

  task automatic apply_ports();
    proc_req.wr_valid = pending[0].valid;
    proc_req.wr_addr = pending[0].addr;
    proc_req.wr_share = pending[0].share;
    proc_req.wr_writeback = pending[0].writeback;
    proc_req.wr_stamp = pending[0].stamp;
    scrub_req.wr_valid = pending[1].valid;
    scrub_req.wr_addr = pending[1].addr;
    scrub_req.wr_share = pending[1].share;
    scrub_req.wr_writeback = pending[1].writeback;
    scrub_req.wr_stamp = pending[1].stamp;
    rebuild_req.wr_valid = pending[2].valid;
    rebuild_req.wr_addr = pending[2].addr;
    rebuild_req.wr_share = pending[2].share;
    rebuild_req.wr_writeback = pending[2].writeback;
    rebuild_req.wr_stamp = pending[2].stamp;
  endtask

  // ONE CYCLE
  // Inputs are driven after the falling edge. The model takes the slot at the same
  // point, so it commits exactly what the DUT samples on the next rising edge.
  task automatic step(bit reset);
    bit active;
    slot_kind_e kind;
    bit read_req;
    int unsigned read_port;
    bit [WordAddrW-1:0] read_addr;
    bit ready;
    bit [StampW-1:0] stamp;
    bit accept;
    int unsigned w;
    expect_t head;

    @(negedge clk);
    cycle++;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);

    // Written words leave a port once the edge has taken them.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (fired[p]) pending[p].valid = 1'b0;
      fired[p] = 1'b0;
    end

    rst_n = ~reset;
    flush = 1'b0;
    #1;
    if (reset) begin
      if (proc_req.wr_ready || share_rd.valid || !init_busy) begin
        $fatal(1, "reset: ready %0b valid %0b busy %0b", proc_req.wr_ready, share_rd.valid,
               init_busy);
      end
      model_reset();
      drive_idle();
      apply_ports();
      proc_refused = 1'b0;
      prev_slack = 1'b0;
      was_busy = 1'b1;
      busy_cycles = 0;
      return;
    end

    // Zeroing pass length and the first access after it
    if (init_busy) begin
      busy_cycles++;
      if (proc_req.wr_ready) $fatal(1, "wr_ready during the zeroing pass");
    end else if (was_busy) begin
      if (busy_cycles != ClearCycles) begin
        $fatal(1, "zeroing pass took %0d cycles, expected %0d", busy_cycles, ClearCycles);
      end
      first_access = 2;
    end
    was_busy = init_busy;

    // Share stamp
    stamp = proc_req.rd_stamp;
    if (scrub_req.rd_stamp != stamp || rebuild_req.rd_stamp != stamp) begin
      $fatal(1, "stamps differ between ports");
    end
    if (stamp_known && stamp != stamp_expect) begin
      $fatal(1, "stamp %0d, expected %0d", stamp, stamp_expect);
    end

    // Slot and requests
    active = (first_access != 0) || restart_now || !chance(10);
    if (!active) n_slack++;
    kind = SlotProc;
    if (mode == ModeRandom && first_access == 0) begin
      case ($urandom_range(
          19
      ))
        0, 1, 2: kind = SlotScrub;
        3, 4: kind = SlotRebuild;
        5: kind = SlotMarker;
        6: kind = SlotCmd1;
        7: kind = SlotCmd2;
        default: kind = SlotProc;
      endcase
    end

    ready = proc_req.wr_ready;

    // Restart slot: the processor write refused so far is withdrawn and never written, and
    // the processor port requests nothing. The other ports keep their writes.
    if (active && restart_now) begin
      flush = 1'b1;
      if (!proc_refused || !pending[0].valid) $fatal(1, "restart slot without a refused write");
      pending[0].valid = 1'b0;
      n_withdrawn++;
      if (pending[1].valid || pending[2].valid) n_kept_at_restart++;
    end

    if (active) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (p == 0 && flush) continue;
        if (!pending[p].valid && mode != ModeSweep && mode != ModeDrain) begin
          if (mode == ModeStream) begin
            if (p == 0) make_write(p, stamp);
          end else if (chance((p == 0) ? ((mode == ModePressure) ? 100 : 60) : 15)) begin
            make_write(p, stamp);
          end
        end
      end
      if (first_access == 2 && !pending[0].valid) make_write(0, stamp);
    end

    read_req  = 1'b0;
    read_port = 0;
    read_addr = pick_addr();
    if (active) begin
      case (kind)
        SlotProc: begin
          read_port = 0;
          read_req = (mode == ModeSweep) ? !sweep_done : (mode == ModeDrain) ? 1'b0 :
              (mode == ModeStream) ? 1'b1 : chance(85);
        end
        SlotScrub: begin
          read_port = 1;
          read_req  = chance(85);
        end
        SlotRebuild: begin
          read_port = 2;
          read_req  = chance(85);
        end
        default: read_req = 1'b0;
      endcase
      if (mode == ModeSweep) read_addr = WordAddrW'(sweep_word);
      if (mode == ModeStream) begin
        read_addr = WordAddrW'(stream_read);
        stream_read++;
      end
      if (first_access != 0) read_req = 1'b1;
      if (first_access == 2) read_addr = pending[0].addr;
      if (first_access == 1) read_addr = first_addr;
      if (flush && read_port == 0) read_req = 1'b0;
    end

    tbase.active = active;
    sched.req_kind = kind;
    proc_req.rd_valid = read_req && read_port == 0;
    scrub_req.rd_valid = read_req && read_port == 1;
    rebuild_req.rd_valid = read_req && read_port == 2;
    proc_req.rd_addr = (read_port == 0) ? read_addr : pick_addr();
    scrub_req.rd_addr = (read_port == 1) ? read_addr : pick_addr();
    rebuild_req.rd_addr = (read_port == 2) ? read_addr : pick_addr();
    apply_ports();
    #1;

    // A slack cycle moves nothing, so what the edge after it shows must not change.
    if (prev_slack && (share_rd.valid !== prev_valid || share_rd.data !== prev_data)) begin
      $fatal(1, "read output changed after a slack cycle");
    end
    prev_slack = !active;
    prev_valid = share_rd.valid;
    prev_data  = share_rd.data;

    if (!active) return;

    // Response of the read four slots back
    head = expect_pipe[Latency-1];
    if (share_rd.valid !== head.valid) begin
      $fatal(1, "slot %0d: rd.valid %0b, expected %0b", slot_now, share_rd.valid, head.valid);
    end
    if (head.valid && share_rd.data !== head.share) begin
      $fatal(1, "slot %0d: rd.data %08h, expected %08h", slot_now, share_rd.data, head.share);
    end

    // Read of this slot sees the model before this slot's writes.
    accept = read_req && !init_busy;
    for (int i = Latency - 1; i > 0; i--) expect_pipe[i] = expect_pipe[i-1];
    expect_pipe[0].valid = accept;
    expect_pipe[0].share = '0;
    if (accept) begin
      w = word_of(read_addr);
      expect_pipe[0].share = model_mem[w];
      n_reads++;
      if (last_push_slot[w] == slot_now - 1) n_next_slot++;
      if (first_access != 0) n_first_access++;
      if (mode == ModeSweep) begin
        // A sweep right after a reset sees no writes, so every word must read zero.
        if (zero_sweep && model_mem[w] != '0 && last_push_slot[w] == Never) begin
          $fatal(1, "model word %0d not zero after reset", w);
        end
        sweep_word++;
        if (sweep_word == Words) sweep_done = 1'b1;
      end
    end
    if (first_access == 2) first_addr = pending[0].addr;
    if (first_access != 0) first_access--;

    restart_now  = 1'b0;
    proc_refused = pending[0].valid && !ready;

    // Writes of this slot in port order, with the drop rule for write-backs
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (pending[p].valid && !ready) n_stall++;
      if (pending[p].valid && ready) begin
        bit keep;
        longint age;
        fired[p] = 1'b1;
        n_writes++;
        w = word_of(pending[p].addr);
        keep = 1'b1;
        if (p != 0 && pending[p].writeback) begin
          age = (slot_now - pending[p].read_slot) % (2 ** StampW);
          if (age >= longint'(Window)) begin
            keep = 1'b0;
            n_drop_window++;
          end else if (last_proc[w] == slot_now) begin
            keep = 1'b0;
            n_drop_same++;
          end else if (last_proc[w] >= slot_now - age) begin
            keep = 1'b0;
            n_drop_proc++;
          end else begin
            n_kept_wb++;
          end
        end
        if (p == 0) last_proc[w] = slot_now;
        if (keep) begin
          model_mem[w] = pending[p].share;
          if (accept && word_of(read_addr) == w) n_same_slot++;
          last_push_slot[w] = slot_now;
        end
      end
    end

    stamp_expect = stamp + 1'b1;
    stamp_known  = 1'b1;
    slot_now++;
  endtask

  // DUT forward hits, counted for coverage only
  always @(posedge clk) begin
    if (rst_n && tbase.active && u_dut.rd2_valid_q && u_dut.rd2_hit_q) n_forward <= n_forward + 1;
  end

  task automatic run(mode_e run_mode, int unsigned cycles);
    mode = run_mode;
    for (int unsigned i = 0; i < cycles; i++) step(1'b0);
  endtask

  task automatic do_reset(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) step(1'b1);
    n_resets++;
    mode = ModeRandom;
    while (init_busy || was_busy || first_access != 0) step(1'b0);
  endtask

  task automatic sweep(bit after_reset);
    // let waiting writes land, then read every word once
    zero_sweep = after_reset;
    if (!after_reset) run(ModeDrain, 40);
    mode = ModeSweep;
    sweep_word = 0;
    sweep_done = 1'b0;
    while (!sweep_done) step(1'b0);
    run(ModeDrain, 8);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    slot_now = 0;
    first_access = 0;
    was_busy = 1'b0;
    prev_slack = 1'b0;
    restart_now = 1'b0;
    proc_refused = 1'b0;
    flush = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) fired[p] = 1'b0;
    for (int unsigned i = 0; i < 8; i++) hot[i] = WordAddrW'($urandom);
    hot[1] = hot[0] ^ WordAddrW'(1);
    hot[2] = hot[0] ^ WordAddrW'(4);
    tbase.slot = '0;
    tbase.frame = '0;
    tbase.frame_edge = 1'b0;
    tbase.running = 1'b1;
    tbase.started = 1'b0;
    tbase.tx_ctrl = CtrlNone;
    tbase.tx_state = '0;
    tbase.tx_subframe = '0;
    sched.req_slot = '0;
    sched.ar_kind = SlotProc;
    model_reset();
    drive_idle();
    apply_ports();
    mode = ModeDrain;

    // Power-up reset with requests arriving during the zeroing pass
    do_reset(3);
    sweep(1'b1);

    // Mixed traffic in every slot kind
    run(ModeRandom, 30000);

    // Burst-like traffic, one read and one processor write in every slot, never stalls
    begin
      int unsigned stalls;
      run(ModeDrain, 40);
      stalls = n_stall;
      stream_read = $urandom;
      stream_write = stream_read + $urandom_range(7);
      run(ModeStream, 4000);
      if (n_stall != stalls) $fatal(1, "%0d stalls under one write a slot", n_stall - stalls);
    end

    // Reads and writes on one bank fill its queue
    run(ModePressure, 600);
    run(ModeRandom, 2000);
    run(ModePressure, 300);
    run(ModeRandom, 1000);

    // Resets in mid-traffic, the first one followed by a zero sweep
    do_reset(2);
    sweep(1'b1);
    for (int unsigned r = 0; r < 3; r++) begin
      run(ModeRandom, $urandom_range(3000, 500));
      run(ModePressure, 100);
      step(1'b1);
      do_reset($urandom_range(4, 1));
    end
    run(ModeRandom, 4000);

    // Restarts while the processor write is refused. Every word is then read back, so a
    // withdrawn write that reached the array, or any other change, fails the sweep.
    for (int unsigned r = 0; r < 20; r++) begin
      bit other;
      other = chance(50);
      mode  = ModePressure;
      step(1'b0);
      while (!proc_refused ||
             (other && !(pending[1].valid && !fired[1]) && !(pending[2].valid && !fired[2]))) begin
        step(1'b0);
      end
      restart_now = 1'b1;
      step(1'b0);
      run(ModeRandom, $urandom_range(200, 20));
    end
    sweep(1'b0);
    run(ModeRandom, 1000);

    // Final check of every word against the model
    sweep(1'b0);

    $display("reads %0d writes %0d same-slot %0d next-slot %0d forwards %0d stalls %0d", n_reads,
             n_writes, n_same_slot, n_next_slot, n_forward, n_stall);
    $display("write-backs kept %0d dropped: window %0d, later write %0d, same slot %0d", n_kept_wb,
             n_drop_window, n_drop_proc, n_drop_same);
    $display("first accesses %0d resets %0d slack %0d", n_first_access, n_resets, n_slack);
    $display("restarts with a refused write %0d, other ports waiting %0d", n_withdrawn,
             n_kept_at_restart);
    if (n_same_slot < 10 || n_next_slot < 10 || n_forward < 100 || n_stall < 50 ||
        n_kept_wb < 50 || n_drop_window < 10 || n_drop_proc < 10 || n_drop_same < 5 ||
        n_first_access < 2 * n_resets || n_slack < 100 || n_withdrawn != 20 ||
        n_kept_at_restart < 5) begin
      $fatal(1, "coverage goal missed");
    end
    $display("PASS tb_share WordsLog2=%0d", WordsLog2);
    $finish;
  end

endmodule
