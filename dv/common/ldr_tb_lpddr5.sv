// LPDDR5 controller model behind one channel's tier-2 manager port.
module ldr_tb_lpddr5
  import ldr_tb_lpddr5_pkg::*;
#(
    parameter int unsigned Instance = 0,
    parameter int unsigned AddrW = 32,
    parameter int unsigned IdW = 6,
    parameter int unsigned WordsLog2 = 12,
    parameter longint unsigned Base = 0,
    parameter int WorstCycles = 240,
    parameter int RefreshPeriod = 1872,
    parameter int RefreshOffset = 0,
    parameter int RefreshCycles = 16,
    parameter int MaxReads = 14,
    parameter int MaxWrites = 12,
    parameter bit Interleave = 1'b1,
    parameter bit CommitLate = 1'b0,  // writes reach the array when their B is sent
    parameter int IdlePercent = 30,
    parameter int ReadyPercent = 70
) (
    input logic clk_i,
    input logic rst_ni,
    input int unsigned seed_i,
    input ctrl_fault_e fault_i,
    input int unsigned fault_percent_i,
    input logic stray_after_reset_i,  // answer one old read and one B after a reset

    input  logic [  IdW-1:0] awid_i,
    input  logic [AddrW-1:0] awaddr_i,
    input  logic [      7:0] awlen_i,
    input  logic [      2:0] awsize_i,
    input  logic [      1:0] awburst_i,
    input  logic             awlock_i,
    input  logic [      3:0] awcache_i,
    input  logic [      2:0] awprot_i,
    input  logic             awvalid_i,
    output logic             awready_o,
    input  logic [     31:0] wdata_i,
    input  logic [      3:0] wstrb_i,
    input  logic             wlast_i,
    input  logic             wvalid_i,
    output logic             wready_o,
    output logic [  IdW-1:0] bid_o,
    output logic [      1:0] bresp_o,
    output logic             bvalid_o,
    input  logic             bready_i,
    input  logic [  IdW-1:0] arid_i,
    input  logic [AddrW-1:0] araddr_i,
    input  logic [      7:0] arlen_i,
    input  logic [      2:0] arsize_i,
    input  logic [      1:0] arburst_i,
    input  logic             arlock_i,
    input  logic [      3:0] arcache_i,
    input  logic [      2:0] arprot_i,
    input  logic             arvalid_i,
    output logic             arready_o,
    output logic [  IdW-1:0] rid_o,
    output logic [     31:0] rdata_o,
    output logic [      1:0] rresp_o,
    output logic             rlast_o,
    output logic             rvalid_o,
    input  logic             rready_i
);

  localparam int unsigned Words = 2 ** WordsLog2;
  localparam longint unsigned RegionEnd = Base + 4 * longint'(Words);
  localparam int UrgentSlack = RefreshCycles + 20;
  // Requests queued behind a held AR or AW wait a few cycles more, so every deadline is
  // kept this far ahead of the stated worst case.
  localparam int ReadyMargin = 16;
  localparam int ReadyLowMax = 2;
  localparam int StallCycles = 2 * WorstCycles + 64;
  localparam int SlowAwGap = 200;

  typedef struct {
    logic [IdW-1:0] id;
    int unsigned word;
    int beats;
    int done;
    int present;
    int deadline;
    int start;
    bit late;  // held past its deadline on purpose
    bit error;
  } read_t;

  typedef struct {
    logic [IdW-1:0] id;
    int unsigned word;
    int beats;
    int received;
    int present;
    int deadline;
    int b_time;
    int commit_time;
    bit committed;
    bit lost;
    bit error;
    logic [31:0] data[16];
    logic [3:0] strb[16];
  } write_t;

  // ARRAY
  logic [31:0] mem[Words];

  // STATE
  int now;
  int errors;
  read_t reads[$];
  write_t writes[$];
  logic [31:0] w_early_data[$];  // W beats ahead of their AW
  logic [3:0] w_early_strb[$];
  int ar_present;
  int aw_present;
  bit ar_waiting;
  bit aw_waiting;
  int refresh_due;
  int refresh_end;
  int stall_end;
  int last_aw_accept;
  ctrl_fault_e fault_q;
  bit cur_valid;  // burst in progress, for a model that does not interleave
  int cur_index;
  logic [IdW-1:0] stray_id;
  bit stray_r_pending;
  bit stray_b_pending;
  bit stray_r_out;
  bit stray_b_out;
  bit was_reset;
  int unsigned rng;
  int ar_low;
  int aw_low;
  int w_low;
  bit trace;

  // previous-cycle manager outputs, for the stability checks
  logic prev_aw_wait;
  logic [IdW+AddrW+8+3+2+1+4+3-1:0] prev_aw;
  logic prev_w_wait;
  logic [32+4+1-1:0] prev_w;
  logic prev_ar_wait;
  logic [IdW+AddrW+8+3+2+1+4+3-1:0] prev_ar;

  // EVENT COUNTS
  int n_reads;
  int n_writes;
  int n_refresh;
  int n_late_reads;
  int n_corrupt_beats;
  int n_lost_writes;
  int n_error_beats;
  int n_error_b;
  int n_late_b;
  int n_stray_sent;
  int max_reads_seen;
  int max_writes_seen;
  int n_reorder;  // a read served ahead of an older one with an earlier deadline

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned rand_range(int unsigned n);
    return (n == 0) ? 0 : rand32() % (n + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR lpddr5 %0d: %s (cycle %0d)", Instance, msg, now);
  endtask

  function automatic logic [31:0] stored(int unsigned word);
    return mem[word%Words];
  endfunction

  // REQUEST CHECKS
  task automatic check_request(string ch, logic [AddrW-1:0] addr, logic [7:0] len,
                               logic [2:0] size, logic [1:0] burst, logic lock,
                               logic [3:0] cache, logic [2:0] prot);
    longint unsigned first;
    longint unsigned last;
    first = longint'(addr);
    last  = first + 4 * (longint'(len) + 1) - 1;
    if (len > 15) fail($sformatf("%s burst of %0d beats", ch, len + 1));
    if (size != 3'd2) fail($sformatf("%s size %0d", ch, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", ch, burst));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf("%s lock %0d cache %h prot %0d", ch, lock, cache, prot));
    end
    if (addr[1:0] != 2'b00) fail($sformatf("%s address %h unaligned", ch, addr));
    if ((first >> 12) != (last >> 12)) fail($sformatf("%s burst at %h crosses 4 KiB", ch, addr));
    if (first + 1 <= Base || last >= RegionEnd) begin
      fail($sformatf("%s burst at %h, %0d beats, outside the region", ch, addr, len + 1));
    end
  endtask

  // Least slack of the reads with a deadline, serving in deadline order from the next cycle.
  function automatic int read_slack();
    int slack;
    int work;
    int order[$];
    slack = 1 << 30;
    work  = 0;
    for (int i = 0; i < reads.size(); i++) if (!reads[i].late) order.push_back(i);
    order.sort() with (reads[item].deadline);
    foreach (order[k]) begin
      work += reads[order[k]].beats - reads[order[k]].done;
      if (reads[order[k]].deadline - now - work < slack) begin
        slack = reads[order[k]].deadline - now - work;
      end
    end
    return slack;
  endfunction

  function automatic int write_slack();
    int slack;
    slack = 1 << 30;
    foreach (writes[i]) begin
      if (writes[i].deadline - now - i - 1 < slack) slack = writes[i].deadline - now - i - 1;
    end
    return slack;
  endfunction

  // A read may go next if every older read of its ID is done.
  function automatic bit first_of_id(int i);
    for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int earliest_read();
    int best;
    best = -1;
    foreach (reads[i]) begin
      if (!reads[i].late && first_of_id(i) &&
          (best < 0 || reads[i].deadline < reads[best].deadline)) begin
        best = i;
      end
    end
    return best;
  endfunction

  task automatic commit(int i);
    if (writes[i].committed) return;
    writes[i].committed = 1'b1;
    if (writes[i].lost) return;
    for (int b = 0; b < writes[i].beats; b++) begin
      for (int j = 0; j < 4; j++) begin
        if (writes[i].strb[b][j]) mem[(writes[i].word+b)%Words][8*j+:8] = writes[i].data[b][8*j+:8];
      end
    end
  endtask

  task automatic clear_queues();
    reads.delete();
    writes.delete();
    w_early_data.delete();
    w_early_strb.delete();
    cur_valid = 1'b0;
  endtask

  // MANAGER CHECKS
  initial forever @(posedge clk_i) begin
    if (!rst_ni) begin
      if (awvalid_i || wvalid_i || arvalid_i || bready_i || rready_i) begin
        fail("manager valid or ready high in reset");
      end
    end else begin
      if (!bready_i || !rready_i) fail("BREADY or RREADY low outside reset");
      if (prev_aw_wait && (!awvalid_i ||
          prev_aw != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i}))
        fail("AW withdrawn or changed before AWREADY");
      if (prev_w_wait && (!wvalid_i || prev_w != {wdata_i, wstrb_i, wlast_i}))
        fail("W withdrawn or changed before WREADY");
      if (prev_ar_wait && (!arvalid_i ||
          prev_ar != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i}))
        fail("AR withdrawn or changed before ARREADY");
      if (awvalid_i && awid_i != '0) fail($sformatf("write on ID %0d", awid_i));
      if (wvalid_i && wstrb_i != 4'hf && wstrb_i != 4'h0) fail($sformatf("write strobes %h", wstrb_i));
    end
    prev_aw_wait <= rst_ni && awvalid_i && !awready_o;
    prev_aw <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i};
    prev_w_wait <= rst_ni && wvalid_i && !wready_o;
    prev_w <= {wdata_i, wstrb_i, wlast_i};
    prev_ar_wait <= rst_ni && arvalid_i && !arready_o;
    prev_ar <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i};
  end

  // SERVICE
  initial forever @(posedge clk_i) begin
    now <= now + 1;
    if (fault_i == CtrlFaultStall && fault_q != CtrlFaultStall) stall_end = now + StallCycles;
    fault_q = fault_i;

    if (!rst_ni) begin
      if (!was_reset && stray_after_reset_i) begin
        stray_r_pending = reads.size() != 0;
        stray_b_pending = writes.size() != 0;
        if (stray_r_pending) stray_id = reads[0].id;
      end
      was_reset = 1'b1;
      clear_queues();
      stray_r_out = 1'b0;
      stray_b_out = 1'b0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
    end else begin
      bit in_refresh;
      bit stalled;
      int r_slack;
      int w_slack;
      int pick;

      was_reset = 1'b0;

      // responses taken in the last cycle
      if (rvalid_o && rready_i) begin
        if (stray_r_out) begin
          stray_r_out = 1'b0;
        end else if (cur_index >= reads.size()) begin
          fail($sformatf("R beat %0d of no read, %0d reads, id %0d", cur_index, reads.size(), rid_o));
        end else begin
          reads[cur_index].done++;
          if (reads[cur_index].done == reads[cur_index].beats) begin
            if (now > reads[cur_index].deadline && !reads[cur_index].late && fault_q == CtrlFaultNone) begin
              fail($sformatf("fault-free read of ID %0d done %0d cycles after its AR", reads[cur_index].id,
                             now - reads[cur_index].present));
            end
            if (trace) begin
              $display("TRACE lpddr5 %0d: read ID %0d word %0d x%0d presented %0d done %0d", Instance,
                       reads[cur_index].id, reads[cur_index].word, reads[cur_index].beats,
                       reads[cur_index].present, now);
            end
            reads.delete(cur_index);
            cur_valid = 1'b0;
          end
        end
      end
      if (bvalid_o && bready_i) begin
        if (stray_b_out) begin
          stray_b_out = 1'b0;
        end else begin
          commit(0);
          if (now > writes[0].deadline) n_late_b++;
          if (now > writes[0].deadline && fault_q == CtrlFaultNone) begin
            fail($sformatf("fault-free B done %0d cycles after its AW", now - writes[0].present));
          end
          writes.delete(0);
        end
      end

      // requests
      if (arvalid_i && !ar_waiting) begin
        ar_waiting = 1'b1;
        ar_present = now;
      end
      if (awvalid_i && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_present = now;
      end
      if (arvalid_i && arready_o) begin
        read_t r;
        check_request("AR", araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i);
        r.id = arid_i;
        r.word = int'((longint'(araddr_i) - Base) >> 2);
        r.beats = int'(arlen_i[3:0]) + 1;
        r.done = 0;
        r.present = ar_present;
        r.deadline = ar_present + WorstCycles - ReadyMargin;
        r.start = now + rand_range(WorstCycles / 2);
        r.late = (fault_q == CtrlFaultLateShare) && chance(fault_percent_i);
        if (r.late) begin
          r.start = r.deadline + 1 + rand_range(32);
          n_late_reads++;
        end
        r.error = (fault_q == CtrlFaultErrorResp) && chance(fault_percent_i);
        reads.push_back(r);
        n_reads++;
        ar_waiting = 1'b0;
        if (reads.size() > MaxReads) fail($sformatf("%0d reads outstanding", reads.size()));
        if (reads.size() > max_reads_seen) max_reads_seen = reads.size();
      end
      if (awvalid_i && awready_o) begin
        write_t w;
        check_request("AW", awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i);
        w.id = awid_i;
        w.word = int'((longint'(awaddr_i) - Base) >> 2);
        w.beats = int'(awlen_i[3:0]) + 1;
        w.received = 0;
        w.present = aw_present;
        w.deadline = aw_present + WorstCycles - ReadyMargin;
        w.b_time = now + w.beats + rand_range(WorstCycles / 2);
        w.commit_time = 0;
        w.committed = 1'b0;
        w.lost = (fault_q == CtrlFaultLostWrite) && chance(fault_percent_i);
        w.error = (fault_q == CtrlFaultErrorResp) && chance(fault_percent_i);
        if (w.lost) n_lost_writes++;
        if (w.error) n_error_b++;
        while (w_early_data.size() != 0 && w.received < w.beats) begin
          w.data[w.received] = w_early_data.pop_front();
          w.strb[w.received] = w_early_strb.pop_front();
          w.received++;
        end
        writes.push_back(w);
        n_writes++;
        aw_waiting = 1'b0;
        last_aw_accept = now;
        if (writes.size() > MaxWrites) fail($sformatf("%0d writes outstanding", writes.size()));
        if (writes.size() > max_writes_seen) max_writes_seen = writes.size();
      end
      if (wvalid_i && wready_o) begin
        int target;
        target = -1;
        foreach (writes[i]) begin
          if (target < 0 && writes[i].received < writes[i].beats) target = i;
        end
        if (target < 0) begin
          w_early_data.push_back(wdata_i);
          w_early_strb.push_back(wstrb_i);
        end else begin
          writes[target].data[writes[target].received] = wdata_i;
          writes[target].strb[writes[target].received] = wstrb_i;
          writes[target].received++;
          if (wlast_i != (writes[target].received == writes[target].beats)) begin
            fail("WLAST does not end the burst");
          end
          if (writes[target].received == writes[target].beats) begin
            writes[target].commit_time = now + 1 + rand_range(WorstCycles / 4);
          end
        end
      end

      // refresh and stall
      r_slack = read_slack();
      w_slack = write_slack();
      stalled = (fault_q == CtrlFaultStall) && now < stall_end;
      in_refresh = now < refresh_end;
      if (!in_refresh && now >= refresh_due && r_slack > RefreshCycles + 2 &&
          w_slack > RefreshCycles + 2) begin
        refresh_end = now + RefreshCycles;
        refresh_due = refresh_due + RefreshPeriod;
        in_refresh = 1'b1;
        n_refresh++;
      end

      // writes reach the array in the background
      // Writes on one ID reach the array in AW order.
      if (!in_refresh && !CommitLate) begin
        for (int i = 0; i < writes.size(); i++) begin
          if (writes[i].committed) continue;
          if (writes[i].received != writes[i].beats || writes[i].commit_time == 0 ||
              now < writes[i].commit_time)
            break;
          commit(i);
        end
      end

      // R beat of the next cycle
      if (rvalid_o && !rready_i) begin
        // held
      end else if (stray_r_pending && reads.size() == 0) begin
        rvalid_o <= 1'b1;
        rid_o <= stray_id;
        rdata_o <= rand32();
        rresp_o <= 2'b00;
        rlast_o <= 1'b1;
        stray_r_pending = 1'b0;
        stray_r_out = 1'b1;
        n_stray_sent++;
      end else begin
        stray_r_pending = 1'b0;
        pick = -1;
        if (!in_refresh && !stalled && reads.size() != 0) begin
          if (!Interleave && cur_valid) begin
            pick = cur_index;
          end else if (r_slack <= UrgentSlack) begin
            pick = earliest_read();
          end else if (!chance(IdlePercent)) begin
            int candidates[$];
            candidates.delete();
            foreach (reads[i]) begin
              if (now >= reads[i].start && first_of_id(i) &&
                  (r_slack > UrgentSlack + 16 || i == earliest_read())) begin
                candidates.push_back(i);
              end
            end
            if (candidates.size() != 0) pick = candidates[rand_range(candidates.size() - 1)];
            if (pick >= 0 && pick != earliest_read()) n_reorder++;
          end
          // deliberately late reads go only after their deadline
          if (pick >= 0 && reads[pick].late && now < reads[pick].start) pick = -1;
          if (pick < 0) begin
            foreach (reads[i]) begin
              if (pick < 0 && reads[i].late && now >= reads[i].start && first_of_id(i) &&
                  (Interleave || !cur_valid)) begin
                pick = i;
              end
            end
          end
        end
        if (pick >= 0) begin
          logic [31:0] data;
          data = mem[(reads[pick].word+reads[pick].done)%Words];
          if (fault_q == CtrlFaultCorrupt && chance(fault_percent_i)) begin
            data ^= 32'd1 << rand_range(31);
            n_corrupt_beats++;
          end
          if (reads[pick].error) n_error_beats++;
          rvalid_o <= 1'b1;
          rid_o <= reads[pick].id;
          rdata_o <= data;
          rresp_o <= reads[pick].error ? 2'b10 : 2'b00;
          rlast_o <= reads[pick].done + 1 == reads[pick].beats;
          if (trace) begin
            $display("TRACE lpddr5 %0d: beat of index %0d of %0d, ID %0d, %0d of %0d", Instance, pick,
                     reads.size(), reads[pick].id, reads[pick].done, reads[pick].beats);
          end
          cur_index = pick;
          cur_valid = 1'b1;
        end else begin
          rvalid_o <= 1'b0;
          rlast_o <= 1'b0;
          rdata_o <= rand32();
        end
      end

      // B of the next cycle, in AW order
      if (bvalid_o && !bready_i) begin
        // held
      end else if (stray_b_pending && writes.size() == 0) begin
        bvalid_o <= 1'b1;
        bid_o <= '0;
        bresp_o <= 2'b00;
        stray_b_pending = 1'b0;
        stray_b_out = 1'b1;
        n_stray_sent++;
      end else begin
        stray_b_pending = 1'b0;
        if (!in_refresh && !stalled && writes.size() != 0 &&
            writes[0].received == writes[0].beats &&
            (now >= writes[0].b_time || w_slack <= UrgentSlack)) begin
          if (CommitLate || !writes[0].committed) commit(0);
          bvalid_o <= 1'b1;
          bid_o <= writes[0].id;
          bresp_o <= writes[0].error ? 2'b10 : 2'b00;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // ready of the next cycle, never low for long
      ar_low = (arvalid_i && !arready_o) ? ar_low + 1 : 0;
      aw_low = (awvalid_i && !awready_o) ? aw_low + 1 : 0;
      w_low = (wvalid_i && !wready_o) ? w_low + 1 : 0;
      arready_o <= !stalled && (ar_low >= ReadyLowMax || chance(ReadyPercent));
      wready_o <= !stalled && (w_low >= ReadyLowMax || chance(ReadyPercent + 10));
      awready_o <= !stalled && (aw_low >= ReadyLowMax || chance(ReadyPercent)) &&
          (fault_q != CtrlFaultSlowWrites || now - last_aw_accept >= SlowAwGap);
    end
  end

  // ARRAY CONTENT AT START
  // Power-up content is random, so only the zero fill makes it a codeword.
  initial begin
    int unsigned seed;
    errors = 0;
    now = 0;
    ar_low = 0;
    aw_low = 0;
    w_low = 0;
    trace = $test$plusargs("trace");
    rng = 32'h9e3779b9 ^ (Instance * 32'h01000193) ^ 1;
    #0;
    seed = seed_i;
    rng ^= seed * 32'h85ebca6b;
    if (rng == 0) rng = 1;
    for (int w = 0; w < Words; w++) mem[w] = rand32();
    refresh_due = RefreshOffset;
    refresh_end = 0;
    stall_end = 0;
    last_aw_accept = 0;
    fault_q = CtrlFaultNone;
    cur_valid = 1'b0;
    stray_r_pending = 1'b0;
    stray_b_pending = 1'b0;
    stray_r_out = 1'b0;
    stray_b_out = 1'b0;
    was_reset = 1'b0;
  end

endmodule
