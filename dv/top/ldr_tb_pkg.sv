// Four-channel testbench types, stimulus stream, reference model and logs.
`timescale 1ps / 1fs
package ldr_tb_pkg;
  import ldr_pkg::*;

  // TESTBENCH CONSTANTS
  localparam int unsigned TbIdW = 4;
  localparam realtime NominalPeriod = 1.0e6 / 480.0;  // ps
  localparam int unsigned ReadLatencySlots = 31;
  localparam longint NoCycle = 64'h7fff_ffff_ffff_ffff;

  typedef enum int {
    HsAr,
    HsAw,
    HsW
  } hs_kind_e;

  // RANDOM NUMBERS
  // A private xorshift generator keeps stimulus identical across simulators and runs.
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rng_seed(input longint unsigned seed);
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 1;
    repeat (8) void'(rng_next());
  endfunction

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rng_range(input int unsigned low, input int unsigned high);
    return low + int'(rng_next() % longint'(high - low + 1));
  endfunction

  function automatic logic [63:0] rng_word();
    return rng_next();
  endfunction

  // Cycle hash for ready patterns, identical in every channel for one cluster cycle.
  function automatic int unsigned cycle_hash(input longint cycle, input int unsigned salt);
    longint unsigned x;
    x = longint'(cycle) * 64'hd6e8_feb8_6659_fd93 + longint'(salt) * 64'h9e37_79b9;
    x ^= x >> 32;
    x *= 64'hd6e8_feb8_6659_fd93;
    x ^= x >> 29;
    return int'(x % 100);
  endfunction

  // CODE TABLE
  // Index ((k * 2 + p) * 256 + v): channel k, message position p, byte value v.
  logic [7:0] rs_table[2048];
  bit rs_loaded = 1'b0;

  function automatic void rs_load(input string path);
    for (int i = 0; i < 2048; i++) rs_table[i] = 8'hxx;
    $readmemh(path, rs_table);
    for (int i = 0; i < 2048; i++) begin
      if ($isunknown(rs_table[i])) $fatal(1, "code table %s is short at entry %0d", path, i);
    end
    rs_loaded = 1'b1;
  endfunction

  function automatic logic [7:0] rs_symbol(input int k, input logic [7:0] m0, input logic [7:0] m1);
    return rs_table[(k*2+0)*256+int'(m0)] ^ rs_table[(k*2+1)*256+int'(m1)];
  endfunction

  function automatic logic [31:0] enc_share(input int k, input logic [63:0] word);
    logic [31:0] share;
    for (int j = 0; j < 4; j++) begin
      share[8*j+:8] = rs_symbol(k, word[16*j+:8], word[16*j+8+:8]);
    end
    return share;
  endfunction

  // Bounded-distance decode of one codeword by search over all messages. It returns
  // 0 clean, 1 corrected, 2 uncorrectable. Erased positions are ignored in the
  // distance, and one error is corrected only when no position is erased.
  function automatic int decode_codeword(input logic [3:0][7:0] received, input logic [3:0] erase,
                                         output logic [15:0] message);
    int budget;
    int found;
    int erased;
    erased = $countones(erase);
    message = '0;
    if (erased > 2) return 2;
    budget = (erased == 0) ? 1 : 0;
    found = 0;
    for (int d = 0; d <= budget && found == 0; d++) begin
      for (int m = 0; m < 65536; m++) begin
        int distance;
        distance = 0;
        for (int k = 0; k < 4; k++) begin
          if (!erase[k] && rs_symbol(k, m[7:0], m[15:8]) != received[k]) distance++;
        end
        if (distance == d) begin
          found++;
          message = m[15:0];
        end
      end
      if (found > 1) return 2;
      if (found == 1) return d;
    end
    return 2;
  endfunction

  // Word decode from four shares. Returns 0 clean, 1 corrected, 2 uncorrectable.
  function automatic int decode_word(input logic [3:0][31:0] shares, input logic [3:0] erase,
                                     output logic [63:0] word);
    int worst;
    worst = 0;
    word  = '0;
    for (int j = 0; j < 4; j++) begin
      logic [3:0][7:0] received;
      logic [15:0] message;
      int status;
      for (int k = 0; k < 4; k++) received[k] = shares[k][8*j+:8];
      status = decode_codeword(received, erase, message);
      if (status > worst) worst = status;
      word[16*j+:16] = message;
    end
    if (worst == 2) word = '0;
    return worst;
  endfunction

  // STIMULUS
  class ldr_tb_ar_cmd;
    longint issue_cc;
    logic [TbIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    bit illegal;
    string tag;
  endclass

  class ldr_tb_aw_cmd;
    longint issue_cc;
    logic [TbIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [63:0] data[];
    logic [7:0] strb[];
    bit illegal;
    string tag;
  endclass

  // One request stream, replayed into every channel by cluster cycle.
  ldr_tb_ar_cmd ar_stream[$];
  ldr_tb_aw_cmd aw_stream[$];
  int unsigned rready_busy_pct = 0;  // chance of RREADY low in a cluster cycle
  int unsigned bready_busy_pct = 0;
  int unsigned wvalid_gap_pct = 0;
  int unsigned ready_salt = 1;
  bit strict_beats = 1'b0;  // check every beat against the slot plan

  function automatic bit burst_illegal(input logic [AxiAddrW-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
    longint first;
    longint last;
    if (burst != BurstIncr) return 1'b1;
    if (int'(len) + 1 > MaxBurstBeats) return 1'b1;
    first = longint'(addr);
    last  = first + (longint'(len) + 1) * (longint'(1) << size) - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  function automatic ldr_tb_ar_cmd push_read(input longint issue_cc, input logic [TbIdW-1:0] id,
                                             input logic [AxiAddrW-1:0] addr, input int beats,
                                             input logic [1:0] burst = BurstIncr,
                                             input string tag = "");
    ldr_tb_ar_cmd cmd;
    cmd = new();
    cmd.issue_cc = issue_cc;
    cmd.id = id;
    cmd.addr = addr;
    cmd.len = 8'(beats - 1);
    cmd.size = 3'd3;
    cmd.burst = burst;
    cmd.illegal = burst_illegal(addr, cmd.len, cmd.size, burst);
    cmd.tag = tag;
    ar_stream.push_back(cmd);
    return cmd;
  endfunction

  function automatic ldr_tb_aw_cmd push_write(input longint issue_cc, input logic [TbIdW-1:0] id,
                                              input logic [AxiAddrW-1:0] addr, input int beats,
                                              input logic [1:0] burst = BurstIncr,
                                              input string tag = "");
    ldr_tb_aw_cmd cmd;
    cmd = new();
    cmd.issue_cc = issue_cc;
    cmd.id = id;
    cmd.addr = addr;
    cmd.len = 8'(beats - 1);
    cmd.size = 3'd3;
    cmd.burst = burst;
    cmd.illegal = burst_illegal(addr, cmd.len, cmd.size, burst);
    cmd.tag = tag;
    cmd.data = new[beats];
    cmd.strb = new[beats];
    for (int i = 0; i < beats; i++) begin
      cmd.data[i] = rng_word();
      cmd.strb[i] = 8'hff;
    end
    aw_stream.push_back(cmd);
    return cmd;
  endfunction

  // LOGS
  typedef struct {
    longint cc;
    logic [TbIdW-1:0] id;
    logic [63:0] data;
    logic [1:0] resp;
    logic last;
  } r_rec_t;

  typedef struct {
    longint cc;
    logic [TbIdW-1:0] id;
    logic [1:0] resp;
  } b_rec_t;

  typedef struct {
    longint cc;
    hs_kind_e kind;
  } hs_rec_t;

  typedef struct {
    realtime t;
    longint cc;  // cluster cycle of the sampled cycle, -1 while the cluster is in reset
    ctrl_kind_e kind;
    logic [FrameNumW-1:0] frame;
    logic [3:0] state;
    logic [SubframeW-1:0] subframe;
  } mark_rec_t;

  r_rec_t r_log[NumChannels][$];
  b_rec_t b_log[NumChannels][$];
  hs_rec_t hs_log[NumChannels][$];
  mark_rec_t mark_log[NumChannels][$];

  // live channel set for the lockstep checks, and the channels whose cluster must run
  bit [NumChannels-1:0] compared = 4'hf;
  bit [NumChannels-1:0] running = 4'hf;

  // MEASUREMENTS
  int unsigned errors = 0;
  longint latency_count = 0;
  real latency_sum = 0.0;
  real latency_sq_sum = 0.0;
  int latency_min = 1 << 30;
  int latency_max = -1;
  longint beats_checked = 0;
  longint b_checked = 0;
  int unsigned cover_hits[string];

  function automatic void fail(input string msg);
    errors++;
    $display("%t ERROR %s", $realtime, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic void hit(input string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function automatic int unsigned hits(input string name);
    return cover_hits.exists(name) ? cover_hits[name] : 0;
  endfunction

  function automatic void note_latency(input int latency);
    latency_count++;
    latency_sum += real'(latency);
    latency_sq_sum += real'(latency) * real'(latency);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  // REFERENCE MODEL
  // Every write of a word makes a new version, in AXI order. A read beat may return any
  // version from the newest one whose B was sent before the AR handshake up to the
  // newest one whose W beat was accepted before the beat appeared.
  class ldr_tb_version;
    logic [63:0] value;
    longint w_cc;
    ldr_tb_aw_cmd source;
  endclass

  class ldr_tb_model;
    int chan;
    ldr_tb_version history[longint][$];
    longint bvalid_cc[ldr_tb_aw_cmd];

    function new(input int chan_index);
      chan = chan_index;
    endfunction

    function automatic void ensure(input longint word);
      ldr_tb_version initial_version;
      if (history.exists(word)) return;
      initial_version = new();
      initial_version.value = '0;
      initial_version.w_cc = -1;
      initial_version.source = null;
      history[word].push_back(initial_version);
    endfunction

    function automatic void write_beat(input ldr_tb_aw_cmd cmd, input int beat, input longint cc);
      longint word;
      ldr_tb_version previous;
      ldr_tb_version next;
      if (cmd.illegal) return;
      word = (longint'(cmd.addr) >> 3) + beat;
      ensure(word);
      previous = history[word][$];
      next = new();
      next.source = cmd;
      next.w_cc = cc;
      for (int b = 0; b < 8; b++) begin
        next.value[8*b+:8] = cmd.strb[beat][b] ? cmd.data[beat][8*b+:8] : previous.value[8*b+:8];
      end
      history[word].push_back(next);
    endfunction

    function automatic void b_seen(input ldr_tb_aw_cmd cmd, input longint cc);
      if (!bvalid_cc.exists(cmd)) bvalid_cc[cmd] = cc;
    endfunction

    function automatic bit read_ok(input longint word, input longint ar_cc, input longint beat_cc,
                                   input logic [63:0] data, output string allowed);
      int low;
      int high;
      ensure(word);
      low  = 0;
      high = 0;
      for (int v = 1; v < history[word].size(); v++) begin
        ldr_tb_aw_cmd source;
        source = history[word][v].source;
        if (bvalid_cc.exists(source) && bvalid_cc[source] < ar_cc) low = v;
        if (history[word][v].w_cc < beat_cc) high = v;
      end
      if (low == history[word].size() - 1 && low > 0) hit("exact read");
      allowed = "";
      for (int v = low; v <= high; v++) begin
        allowed = {allowed, $sformatf(" %016h", history[word][v].value)};
        if (history[word][v].value == data) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic logic [63:0] newest(input longint word);
      ensure(word);
      return history[word][$].value;
    endfunction
  endclass

  // The four channels share one memory image, so one model is kept per channel only to
  // hold that channel's own handshake times.
  ldr_tb_model models[NumChannels];

  // SCHEDULE MODEL
  function automatic bit is_proc_slot(input int slot, input int frame_cycles);
    int stride;
    stride = frame_cycles / ScrubBlocks;
    if (slot == MarkerSlot) return 1'b0;
    if (slot >= Cmd1First && slot < Cmd1First + Cmd1Slots) return 1'b0;
    if (slot >= Cmd2First && slot < Cmd2First + Cmd2Slots) return 1'b0;
    for (int b = 0; b < ScrubBlocks; b++) begin
      int first;
      first = stride - 8 + b * stride;
      if (slot >= first && slot < first + ScrubBlockSlots) return 1'b0;
    end
    return 1'b1;
  endfunction

  // LOCKSTEP COMPARISON
  // Compares every log entry older than the horizon between the compared channels.
  function automatic void compare_channels(input longint horizon);
    int reference;
    reference = -1;
    for (int c = 0; c < NumChannels; c++) begin
      if (compared[c] && reference < 0) reference = c;
    end
    if (reference < 0) return;
    for (int c = 0; c < NumChannels; c++) begin
      int n_ref;
      int n_cmp;
      if (!compared[c] || c == reference) continue;

      n_ref = 0;
      n_cmp = 0;
      foreach (r_log[reference][i]) if (r_log[reference][i].cc < horizon) n_ref++;
      foreach (r_log[c][i]) if (r_log[c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("channels %0d and %0d gave %0d and %0d R beats", reference, c, n_ref, n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (r_log[reference][i] != r_log[c][i]) begin
            fail($sformatf("R beat %0d differs: ch%0d cc %0d id %0h data %016h resp %0d, ch%0d cc %0d id %0h data %016h resp %0d",
                           i, reference, r_log[reference][i].cc, r_log[reference][i].id,
                           r_log[reference][i].data, r_log[reference][i].resp, c, r_log[c][i].cc,
                           r_log[c][i].id, r_log[c][i].data, r_log[c][i].resp));
            break;
          end
        end
      end

      n_ref = 0;
      n_cmp = 0;
      foreach (b_log[reference][i]) if (b_log[reference][i].cc < horizon) n_ref++;
      foreach (b_log[c][i]) if (b_log[c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("channels %0d and %0d gave %0d and %0d B responses", reference, c, n_ref, n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (b_log[reference][i] != b_log[c][i]) begin
            fail($sformatf("B response %0d differs between channels %0d (cc %0d) and %0d (cc %0d)", i,
                           reference, b_log[reference][i].cc, c, b_log[c][i].cc));
            break;
          end
        end
      end

      n_ref = 0;
      n_cmp = 0;
      foreach (hs_log[reference][i]) if (hs_log[reference][i].cc < horizon) n_ref++;
      foreach (hs_log[c][i]) if (hs_log[c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("channels %0d and %0d took %0d and %0d request handshakes", reference, c, n_ref, n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (hs_log[reference][i] != hs_log[c][i]) begin
            fail($sformatf("handshake %0d differs between channels %0d (cc %0d) and %0d (cc %0d)", i,
                           reference, hs_log[reference][i].cc, c, hs_log[c][i].cc));
            break;
          end
        end
      end
    end
  endfunction

  // FRAME EDGES
  // Spread of the marker times of one frame number over the given channels, in nominal
  // cycles, or -1 when a channel sent no marker with that number.
  function automatic real edge_spread(input bit [NumChannels-1:0] set, input logic [FrameNumW-1:0] frame,
                                      input realtime after);
    realtime low;
    realtime high;
    bit first;
    first = 1'b1;
    low = 0;
    high = 0;
    for (int c = 0; c < NumChannels; c++) begin
      bit found;
      if (!set[c]) continue;
      found = 1'b0;
      foreach (mark_log[c][i]) begin
        if (mark_log[c][i].kind == CtrlMarker && mark_log[c][i].frame == frame && mark_log[c][i].t > after) begin
          if (first || mark_log[c][i].t < low) low = mark_log[c][i].t;
          if (first || mark_log[c][i].t > high) high = mark_log[c][i].t;
          first = 1'b0;
          found = 1'b1;
          break;
        end
      end
      if (!found) return -1.0;
    end
    return (high - low) / NominalPeriod;
  endfunction

endpackage
