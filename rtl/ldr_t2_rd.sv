// Tier-2 landing buffer, issue queue, lookup, snoop and DRAM reads.
module ldr_t2_rd
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
#(
    parameter int unsigned T2WordsLog2 = T2WordAddrW,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MgrAddrW = ldr_t2_pkg::MgrAddrW,
    /* verilator lint_on VARHIDDEN */
    parameter logic [MgrAddrW-1:0] T2ShareBase = '0,
    parameter int unsigned T2FetchSlots = T2FetchSlotsFull,
    localparam int unsigned BlockW = T2WordsLog2 - T2BeatW
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                active_i,
    input logic [T2StampW-1:0] now_i,
    input logic                flush_i,
    input logic                open_i,

    ldr_t2slot_if.t2  slot,
    ldr_t2fetch_if.t2 fetch,
    ldr_t2land_if.t2  land,

    // pending-write buffer
    input logic [PwbPlaces-1:0][       BlockW-1:0] block_i,
    input logic [PwbPlaces-1:0][MgrBlockWords-1:0] live_i,
    input logic [          1:0]                    snoop_valid_i,
    input logic [          1:0][  T2WordsLog2-1:0] snoop_word_i,
    input logic [          1:0][    PwbPlaceW-1:0] snoop_phys_i,

    output logic                 ovr_valid_o,
    output logic [PwbPlaceW-1:0] ovr_phys_o,
    output logic [  T2BeatW-1:0] ovr_offset_o,
    input  logic [ MgrDataW-1:0] ovr_data_i,

    output logic [MgrReadCountW-1:0] rd_outstanding_o,
    output logic                     rd_waiting_o,

    output logic [MgrReadIdW-1:0] m_axi_arid_o,
    output logic [  MgrAddrW-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [MgrReadIdW-1:0] m_axi_rid_i,
    input  logic [  MgrDataW-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,

    output logic late_share_o,
    output logic late_data_o,
    output logic stray_o,
    output logic read_error_o
);

  localparam int unsigned Entries = T2LandingEntries;
  localparam int unsigned EntryW = T2LandingIndexW;
  localparam int unsigned GenW = T2GenerationW;
  localparam int unsigned Gens = 2 ** GenW;
  localparam int unsigned Beats = MaxBurstBeats;
  localparam int unsigned ProcFirst = 0;
  localparam int unsigned ScrubFirst = T2ProcEntries;
  localparam int unsigned RebuildFirst = T2ProcEntries + T2ScrubEntries;
  localparam int unsigned ProcCountW = $clog2(T2ProcEntries + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);
  localparam int unsigned IssueW = $clog2(Entries + 1);
  localparam int unsigned NumLookups = 2;  // a processor read and a prefetch in one slot

  if (T2FetchSlots >= 2 ** (T2StampW - 1) || T2FetchSlots < T2ArToIssue + ReqToTx + 2)
  begin : gen_bad_fetch
    $error("ldr_t2_rd: T2FetchSlots out of range");
  end

  // ENTRY STATE
  logic [Entries-1:0]                     busy_q;
  logic [Entries-1:0]                     started_q;  // first beat requested for launch
  logic [Entries-1:0]                     noread_q;  // accepted before tier 2 opened
  logic [Entries-1:0]                     snoop_en_q;
  logic [Entries-1:0][          GenW-1:0] gen_q;
  logic [Entries-1:0][   T2WordsLog2-1:0] addr_q;
  logic [Entries-1:0][       T2BeatW-1:0] last_q;
  logic [Entries-1:0][      T2StampW-1:0] launch_q;  // transmit slot of the first beat
  logic [Entries-1:0][       T2BeatW-1:0] rbeat_q;
  logic [Entries-1:0][          Gens-1:0] out_q;  // DRAM read outstanding, per generation
  logic [Entries-1:0][          Gens-1:0] cancel_q;  // its data is dropped without a count
  logic [Entries-1:0][         Beats-1:0] landed_q;
  logic [Entries-1:0][         Beats-1:0] closed_q;  // landing read done
  logic [Entries-1:0][         Beats-1:0] ovr_q;  // share taken from the buffer
  logic [Entries-1:0][Beats-1:0][PwbPlaceW-1:0] ovr_phys_q;

  // ACCEPTANCE
  logic                     proc_accept;
  logic                     fetch_accept;
  logic [       EntryW-1:0] proc_alloc_q;
  logic [       EntryW-1:0] scrub_alloc_q;
  logic [       EntryW-1:0] rebuild_alloc_q;
  logic [       EntryW-1:0] fetch_entry;
  logic [   ProcCountW-1:0] proc_count;
  logic                     proc_free;  // last beat of the oldest processor entry launched

  assign proc_accept  = active_i & slot.accept;
  assign fetch_accept = active_i & fetch.valid;
  assign fetch_entry  = (fetch.kind == T2ReadRebuild) ? rebuild_alloc_q : scrub_alloc_q;
  assign fetch.stamp  = now_i + T2StampW'(T2ArToLookup);

  always_comb begin
    proc_count = '0;
    for (int unsigned e = ProcFirst; e < ScrubFirst; e++) begin
      proc_count = proc_count + ProcCountW'(busy_q[e]);
    end
  end

  assign slot.proc_room = (proc_count + ProcCountW'(proc_accept) - ProcCountW'(proc_free)) <
      ProcCountW'(T2ProcEntries);

  function automatic logic [EntryW-1:0] next_entry(input logic [EntryW-1:0] entry,
                                                   input int unsigned first,
                                                   input int unsigned count);
    return (entry == EntryW'(first + count - 1)) ? EntryW'(first) : entry + 1'b1;
  endfunction

  // LOOKUP PIPELINE
  // Reads accepted in slot A look up the buffer in A+2 and enter the issue queue then.
  logic [NumLookups-1:0]                            s1_valid_q;
  logic [NumLookups-1:0][EntryW-1:0]                s1_entry_q;
  logic [NumLookups-1:0]                            s2_valid_q;
  logic [NumLookups-1:0][EntryW-1:0]                s2_entry_q;
  logic [NumLookups-1:0]                            lookup;
  logic [NumLookups-1:0][ Beats-1:0]                lookup_hit;
  logic [NumLookups-1:0][ Beats-1:0][PwbPlaceW-1:0] lookup_phys;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s1_entry_q <= '0;
      s2_valid_q <= '0;
      s2_entry_q <= '0;
    end else if (active_i) begin
      s1_valid_q <= {fetch_accept, proc_accept};
      s1_entry_q <= {fetch_entry, proc_alloc_q};
      s2_valid_q <= s1_valid_q;
      s2_entry_q <= s1_entry_q;
    end
  end

  for (genvar k = 0; k < NumLookups; k++) begin : gen_lookup
    logic [T2WordsLog2-1:0] base;
    logic [  PwbPlaces-1:0] same_block;
    logic [  PwbPlaces-1:0] next_block;

    assign lookup[k] = active_i & s2_valid_q[k] & busy_q[s2_entry_q[k]];
    assign base = addr_q[s2_entry_q[k]];

    for (genvar x = 0; x < PwbPlaces; x++) begin : gen_block
      assign same_block[x] = block_i[x] == base[T2WordsLog2-1:T2BeatW];
      assign next_block[x] = block_i[x] == base[T2WordsLog2-1:T2BeatW] + 1'b1;
    end

    // Only the newest push to a word has its lane live, so at most one request hits.
    for (genvar i = 0; i < Beats; i++) begin : gen_beat
      logic [T2BeatW:0] position;

      assign position = {1'b0, base[T2BeatW-1:0]} + (T2BeatW + 1)'(i);

      always_comb begin
        lookup_hit[k][i]  = 1'b0;
        lookup_phys[k][i] = '0;
        for (int unsigned x = 0; x < PwbPlaces; x++) begin
          if (live_i[x][position[T2BeatW-1:0]] &&
              (position[T2BeatW] ? next_block[x] : same_block[x])) begin
            lookup_hit[k][i]  = 1'b1;
            lookup_phys[k][i] = PwbPlaceW'(x);
          end
        end
      end
    end
  end

  // SNOOP
  // Every written push is matched against the waiting reads here and applied in the next
  // cycle. The landing read of slot n-2 takes a push of slot n-3 from this stage.
  logic [1:0][  Entries-1:0]              sn_hit;
  logic [1:0][  Entries-1:0][T2BeatW-1:0] sn_beat;
  logic [1:0][  Entries-1:0]              sn_hit_q;
  logic [1:0][  Entries-1:0][T2BeatW-1:0] sn_beat_q;
  logic [1:0][PwbPlaceW-1:0]              sn_phys_q;

  for (genvar j = 0; j < 2; j++) begin : gen_snoop
    for (genvar e = 0; e < Entries; e++) begin : gen_entry
      logic [T2WordsLog2-1:0] distance;
      logic                   waiting;

      assign waiting = busy_q[e] &
          (snoop_en_q[e] | (lookup[0] & s2_entry_q[0] == EntryW'(e)) |
           (lookup[1] & s2_entry_q[1] == EntryW'(e)));
      assign distance = snoop_word_i[j] - addr_q[e];
      assign sn_beat[j][e] = distance[T2BeatW-1:0];
      assign sn_hit[j][e] = snoop_valid_i[j] & waiting &
          (distance[T2WordsLog2-1:T2BeatW] == '0) & (distance[T2BeatW-1:0] <= last_q[e]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sn_hit_q  <= '0;
      sn_beat_q <= '0;
      sn_phys_q <= '0;
    end else begin
      sn_hit_q  <= sn_hit;
      sn_beat_q <= sn_beat;
      sn_phys_q <= snoop_phys_i;
    end
  end

  // LAUNCH PIPELINE
  // Stage 0 is the request slot n-4, stage 2 reads the landing entry in n-2 and stage 4
  // presents the share in transmit slot n.
  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic [T2BeatW-1:0] beat;
    logic              last;
  } launch_t;

  launch_t            l0;
  launch_t            l1_q;
  launch_t            l2_q;
  logic               l3_valid_q;
  logic               l3_void_q;
  logic               l3_last_q;
  logic [EntryW-1:0]  l3_entry_q;
  logic               l4_valid_q;
  logic               l4_void_q;
  logic               l4_last_q;
  logic [EntryW-1:0]  l4_entry_q;
  logic [MgrDataW-1:0] l4_data_q;

  logic [EntryW-1:0]  proc_launch_q;
  logic [T2BeatW-1:0] proc_beat_q;
  logic [EntryW-1:0]  scrub_launch_q;
  logic [T2BeatW-1:0] scrub_beat_q;
  logic               scrub_run_q;
  logic [EntryW-1:0]  rebuild_launch_q;
  logic               scrub_start;
  logic               rebuild_start;
  logic [T2StampW-1:0] tx_stamp;

  logic proc_tx;

  // A beat announced for no read, as after a core reset of this channel alone, is ignored.
  assign proc_tx = active_i & slot.tx_beat & busy_q[proc_launch_q];
  assign tx_stamp = now_i + T2StampW'(ReqToTx);
  assign scrub_start = active_i & ~scrub_run_q & busy_q[scrub_launch_q] &
      (launch_q[scrub_launch_q] == tx_stamp);
  assign rebuild_start = active_i & busy_q[rebuild_launch_q] &
      (launch_q[rebuild_launch_q] == tx_stamp);

  always_comb begin
    l0 = '0;
    if (proc_tx) begin
      l0 = '{valid: 1'b1, entry: proc_launch_q, beat: proc_beat_q,
             last: proc_beat_q == last_q[proc_launch_q]};
    end else if (active_i && scrub_run_q) begin
      l0 = '{valid: 1'b1, entry: scrub_launch_q, beat: scrub_beat_q,
             last: scrub_beat_q == last_q[scrub_launch_q]};
    end else if (scrub_start) begin
      l0 = '{valid: 1'b1, entry: scrub_launch_q, beat: '0, last: 1'b0};
    end else if (rebuild_start) begin
      l0 = '{valid: 1'b1, entry: rebuild_launch_q, beat: '0, last: 1'b1};
    end
  end

  // landing read in n-2
  logic                 l2_read;
  logic                 l2_ovr;
  logic [PwbPlaceW-1:0] l2_phys;
  logic                 l2_landed;
  logic                 l2_fwd;
  logic [ MgrDataW-1:0] l2_fwd_data;
  logic                 l2_ram;
  logic [  T2BeatW-1:0] l2_offset;

  assign l2_read = active_i & l2_q.valid;
  assign l2_offset = addr_q[l2_q.entry][T2BeatW-1:0] + l2_q.beat;

  always_comb begin
    l2_ovr  = ovr_q[l2_q.entry][l2_q.beat];
    l2_phys = ovr_phys_q[l2_q.entry][l2_q.beat];
    for (int unsigned j = 0; j < 2; j++) begin
      if (sn_hit_q[j][l2_q.entry] && sn_beat_q[j][l2_q.entry] == l2_q.beat) begin
        l2_ovr  = 1'b1;
        l2_phys = sn_phys_q[j];
      end
    end
  end

  assign l2_landed = landed_q[l2_q.entry][l2_q.beat];
  assign ovr_valid_o = l2_read & l2_ovr;
  assign ovr_phys_o = l2_phys;
  assign ovr_offset_o = l2_offset;

  // R QUEUE
  // R beats wait here only while a landing read holds their bank.
  typedef struct packed {
    logic [EntryW-1:0]   entry;
    logic [T2BeatW-1:0]  beat;
    logic [MgrDataW-1:0] data;
  } rbeat_t;

  rbeat_t [QueueDepth-1:0] rq_q;
  logic   [    QueueW-1:0] rq_count_q;
  logic                    rq_drain;
  logic                    rq_bypass;
  logic                    rq_push;
  rbeat_t                  rq_in;

  always_comb begin
    l2_fwd = 1'b0;
    l2_fwd_data = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (QueueW'(i) < rq_count_q && rq_q[i].entry == l2_q.entry && rq_q[i].beat == l2_q.beat)
      begin
        l2_fwd = 1'b1;
        l2_fwd_data = rq_q[i].data;
      end
    end
  end

  assign l2_ram = l2_read & ~l2_ovr & l2_landed & ~l2_fwd;

  // LANDING BANKS
  // Bank b holds beat b of every entry that has one: 14, 11 or 8 rows.
  logic [Beats-1:0]               bank_read;
  logic [Beats-1:0]               bank_write;
  logic [Beats-1:0][EntryW-1:0]   bank_row;
  logic [Beats-1:0][MgrDataW-1:0] bank_wdata;
  logic [Beats-1:0][MgrDataW-1:0] bank_rdata;

  always_comb begin
    bank_read  = '0;
    bank_write = '0;
    bank_row   = '0;
    bank_wdata = '0;
    rq_drain   = 1'b0;
    rq_bypass  = 1'b0;
    if (l2_ram) begin
      bank_read[l2_q.beat] = 1'b1;
      bank_row[l2_q.beat]  = l2_q.entry;
    end
    if (rq_count_q != 0) begin
      if (!(l2_ram && rq_q[0].beat == l2_q.beat)) begin
        rq_drain = 1'b1;
        bank_write[rq_q[0].beat] = 1'b1;
        bank_row[rq_q[0].beat]   = rq_q[0].entry;
        bank_wdata[rq_q[0].beat] = rq_q[0].data;
      end
    end else if (rq_push && !(l2_ram && rq_in.beat == l2_q.beat)) begin
      rq_bypass = 1'b1;
      bank_write[rq_in.beat] = 1'b1;
      bank_row[rq_in.beat]   = rq_in.entry;
      bank_wdata[rq_in.beat] = rq_in.data;
    end
  end

  for (genvar b = 0; b < Beats; b++) begin : gen_bank
    localparam int unsigned Rows = (b == 0) ? Entries :
        (b < ScrubBlockSlots) ? T2ProcEntries + T2ScrubEntries : T2ProcEntries;
    localparam int unsigned RowW = $clog2(Rows);

    ldr_sram #(
        .Depth(Rows),
        .Width(MgrDataW)
    ) u_sram (
        .clk_i  (clk_i),
        .en_i   (bank_read[b] | bank_write[b]),
        .we_i   (bank_write[b]),
        .clear_i(1'b0),
        .addr_i (RowW'(bank_row[b])),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // capture of the read data in the cycle after the landing read
  logic               cap_ram_q;
  logic               cap_ovr_q;
  logic [T2BeatW-1:0] cap_bank_q;
  logic [MgrDataW-1:0] cap_data;
  logic [MgrDataW-1:0] l3_data_q;
  logic [MgrDataW-1:0] l3_data;

  assign cap_data = cap_ovr_q ? ovr_data_i : bank_rdata[cap_bank_q];
  assign l3_data  = (cap_ram_q | cap_ovr_q) ? cap_data : l3_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      l1_q <= '0;
      l2_q <= '0;
      l3_valid_q <= 1'b0;
      l3_void_q <= 1'b0;
      l3_last_q <= 1'b0;
      l3_entry_q <= '0;
      l3_data_q <= '0;
      l4_valid_q <= 1'b0;
      l4_void_q <= 1'b0;
      l4_last_q <= 1'b0;
      l4_entry_q <= '0;
      l4_data_q <= '0;
      cap_ram_q <= 1'b0;
      cap_ovr_q <= 1'b0;
      cap_bank_q <= '0;
    end else begin
      cap_ram_q <= l2_ram;
      cap_ovr_q <= ovr_valid_o;
      cap_bank_q <= l2_q.beat;
      l3_data_q <= l3_data;
      if (active_i) begin
        l1_q <= l0;
        l2_q <= l1_q;
        l3_valid_q <= l2_q.valid;
        l3_void_q <= ~l2_ovr & (~l2_landed | noread_q[l2_q.entry]);
        l3_last_q <= l2_q.last;
        l3_entry_q <= l2_q.entry;
        if (l2_read && l2_fwd && !l2_ovr) begin
          l3_data_q <= l2_fwd_data;
        end
        l4_valid_q <= l3_valid_q;
        l4_void_q <= l3_void_q;
        l4_last_q <= l3_last_q;
        l4_entry_q <= l3_entry_q;
        l4_data_q <= l3_void_q ? '0 : l3_data;
      end
    end
  end

  assign land.valid = l4_valid_q & active_i;
  assign land.void_share = l4_void_q;
  assign land.data = l4_data_q;
  assign late_share_o = active_i & l4_valid_q & l4_void_q;

  // entries leave at the launch of their last beat
  logic free_now;
  assign free_now = active_i & l4_valid_q & l4_last_q;
  assign proc_free = free_now & (l4_entry_q < EntryW'(ScrubFirst));

  // R BEATS
  logic                r_fire;
  logic [EntryW-1:0]   r_entry;
  logic [GenW-1:0]     r_gen;
  logic                r_known;
  logic                r_current;
  logic [T2BeatW-1:0]  r_beat;
  logic                r_error;
  logic                r_closing;  // its landing read is in this cycle
  logic                r_late;

  assign r_fire = m_axi_rvalid_i;
  assign r_entry = m_axi_rid_i[EntryW-1:0];
  assign r_gen = m_axi_rid_i[MgrReadIdW-1:EntryW];
  assign r_known = (r_entry < EntryW'(Entries)) && out_q[r_entry][r_gen];
  assign r_current = r_known & ~cancel_q[r_entry][r_gen] & busy_q[r_entry] &
      (gen_q[r_entry] == r_gen);
  assign r_beat = rbeat_q[r_entry];
  assign r_error = m_axi_rresp_i[1];
  assign r_closing = l2_read & (l2_q.entry == r_entry) & (l2_q.beat == r_beat);
  assign r_late = closed_q[r_entry][r_beat] | r_closing | (r_beat > last_q[r_entry]);

  logic rq_full_drop;  // an R beat found the queue full, counted as late data

  assign rq_push = r_fire & r_current & ~r_error & ~r_late & (rq_count_q < QueueW'(QueueDepth));
  assign rq_full_drop = r_fire & r_current & ~r_error & ~r_late & ~rq_push;
  assign rq_in = '{entry: r_entry, beat: r_beat, data: m_axi_rdata_i};

  assign stray_o = r_fire & ~r_known;
  assign read_error_o = r_fire & r_current & r_error;
  assign late_data_o = r_fire & r_known & ~cancel_q[r_entry][r_gen] &
      (~r_current | (~r_error & ~rq_push));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rq_q <= '0;
      rq_count_q <= '0;
    end else begin
      logic [QueueW-1:0] level;
      level = rq_count_q;
      if (rq_drain) begin
        for (int unsigned i = 0; i + 1 < QueueDepth; i++) begin
          rq_q[i] <= rq_q[i+1];
        end
        level = level - 1'b1;
      end
      if (rq_push && !rq_bypass) begin
        rq_q[level] <= rq_in;
        level = level + 1'b1;
      end
      rq_count_q <= level;
    end
  end

  // ISSUE QUEUE AND AR
  logic [Entries-1:0][GenW+EntryW-1:0] iq_q;
  logic [IssueW-1:0]                   iq_count_q;
  logic [EntryW-1:0]                   iq_entry;
  logic [GenW-1:0]                     iq_gen;
  logic                                iq_stale;
  logic                                iq_pop;
  logic                                ar_load;
  logic                                ar_valid_q;
  logic [MgrReadIdW-1:0]               ar_id_q;
  logic [MgrAddrW-1:0]                 ar_addr_q;
  logic [7:0]                          ar_len_q;
  logic                                ar_fire;
  logic [MgrReadCountW-1:0]               outstanding_q;
  logic                                r_done;

  assign iq_entry = iq_q[0][EntryW-1:0];
  assign iq_gen = iq_q[0][GenW+EntryW-1:EntryW];
  assign iq_stale = ~busy_q[iq_entry] | (gen_q[iq_entry] != iq_gen);
  assign ar_fire = m_axi_arvalid_o & m_axi_arready_i;
  assign r_done = r_fire & r_known & m_axi_rlast_i;
  assign ar_load = (iq_count_q != 0) & ~iq_stale & (~ar_valid_q | ar_fire) &
      ((outstanding_q + MgrReadCountW'(ar_valid_q)) < MgrReadCountW'(MgrMaxReads)) &
      ~out_q[iq_entry][iq_gen];
  assign iq_pop = (iq_count_q != 0) & (iq_stale | ar_load);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iq_q <= '0;
      iq_count_q <= '0;
    end else begin
      logic [IssueW-1:0] level;
      level = iq_count_q;
      if (iq_pop) begin
        for (int unsigned i = 0; i + 1 < Entries; i++) begin
          iq_q[i] <= iq_q[i+1];
        end
        level = level - 1'b1;
      end
      for (int unsigned k = NumLookups; k > 0; k--) begin
        if (lookup[k-1] && !noread_q[s2_entry_q[k-1]]) begin
          iq_q[level] <= {gen_q[s2_entry_q[k-1]], s2_entry_q[k-1]};
          level = level + 1'b1;
        end
      end
      iq_count_q <= level;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= {iq_gen, iq_entry};
        ar_addr_q <= T2ShareBase + MgrAddrW'(addr_q[iq_entry]) * MgrAddrW'(ShareBytes);
        ar_len_q <= 8'(last_q[iq_entry]);
      end
      outstanding_q <= outstanding_q + MgrReadCountW'(ar_fire) - MgrReadCountW'(r_done);
    end
  end

  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_arvalid_o = ar_valid_q & rst_ni;
  assign rd_outstanding_o = outstanding_q;
  assign rd_waiting_o = ar_valid_q | (iq_count_q != 0);

  // ENTRY UPDATE
  logic [Entries-1:0] cancel;  // processor reads with no beat requested, at a restart

  always_comb begin
    cancel = '0;
    if (flush_i) begin
      for (int unsigned e = ProcFirst; e < ScrubFirst; e++) begin
        cancel[e] = busy_q[e] & ~started_q[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
      started_q <= '0;
      noread_q <= '0;
      snoop_en_q <= '0;
      gen_q <= '0;
      addr_q <= '0;
      last_q <= '0;
      launch_q <= '0;
      rbeat_q <= '0;
      out_q <= '0;
      cancel_q <= '0;
      landed_q <= '0;
      closed_q <= '0;
      ovr_q <= '0;
      ovr_phys_q <= '0;
      proc_alloc_q <= EntryW'(ProcFirst);
      scrub_alloc_q <= EntryW'(ScrubFirst);
      rebuild_alloc_q <= EntryW'(RebuildFirst);
      proc_launch_q <= EntryW'(ProcFirst);
      proc_beat_q <= '0;
      scrub_launch_q <= EntryW'(ScrubFirst);
      scrub_beat_q <= '0;
      scrub_run_q <= 1'b0;
      rebuild_launch_q <= EntryW'(RebuildFirst);
    end else begin
      // snooped pushes
      for (int unsigned j = 0; j < 2; j++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if (sn_hit_q[j][e]) begin
            ovr_q[e][sn_beat_q[j][e]] <= 1'b1;
            ovr_phys_q[e][sn_beat_q[j][e]] <= sn_phys_q[j];
          end
        end
      end

      // lookups
      for (int unsigned k = 0; k < NumLookups; k++) begin
        if (lookup[k]) begin
          snoop_en_q[s2_entry_q[k]] <= 1'b1;
          for (int unsigned i = 0; i < Beats; i++) begin
            if (lookup_hit[k][i]) begin
              ovr_q[s2_entry_q[k]][i] <= 1'b1;
              ovr_phys_q[s2_entry_q[k]][i] <= lookup_phys[k][i];
            end
          end
        end
      end

      // R beats and DRAM reads
      if (rq_push) begin
        landed_q[r_entry][r_beat] <= 1'b1;
      end
      if (r_fire && r_current) begin
        rbeat_q[r_entry] <= r_beat + 1'b1;
      end
      if (r_done) begin
        out_q[r_entry][r_gen] <= 1'b0;
        cancel_q[r_entry][r_gen] <= 1'b0;
      end
      if (ar_fire) begin
        out_q[ar_id_q[EntryW-1:0]][ar_id_q[MgrReadIdW-1:EntryW]] <= 1'b1;
        cancel_q[ar_id_q[EntryW-1:0]][ar_id_q[MgrReadIdW-1:EntryW]] <=
            ~busy_q[ar_id_q[EntryW-1:0]] |
            (gen_q[ar_id_q[EntryW-1:0]] != ar_id_q[MgrReadIdW-1:EntryW]) |
            cancel[ar_id_q[EntryW-1:0]];
      end

      // landing reads
      if (l2_read) begin
        closed_q[l2_q.entry][l2_q.beat] <= 1'b1;
      end

      // launch order
      if (proc_tx) begin
        started_q[proc_launch_q] <= 1'b1;
        proc_beat_q <= proc_beat_q + 1'b1;
        if (proc_beat_q == last_q[proc_launch_q]) begin
          proc_beat_q <= '0;
          proc_launch_q <= next_entry(proc_launch_q, ProcFirst, T2ProcEntries);
        end
      end
      if (scrub_start) begin
        scrub_run_q <= 1'b1;
        scrub_beat_q <= T2BeatW'(1);
      end else if (active_i && scrub_run_q) begin
        scrub_beat_q <= scrub_beat_q + 1'b1;
        if (scrub_beat_q == last_q[scrub_launch_q]) begin
          scrub_run_q <= 1'b0;
          scrub_beat_q <= '0;
          scrub_launch_q <= next_entry(scrub_launch_q, ScrubFirst, T2ScrubEntries);
        end
      end
      if (rebuild_start) begin
        rebuild_launch_q <= next_entry(rebuild_launch_q, RebuildFirst, T2RebuildEntries);
      end

      // entries leave at their last launch
      if (free_now) begin
        busy_q[l4_entry_q] <= 1'b0;
        snoop_en_q[l4_entry_q] <= 1'b0;
      end

      // restart: reads with no beat requested are cancelled, and their data is dropped
      if (flush_i) begin
        for (int unsigned e = ProcFirst; e < ScrubFirst; e++) begin
          if (cancel[e]) begin
            busy_q[e] <= 1'b0;
            snoop_en_q[e] <= 1'b0;
            if (out_q[e][gen_q[e]]) begin
              cancel_q[e][gen_q[e]] <= 1'b1;
            end
          end
        end
        proc_alloc_q <= (proc_beat_q != 0) ?
            next_entry(proc_launch_q, ProcFirst, T2ProcEntries) : proc_launch_q;
      end

      // acceptance
      if (proc_accept) begin
        busy_q[proc_alloc_q] <= 1'b1;
        started_q[proc_alloc_q] <= 1'b0;
        noread_q[proc_alloc_q] <= ~open_i;
        snoop_en_q[proc_alloc_q] <= 1'b0;
        gen_q[proc_alloc_q] <= gen_q[proc_alloc_q] + 1'b1;
        addr_q[proc_alloc_q] <= slot.addr[T2WordsLog2-1:0];
        last_q[proc_alloc_q] <= slot.last_beat;
        launch_q[proc_alloc_q] <= now_i + T2StampW'(T2FetchSlots);
        rbeat_q[proc_alloc_q] <= '0;
        landed_q[proc_alloc_q] <= '0;
        closed_q[proc_alloc_q] <= '0;
        ovr_q[proc_alloc_q] <= '0;
        proc_alloc_q <= next_entry(proc_alloc_q, ProcFirst, T2ProcEntries);
      end
      if (fetch_accept) begin
        busy_q[fetch_entry] <= 1'b1;
        started_q[fetch_entry] <= 1'b0;
        noread_q[fetch_entry] <= ~open_i;
        snoop_en_q[fetch_entry] <= 1'b0;
        gen_q[fetch_entry] <= gen_q[fetch_entry] + 1'b1;
        addr_q[fetch_entry] <= fetch.addr[T2WordsLog2-1:0];
        last_q[fetch_entry] <= (fetch.kind == T2ReadRebuild) ? '0 : T2BeatW'(ScrubBlockSlots - 1);
        launch_q[fetch_entry] <= now_i + T2StampW'(T2FetchSlots);
        rbeat_q[fetch_entry] <= '0;
        landed_q[fetch_entry] <= '0;
        closed_q[fetch_entry] <= '0;
        ovr_q[fetch_entry] <= '0;
        if (fetch.kind == T2ReadRebuild) begin
          rebuild_alloc_q <= next_entry(rebuild_alloc_q, RebuildFirst, T2RebuildEntries);
        end else begin
          scrub_alloc_q <= next_entry(scrub_alloc_q, ScrubFirst, T2ScrubEntries);
        end
      end
    end
  end

  // Not every field of the grant or of a response is used here.
  logic unused_inputs;
  assign unused_inputs = ^{slot.group, slot.kind, slot.tx_group, fetch.addr, slot.addr,
                           m_axi_rresp_i[0]};

endmodule
