// Unit testbench of the second tier: four channels in lockstep, each with its own controller.
module tb_t2;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
  import ldr_tb_lpddr5_pkg::*;
  import ldr_t2_model_pkg::*;

  parameter int FrameCycles = 512;
  parameter int T2WordsLog2 = 12;
  parameter int T2FetchSlots = 256;
  parameter int PwbLeaveSlots = 304;
  parameter int WorstCycles = 240;

  localparam int NumSlots = FrameCycles - 1;
  localparam int Words = 2 ** T2WordsLog2;
  localparam int PageWords = 512;  // 4 KiB of 64-bit words
  localparam int BlockSpacing = FrameCycles / 16;
  localparam int T2ScrubBlocks = 3;  // largest count at 512-cycle frames
  localparam int CutSlots = 3;
  localparam int DecodeSlots = 28;  // launch to the write-back push
  localparam int RefreshCycles = 34;  // one all-bank refresh at the test worst case
  localparam int RefreshPeriod = 1872;
  localparam logic [MgrAddrW-1:0] ShareBase = 32'h0001_0800;

  // CLOCK AND RESETS
  logic clk;
  logic [NumChannels-1:0] rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // COMMON STIMULUS
  logic t_active;
  logic [SlotW-1:0] t_slot;
  logic [FrameNumW-1:0] t_frame;
  logic ctl_open;
  logic s_accept;
  t2_read_kind_e s_kind;
  logic [GroupW-1:0] s_group;
  t2_word_addr_t s_addr;
  logic [T2BeatW-1:0] s_last_beat;
  logic s_tx_beat;
  logic [GroupW-1:0] s_tx_group;
  logic f_valid;
  t2_read_kind_e f_kind;
  t2_word_addr_t f_addr;
  logic p_valid;
  t2_word_addr_t p_addr;
  shares_t p_shares;
  logic w_valid;
  t2_word_addr_t w_addr;
  shares_t w_shares;
  logic [NumChannels-1:0][T2StampW-1:0] w_stamp;
  logic w_rebuild;
  logic w_skip;

  // CHANNEL OUTPUTS
  logic [NumChannels-1:0] proc_room;
  logic [NumChannels-1:0][T2StampW-1:0] fetch_stamp;
  logic [NumChannels-1:0] p_ready;
  logic [NumChannels-1:0] w_ready;
  logic [NumChannels-1:0] land_valid;
  logic [NumChannels-1:0] land_void;
  logic [NumChannels-1:0][ShareW-1:0] land_data;
  logic [NumChannels-1:0] filled;
  logic [NumChannels-1:0][7:0] fill_progress;
  logic [NumChannels-1:0] ev_late_share;
  logic [NumChannels-1:0] ev_late_data;
  logic [NumChannels-1:0] ev_stray;
  logic [NumChannels-1:0] ev_late_b;
  logic [NumChannels-1:0] ev_read_error;
  logic [NumChannels-1:0] ev_write_error;
  logic [NumChannels-1:0] ev_push_refused;
  logic [NumChannels-1:0][1:0] ev_wb_lost;
  logic [NumChannels-1:0] aw_valid;
  logic [NumChannels-1:0] aw_ready;

  // A channel after a core reset of its own gets no requests, since its slot map, pushes and
  // scrub restart with it and it rejoins only later.
  logic [NumChannels-1:0] quiet;

  // CONTROLLER SETTINGS
  ctrl_fault_e fault_mode[NumChannels];
  int unsigned fault_percent[NumChannels];
  logic [NumChannels-1:0] stray_mode;
  int unsigned seed;

  // CHANNELS
  for (genvar c = 0; c < NumChannels; c++) begin : gen_ch
    ldr_time_if tbase ();
    ldr_t2ctl_if ctl ();
    ldr_t2slot_if slot ();
    ldr_t2fetch_if fetch ();
    ldr_t2push_if proc_push ();
    ldr_t2push_if wb_push ();
    ldr_t2land_if land ();
    ldr_t2stat_if stat ();

    assign tbase.active = t_active;
    assign tbase.slot = t_slot;
    assign tbase.frame = t_frame;
    assign tbase.frame_edge = t_active && (t_slot == '0);
    assign tbase.running = 1'b1;
    assign tbase.started = 1'b1;
    assign tbase.tx_ctrl = CtrlNone;
    assign tbase.tx_state = '0;
    assign tbase.tx_subframe = '0;

    assign ctl.open = ctl_open;
    assign ctl.holders = ctl_open ? 4'hf : 4'h0;
    assign ctl.pass_tier2 = 1'b0;
    assign ctl.settings = '{fill_watchdog: 8'd64, rebuild_rate: 2'd2, scrub_blocks: 3'(T2ScrubBlocks)};

    assign slot.accept = s_accept && !quiet[c];
    assign slot.kind = s_kind;
    assign slot.group = s_group;
    assign slot.addr = s_addr;
    assign slot.last_beat = s_last_beat;
    assign slot.tx_beat = s_tx_beat && !quiet[c];
    assign slot.tx_group = s_tx_group;
    assign proc_room[c] = slot.proc_room;

    assign fetch.valid = f_valid && !quiet[c];
    assign fetch.kind = f_kind;
    assign fetch.addr = f_addr;
    assign fetch_stamp[c] = fetch.stamp;

    assign proc_push.valid = p_valid && !quiet[c];
    assign proc_push.addr = p_addr;
    assign proc_push.share = p_shares[c];
    assign proc_push.writeback = 1'b0;
    assign proc_push.stamp = '0;
    assign proc_push.rebuild = 1'b0;
    assign proc_push.skip = 1'b0;
    assign p_ready[c] = proc_push.ready;

    assign wb_push.valid = w_valid && !quiet[c];
    assign wb_push.addr = w_addr;
    assign wb_push.share = w_shares[c];
    assign wb_push.writeback = 1'b1;
    assign wb_push.stamp = w_stamp[c];
    assign wb_push.rebuild = w_rebuild;
    assign wb_push.skip = w_skip;
    assign w_ready[c] = wb_push.ready;

    assign land_valid[c] = land.valid;
    assign land_void[c] = land.void_share;
    assign land_data[c] = land.data;

    assign filled[c] = stat.filled;
    assign fill_progress[c] = stat.fill_progress;
    assign ev_late_share[c] = stat.late_share;
    assign ev_late_data[c] = stat.late_data;
    assign ev_stray[c] = stat.stray;
    assign ev_late_b[c] = stat.late_b;
    assign ev_read_error[c] = stat.read_error;
    assign ev_write_error[c] = stat.write_error;
    assign ev_push_refused[c] = stat.push_refused;
    assign ev_wb_lost[c] = stat.wb_lost;

    logic [MgrReadIdW-1:0] awid;
    logic [MgrAddrW-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awlock;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic awvalid;
    logic awready;
    logic [MgrDataW-1:0] wdata;
    logic [MgrStrbW-1:0] wstrb;
    logic wlast;
    logic wvalid;
    logic wready;
    logic [MgrReadIdW-1:0] bid;
    logic [1:0] bresp;
    logic bvalid;
    logic bready;
    logic [MgrReadIdW-1:0] arid;
    logic [MgrAddrW-1:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arlock;
    logic [3:0] arcache;
    logic [2:0] arprot;
    logic arvalid;
    logic arready;
    logic [MgrReadIdW-1:0] rid;
    logic [MgrDataW-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
    logic rready;

    assign aw_valid[c] = awvalid;
    assign aw_ready[c] = awready;

    ldr_t2 #(
        .T2WordsLog2  (T2WordsLog2),
        .MgrAddrW     (MgrAddrW),
        .T2ShareBase  (ShareBase),
        .T2FetchSlots (T2FetchSlots),
        .PwbLeaveSlots(PwbLeaveSlots)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n[c]),
        .flush_i        (flush),
        .tbase          (tbase),
        .ctl            (ctl),
        .slot           (slot),
        .fetch          (fetch),
        .proc_push      (proc_push),
        .wb_push        (wb_push),
        .land           (land),
        .stat           (stat),
        .m_axi_awid_o   (awid),
        .m_axi_awaddr_o (awaddr),
        .m_axi_awlen_o  (awlen),
        .m_axi_awsize_o (awsize),
        .m_axi_awburst_o(awburst),
        .m_axi_awlock_o (awlock),
        .m_axi_awcache_o(awcache),
        .m_axi_awprot_o (awprot),
        .m_axi_awvalid_o(awvalid),
        .m_axi_awready_i(awready),
        .m_axi_wdata_o  (wdata),
        .m_axi_wstrb_o  (wstrb),
        .m_axi_wlast_o  (wlast),
        .m_axi_wvalid_o (wvalid),
        .m_axi_wready_i (wready),
        .m_axi_bid_i    (bid),
        .m_axi_bresp_i  (bresp),
        .m_axi_bvalid_i (bvalid),
        .m_axi_bready_o (bready),
        .m_axi_arid_o   (arid),
        .m_axi_araddr_o (araddr),
        .m_axi_arlen_o  (arlen),
        .m_axi_arsize_o (arsize),
        .m_axi_arburst_o(arburst),
        .m_axi_arlock_o (arlock),
        .m_axi_arcache_o(arcache),
        .m_axi_arprot_o (arprot),
        .m_axi_arvalid_o(arvalid),
        .m_axi_arready_i(arready),
        .m_axi_rid_i    (rid),
        .m_axi_rdata_i  (rdata),
        .m_axi_rresp_i  (rresp),
        .m_axi_rlast_i  (rlast),
        .m_axi_rvalid_i (rvalid),
        .m_axi_rready_o (rready)
    );

    // Every controller serves in its own order and refreshes at its own times.
    ldr_tb_lpddr5 #(
        .Instance     (c),
        .AddrW        (MgrAddrW),
        .IdW          (MgrReadIdW),
        .WordsLog2    (T2WordsLog2),
        .Base         (longint'(ShareBase)),
        .WorstCycles  (WorstCycles),
        .RefreshPeriod(RefreshPeriod),
        .RefreshOffset(300 + 410 * c),
        .RefreshCycles(RefreshCycles),
        .MaxReads     (MgrMaxReads),
        .MaxWrites    (MgrMaxWrites),
        .Interleave   (c % 2 == 0),
        .CommitLate   (c >= 2),
        .IdlePercent  (10 + 20 * c),
        .ReadyPercent (90 - 15 * c)
    ) u_ctrl (
        .clk_i              (clk),
        .rst_ni             (rst_n[c]),
        .seed_i             (seed),
        .fault_i            (fault_mode[c]),
        .fault_percent_i    (fault_percent[c]),
        .stray_after_reset_i(stray_mode[c]),
        .awid_i             (awid),
        .awaddr_i           (awaddr),
        .awlen_i            (awlen),
        .awsize_i           (awsize),
        .awburst_i          (awburst),
        .awlock_i           (awlock),
        .awcache_i          (awcache),
        .awprot_i           (awprot),
        .awvalid_i          (awvalid),
        .awready_o          (awready),
        .wdata_i            (wdata),
        .wstrb_i            (wstrb),
        .wlast_i            (wlast),
        .wvalid_i           (wvalid),
        .wready_o           (wready),
        .bid_o              (bid),
        .bresp_o            (bresp),
        .bvalid_o           (bvalid),
        .bready_i           (bready),
        .arid_i             (arid),
        .araddr_i           (araddr),
        .arlen_i            (arlen),
        .arsize_i           (arsize),
        .arburst_i          (arburst),
        .arlock_i           (arlock),
        .arcache_i          (arcache),
        .arprot_i           (arprot),
        .arvalid_i          (arvalid),
        .arready_o          (arready),
        .rid_o              (rid),
        .rdata_o            (rdata),
        .rresp_o            (rresp),
        .rlast_o            (rlast),
        .rvalid_o           (rvalid),
        .rready_i           (rready)
    );
  end

  // Controller state by channel number, since a generate index must be constant.
  function automatic int ctrl_errors(int c);
    case (c)
      0: return gen_ch[0].u_ctrl.errors;
      1: return gen_ch[1].u_ctrl.errors;
      2: return gen_ch[2].u_ctrl.errors;
      default: return gen_ch[3].u_ctrl.errors;
    endcase
  endfunction

  function automatic logic [ShareW-1:0] ctrl_stored(int c, int w);
    case (c)
      0: return gen_ch[0].u_ctrl.stored(w);
      1: return gen_ch[1].u_ctrl.stored(w);
      2: return gen_ch[2].u_ctrl.stored(w);
      default: return gen_ch[3].u_ctrl.stored(w);
    endcase
  endfunction

  function automatic int ctrl_writes(int c);
    case (c)
      0: return gen_ch[0].u_ctrl.writes.size();
      1: return gen_ch[1].u_ctrl.writes.size();
      2: return gen_ch[2].u_ctrl.writes.size();
      default: return gen_ch[3].u_ctrl.writes.size();
    endcase
  endfunction

  function automatic int ctrl_stray_sent(int c);
    case (c)
      0: return gen_ch[0].u_ctrl.n_stray_sent;
      1: return gen_ch[1].u_ctrl.n_stray_sent;
      2: return gen_ch[2].u_ctrl.n_stray_sent;
      default: return gen_ch[3].u_ctrl.n_stray_sent;
    endcase
  endfunction

  function automatic int ctrl_count(int c, logic [1:0] which);
    int v[4];
    case (c)
      0: v = '{gen_ch[0].u_ctrl.n_reorder, gen_ch[0].u_ctrl.n_refresh, gen_ch[0].u_ctrl.max_reads_seen,
               gen_ch[0].u_ctrl.n_corrupt_beats};
      1: v = '{gen_ch[1].u_ctrl.n_reorder, gen_ch[1].u_ctrl.n_refresh, gen_ch[1].u_ctrl.max_reads_seen,
               gen_ch[1].u_ctrl.n_corrupt_beats};
      2: v = '{gen_ch[2].u_ctrl.n_reorder, gen_ch[2].u_ctrl.n_refresh, gen_ch[2].u_ctrl.max_reads_seen,
               gen_ch[2].u_ctrl.n_corrupt_beats};
      default:
      v = '{gen_ch[3].u_ctrl.n_reorder, gen_ch[3].u_ctrl.n_refresh, gen_ch[3].u_ctrl.max_reads_seen,
            gen_ch[3].u_ctrl.n_corrupt_beats};
    endcase
    return v[which];
  endfunction

  // CHECK STATE
  int slot_count;  // active cycles since the time base started
  bit trace;
  string test_name;
  int errors;
  ldr_t2_model model;
  logic [NumChannels-1:0] live;  // out of reset and compared with the model
  int faulty;  // channel with a faulty controller, -1 for none
  int cycle;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s (slot %0d, cycle %0d)", test_name, msg, slot_count, cycle);
  endtask

  // EVENT COUNTS
  typedef enum int {
    EvLateShare,
    EvLateData,
    EvStray,
    EvLateB,
    EvReadError,
    EvWriteError,
    EvRefused,
    EvWbLost,
    EvCount
  } event_e;

  int events[NumChannels][EvCount];
  localparam string EventNames[EvCount] = '{
      "late shares",
      "late data",
      "stray responses",
      "late B",
      "read errors",
      "write errors",
      "refused pushes",
      "lost write-backs"
  };

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NumChannels; c++) begin
      if (rst_n[c]) begin
        events[c][EvLateShare] <= events[c][EvLateShare] + int'(ev_late_share[c]);
        events[c][EvLateData] <= events[c][EvLateData] + int'(ev_late_data[c]);
        events[c][EvStray] <= events[c][EvStray] + int'(ev_stray[c]);
        events[c][EvLateB] <= events[c][EvLateB] + int'(ev_late_b[c]);
        events[c][EvReadError] <= events[c][EvReadError] + int'(ev_read_error[c]);
        events[c][EvWriteError] <= events[c][EvWriteError] + int'(ev_write_error[c]);
        events[c][EvRefused] <= events[c][EvRefused] + int'(ev_push_refused[c]);
        events[c][EvWbLost] <= events[c][EvWbLost] + int'(ev_wb_lost[c][0]) + int'(ev_wb_lost[c][1]);
      end
    end
  end

  // COVER POINTS
  int cov_void;
  int cov_snoop;
  int cov_forward;
  int cov_dram;
  int cov_refused;
  int cov_late_data;
  int cov_dropped_wb;
  int cov_lost_wb;

  // SCHEDULE
  int frame_base;

  function automatic int position(int s);
    return int'((s + int'(frame_base)) % NumSlots);
  endfunction

  function automatic bit is_t2_scrub(int s);
    int p;
    p = position(s) - BlockSpacing / 2;
    return p >= 0 && (p % (2 * BlockSpacing)) < ScrubBlockSlots &&
        (p / (2 * BlockSpacing)) < T2ScrubBlocks;
  endfunction

  function automatic bit is_t2_scrub_first(int s);
    return is_t2_scrub(s) && ((position(s) - BlockSpacing / 2) % (2 * BlockSpacing)) == 0;
  endfunction

  function automatic bit is_rebuild(int s);
    int p;
    p = position(s);
    return p == 120 || p == 330;
  endfunction

  function automatic bit is_proc_slot(int s);
    int p;
    p = position(s);
    if (p == 0) return 1'b0;
    if (p >= Cmd1First && p < Cmd1First + Cmd1Slots) return 1'b0;
    if (p >= Cmd2First && p < Cmd2First + Cmd2Slots) return 1'b0;
    if ((p + 8) % BlockSpacing < 4) return 1'b0;
    if (is_t2_scrub(s) || is_rebuild(s)) return 1'b0;
    return 1'b1;
  endfunction

  // TRAFFIC PLANS
  typedef struct {
    t2_read_kind_e kind;
    int word;
    int beats;
    int group;
    int earliest;
  } read_plan_t;

  typedef struct {
    int earliest;
    int word;
    shares_t shares;
  } push_plan_t;

  typedef struct {
    t2_read_kind_e kind;
    int word;
    int lookup;
    logic [NumChannels-1:0][T2StampW-1:0] stamp;
    int group;
  } beat_t;

  typedef struct {
    int at;
    int word;
    shares_t shares;
    logic [NumChannels-1:0][T2StampW-1:0] stamp;
    int lookup;
    push_source_e source;
  } wb_plan_t;

  read_plan_t read_plan[$];
  int accepted_at[$];
  int last_push_slot;
  push_plan_t push_plan[$];
  beat_t beats[int];
  wb_plan_t wb_plan[$];
  int last_placed;  // transmit slot of the last beat placed
  bit scrub_on;
  bit rebuild_on;
  int scrub_pointer;
  int rebuild_pointer;
  int wb_extra;  // slots added to every write-back's push time
  bit p_pending;
  push_plan_t p_current;
  logic room_last;
  int flush_at;  // slot of the next restart, -1 for none
  int reads_accepted;
  int beats_checked;

  // Processor landing entries in use, in acceptance order
  typedef struct {
    t2_read_kind_e kind;
    int accepted;
    int first_slot;
    int last_slot;
  } entry_t;

  entry_t entries[$];
  int cancelled_sent[2];  // processor, RMW
  int cancelled_unsent[2];
  int pushes_taken;

  function automatic shares_t make_shares(logic [31:0] base);
    shares_t s;
    for (int c = 0; c < NumChannels; c++) s[c] = base ^ (32'h3c5a_0000 * (c + 1)) ^ c;
    return s;
  endfunction

  function automatic logic [ChanW-1:0] reference_channel();
    for (int c = 0; c < NumChannels; c++) if (live[c] && c != faulty) return ChanW'(c);
    return '0;
  endfunction

  function automatic bit placeable(int s);
    if (!is_proc_slot(s + T2FetchSlots) || beats.exists(s + T2FetchSlots)) return 1'b0;
    if (last_placed >= s + T2FetchSlots) return 1'b0;
    return 1'b1;
  endfunction

  // Beats of a processor read, the first at the far slot and the rest at the next free
  // processor slots.
  task automatic place_read(int s, read_plan_t r);
    beat_t b;
    entry_t e;
    int n;
    b.kind = r.kind;
    b.lookup = s + T2ArToLookup;
    b.stamp = '0;
    b.group = r.group;
    n = s + T2FetchSlots;
    e.kind = r.kind;
    e.accepted = s;
    for (int i = 0; i < r.beats; i++) begin
      while (!is_proc_slot(n) || beats.exists(n)) n++;
      b.word = (r.word + i) % Words;
      beats[n] = b;
      last_placed = n;
      if (i == 0) e.first_slot = n;
      e.last_slot = n;
      n++;
    end
    entries.push_back(e);
    accepted_at.push_back(s);
    if (accepted_at.size() > 8) void'(accepted_at.pop_front());
    reads_accepted++;
  endtask

  // STIMULUS OF ONE SLOT
  // Decided in the cycle before the slot, from the outputs of the last active cycle.
  task automatic drive_slot(int s);
    s_accept <= 1'b0;
    f_valid <= 1'b0;
    w_valid <= 1'b0;
    s_tx_beat <= 1'b0;
    flush <= (flush_at == s);

    // launches are announced ReqToTx slots ahead
    if (beats.exists(s + ReqToTx) &&
        (beats[s+ReqToTx].kind == T2ReadProc || beats[s+ReqToTx].kind == T2ReadRmw)) begin
      s_tx_beat  <= 1'b1;
      s_tx_group <= GroupW'(beats[s+ReqToTx].group);
    end

    // processor or RMW read
    if (read_plan.size() != 0 && read_plan[0].earliest <= s &&
        room_last && placeable(s) && flush_at != s) begin
      read_plan_t r;
      r = read_plan.pop_front();
      s_accept <= 1'b1;
      s_kind <= r.kind;
      s_group <= GroupW'(r.group);
      s_addr <= t2_word_addr_t'(r.word);
      s_last_beat <= T2BeatW'(r.beats - 1);
      place_read(s, r);
    end

    // scrub block or rebuild word
    if (scrub_on && is_t2_scrub_first(s + T2FetchSlots)) begin
      beat_t b;
      f_valid <= 1'b1;
      f_kind <= T2ReadScrub;
      f_addr <= t2_word_addr_t'(scrub_pointer);
      for (int i = 0; i < ScrubBlockSlots; i++) begin
        b.kind = T2ReadScrub;
        b.word = (scrub_pointer + i) % Words;
        b.lookup = s + T2ArToLookup;
        b.stamp = '0;
        b.group = 0;
        beats[s+T2FetchSlots+i] = b;
      end
      scrub_pointer = (scrub_pointer + ScrubBlockSlots) % Words;
    end else if (rebuild_on && is_rebuild(s + T2FetchSlots)) begin
      beat_t b;
      f_valid <= 1'b1;
      f_kind <= T2ReadRebuild;
      f_addr <= t2_word_addr_t'(rebuild_pointer);
      b.kind = T2ReadRebuild;
      b.word = rebuild_pointer;
      b.lookup = s + T2ArToLookup;
      b.stamp = '0;
      b.group = 0;
      beats[s+T2FetchSlots] = b;
      rebuild_pointer = (rebuild_pointer + 1) % Words;
    end

    // processor push, held until taken
    if (!p_pending && push_plan.size() != 0 && push_plan[0].earliest <= s && flush_at != s) begin
      p_current = push_plan.pop_front();
      p_pending = 1'b1;
    end
    p_valid  <= p_pending && flush_at != s;
    p_addr   <= t2_word_addr_t'(p_current.word);
    p_shares <= p_current.shares;

    // write-back
    if (wb_plan.size() != 0 && wb_plan[0].at <= s) begin
      w_valid  <= 1'b1;
      w_addr   <= t2_word_addr_t'(wb_plan[0].word);
      w_shares <= wb_plan[0].shares;
      w_stamp  <= wb_plan[0].stamp;
      w_rebuild <= wb_plan[0].source == SrcRebuild;
      w_skip <= 1'b0;
    end
  endtask

  // CHECKS OF ONE SLOT
  task automatic check_slot(int s);
    logic [ChanW-1:0] ref_c;
    ref_c = reference_channel();

    // room and push ready agree in every fault-free channel
    for (int c = 0; c < NumChannels; c++) begin
      if (live[c] && c != faulty) begin
        if (proc_room[c] != proc_room[ref_c]) fail($sformatf("proc_room differs in channel %0d", c));
        if (p_valid && p_ready[c] != p_ready[ref_c]) fail($sformatf("push ready differs in channel %0d", c));
      end
    end
    room_last = proc_room[ref_c];

    // An entry is freed at the launch of its last beat. The room is checked only where no
    // entry is within 3 slots of its free, so that the check does not depend on the cycle
    // of the free within the launch pipeline.
    begin
      int held_most;
      int held_least;
      while (entries.size() != 0 && entries[0].last_slot < s - 8) void'(entries.pop_front());
      held_most = 0;
      held_least = 0;
      foreach (entries[i]) begin
        if (entries[i].last_slot >= s - 3) held_most++;
        if (entries[i].last_slot > s + 3) held_least++;
      end
      if (held_most < T2ProcEntries && !proc_room[ref_c]) begin
        fail($sformatf("proc_room low with %0d entries held, model %0d free", held_most,
                       T2ProcEntries - held_most));
      end
      if (held_least >= T2ProcEntries && proc_room[ref_c]) begin
        fail($sformatf("proc_room high with all %0d entries held", held_least));
      end
    end

    // fetch stamps
    if (f_valid) begin
      for (int i = 0; i < ScrubBlockSlots; i++) begin
        if (beats.exists(s + T2FetchSlots + i) && beats[s+T2FetchSlots+i].lookup == s + T2ArToLookup &&
            (beats[s+T2FetchSlots+i].kind == T2ReadScrub || beats[s+T2FetchSlots+i].kind == T2ReadRebuild)) begin
          beats[s+T2FetchSlots+i].stamp = fetch_stamp;
        end
      end
    end

    // processor push against the model
    if (p_valid) begin
      bit ready_model;
      ready_model = model.proc_ready(s, p_current.word);
      if (trace) begin
        $display("TRACE slot %0d push word %0d ready %0d model %0d level %0d", s, p_current.word,
                 p_ready[ref_c], ready_model, model.level(1'b0));
      end
      if (p_ready[ref_c] != ready_model) begin
        fail($sformatf("push of word %0d ready %0d, model %0d", p_current.word, p_ready[ref_c],
                       ready_model));
      end
      if (model.push(s, p_current.word, p_current.shares, SrcProc, 0) == PushTaken) begin
        p_pending = 1'b0;
        pushes_taken++;
        last_push_slot = s;
      end else begin
        cov_refused++;
      end
    end

    // write-back against the model
    if (w_valid) begin
      wb_plan_t wb;
      push_result_e result;
      bit ready_model;
      wb = wb_plan.pop_front();
      ready_model = model.room(s, wb.word, 1'b1);
      result = model.push(s, wb.word, wb.shares, wb.source, wb.lookup);
      if (s - wb.lookup < PwbLeaveSlots && w_ready[ref_c] != ready_model) begin
        fail($sformatf("write-back of word %0d ready %0d, model %0d", wb.word, w_ready[ref_c],
                       ready_model));
      end
      if (result == PushDropped) cov_dropped_wb++;
      if (result == PushLost) cov_lost_wb++;
    end

    // landed share
    for (int c = 0; c < NumChannels; c++) begin
      if (!live[c]) continue;
      if (land_valid[c] != beats.exists(s)) begin
        fail($sformatf("channel %0d land valid %0d, expected %0d", c, land_valid[c], beats.exists(s)));
      end
    end
    if (beats.exists(s)) begin
      shares_t expect_shares;
      beat_t b;
      b = beats[s];
      expect_shares = model.share_at(b.word, s - CutSlots);
      case (model.origin(b.word, b.lookup, s - CutSlots))
        FromSnoop: cov_snoop++;
        FromBuffer: cov_forward++;
        FromDram: cov_dram++;
        default: ;
      endcase
      beats_checked++;
      for (int c = 0; c < NumChannels; c++) begin
        if (!live[c] || !land_valid[c]) continue;
        if (c == faulty) begin
          if (land_void[c]) cov_void++;
          if (!land_void[c] && land_data[c] != expect_shares[c] &&
              !(fault_mode[c] inside {CtrlFaultCorrupt, CtrlFaultLostWrite})) begin
            fail($sformatf("faulty channel %0d landed %h for word %0d, expected %h or void", c,
                           land_data[c], b.word, expect_shares[c]));
          end
        end else if (land_void[c] || land_data[c] != expect_shares[c]) begin
          fail($sformatf("channel %0d landed %h void %0d for word %0d (%s read), expected %h", c,
                         land_data[c], land_void[c], b.word, b.kind.name(), expect_shares[c]));
        end
      end

      // the scrub and rebuild write back the decoded share
      if (b.kind == T2ReadScrub || b.kind == T2ReadRebuild) begin
        wb_plan_t wb;
        wb.at = s + DecodeSlots + wb_extra;
        wb.word = b.word;
        wb.shares = make_shares($urandom);
        wb.stamp = b.stamp;
        wb.lookup = b.lookup;
        wb.source = (b.kind == T2ReadScrub) ? SrcScrub : SrcRebuild;
        wb_plan.push_back(wb);
      end
      beats.delete(s);
    end
  endtask

  // RESTART
  // Processor reads with no beat launched are cancelled, and a refused push is withdrawn.
  task automatic restart_flush(int s);
    int cancel[$];
    foreach (beats[n]) begin
      if ((beats[n].kind == T2ReadProc || beats[n].kind == T2ReadRmw) &&
          !launched_read(beats[n].lookup)) begin
        cancel.push_back(n);
      end
    end
    foreach (cancel[i]) beats.delete(cancel[i]);
    for (int i = entries.size() - 1; i >= 0; i--) begin
      if (entries[i].first_slot > s) begin
        bit rmw;
        rmw = entries[i].kind == T2ReadRmw;
        if (entries[i].accepted + T2ArToIssue > s) cancelled_unsent[rmw]++;
        else if (entries[i].accepted + 2 * T2ArToIssue < s) cancelled_sent[rmw]++;
        entries.delete(i);
      end
    end
    p_pending = 1'b0;
    last_placed = s;
  endtask

  int launched_lookup[$];

  function automatic bit launched_read(int lookup);
    foreach (launched_lookup[i]) if (launched_lookup[i] == lookup) return 1'b1;
    return 1'b0;
  endfunction

  // CLOCK PROCESS
  int slack_left;
  bit slack_random;
  bit time_run;

  task automatic idle_next();
    t_active <= 1'b0;
    s_accept <= 1'b0;
    f_valid <= 1'b0;
    p_valid <= 1'b0;
    w_valid <= 1'b0;
    s_tx_beat <= 1'b0;
    flush <= 1'b0;
  endtask

  task automatic active_next();
    t_active <= 1'b1;
    t_slot <= SlotW'(position(slot_count));
    t_frame <= FrameNumW'((slot_count + int'(frame_base)) / NumSlots);
    drive_slot(slot_count);
  endtask

  initial begin
    slot_count = 0;
    slack_left = 0;
    t_active = 1'b0;
    forever begin
      @(posedge clk);
      if (t_active) begin
        if (beats.exists(slot_count) && (beats[slot_count].kind == T2ReadProc ||
            beats[slot_count].kind == T2ReadRmw)) begin
          launched_lookup.push_back(beats[slot_count].lookup);
          if (launched_lookup.size() > 64) void'(launched_lookup.pop_front());
        end
        check_slot(slot_count);
        if (trace && slot_count % 2000 == 0) $display("TRACE slot %0d cycle %0d", slot_count, cycle);
        if (flush_at == slot_count) begin
          restart_flush(slot_count);
          flush_at = -1;
        end
        slot_count++;
      end

      // Slack of 0 to 2 cycles after the last slot of every frame
      if (!time_run) begin
        idle_next();
      end else if (slack_left > 0) begin
        slack_left--;
        idle_next();
      end else if (t_active && position(slot_count) == 0) begin
        int n;
        n = slack_random ? int'($urandom_range(2)) : 1;
        if (n > 0) begin
          slack_left = n - 1;
          idle_next();
        end else begin
          active_next();
        end
      end else begin
        active_next();
      end
    end
  end

  // FILL MONITOR
  // Fill writes start at most once per 64 cycles, and the fill is reported done only when
  // every fill write has its B and the region holds zero shares.
  int fill_last_aw[NumChannels];
  logic [NumChannels-1:0] aw_valid_q;
  logic [NumChannels-1:0] filled_q;
  int fill_done_cycle[NumChannels];
  int fill_aw_count[NumChannels];
  logic [NumChannels-1:0][7:0] progress_q;

  always @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      aw_valid_q[c] <= rst_n[c] && aw_valid[c] && !aw_ready[c];
      filled_q[c] <= rst_n[c] && filled[c];
      progress_q[c] <= fill_progress[c];
      // the pointer may wrap to zero after the last fill write
      if (rst_n[c] && !filled[c] && fill_progress[c] < progress_q[c] &&
          !(progress_q[c] == 8'hff && fill_progress[c] == '0)) begin
        fail($sformatf("channel %0d fill pointer went back from %0d to %0d", c, progress_q[c],
                       fill_progress[c]));
      end
      if (!rst_n[c]) begin
        progress_q[c] <= '0;
        fill_last_aw[c] <= -1000;
        fill_aw_count[c] <= 0;
        if (filled[c]) fail($sformatf("channel %0d filled in reset", c));
      end else if (!filled[c] && !ctl_open) begin
        // pushes go ahead of the fill, so the spacing is checked with tier 2 closed
        if (aw_valid[c] && !aw_valid_q[c]) begin
          if (cycle - fill_last_aw[c] < FillGapCycles) begin
            fail($sformatf("channel %0d fill writes %0d cycles apart", c, cycle - fill_last_aw[c]));
          end
          fill_last_aw[c] <= cycle;
          fill_aw_count[c] <= fill_aw_count[c] + 1;
        end
      end
      if (rst_n[c] && filled[c] && !filled_q[c]) fill_done_cycle[c] <= cycle;
    end
  end

  // A channel filling under traffic also stores the pushes it takes, so only an idle fill
  // leaves every word zero.
  task automatic check_fill(int c, bit idle = 1'b1);
    int bad;
    bad = 0;
    if (ctrl_writes(c) != 0) fail($sformatf("channel %0d filled with writes outstanding", c));
    if (!idle) return;
    for (int w = 0; w < Words; w++) begin
      if (ctrl_stored(c, w) != '0) bad++;
    end
    if (bad != 0 && fault_mode[c] != CtrlFaultLostWrite) begin
      fail($sformatf("channel %0d filled with %0d words not zero", c, bad));
    end
  endtask

  // SEQUENCE HELPERS
  task automatic wait_slots(int n);
    int target;
    target = slot_count + n;
    while (slot_count < target) @(posedge clk);
  endtask

  task automatic wait_frame_start();
    @(posedge clk);
    while (!(t_active && t_slot == '0)) @(posedge clk);
  endtask

  task automatic reset_all();
    time_run = 1'b0;
    rst_n <= '0;
    repeat (8) @(posedge clk);
    model.reset();
    beats.delete();
    entries.delete();
    read_plan.delete();
    push_plan.delete();
    wb_plan.delete();
    p_pending = 1'b0;
    last_placed = 0;
    live = '1;
    quiet <= '0;
    ctl_open <= 1'b0;
    rst_n <= '1;
    time_run = 1'b1;
  endtask

  // Waits for every live channel's fill and opens tier 2 at a frame edge.
  task automatic fill_and_open();
    int limit;
    limit = 0;
    while ((filled & live) != live && limit < 200000) begin
      @(posedge clk);
      limit++;
    end
    if ((filled & live) != live) begin
      fail($sformatf("fill not done after %0d cycles, filled %b", limit, filled));
    end
    for (int c = 0; c < NumChannels; c++) if (live[c]) check_fill(c);
    wait_frame_start();
    ctl_open <= 1'b1;
    wait_slots(4);
  endtask

  function automatic int hot_word(int set_size);
    return int'($urandom_range(set_size - 1));
  endfunction

  task automatic add_read(t2_read_kind_e kind, int word, int count, int earliest);
    read_plan_t r;
    r.kind = kind;
    r.word = word;
    r.beats = count;
    r.group = int'($urandom_range(1));
    r.earliest = earliest;
    read_plan.push_back(r);
  endtask

  task automatic add_push(int word, int earliest);
    push_plan_t p;
    p.word = word;
    p.earliest = earliest;
    p.shares = make_shares($urandom);
    push_plan.push_back(p);
  endtask

  // Random reads and pushes on a hot set of words.
  task automatic random_traffic(int slots, int hot, int read_percent, int push_percent);
    int stop;
    stop = slot_count + slots;
    while (slot_count < stop) begin
      if (read_plan.size() < 2 && $urandom_range(99) < read_percent) begin
        int count;
        int word;
        count = ($urandom_range(3) == 0) ? 1 : int'($urandom_range(1, 16));
        word = hot_word(hot);
        if (word % PageWords + count > PageWords) word = word - count;
        add_read($urandom_range(3) == 0 ? T2ReadRmw : T2ReadProc, word,
                 ($urandom_range(3) == 0) ? 1 : count, slot_count);
      end
      if (push_plan.size() < 2 && $urandom_range(99) < push_percent) begin
        int word;
        int run;
        word = hot_word(hot);
        run = ($urandom_range(2) == 0) ? int'($urandom_range(1, 16)) : 1;
        for (int i = 0; i < run; i++) add_push((word + i) % Words, slot_count);
      end
      wait_slots(1);
    end
  endtask

  task automatic drain();
    int limit;
    limit = slot_count + 4000;
    while ((read_plan.size() != 0 || push_plan.size() != 0 || p_pending) && slot_count < limit) begin
      wait_slots(1);
    end
    if (read_plan.size() != 0 || push_plan.size() != 0 || p_pending) fail("traffic did not drain");
    scrub_on = 1'b0;
    rebuild_on = 1'b0;
    wait_slots(T2FetchSlots + PwbLeaveSlots + 64);
    if (beats.size() != 0) fail($sformatf("%0d beats never launched", beats.size()));
    if (wb_plan.size() != 0) fail($sformatf("%0d write-backs never pushed", wb_plan.size()));
  endtask

  // Events of fault-free channels, the pushes refused and the lost write-backs.
  task automatic check_events();
    for (int c = 0; c < NumChannels; c++) begin
      if (!live[c]) continue;
      if (c != faulty) begin
        for (int e = 0; e < EvRefused; e++) begin
          if (events[c][e] != 0) begin
            fail($sformatf("fault-free channel %0d counted %0d %s", c, events[c][e], EventNames[e]));
          end
        end
      end
      if (events[c][EvRefused] != model.refused) begin
        fail($sformatf("channel %0d refused %0d pushes, model %0d", c, events[c][EvRefused],
                       model.refused));
      end
      if (events[c][EvWbLost] != model.lost[0] + model.lost[1]) begin
        fail($sformatf("channel %0d lost %0d write-backs, model %0d", c, events[c][EvWbLost],
                       model.lost[0] + model.lost[1]));
      end
      if (ctrl_errors(c) != 0) fail($sformatf("controller %0d saw %0d manager errors", c, ctrl_errors(c)));
    end
  endtask

  task automatic clear_events();
    for (int c = 0; c < NumChannels; c++) for (int e = 0; e < EvCount; e++) events[c][e] = 0;
  endtask

  // TEST CASES
  task automatic case_fill();
    reset_all();
    fill_and_open();
    // every word reads back as zero
    for (int i = 0; i < 24; i++) add_read(T2ReadProc, int'($urandom_range(Words / 16 - 1)) * 16, 16, 0);
    scrub_on = 1'b1;
    drain();
  endtask

  // A read of a word in every slot around its write's leave time.
  task automatic case_leave_time();
    reset_all();
    fill_and_open();
    for (int offset = -6; offset <= 6; offset += 3) begin
      int leave;
      int word;
      word = 64 + (offset + 6) * 5;
      add_push(word, slot_count + 2);
      while (push_plan.size() != 0 || p_pending) wait_slots(1);
      leave = last_push_slot + PwbLeaveSlots;
      for (int j = 0; j < 3; j++) begin
        add_read(j == 1 ? T2ReadProc : T2ReadRmw, word, 1, leave - T2ArToLookup + offset + j);
      end
      while (read_plan.size() != 0) wait_slots(1);
    end
    drain();
    if (cov_forward == 0 || cov_dram == 0) fail("reads did not meet both the buffer and the DRAM");
  endtask

  // A push in every slot from before the lookup to after the launch.
  task automatic case_snoop();
    int first_offset;
    reset_all();
    fill_and_open();
    first_offset = -2;
    while (first_offset <= T2FetchSlots + 2) begin
      int start;
      start = slot_count + 8;
      for (int j = 0; j < PwbProcRequests; j++) begin
        int word;
        word = 256 + 5 * ((first_offset + 2 + j) % 512);
        add_read(j % 2 == 0 ? T2ReadRmw : T2ReadProc, word, 1, start + 2 * j);
        add_push(word, start + 2 * j + T2ArToLookup + first_offset + j);
      end
      while (read_plan.size() != 0 || push_plan.size() != 0 || p_pending) wait_slots(1);
      wait_slots(PwbLeaveSlots + 2);
      first_offset += PwbProcRequests;
    end
    drain();
    if (cov_snoop == 0) fail("no snooped push");
  endtask

  task automatic case_fault(ctrl_fault_e mode, int channel);
    reset_all();
    faulty = channel;
    if (mode == CtrlFaultSlowWrites) fault_mode[channel] = mode;
    fill_and_open();
    if (mode == CtrlFaultSlowWrites) begin
      int latest;
      latest = 0;
      for (int c = 0; c < NumChannels; c++) if (c != channel && fill_done_cycle[c] > latest) latest = fill_done_cycle[c];
      if (fill_done_cycle[channel] <= latest) fail("slowed fill did not end last");
      fault_mode[channel] = CtrlFaultNone;
    end else begin
      fault_mode[channel] = mode;
      fault_percent[channel] = 20;
    end
    clear_events();
    scrub_on = 1'b1;
    rebuild_on = 1'b1;
    random_traffic(6000, 512, 30, 30);
    if (mode == CtrlFaultStall) begin
      fault_mode[channel] = CtrlFaultNone;
      wait_slots(4);
      fault_mode[channel] = CtrlFaultStall;
      random_traffic(1500, 512, 30, 30);
    end
    drain();
    fault_mode[channel] = CtrlFaultNone;
    case (mode)
      CtrlFaultLateShare: begin
        if (cov_void == 0) fail("no void share landed");
        if (events[channel][EvLateShare] == 0) fail("no late share counted");
        if (events[channel][EvLateData] == 0) fail("no late data counted");
      end
      CtrlFaultCorrupt: if (ctrl_count(channel, 3) == 0) fail("no share corrupted");
      CtrlFaultErrorResp: begin
        if (events[channel][EvReadError] == 0) fail("no read error counted");
        if (events[channel][EvWriteError] == 0) fail("no write error counted");
      end
      CtrlFaultStall: begin
        if (events[channel][EvLateShare] == 0) fail("no late share counted");
        if (events[channel][EvLateB] == 0) fail("no late B counted");
      end
      default: ;
    endcase
    cov_late_data += events[channel][EvLateData];
  endtask

  // Scattered pushes fill the processor half of the buffer, then aligned runs join.
  task automatic case_pwb_full();
    reset_all();
    fill_and_open();
    for (int i = 0; i < 20; i++) add_push(1000 + 7 * i, slot_count);
    while (push_plan.size() != 0 || p_pending) wait_slots(1);
    for (int i = 0; i < 96 + 32; i++) add_push(2048 + i, slot_count);
    for (int i = 0; i < 8; i++) add_read(T2ReadProc, 2048 + 16 * i, 16, slot_count + 20 * i);
    while (push_plan.size() != 0 || p_pending) wait_slots(1);
    for (int i = 0; i < 8; i++) add_read(T2ReadProc, 2048 + 16 * i, 16, slot_count + 20 * i);
    drain();
    if (model.refused == 0) fail("no push refused");
  endtask

  // Pushes to the words of scrub blocks around their lookups and write-backs, then
  // write-backs pushed too late.
  task automatic case_wb_drop();
    reset_all();
    fill_and_open();
    scrub_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      int lookup;
      int word;
      while (!is_t2_scrub_first(slot_count + 10 + T2FetchSlots)) wait_slots(1);
      lookup = slot_count + 10 + T2ArToLookup;
      word = scrub_pointer;
      for (int i = 0; i < ScrubBlockSlots; i++) begin
        int at;
        if (round < 6) at = lookup + 4 * round + i - 6;
        else at = lookup + T2FetchSlots - T2ArToLookup + DecodeSlots + 4 * (round - 6) + i - 12;
        add_push((word + i) % Words, at);
      end
      while (push_plan.size() != 0 || p_pending) wait_slots(1);
    end

    // late write-backs, lost by age
    wb_extra = PwbLeaveSlots;
    wait_slots(2 * NumSlots);
    scrub_on = 1'b0;
    while (wb_plan.size() != 0) wait_slots(1);
    wb_extra = 0;
    scrub_on = 1'b1;

    // rebuild words with the scrub, every write-back within its reserved room
    rebuild_on = 1'b1;
    wait_slots(3 * NumSlots);
    for (int i = 0; i < 16; i++) add_read(T2ReadProc, 16 * i, 16, 0);
    drain();
    if (cov_dropped_wb == 0) fail("no write-back dropped");
    if (model.lost[0] + model.lost[1] == 0) fail("no write-back lost");
  endtask

  task automatic case_restart();
    reset_all();
    fill_and_open();
    scrub_on = 1'b1;
    random_traffic(2000, 256, 60, 30);
    // restart with reads accepted and DRAM reads out, then traffic from the next slot
    for (int i = 0; i < 6; i++) add_read(T2ReadProc, 16 * i, 16, slot_count);
    wait_slots(T2FetchSlots / 2);
    flush_at = slot_count + (NumSlots - position(slot_count));
    while (flush_at >= 0) wait_slots(1);
    add_push(77, 0);
    add_read(T2ReadProc, 77, 1, 0);
    random_traffic(2000, 256, 60, 30);
    drain();
  endtask

  // Restarts with processor and RMW reads accepted and not launched, some with their DRAM
  // read out and some still waiting for it. The cancelled reads target words holding
  // pushed data, and the reads after the restart go to other words, so old data landing in a
  // reused entry shows as a wrong share.
  task automatic case_restart_cancel();
    reset_all();
    fill_and_open();
    for (int i = 0; i < 64; i++) add_push(1024 + i, slot_count);
    while (push_plan.size() != 0 || p_pending) wait_slots(1);
    wait_slots(PwbLeaveSlots + 8);
    for (int round = 0; round < 4; round++) begin
      int restart_slot;
      int old_word;
      int new_word;
      old_word = 1024 + 16 * round;
      new_word = 2048 + 64 * round;
      restart_slot = slot_count + (NumSlots - position(slot_count));
      if (restart_slot - slot_count < 80) restart_slot += NumSlots;
      flush_at = restart_slot;

      // one burst launched before the restart_slot, cancelled reads after it
      add_read(T2ReadProc, 3072 + 16 * round, 16, restart_slot - T2FetchSlots - 12);
      add_read(T2ReadRmw, old_word, 1, restart_slot - 60);
      add_read(T2ReadProc, old_word + 1, 4, restart_slot - 40);
      add_read(T2ReadProc, old_word + 8, 1, restart_slot - 20);
      add_read(round % 2 == 0 ? T2ReadProc : T2ReadRmw, old_word + 9, 1, restart_slot - 2);
      add_read(round % 2 == 0 ? T2ReadRmw : T2ReadProc, old_word + 10, 1, restart_slot - 1);
      while (flush_at >= 0) wait_slots(1);
      read_plan.delete();

      // every entry again, then a burst
      for (int i = 0; i < T2ProcEntries; i++) begin
        add_read(i % 2 == 0 ? T2ReadProc : T2ReadRmw, new_word + i, 1, 0);
        add_push(new_word + i, slot_count + i);
      end
      add_read(T2ReadProc, new_word + 16, 16, 0);
      while (read_plan.size() != 0) wait_slots(1);
      wait_slots(T2FetchSlots + 40);
    end
    drain();
    foreach (cancelled_sent[k]) begin
      string kind;
      kind = (k == 0) ? "processor" : "RMW";
      if (cancelled_sent[k] == 0) fail($sformatf("no %s read cancelled after its DRAM read", kind));
      if (cancelled_unsent[k] == 0) fail($sformatf("no %s read cancelled before its DRAM read", kind));
    end
  endtask

  // Core reset of one channel with transactions out and a stray response after it.
  task automatic case_core_reset();
    int victim;
    victim = 3;
    reset_all();
    fill_and_open();
    scrub_on = 1'b1;
    random_traffic(1500, 256, 60, 40);
    for (int i = 0; i < 4; i++) add_read(T2ReadProc, 16 * i, 16, slot_count);
    wait_slots(T2FetchSlots / 2);
    stray_mode[victim] = 1'b1;
    live[victim] = 1'b0;
    quiet[victim] <= 1'b1;
    rst_n[victim] <= 1'b0;
    repeat (6) @(posedge clk);
    rst_n[victim] <= 1'b1;
    // an access in the first slot after the reset
    add_push(99, 0);
    add_read(T2ReadRmw, 99, 1, 0);
    repeat (4) @(posedge clk);
    stray_mode[victim] = 1'b0;
    random_traffic(1500, 256, 60, 40);
    drain();
    if (ctrl_stray_sent(victim) == 0) fail("no stray response sent");
    if (events[victim][EvStray] != ctrl_stray_sent(victim)) begin
      fail($sformatf("channel %0d counted %0d stray responses of %0d", victim, events[victim][EvStray],
                     ctrl_stray_sent(victim)));
    end
    // the reset channel fills again
    begin
      int limit;
      limit = 0;
      while (!filled[victim] && limit < 200000) begin
        @(posedge clk);
        limit++;
      end
      if (!filled[victim]) fail("reset channel never filled again");
      else check_fill(victim, 1'b0);
    end
  endtask

  task automatic case_random();
    reset_all();
    fill_and_open();
    scrub_on = 1'b1;
    rebuild_on = 1'b1;
    random_traffic(4000, 128, 40, 40);
    random_traffic(4000, Words, 60, 20);
    random_traffic(3000, 64, 70, 60);
    drain();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    model = new(Words, PwbLeaveSlots);
    errors = 0;
    cycle = 0;
    faulty = -1;
    flush_at = -1;
    cancelled_sent = '{0, 0};
    cancelled_unsent = '{0, 0};
    frame_base = int'($urandom_range(NumSlots - 1));
    slack_random = 1'b1;
    time_run = 1'b0;
    scrub_on = 1'b0;
    rebuild_on = 1'b0;
    scrub_pointer = 0;
    rebuild_pointer = 0;
    last_push_slot = -1;
    wb_extra = 0;
    room_last = 1'b0;
    ctl_open = 1'b0;
    flush = 1'b0;
    stray_mode = '0;
    for (int c = 0; c < NumChannels; c++) begin
      fault_mode[c] = CtrlFaultNone;
      fault_percent[c] = 0;
    end
    clear_events();
    rst_n = '0;
    quiet = '0;

    case (test_name)
      "fill": case_fill();
      "leave_time": case_leave_time();
      "snoop": case_snoop();
      "fault_late": case_fault(CtrlFaultLateShare, 1);
      "fault_corrupt": case_fault(CtrlFaultCorrupt, 2);
      "fault_lost_write": case_fault(CtrlFaultLostWrite, 3);
      "fault_error": case_fault(CtrlFaultErrorResp, 0);
      "fault_stall": case_fault(CtrlFaultStall, 1);
      "fault_slow_fill": case_fault(CtrlFaultSlowWrites, 2);
      "pwb_full": case_pwb_full();
      "wb_drop": case_wb_drop();
      "restart": case_restart();
      "restart_cancel": case_restart_cancel();
      "core_reset": case_core_reset();
      "random": case_random();
      default: fail("unknown test");
    endcase
    check_events();

    $display("COVER %s void %0d snoop %0d forward %0d dram %0d refused %0d late_data %0d dropped_wb %0d lost_wb %0d",
             test_name, cov_void, cov_snoop, cov_forward, cov_dram, cov_refused, cov_late_data,
             cov_dropped_wb, cov_lost_wb);
    $display("INFO %s reads %0d beats %0d pushes %0d refused %0d, controller reorders %0d %0d %0d %0d",
             test_name, reads_accepted, beats_checked, pushes_taken, model.refused,
             ctrl_count(0, 0), ctrl_count(1, 0), ctrl_count(2, 0), ctrl_count(3, 0));
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(2 * 600000);
    $display("ERROR %s: time-out with %0d reads and %0d pushes waiting, room %0d, push held %0d (slot %0d)",
             test_name, read_plan.size(), push_plan.size(), room_last, p_pending, slot_count);
    $display("FAIL %s: time-out", test_name);
    $finish;
  end

endmodule
