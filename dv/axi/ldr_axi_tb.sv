// Unit testbench of the AXI front end with a slot schedule, share, exchange and decoder model.
`timescale 1ns / 1ps

module ldr_axi_tb;
  import ldr_pkg::*;

  localparam int unsigned IdW = 4;
  localparam int unsigned FrameSlots = 511;  // reduced frame of 512 cycles
  localparam int unsigned ScrubStride = 512 / ScrubBlocks;
  localparam int unsigned ResultSlots = ReadLatency - ArToReq - 1;
  localparam longint WatchdogCycles = 400000;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n;
  logic [ChanW-1:0] chan;
  logic active;
  logic started;
  logic flush;
  slot_kind_e ar_kind;
  slot_kind_e req_kind;
  logic [SlotW-1:0] req_slot;

  logic [IdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [IdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [IdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic rd_valid;
  logic [WordAddrW-1:0] rd_addr;
  logic wr_valid;
  logic wr_ready;
  logic [WordAddrW-1:0] wr_addr;
  logic [ShareW-1:0] wr_share;
  logic wr_writeback;

  logic res_valid;
  slot_kind_e res_kind;
  logic [SlotW-1:0] res_tx_slot;
  logic [DataW-1:0] res_data;
  cw_status_e [NumCodewords-1:0] res_status;

  always #5 clk = ~clk;

  ldr_axi_wrap #(
      .IdW(IdW)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .channel_id_i  (chan),
      .active_i      (active),
      .started_i     (started),
      .flush_i       (flush),
      .ar_kind_i     (ar_kind),
      .req_kind_i    (req_kind),
      .req_slot_i    (req_slot),
      .awid_i        (awid),
      .awaddr_i      (awaddr),
      .awlen_i       (awlen),
      .awsize_i      (awsize),
      .awburst_i     (awburst),
      .awvalid_i     (awvalid),
      .awready_o     (awready),
      .wdata_i       (wdata),
      .wstrb_i       (wstrb),
      .wlast_i       (wlast),
      .wvalid_i      (wvalid),
      .wready_o      (wready),
      .bid_o         (bid),
      .bresp_o       (bresp),
      .bvalid_o      (bvalid),
      .bready_i      (bready),
      .arid_i        (arid),
      .araddr_i      (araddr),
      .arlen_i       (arlen),
      .arsize_i      (arsize),
      .arburst_i     (arburst),
      .arvalid_i     (arvalid),
      .arready_o     (arready),
      .rid_o         (rid),
      .rdata_o       (rdata),
      .rresp_o       (rresp),
      .rlast_o       (rlast),
      .rvalid_o      (rvalid),
      .rready_i      (rready),
      .rd_valid_o    (rd_valid),
      .rd_addr_o     (rd_addr),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready),
      .wr_addr_o     (wr_addr),
      .wr_share_o    (wr_share),
      .wr_writeback_o(wr_writeback),
      .res_valid_i   (res_valid),
      .res_kind_i    (res_kind),
      .res_tx_slot_i (res_tx_slot),
      .res_data_i    (res_data),
      .res_status_i  (res_status)
  );

  // INDEPENDENT ENCODER
  logic [7:0] enc_table[NumChannels*2*256];

  function automatic logic [ShareW-1:0] encode(logic [DataW-1:0] word, int k);
    logic [ShareW-1:0] share;
    for (int j = 0; j < NumCodewords; j++) begin
      share[8*j+:8] = enc_table[(k*2+0)*256+int'(word[16*j+:8])] ^
          enc_table[(k*2+1)*256+int'(word[16*j+8+:8])];
    end
    return share;
  endfunction

  function automatic logic [DataW-1:0] strb_mask(logic [StrbW-1:0] strb);
    logic [DataW-1:0] mask;
    for (int b = 0; b < StrbW; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // BURST ARITHMETIC OF THE MODEL
  function automatic logic [AxiAddrW-1:0] model_next(logic [AxiAddrW-1:0] addr, int size);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = (longint'(addr) / bytes) * bytes;
    return AxiAddrW'(aligned + bytes);
  endfunction

  function automatic logic [StrbW-1:0] model_lanes(logic [AxiAddrW-1:0] addr, int size);
    int bytes = 1 << size;
    int lo = int'(addr % 8);
    int hi = ((lo / bytes) * bytes) + bytes;
    logic [StrbW-1:0] lanes = '0;
    for (int b = lo; b < hi; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  function automatic bit model_error(logic [AxiAddrW-1:0] addr, int len, int size, int burst);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned first = (longint'(addr) / bytes) * bytes;
    longint unsigned last;
    if (burst != 1 || len > 15 || size > 3) return 1'b1;
    last = first + (len + 1) * bytes - 1;
    return (first / 4096) != (last / 4096);
  endfunction

  // TRANSACTIONS
  class rd_burst;
    int id;
    logic [AxiAddrW-1:0] addr;
    int len;
    int size;
    int burst;
    bit err;
    int words[];
    longint t_ar;
    int beat;
    bit seen;
  endclass

  class wr_burst;
    int id;
    logic [AxiAddrW-1:0] addr;
    int len;
    int size;
    int burst;
    bit err;
    logic [DataW-1:0] data[];
    logic [StrbW-1:0] strb[];
    logic [1:0] resp;
    int words_left;
  endclass

  class wr_word;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    wr_burst owner;
  endclass

  typedef struct {
    longint t;
    logic [DataW-1:0] value;
    bit poison;
  } version_t;

  typedef struct {
    longint due;
    logic [SlotW-1:0] slot;
    logic [DataW-1:0] data;
    bit poison;
  } pending_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    bit last;
  } w_beat_t;

  // MODEL STATE
  slot_kind_e kind_table[FrameSlots];
  int slot_q;
  int next_slot;
  int slack_left;
  longint cycle;
  longint act;  // active cycles so far
  version_t hist[int][$];
  bit poisoned[int];
  int epoch;  // bumped at every reset, when the share array is zeroed
  pending_t pend[$];
  wr_word wq[int][$];

  rd_burst ar_drive[$];
  rd_burst rd_exp[$];
  wr_burst aw_drive[$];
  w_beat_t w_drive[$];
  wr_burst b_exp[$];

  longint last_r_fire;
  longint first_r_fire;
  int n_reads;
  int n_exact;
  int n_late;
  int n_beats;
  int n_writes;
  int n_pushes;

  // TEST KNOBS
  string test_name;
  int seed;
  int p_rready;  // percent
  int p_bready;
  int p_wr_ready;
  int p_arvalid;
  int p_wvalid;
  int p_stall;  // inactive cycles inside a frame, percent
  bit first_access_pending;
  bit strict_latency;

  function automatic logic [DataW-1:0] init_value(int word);
    if (epoch != 0) return '0;
    return {32'(word) ^ 32'h5A5A_0000, ~32'(word * 32'h9E37_79B9)};
  endfunction

  function automatic version_t current(int word);
    version_t v;
    if (hist.exists(word) && hist[word].size() != 0) return hist[word][$];
    v.t = 0;
    v.value = init_value(word);
    v.poison = poisoned.exists(word);
    return v;
  endfunction

  function automatic void record(int word, logic [DataW-1:0] value, bit poison);
    version_t v;
    if (!hist.exists(word) || hist[word].size() == 0) hist[word].push_back(current(word));
    v.t = act;
    v.value = value;
    v.poison = poison;
    hist[word].push_back(v);
  endfunction

  // SCHEDULE
  function automatic void build_schedule();
    for (int s = 0; s < FrameSlots; s++) begin
      kind_table[s] = SlotProc;
      if (s == 0) kind_table[s] = SlotMarker;
      else if (s >= Cmd1First && s < Cmd1First + Cmd1Slots) kind_table[s] = SlotCmd1;
      else if (s >= Cmd2First && s < Cmd2First + Cmd2Slots) kind_table[s] = SlotCmd2;
      else if ((s % ScrubStride) >= ScrubStride - 8 && (s % ScrubStride) < ScrubStride - 8 + 4)
        kind_table[s] = SlotScrub;
      else if ($urandom_range(99) < 4) kind_table[s] = SlotRebuild;
    end
  endfunction

  // RESET OF THE MODEL
  task automatic model_reset();
    pend.delete();
    wq.delete();
    hist.delete();
    poisoned.delete();
    ar_drive.delete();
    rd_exp.delete();
    aw_drive.delete();
    w_drive.delete();
    b_exp.delete();
    epoch++;
    last_r_fire = -1000;
  endtask

  // SEQUENCE HELPERS
  // Tests queue operations, and one sequencer builds them, to keep the compiled model small.
  localparam int StrbLanes = 0;
  localparam int StrbFull = 1;
  localparam int StrbRandom = 2;

  typedef struct {
    bit write;
    logic [AxiAddrW-1:0] addr;
    int len;
    int size;
    int burst;
    int id;
    int strb_mode;
    int half_beat;
  } op_t;

  op_t op_q[$];

  function automatic void rd(logic [AxiAddrW-1:0] addr, int len, int size, int burst, int id);
    op_q.push_back('{1'b0, addr, len, size, burst, id, StrbLanes, -1});
  endfunction

  function automatic void wr(logic [AxiAddrW-1:0] addr, int len, int size, int burst, int id,
                             int strb_mode, int half_beat = -1);
    op_q.push_back('{1'b1, addr, len, size, burst, id, strb_mode, half_beat});
  endfunction

  always begin
    op_t op;
    @(posedge clk);
    #2;
    while (op_q.size() != 0 && ar_drive.size() + aw_drive.size() < 4) begin
      op = op_q.pop_front();
      if (op.write)
        build_write(op.addr, op.len, op.size, op.burst, op.id, op.strb_mode, op.half_beat);
      else build_read(op.addr, op.len, op.size, op.burst, op.id);
    end
  end

  task automatic build_read(logic [AxiAddrW-1:0] addr, int len, int size, int burst, int id);
    rd_burst r = new();
    logic [AxiAddrW-1:0] a = addr;
    r.id = id;
    r.addr = addr;
    r.len = len;
    r.size = size;
    r.burst = burst;
    r.err = model_error(addr, len, size, burst);
    r.words = new[len + 1];
    for (int i = 0; i <= len; i++) begin
      r.words[i] = int'(a >> 3);
      if (!r.err) a = model_next(a, size);
    end
    ar_drive.push_back(r);
  endtask

  task automatic build_write(logic [AxiAddrW-1:0] addr, int len, int size, int burst, int id,
                             int strb_mode, int half_beat);
    wr_burst w = new();
    logic [AxiAddrW-1:0] a = addr;
    int cur_word = -1;
    logic [DataW-1:0] acc_data;
    logic [StrbW-1:0] acc_strb;
    w.id = id;
    w.addr = addr;
    w.len = len;
    w.size = size;
    w.burst = burst;
    w.err = model_error(addr, len, size, burst);
    w.resp = w.err ? RespSlverr : RespOkay;
    w.data = new[len + 1];
    w.strb = new[len + 1];
    w.words_left = 0;
    for (int i = 0; i <= len; i++) begin
      w.data[i] = {$urandom(), $urandom()};
      w.strb[i] = strb_mode == StrbFull ? 8'hFF : strb_mode == StrbRandom ? 8'($urandom()) :
          model_lanes(a, size);
      if (i == half_beat) w.strb[i] = 8'h0F;
      if (!w.err) begin
        logic [StrbW-1:0] eff = w.strb[i] & model_lanes(a, size);
        if (int'(a >> 3) != cur_word) begin
          if (cur_word >= 0) add_word(w, cur_word, acc_data, acc_strb);
          cur_word = int'(a >> 3);
          acc_strb = '0;
          acc_data = '0;
        end
        acc_data = (acc_data & ~strb_mask(eff)) | (w.data[i] & strb_mask(eff));
        acc_strb |= eff;
        a = model_next(a, size);
      end
      w_drive.push_back('{w.data[i], w.strb[i], i == len});
    end
    if (!w.err) add_word(w, cur_word, acc_data, acc_strb);
    aw_drive.push_back(w);
    b_exp.push_back(w);
    n_writes++;
  endtask

  function automatic void add_word(wr_burst w, int word, logic [DataW-1:0] data,
                                   logic [StrbW-1:0] strb);
    wr_word e;
    if (strb == '0) return;
    if (strb != 8'hFF && current(word).poison) begin
      if (wq.exists(word) && wq[word].size() != 0)
        $fatal(1, "sequence error: RMW of poisoned word %0d behind another write", word);
      w.resp = RespSlverr;  // the RMW read is uncorrectable, so the word is left alone
      return;
    end
    e = new();
    e.data = data;
    e.strb = strb;
    e.owner = w;
    wq[word].push_back(e);
    w.words_left++;
  endfunction

  task automatic wait_idle(int limit);
    int n = 0;
    while (op_q.size() != 0 || ar_drive.size() != 0 || rd_exp.size() != 0 || aw_drive.size() != 0 ||
           w_drive.size() != 0 || b_exp.size() != 0) begin
      @(posedge clk);
      n++;
      if (n > limit)
        $fatal(
            1,
            "%s: traffic did not drain in %0d cycles (ops %0d ar %0d r %0d aw %0d w %0d b %0d)",
            test_name,
            limit,
            op_q.size(),
            ar_drive.size(),
            rd_exp.size(),
            aw_drive.size(),
            w_drive.size(),
            b_exp.size()
        );
    end
    repeat (4) @(posedge clk);
  endtask

  // CYCLE MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired", test_name);
    if (rst_n && active) begin
      monitor_cycle();
      act = act + 1;
    end
  end

  task automatic monitor_cycle();
    // share reads, answered from the array before this slot's pushes
    if (rd_valid) begin
      pending_t p;
      version_t v = current(int'(rd_addr));
      if (req_kind != SlotProc) $fatal(1, "%s: share read outside a processor slot", test_name);
      p.due = act + ResultSlots;
      p.slot = req_slot;
      p.data = v.value;
      p.poison = v.poison;
      pend.push_back(p);
      n_share_reads++;
      last_share_read = act;
    end

    // pushes into the write queue
    if (wr_valid && wr_ready) begin
      int word = int'(wr_addr);
      version_t v = current(word);
      wr_word e;
      logic [DataW-1:0] value;
      if (wr_writeback) $fatal(1, "%s: processor write marked as write-back", test_name);
      if (!wq.exists(word) || wq[word].size() == 0)
        $fatal(1, "%s: unexpected push to word %0h", test_name, word);
      e = wq[word].pop_front();
      value = (v.value & ~strb_mask(e.strb)) | (e.data & strb_mask(e.strb));
      if (wr_share != encode(value, int'(chan)))
        $fatal(
            1,
            "%s: word %0h share %h, expected %h of %h",
            test_name,
            word,
            wr_share,
            encode(
                value, int'(chan)
            ),
            value
        );
      record(word, value, 1'b0);
      e.owner.words_left--;
      n_pushes++;
    end

    // AR
    if (arvalid && arready) begin
      rd_burst r = ar_drive.pop_front();
      r.t_ar = act;
      rd_exp.push_back(r);
      first_access_pending = 1'b0;
    end else if (first_access_pending && arvalid && ar_kind == SlotProc) begin
      $fatal(1, "%s: AR refused in the first processor slot after reset", test_name);
    end

    // R
    if (rvalid) check_r();

    // AW and W
    if (awvalid && awready) void'(aw_drive.pop_front());
    if (wvalid && wready) void'(w_drive.pop_front());

    // B
    if (bvalid && bready) begin
      wr_burst w;
      if (b_exp.size() == 0) $fatal(1, "%s: B with nothing outstanding", test_name);
      w = b_exp.pop_front();
      if (bid != IdW'(w.id) || bresp != w.resp)
        $fatal(
            1,
            "%s: B id %0d resp %0d, expected id %0d resp %0d",
            test_name,
            bid,
            bresp,
            w.id,
            w.resp
        );
      if (w.words_left != 0) $fatal(1, "%s: B before all words were pushed", test_name);
    end
  endtask

  task automatic check_r();
    rd_burst r;
    longint  due;
    if (rd_exp.size() == 0) $fatal(1, "%s: RVALID with nothing outstanding", test_name);
    r = rd_exp[0];
    if (!r.seen) begin
      r.seen = 1'b1;
      due = r.t_ar + ReadLatency;
      if (last_r_fire + 1 > due) due = last_r_fire + 1;
      if (act != due)
        $fatal(
            1,
            "%s: first beat %0d slots after AR, expected %0d",
            test_name,
            act - r.t_ar,
            due - r.t_ar
        );
      n_reads++;
      if (act - r.t_ar == ReadLatency) n_exact++;
      else if (strict_latency) $fatal(1, "%s: first beat held back by R", test_name);
      else n_late++;
    end
    if (rid != IdW'(r.id)) $fatal(1, "%s: RID %0d, expected %0d", test_name, rid, r.id);
    if (rlast != (r.beat == r.len)) $fatal(1, "%s: RLAST wrong at beat %0d", test_name, r.beat);
    if (r.err) begin
      if (rresp != RespSlverr || rdata != '0)
        $fatal(1, "%s: error burst beat resp %0d data %h", test_name, rresp, rdata);
    end else begin
      check_data(r);
    end
    if (rready) begin
      if (n_beats == 0) first_r_fire = act;
      r.beat++;
      n_beats++;
      last_r_fire = act;
      if (rlast) void'(rd_exp.pop_front());
    end
  endtask

  // Any version of the word that was current between the AR and now is a valid answer.
  task automatic check_data(rd_burst r);
    int word = r.words[r.beat];
    bit ok = 1'b0;
    version_t versions[$];
    if (hist.exists(word) && hist[word].size() != 0) versions = hist[word];
    else versions.push_back(current(word));
    for (int i = 0; i < versions.size(); i++) begin
      bit overlaps = (versions[i].t <= act) &&
          ((i == versions.size() - 1) || (versions[i+1].t > r.t_ar));
      if (overlaps) begin
        if (versions[i].poison) ok |= (rresp == RespSlverr) && (rdata == '0);
        else ok |= (rresp == RespOkay) && (rdata == versions[i].value);
      end
    end
    if (!ok)
      $fatal(
          1,
          "%s: word %0h beat %0d data %h resp %0d matches no version",
          test_name,
          word,
          r.beat,
          rdata,
          rresp
      );
  endtask

  // DRIVERS
  always @(negedge clk) begin
    if (rst_n) begin
      drive_time();
      drive_res();
      drive_axi();
    end
  end

  // Slack cycles end every frame, and stall cycles inside a frame stress the slot counting.
  task automatic drive_time();
    int ahead_slot;
    if (slack_left != 0) begin
      slack_left--;
      active = 1'b0;
    end else if ($urandom_range(99) < p_stall) begin
      active = 1'b0;
    end else begin
      active = 1'b1;
      slot_q = next_slot;
      next_slot = (next_slot + 1) % FrameSlots;
      if (next_slot == 0) slack_left = $urandom_range(2);
    end
    // The restart flush takes slot 0, and the cluster is in reset from that slot.
    flush = 1'b0;
    if (active && slot_q == 0 && flush_req) begin
      flush = 1'b1;
      flush_req = 1'b0;
      started = 1'b0;
      model_flush();
    end
    // The schedule flops advance in active cycles only, so between slots they already
    // show the kinds of the next slot.
    ahead_slot = active ? slot_q : next_slot;
    req_kind = kind_table[(ahead_slot+ReqToTx)%FrameSlots];
    ar_kind = kind_table[(ahead_slot+ArToTx)%FrameSlots];
    req_slot = SlotW'((ahead_slot + ReqToTx) % FrameSlots);
    wr_ready = ($urandom_range(99) < p_wr_ready);
  endtask

  task automatic drive_res();
    logic [DataW-1:0] junk = {$urandom(), $urandom()};
    res_status = {NumCodewords{CwClean}};
    if (active && pend.size() != 0 && pend[0].due == act) begin
      pending_t p = pend.pop_front();
      res_valid = 1'b1;
      res_kind = SlotProc;
      res_tx_slot = p.slot;
      res_data = p.poison ? '0 : p.data;
      if (p.poison) res_status[$urandom_range(NumCodewords-1)] = CwUncorr;
      else if ($urandom_range(3) == 0) res_status[$urandom_range(NumCodewords-1)] = CwCorrected;
    end else begin
      // fillers and other kinds, which must be ignored
      res_valid = $urandom_range(1);
      res_kind = slot_kind_e'($urandom_range(5));
      res_tx_slot = SlotW'($urandom());
      res_data = junk;
      if ($urandom_range(7) == 0) res_status[0] = CwUncorr;
    end
    if (pend.size() != 0 && pend[0].due < act) $fatal(1, "%s: responder fell behind", test_name);
  endtask

  task automatic drive_axi();
    // AR
    if (!arvalid || arready_seen) begin
      if (ar_drive.size() != 0 && $urandom_range(99) < p_arvalid) begin
        rd_burst r = ar_drive[0];
        arvalid = 1'b1;
        arid = IdW'(r.id);
        araddr = r.addr;
        arlen = 8'(r.len);
        arsize = 3'(r.size);
        arburst = 2'(r.burst);
      end else begin
        arvalid = 1'b0;
        arid = 'x;
        araddr = 'x;
      end
    end
    // AW
    if (!awvalid || aw_seen) begin
      if (aw_drive.size() != 0) begin
        wr_burst w = aw_drive[0];
        awvalid = 1'b1;
        awid = IdW'(w.id);
        awaddr = w.addr;
        awlen = 8'(w.len);
        awsize = 3'(w.size);
        awburst = 2'(w.burst);
      end else begin
        awvalid = 1'b0;
      end
    end
    // W
    if (!wvalid || w_seen) begin
      if (w_drive.size() != 0 && $urandom_range(99) < p_wvalid) begin
        wvalid = 1'b1;
        wdata  = w_drive[0].data;
        wstrb  = w_drive[0].strb;
        wlast  = w_drive[0].last;
      end else begin
        wvalid = 1'b0;
      end
    end
    rready = ($urandom_range(99) < p_rready);
    bready = ($urandom_range(99) < p_bready);
    arready_seen = 1'b0;
    aw_seen = 1'b0;
    w_seen = 1'b0;
  endtask

  bit arready_seen;
  bit aw_seen;
  bit w_seen;

  // PUSH HOLD
  // A push refused by the write queue must come back unchanged in the next cycle, inactive
  // cycles included. Only the flush may withdraw it.
  bit push_refused;
  logic [WordAddrW-1:0] refused_addr;
  logic [ShareW-1:0] refused_share;
  int n_refused;
  int n_refused_busy;  // refused while other words were waiting too

  always @(posedge clk) begin
    if (!rst_n) begin
      push_refused <= 1'b0;
    end else begin
      if (push_refused && !flush &&
          !(wr_valid && wr_addr == refused_addr && wr_share == refused_share))
        $fatal(
            1,
            "%s: push to word %0h refused, then %s",
            test_name,
            refused_addr,
            wr_valid ? $sformatf(
                "word %0h share %h presented", wr_addr, wr_share
            ) : "withdrawn"
        );
      push_refused  <= wr_valid && !(active && wr_ready);
      refused_addr  <= wr_addr;
      refused_share <= wr_share;
      if (wr_valid && active && !wr_ready) begin
        n_refused++;
        if (words_waiting() > 1) n_refused_busy++;
      end
    end
  end

  function automatic int words_waiting();
    int n = 0;
    foreach (wq[word]) if (wq[word].size() != 0) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n && active) begin
      if (arvalid && arready) arready_seen <= 1'b1;
      if (awvalid && awready) aw_seen <= 1'b1;
      if (wvalid && wready) w_seen <= 1'b1;
    end
  end

  // RESET
  // Reset edges are placed just after a rising edge, so the drivers see them in a known order.
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    started = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    active = 1'b1;
    arready_seen = 1'b0;
    aw_seen = 1'b0;
    w_seen = 1'b0;
    op_q.delete();
    model_reset();
    repeat (cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    #1;
    rst_n = 1'b1;
  endtask

  // RESTART FLUSH
  // Beats and B responses of accepted requests are gone, and the master is in reset. Share
  // reads in flight are still answered, so RMWs past their read can finish.
  bit flush_req;
  int n_flushes;
  int n_share_reads;
  longint last_share_read;
  bit read_in_flight;

  function automatic void model_flush();
    op_q.delete();
    ar_drive.delete();
    rd_exp.delete();
    aw_drive.delete();
    w_drive.delete();
    b_exp.delete();
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arready_seen = 1'b0;
    aw_seen = 1'b0;
    w_seen = 1'b0;
    last_r_fire = -1000;
    read_in_flight = (act - last_share_read) < ResultSlots;
    n_flushes++;
  endfunction

  task automatic flush_at_edge();
    flush_req = 1'b1;
    while (flush_req) @(posedge clk);
  endtask

  // The clusters stay in reset past the pipeline depth, then the first access must be taken
  // in the first cycle after started rises and answered like one after reset.
  task automatic access_after_flush(int word);
    repeat (2 * (ReadLatency + 10)) @(posedge clk);
    rd(AxiAddrW'(word * 8), 1, 3, 1, 11);
    wr(AxiAddrW'(word * 8 + 8), 0, 3, 1, 12, StrbFull);
    rd(AxiAddrW'(word * 8 + 8), 0, 3, 1, 13);
    repeat (10) @(posedge clk);
    #1;
    started = 1'b1;
    first_access_pending = 1'b1;
    wait_idle(4000);
    if (first_access_pending) $fatal(1, "%s: first access after the flush never taken", test_name);
  endtask

  task automatic test_flush();
    int word;
    int reads_before;

    // mid read burst, with writes and more reads behind it
    p_rready = 5;
    rd(22'h1000, 15, 3, 1, 1);
    rd(22'h1100, 7, 3, 1, 2);
    wr(22'h1200, 3, 3, 1, 3, StrbFull);
    rd(22'h1180, 3, 3, 1, 4);
    while (n_beats == 0 || rd_exp.size() == 0) @(posedge clk);
    while (!(active && slot_q == FrameSlots - 20)) @(posedge clk);
    reads_before = n_share_reads;
    rd(22'h1040, 3, 3, 1, 9);
    while (n_share_reads == reads_before) @(posedge clk);
    flush_at_edge();
    if (!read_in_flight) $fatal(1, "%s: no read result was in flight at the flush", test_name);
    p_rready = 100;
    access_after_flush(32'h1300 / 8);

    // mid write burst, half of the beats sent, with the write queue held
    p_wr_ready = 0;
    word = 32'h1400 / 8;
    build_write(22'h1400, 7, 3, 1, 5, StrbFull, -1);
    repeat (4) void'(w_drive.pop_back());
    while (aw_drive.size() != 0 || w_drive.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    flush_at_edge();
    for (int i = 0; i < 8; i++) wq.delete(word + i);
    p_wr_ready = 100;
    access_after_flush(32'h1500 / 8);
    rd(22'h1400, 7, 3, 1, 6);
    wait_idle(4000);

    // RMW whose exchange read is in flight at the edge
    word = 32'h1600 / 8;
    while (!(active && slot_q == FrameSlots - 24)) @(posedge clk);
    reads_before = n_share_reads;
    wr(22'h1603, 0, 0, 1, 7, StrbLanes);
    while (n_share_reads == reads_before) @(posedge clk);
    flush_at_edge();
    if (!wq.exists(word) || wq[word].size() == 0)
      $fatal(1, "%s: RMW finished before the flush, the case is not covered", test_name);
    access_after_flush(32'h1700 / 8);
    if (wq.exists(word) && wq[word].size() != 0)
      $fatal(1, "%s: RMW in flight at the flush was not written", test_name);
    rd(22'h1600, 0, 3, 1, 8);
    wait_idle(4000);
    if (n_flushes != 3) $fatal(1, "%s: %0d flushes taken", test_name, n_flushes);
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(int bursts, int base_word, int span_words, bit with_errors);
    for (int n = 0; n < bursts; n++) begin
      int size = $urandom_range(3);
      int len = $urandom_range(15);
      logic [AxiAddrW-1:0] addr = AxiAddrW'((base_word + $urandom_range(
          span_words - 1
      )) * 8 + $urandom_range(
          7
      ));
      int id = $urandom_range(15);
      int pick = $urandom_range(99);
      if ($urandom_range(3) != 0) len = $urandom_range(3);
      if (with_errors && pick < 4) begin
        rd(AxiAddrW'(12'hFF8), 3, 3, 1, id);  // crosses 4 KiB
      end else if (with_errors && pick < 6) begin
        wr(AxiAddrW'(base_word * 8), 3, 3, $urandom_range(1) ? 0 : 2, id, StrbFull);
      end else if (pick < 50) begin
        if ($urandom_range(9) == 0) addr = AxiAddrW'(24'h3000 + $urandom_range(15) * 8);
        rd(addr, len, size, 1, id);
      end else begin
        wr(addr, len, size, 1, id, $urandom_range(2));
      end
      while (op_q.size() > 4) @(posedge clk);
    end
  endtask

  task automatic poison_words(int first, int count);
    for (int i = 0; i < count; i++) poisoned[first+i] = 1'b1;
  endtask

  // DIRECTED TESTS
  task automatic test_order();
    int id_a, id_b;
    for (int same = 0; same < 2; same++) begin
      id_a = 3;
      id_b = same ? 3 : 9;
      // partial then full
      wr(22'h0100, 0, 0, 1, id_a, StrbLanes);
      wr(22'h0100, 0, 3, 1, id_b, StrbFull);
      // full then partial
      wr(22'h0108, 0, 3, 1, id_a, StrbFull);
      wr(22'h010A, 0, 1, 1, id_b, StrbLanes);
      // partial then partial, overlapping and disjoint bytes
      wr(22'h0110, 0, 2, 1, id_a, StrbLanes);
      wr(22'h0112, 0, 1, 1, id_b, StrbLanes);
      wr(22'h0115, 0, 0, 1, id_a, StrbLanes);
      // three-way chain on one word with a full write in the middle
      wr(22'h0118, 0, 0, 1, id_a, StrbLanes);
      wr(22'h0118, 1, 3, 1, id_b, StrbFull);
      wr(22'h011C, 0, 2, 1, id_a, StrbLanes);
      // narrow bursts that merge into one word, full and partial
      wr(22'h0120, 7, 0, 1, id_b, StrbLanes);
      wr(22'h0129, 2, 1, 1, id_a, StrbLanes);
      wait_idle(4000);
      rd(22'h0100, 5, 3, 1, 1);
      rd(22'h0120, 3, 2, 1, 2);
      wait_idle(4000);
    end
    // the same cases with a slow write queue
    p_wr_ready = 15;
    for (int i = 0; i < 6; i++) begin
      wr(22'h0200, 0, 0, 1, 5, StrbLanes);
      wr(22'h0200, 0, 3, 1, 5, StrbFull);
      wr(22'h0200, 0, 1, 1, 6, StrbLanes);
      wr(22'h0201, 0, 0, 1, 7, StrbLanes);
      rd(22'h0200, 0, 3, 1, 2);
    end
    wait_idle(8000);
    rd(22'h0200, 0, 3, 1, 2);
    wait_idle(4000);
  endtask

  // Every AR and AW payload that matters to the burst rule, against the model.
  task automatic test_rule();
    logic [AxiAddrW-1:0] page;
    bit rule;
    bit model;
    int mismatches = 0;
    int checked = 0;
    page = AxiAddrW'($urandom) & ~AxiAddrW'(12'hFFF);
    for (int offset = 0; offset < 4096; offset++) begin
      for (int len = 0; len < 256; len++) begin
        for (int size = 0; size < 8; size++) begin
          for (int burst = 0; burst < 4; burst++) begin
            rule  = ldr_axi_pkg::burst_error(12'(offset), 8'(len), 3'(size), 2'(burst));
            model = model_error(page | AxiAddrW'(offset), len, size, burst);
            if (rule != model) begin
              if (mismatches < 4) begin
                $display("%s: rule differs at offset %h len %0d size %0d burst %0d", test_name,
                         offset, len, size, burst);
              end
              mismatches++;
            end
            checked++;
          end
        end
      end
    end
    if (mismatches != 0) $fatal(1, "%s: %0d payloads break the burst rule", test_name, mismatches);
    $display("%s: %0d payloads match the model", test_name, checked);
  endtask

  task automatic wait_accepted(int limit);
    int n = 0;
    while (op_q.size() != 0 || ar_drive.size() != 0) begin
      @(posedge clk);
      n++;
      if (n > limit) $fatal(1, "%s: AR not taken in %0d cycles", test_name, limit);
    end
  endtask

  task automatic expect_refused(int cycles);
    while (op_q.size() != 0) @(posedge clk);
    repeat (cycles) @(posedge clk);
    if (ar_drive.size() == 0) $fatal(1, "%s: AR taken without the credits it needs", test_name);
  endtask

  // Every burst waits for room for 16 beats, whatever it needs, with R held back.
  task automatic test_credit();
    // 32 credits in use leave exactly 16, so a 16-beat burst fills the buffer
    p_rready = 0;
    rd(22'h2000, 15, 3, 1, 1);
    rd(22'h2080, 15, 3, 1, 2);
    rd(22'h2100, 15, 3, 1, 3);
    wait_accepted(2000);

    // an error burst needs one credit, but it too waits for 16
    rd(22'h0FF8, 3, 3, 1, 5);
    expect_refused(300);
    p_rready = 100;
    wait_idle(4000);

    // 33 credits in use, so even a single beat waits until one leaves
    p_rready = 0;
    rd(22'h2000, 15, 3, 1, 6);
    rd(22'h2080, 15, 3, 1, 7);
    rd(22'h2100, 0, 3, 1, 8);
    wait_accepted(2000);
    rd(22'h2200, 0, 3, 1, 9);
    expect_refused(300);
    p_rready = 100;
    wait_idle(4000);
    rd(22'h2200, 0, 3, 1, 10);
    wait_idle(2000);
  endtask

  // Back-to-back 8-beat reads with RREADY high. With every slot a processor slot, each AR
  // handshake finds the most credits in use that the read pipeline can hold, and the R
  // buffer must still take the next burst at once, so every active cycle carries a beat.
  task automatic test_stream(int bursts);
    longint span;
    real share;
    for (int s = 0; s < FrameSlots; s++) kind_table[s] = SlotProc;
    strict_latency = 1'b1;
    for (int n = 0; n < bursts; n++) begin
      rd(AxiAddrW'(32'h2000 + (n % 16) * 64), 7, 3, 1, n % 16);
      while (op_q.size() > 4) @(posedge clk);
    end
    wait_idle(4000);
    span  = last_r_fire - first_r_fire + 1;
    share = 100.0 * real'(n_beats) / real'(span);
    $display("%s: R beats in %0.2f%% of %0d active cycles", test_name, share, span);
    if (n_beats != bursts * 8)
      $fatal(1, "%s: %0d beats, expected %0d", test_name, n_beats, bursts * 8);
    if (span != longint'(n_beats))
      $fatal(1, "%s: %0d active cycles without an R beat", test_name, span - longint'(n_beats));
  endtask

  task automatic test_long();
    int lens[5] = '{63, 255, 3, 3, 15};
    int bursts[5] = '{1, 1, 2, 0, 1};
    logic [AxiAddrW-1:0] addrs[5] = '{22'h0400, 22'h0800, 22'h0410, 22'h0418, 22'h0FC0};
    strict_latency = 1'b1;
    for (int i = 0; i < 5; i++) begin
      rd(addrs[i], lens[i], 3, bursts[i], i);
      rd(22'h0400, 7, 3, 1, 15);
      wait_idle(2000);
      wr(addrs[i], lens[i], 3, bursts[i], i, StrbFull);
      rd(22'h0400, 0, 3, 1, 14);
      wait_idle(2000);
    end
    // back to back, and with a narrow size that crosses the boundary
    rd(22'h0FF8, 1, 3, 1, 1);
    rd(22'h0FFE, 1, 1, 1, 2);
    rd(22'h0500, 255, 3, 1, 3);
    rd(22'h0500, 15, 3, 1, 4);
    rd(22'h0500, 0, 4, 1, 5);
    wr(22'h0FF0, 3, 3, 1, 6, StrbFull);
    rd(22'h0500, 15, 0, 1, 7);
    wait_idle(4000);
  endtask

  task automatic test_uncorr();
    poison_words(32'h0600 / 8, 4);
    rd(22'h0600, 3, 3, 1, 1);
    rd(22'h05F0, 5, 3, 1, 2);  // poisoned words in the middle of a burst
    wait_idle(2000);
    wr(22'h0600, 0, 0, 1, 3, StrbLanes);  // RMW fails, word left alone
    wait_idle(2000);
    wr(22'h0608, 1, 1, 1, 4, StrbLanes);  // two beats merged into one RMW
    wait_idle(2000);
    wr(22'h0610, 1, 3, 1, 5, StrbLanes, 1);  // one full word, one failing RMW
    wait_idle(2000);
    rd(22'h0600, 3, 3, 1, 6);
    wait_idle(2000);
    wr(22'h0600, 3, 3, 1, 7, StrbFull);  // full writes heal the words
    wait_idle(2000);
    rd(22'h0600, 3, 3, 1, 8);
    wr(22'h0600, 0, 0, 1, 9, StrbLanes);
    wait_idle(2000);
    rd(22'h0600, 0, 3, 1, 10);
    wait_idle(2000);
  endtask

  // Full and partial writes to many words while the write queue refuses most pushes, so
  // several table entries wait and words turn ready below the one presented.
  task automatic test_wr_backpressure();
    for (int n = 0; n < 300; n++) begin
      int word = 32'h4000 / 8 + $urandom_range(63);
      int id = $urandom_range(15);
      if ($urandom_range(2) == 0) begin
        wr(AxiAddrW'(word * 8 + $urandom_range(7)), 0, 0, 1, id, StrbLanes);
      end else begin
        wr(AxiAddrW'(word * 8), $urandom_range(3), 3, 1, id, StrbFull);
      end
      while (op_q.size() > 4) @(posedge clk);
    end
    wait_idle(60000);
    p_wr_ready = 100;
    for (int i = 0; i < 4; i++) rd(AxiAddrW'(32'h4000 + i * 128), 15, 3, 1, i);
    wait_idle(4000);
    if (n_refused_busy < 100)
      $fatal(1, "%s: only %0d pushes refused with other words waiting", test_name, n_refused_busy);
    $display("%s: %0d pushes refused, %0d with other words waiting", test_name, n_refused,
             n_refused_busy);
  endtask

  task automatic test_random(int bursts);
    poison_words(32'h3000 / 8, 16);
    random_traffic(bursts, 32'h1000 / 8, 48, 1'b1);
    wait_idle(20000);
  endtask

  task automatic test_reset();
    poison_words(32'h3000 / 8, 16);
    for (int round = 0; round < 4; round++) begin
      fork
        random_traffic(60, 32'h1000 / 8, 32, 1'b1);
        repeat (300 + $urandom_range(600)) @(posedge clk);
      join_any
      disable fork;
      apply_reset(1 + $urandom_range(4));
      rd(22'h1000, 3, 3, 1, 1);
      wr(22'h1008, 0, 3, 1, 2, StrbFull);
      if (round % 2 == 1) begin
        // clusters held after reset with requests waiting, which must not be taken
        release_reset();
        repeat (5 + $urandom_range(20)) @(posedge clk);
        #1;
      end
      // an access in the first cycle after reset, or after the clusters start
      started = 1'b1;
      first_access_pending = 1'b1;
      if (round % 2 == 0) release_reset();
      wait_idle(4000);
      if (first_access_pending) $fatal(1, "%s: first access never accepted", test_name);
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "axi_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    begin
      string table_file;
      if (!$value$plusargs("table=%s", table_file)) table_file = "dv/tests/cases/rs_enc_table.hex";
      for (int i = 0; i < NumChannels * 2 * 256; i++) enc_table[i] = 'x;
      $readmemh(table_file, enc_table);
      for (int i = 0; i < NumChannels * 2 * 256; i++)
      if ($isunknown(enc_table[i]))
        $fatal(1, "%s: encode table %s incomplete", test_name, table_file);
    end

    chan = ChanW'(seed % NumChannels);
    p_rready = 100;
    p_bready = 100;
    p_wr_ready = 100;
    p_arvalid = 100;
    p_wvalid = 100;
    p_stall = 0;
    strict_latency = 1'b0;
    first_access_pending = 1'b0;
    n_refused = 0;
    n_refused_busy = 0;
    flush = 1'b0;
    flush_req = 1'b0;
    n_flushes = 0;
    n_share_reads = 0;
    last_share_read = 0;
    read_in_flight = 1'b0;
    cycle = 0;
    act = 0;
    epoch = 0;
    slot_q = $urandom_range(FrameSlots - 1);
    next_slot = (slot_q + 1) % FrameSlots;
    slack_left = 0;
    build_schedule();

    // idle inputs, then reset with the schedule running and the clusters held
    rst_n = 1'b0;
    started = 1'b0;
    active = 1'b1;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    wr_ready = 1'b1;
    res_valid = 1'b0;
    res_kind = SlotProc;
    res_tx_slot = '0;
    res_data = '0;
    res_status = '0;
    req_kind = SlotProc;
    ar_kind = SlotProc;
    req_slot = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    epoch = 0;
    last_r_fire = -1000;
    repeat (20) @(negedge clk);
    started = 1'b1;

    case (test_name)
      "axi_order": begin
        p_stall = 3;
        test_order();
      end
      "axi_long": test_long();
      "axi_rule": test_rule();
      "axi_credit": test_credit();
      "axi_stream": test_stream(200);
      "axi_uncorr": begin
        p_rready = 70;
        test_uncorr();
      end
      "axi_random": begin
        p_rready = 60;
        p_bready = 60;
        p_wr_ready = 70;
        p_arvalid = 80;
        p_wvalid = 80;
        p_stall = 3;
        test_random(1500);
      end
      "axi_flush": test_flush();
      "axi_wr_backpressure": begin
        p_bready = 80;
        p_wr_ready = 10;
        p_stall = 5;
        test_wr_backpressure();
      end
      "axi_reset": begin
        p_rready   = 80;
        p_bready   = 80;
        p_wr_ready = 80;
        test_reset();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // The rule sweep drives no traffic.
    if (test_name != "axi_rule") begin
      if (n_reads == 0 || n_exact == 0) $fatal(1, "%s: no read was measured", test_name);
      $display(
          "%s: channel %0d, %0d reads (%0d at %0d slots, %0d held by RREADY), %0d beats, %0d writes, %0d pushes, %0d cycles",
          test_name, chan, n_reads, n_exact, ReadLatency, n_late, n_beats, n_writes, n_pushes,
          cycle);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
