// Four-channel testbench types, stimulus stream, reference model and logs.
`timescale 1ps / 1fs
package ldr_tb_pkg;
  import ldr_pkg::*;

  // TESTBENCH CONSTANTS
  localparam int unsigned TbIdW = 4;
  localparam realtime NominalPeriod = 1.0e6 / 480.0;  // ps
  localparam int unsigned ReadLatencySlots = 32;
  localparam longint NoCycle = 64'h7fff_ffff_ffff_ffff;
  localparam int unsigned TbMaxGroups = 3;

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
    int group;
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
    int group;
  endclass

  // One request stream, replayed into every channel by cluster cycle.
  ldr_tb_ar_cmd ar_stream[$];
  ldr_tb_aw_cmd aw_stream[$];
  int unsigned rready_busy_pct = 0;  // chance of RREADY low in a cluster cycle
  int unsigned bready_busy_pct = 0;
  int unsigned wvalid_gap_pct = 0;
  int unsigned ready_salt = 1;
  bit strict_beats = 1'b0;  // check every beat against the slot plan

  // PROCESSING GROUPS
  // Group 0 replays ar_stream and aw_stream, the other groups their own streams. One
  // channel's copy of one group can be given a stream of its own, as a faulty channel
  // that issues different requests.
  int unsigned tb_groups = 1;  // Groups of the build
  ldr_tb_ar_cmd group_ar_stream[TbMaxGroups][$];
  ldr_tb_aw_cmd group_aw_stream[TbMaxGroups][$];
  ldr_tb_ar_cmd odd_ar_stream[$];
  ldr_tb_aw_cmd odd_aw_stream[$];
  int odd_chan = -1;
  int odd_group = -1;
  bit [NumChannels-1:0] unchecked = '0;  // channels whose AXI responses are not checked
  longint rready_low_until[TbMaxGroups] = '{default: -1};  // RREADY low before this cluster cycle
  bit group_done[NumChannels][TbMaxGroups];  // BFM has nothing outstanding
  longint resume_cc[NumChannels];  // first cluster cycle after the last hold
  longint next_free_cc[NumChannels];  // first transmit slot not promised to a burst
  int group_latency_min[TbMaxGroups] = '{default: 1 << 30};
  int group_latency_max[TbMaxGroups] = '{default: -1};
  longint group_latency_count[TbMaxGroups] = '{default: 0};

  function automatic bit odd_copy(input int chan, input int group);
    return chan == odd_chan && group == odd_group;
  endfunction

  function automatic int ar_count(input int chan, input int group);
    if (odd_copy(chan, group)) return odd_ar_stream.size();
    return group == 0 ? ar_stream.size() : group_ar_stream[group].size();
  endfunction

  function automatic ldr_tb_ar_cmd ar_at(input int chan, input int group, input int index);
    if (odd_copy(chan, group)) return odd_ar_stream[index];
    return group == 0 ? ar_stream[index] : group_ar_stream[group][index];
  endfunction

  function automatic int aw_count(input int chan, input int group);
    if (odd_copy(chan, group)) return odd_aw_stream.size();
    return group == 0 ? aw_stream.size() : group_aw_stream[group].size();
  endfunction

  function automatic ldr_tb_aw_cmd aw_at(input int chan, input int group, input int index);
    if (odd_copy(chan, group)) return odd_aw_stream[index];
    return group == 0 ? aw_stream[index] : group_aw_stream[group][index];
  endfunction

  // The last byte is counted from the start aligned to the transfer size, as for any
  // INCR burst with an unaligned first beat.
  function automatic bit burst_illegal(input logic [AxiAddrW-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
    longint first;
    longint last;
    if (burst != BurstIncr) return 1'b1;
    if (int'(len) + 1 > MaxBurstBeats) return 1'b1;
    first = longint'(addr);
    last  = ((first >> size) << size) + (longint'(len) + 1) * (longint'(1) << size) - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  // Byte address of beat i of an INCR burst.
  function automatic longint beat_addr(input logic [AxiAddrW-1:0] addr, input logic [2:0] size, input int beat);
    if (beat == 0) return longint'(addr);
    return ((longint'(addr) >> size) << size) + longint'(beat) * (longint'(1) << size);
  endfunction

  // Byte lanes that beat i of an INCR burst may drive.
  function automatic logic [7:0] beat_lanes(input logic [AxiAddrW-1:0] addr, input logic [2:0] size, input int beat);
    longint first;
    longint last;
    logic [7:0] lanes;
    first = beat_addr(addr, size, beat);
    last = ((first >> size) << size) + (longint'(1) << size) - 1;
    lanes = '0;
    for (longint b = first; b <= last; b++) lanes[b%8] = 1'b1;
    return lanes;
  endfunction

  function automatic ldr_tb_ar_cmd push_read(input longint issue_cc, input logic [TbIdW-1:0] id,
                                             input logic [AxiAddrW-1:0] addr, input int beats,
                                             input logic [1:0] burst = BurstIncr,
                                             input string tag = "", input int group = 0);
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
    cmd.group = group;
    if (group == 0) ar_stream.push_back(cmd);
    else group_ar_stream[group].push_back(cmd);
    return cmd;
  endfunction

  function automatic ldr_tb_aw_cmd push_write(input longint issue_cc, input logic [TbIdW-1:0] id,
                                              input logic [AxiAddrW-1:0] addr, input int beats,
                                              input logic [1:0] burst = BurstIncr,
                                              input string tag = "", input int group = 0);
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
    cmd.group = group;
    cmd.data = new[beats];
    cmd.strb = new[beats];
    for (int i = 0; i < beats; i++) begin
      cmd.data[i] = rng_word();
      cmd.strb[i] = 8'hff;
    end
    if (group == 0) aw_stream.push_back(cmd);
    else group_aw_stream[group].push_back(cmd);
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
  r_rec_t group_r_log[TbMaxGroups][NumChannels][$];  // groups 1 and 2, group 0 in r_log
  b_rec_t group_b_log[TbMaxGroups][NumChannels][$];
  hs_rec_t group_hs_log[TbMaxGroups][NumChannels][$];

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
  int unsigned error_limit = 20;

  function automatic void fail(input string msg);
    errors++;
    $display("%t ERROR %s", $realtime, msg);
    if (errors >= error_limit) $fatal(1, "too many errors");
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
  //
  // With several groups the order of two groups' writes to one word is fixed by the
  // arbiter, so each version also keeps its own bytes. A write of one group precedes a
  // write of another group only when its B was sent before the other's last W beat into
  // the word, and a read may return the word after any set of writes that is closed under
  // that order, holds every write whose B came before the AR handshake and no write whose
  // W beat came after the beat, applied in an order that keeps the precedences.
  class ldr_tb_version;
    logic [63:0] value;
    logic [63:0] data;  // bytes of this write alone
    logic [7:0] strb;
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
      initial_version.data = '0;
      initial_version.strb = 8'hff;
      initial_version.w_cc = -1;
      initial_version.source = null;
      history[word].push_back(initial_version);
    endfunction

    function automatic void write_beat(input ldr_tb_aw_cmd cmd, input int beat, input longint cc);
      longint word;
      ldr_tb_version previous;
      ldr_tb_version next;
      if (cmd.illegal) return;
      word = beat_addr(cmd.addr, cmd.size, beat) >> 3;
      ensure(word);
      previous = history[word][$];

      // another group's write may lie between two beats of a burst into one word
      if (tb_groups > 1) begin
        for (int v = history[word].size() - 1; v >= 1 && v >= history[word].size() - 8; v--) begin
          if (history[word][v].source == cmd) previous = history[word][v];
        end
      end
      if (previous.source == cmd) begin
        for (int b = 0; b < 8; b++) if (cmd.strb[beat][b]) previous.data[8*b+:8] = cmd.data[beat][8*b+:8];
        previous.strb |= cmd.strb[beat];
        for (int b = 0; b < 8; b++) if (cmd.strb[beat][b]) previous.value[8*b+:8] = cmd.data[beat][8*b+:8];
        previous.w_cc = cc;
        return;
      end
      next = new();
      next.source = cmd;
      next.w_cc = cc;
      next.data = cmd.data[beat];
      next.strb = cmd.strb[beat];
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
      if (tb_groups > 1) return read_ok_groups(word, ar_cc, beat_cc, data, allowed);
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

    // Version a precedes version b, a being the earlier one in this channel's W order
    // when earlier is set.
    function automatic bit precedes(input ldr_tb_version a, input ldr_tb_version b, input bit earlier);
      if (a.source == null) return 1'b1;
      if (b.source == null) return 1'b0;
      if (a.source.group == b.source.group) return earlier;
      return bvalid_cc.exists(a.source) && bvalid_cc[a.source] < b.w_cc;
    endfunction

    function automatic logic [63:0] apply(input logic [63:0] value, input ldr_tb_version version);
      for (int b = 0; b < 8; b++) if (version.strb[b]) value[8*b+:8] = version.data[8*b+:8];
      return value;
    endfunction

    function automatic bit read_ok_groups(input longint word, input longint ar_cc, input longint beat_cc,
                                          input logic [63:0] data, output string allowed);
      ldr_tb_version window[$];
      longint unsigned pred[$];
      longint unsigned must;
      longint unsigned cannot;
      longint unsigned full;
      longint unsigned stack_set[$];
      logic [63:0] stack_value[$];
      bit visited[string];
      bit values[logic [63:0]];
      int base;
      int n;
      int states;
      n = history[word].size();

      // Start from the newest full write that was answered before the AR and is ordered
      // against every other write of the word. Only direct precedences are checked, so a
      // start may be missed but is never wrongly taken.
      base = 0;
      for (int b = n - 1; b >= 1 && base == 0; b--) begin
        bit ordered;
        ldr_tb_aw_cmd source;
        source = history[word][b].source;
        if (history[word][b].strb != 8'hff || !bvalid_cc.exists(source) || bvalid_cc[source] >= ar_cc) continue;
        ordered = 1'b1;
        for (int j = 0; j < n && ordered; j++) begin
          if (j < b && !precedes(history[word][j], history[word][b], 1'b1)) ordered = 1'b0;
          if (j > b && !precedes(history[word][b], history[word][j], 1'b1)) ordered = 1'b0;
        end
        if (ordered) base = b;
      end
      for (int v = base + 1; v < n; v++) window.push_back(history[word][v]);
      if (window.size() > 40) begin
        fail($sformatf("ch%0d model: %0d unordered writes of word %0h", chan, window.size(), word));
        allowed = " (none)";
        return 1'b0;
      end

      must = 0;
      cannot = 0;
      foreach (window[i]) begin
        longint unsigned mask;
        mask = 0;
        foreach (window[k]) if (k != i && precedes(window[k], window[i], k < i)) mask |= longint'(1) << k;
        pred.push_back(mask);
        if (bvalid_cc.exists(window[i].source) && bvalid_cc[window[i].source] < ar_cc) must |= longint'(1) << i;
        if (window[i].w_cc >= beat_cc) cannot |= longint'(1) << i;
      end

      full = (longint'(1) << window.size()) - 1;
      stack_set.push_back(0);
      stack_value.push_back(base == 0 ? history[word][0].value : history[word][base].data);
      states = 0;
      while (stack_set.size() != 0) begin
        longint unsigned set;
        logic [63:0] value;
        string key;
        set = stack_set.pop_back();
        value = stack_value.pop_back();
        key = $sformatf("%0h:%0h", set, value);
        if (visited.exists(key)) continue;
        visited[key] = 1'b1;
        if (++states > 20000) begin
          fail($sformatf("ch%0d model: too many orders of word %0h", chan, word));
          break;
        end
        if ((must & ~set) == 0) values[value] = 1'b1;
        foreach (window[i]) begin
          longint unsigned bit_i;
          bit_i = longint'(1) << i;
          if ((set & bit_i) != 0 || (cannot & bit_i) != 0 || (pred[i] & ~set) != 0) continue;
          stack_set.push_back(set | bit_i);
          stack_value.push_back(apply(value, window[i]));
        end
      end
      if (values.size() == 1 && must == full && window.size() > 0) hit("exact read");
      allowed = "";
      foreach (values[v]) allowed = {allowed, $sformatf(" %016h", v)};
      return values.exists(data);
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
    for (int g = 1; g < int'(tb_groups); g++) compare_group(g, reference, horizon);
  endfunction

  // R, B and request handshakes of one group beyond group 0, between the reference
  // and every other compared channel.
  function automatic void compare_group(input int g, input int reference, input longint horizon);
    for (int c = 0; c < NumChannels; c++) begin
      int n_ref;
      int n_cmp;
      if (!compared[c] || c == reference) continue;

      n_ref = 0;
      n_cmp = 0;
      foreach (group_r_log[g][reference][i]) if (group_r_log[g][reference][i].cc < horizon) n_ref++;
      foreach (group_r_log[g][c][i]) if (group_r_log[g][c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("group %0d: channels %0d and %0d gave %0d and %0d R beats", g, reference, c, n_ref, n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (group_r_log[g][reference][i] != group_r_log[g][c][i]) begin
            fail($sformatf("group %0d R beat %0d differs: ch%0d cc %0d id %0h data %016h resp %0d, ch%0d cc %0d id %0h data %016h resp %0d",
                           g, i, reference, group_r_log[g][reference][i].cc, group_r_log[g][reference][i].id,
                           group_r_log[g][reference][i].data, group_r_log[g][reference][i].resp, c,
                           group_r_log[g][c][i].cc, group_r_log[g][c][i].id, group_r_log[g][c][i].data,
                           group_r_log[g][c][i].resp));
            break;
          end
        end
      end

      n_ref = 0;
      n_cmp = 0;
      foreach (group_b_log[g][reference][i]) if (group_b_log[g][reference][i].cc < horizon) n_ref++;
      foreach (group_b_log[g][c][i]) if (group_b_log[g][c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("group %0d: channels %0d and %0d gave %0d and %0d B responses", g, reference, c, n_ref, n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (group_b_log[g][reference][i] != group_b_log[g][c][i]) begin
            fail($sformatf("group %0d B response %0d differs between channels %0d (cc %0d) and %0d (cc %0d)", g, i,
                           reference, group_b_log[g][reference][i].cc, c, group_b_log[g][c][i].cc));
            break;
          end
        end
      end

      n_ref = 0;
      n_cmp = 0;
      foreach (group_hs_log[g][reference][i]) if (group_hs_log[g][reference][i].cc < horizon) n_ref++;
      foreach (group_hs_log[g][c][i]) if (group_hs_log[g][c][i].cc < horizon) n_cmp++;
      if (n_ref != n_cmp) begin
        fail($sformatf("group %0d: channels %0d and %0d took %0d and %0d request handshakes", g, reference, c, n_ref,
                       n_cmp));
      end else begin
        for (int i = 0; i < n_ref; i++) begin
          if (group_hs_log[g][reference][i] != group_hs_log[g][c][i]) begin
            fail($sformatf("group %0d handshake %0d differs between channels %0d (cc %0d) and %0d (cc %0d)", g, i,
                           reference, group_hs_log[g][reference][i].cc, c, group_hs_log[g][c][i].cc));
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

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] ApbId = 12'h000;
  localparam logic [31:0] ApbIdValue = 32'h4c44_5243;
  localparam logic [ApbAddrW-1:0] ApbAccuse = 12'h04c;
  localparam logic [ApbAddrW-1:0] ApbIrqSourceEnable = 12'h054;  // eight requests per source
  localparam logic [ApbAddrW-1:0] ApbCmd = 12'h080;
  localparam logic [ApbAddrW-1:0] ApbIrqStatus = 12'h0c0;
  localparam logic [ApbAddrW-1:0] ApbIrqEnable = 12'h0c4;
  localparam logic [ApbAddrW-1:0] ApbFaultStatus = 12'h100;
  localparam int unsigned ApbWaitStates = 2;

  // EXCHANGE STIMULUS
  typedef struct {
    longint issue_cc;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
    bit write;
    int tag;
  } apb_req_t;

  // PSTRB and PPROT of an access, by tag. A tag without an entry uses the defaults of
  // apb_read and apb_write, so requests queued directly keep their old form.
  typedef struct {
    logic [3:0] strb;
    logic [2:0] prot;
  } apb_attr_t;

  apb_attr_t apb_attr[int];

  typedef struct {
    longint cc;
    logic [ApbDataW-1:0] data;
    bit slverr;
    bit dropped;  // cut short by a cluster reset
    int tag;
  } apb_rsp_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] keep;
    bit last;
  } axis_word_t;

  typedef struct {
    longint cc;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] keep;
    bit last;
    logic [ChanW-1:0] tid;
  } axis_rec_t;

  typedef struct {
    longint cc;
    bit ready;
  } ready_rec_t;

  typedef struct {
    longint cc;
    logic [IrqW-1:0] value;
    bit irq;
  } irq_rec_t;

  typedef struct {
    longint cc;  // cluster cycle of slot 0
    longint frame;  // unwrapped frame number
  } frame_rec_t;

  apb_req_t apb_queue[NumChannels][$];
  longint apb_last_cc = -1;  // PREADY cycle of the last lockstep access
  apb_rsp_t apb_done[NumChannels][$];
  bit apb_drop_ok = 1'b0;  // a dropped access is expected, for example at a restart

  axis_word_t s_axis_queue[NumChannels][$];
  int unsigned s_axis_gap_pct = 30;
  longint unsigned s_axis_rng[NumChannels] = '{default: 64'h1234_5678_9abc_def1};
  int unsigned m_axis_stall_pct = 0;
  int unsigned m_axis_salt = 11;

  typedef axis_rec_t axis_queue_t[$];

  axis_rec_t s_in_log[NumChannels][$];  // words accepted on s_axis
  ready_rec_t s_ready_log[NumChannels][$];  // s_axis_tready of every running cluster cycle
  axis_rec_t m_log[NumChannels][$];  // words delivered on m_axis
  irq_rec_t irq_log[NumChannels][$];  // irq_agreed_o and irq_o, on change
  irq_rec_t irq_req_log[NumChannels][$];  // irq_req_i as driven, on change
  frame_rec_t frame_log[NumChannels][$];  // slot 0 of every frame seen by a running cluster

  function automatic void s_axis_seed(input int chan, input longint unsigned value);
    s_axis_rng[chan] = value ^ 64'h2545_f491_4f6c_dd1d;
    if (s_axis_rng[chan] == 0) s_axis_rng[chan] = 1;
  endfunction

  function automatic int unsigned s_axis_draw(input int chan);
    s_axis_rng[chan] ^= s_axis_rng[chan] << 13;
    s_axis_rng[chan] ^= s_axis_rng[chan] >> 7;
    s_axis_rng[chan] ^= s_axis_rng[chan] << 17;
    return int'(s_axis_rng[chan] % 100);
  endfunction


  // LINE SCRAMBLER
  // Data payloads on the line are XORed with key word K(slot mod 256) of the m-bits_of_key
  // b(n+32) = b(n+22) ^ b(n+2) ^ b(n+1) ^ b(n), seeded with 0x9E3779B9.
  localparam logic [PayloadW-1:0] KeySeed = 32'h9E37_79B9;

  function automatic logic [PayloadW-1:0] key_word(input int slot);
    bit bits_of_key[$];
    logic [PayloadW-1:0] word;
    for (int n = 0; n < 32; n++) bits_of_key.push_back(KeySeed[31-n]);
    for (int n = 0; n < 32 * (slot % 256); n++) begin
      bits_of_key.push_back(bits_of_key[n+22] ^ bits_of_key[n+2] ^ bits_of_key[n+1] ^ bits_of_key[n]);
    end
    for (int i = 0; i < 32; i++) word[31-i] = bits_of_key[32*(slot%256)+i];
    return word;
  endfunction

  // COMMAND-PHASE LINE LOG
  // Per sender and link and frame, the command-phase words as launched and as put on
  // the line after injected faults. Index is the transmit slot.
  localparam int unsigned CmdSlots = Cmd2First + Cmd2Slots;

  typedef struct {
    longint frame;
    logic [CmdSlots-1:0][PayloadW-1:0] sent;
    logic [CmdSlots-1:0][PayloadW-1:0] line;
    logic [CmdSlots-1:0] lost;  // not a good data flit on the line
    logic [CmdSlots-1:0] seen;  // a data flit was launched in this slot
  } cmd_frame_t;

  typedef struct {
    int from_chan;
    int to_chan;
    int round;
    int word;  // -1 for every word of the round
    logic [PayloadW-1:0] value_xor;
    bit crc_error;
    bit active;  // armed at the next marker of the sender
  } cmd_fault_t;

  cmd_frame_t cmd_log[NumChannels][NumLinks][longint];  // by unwrapped frame number
  cmd_fault_t cmd_faults[$];
  int unsigned cmd_faults_applied = 0;
  ctrl_kind_e ctrl_fault_kind[NumChannels][NumLinks] = '{default: CtrlNone};  // one-shot CRC error on a control flit
  int unsigned ctrl_faults_applied[ctrl_kind_e];

  function automatic bit is_cmd_slot(input int slot);
    return (slot >= Cmd1First && slot < Cmd1First + Cmd1Slots) ||
        (slot >= Cmd2First && slot < Cmd2First + Cmd2Slots);
  endfunction

  function automatic int cmd_slot_of(input int round, input int word);
    return round == 1 ? int'(Cmd1First) + word : int'(Cmd2First) + word;
  endfunction

  function automatic bit bit_majority(input logic a, input logic b, input logic c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  function automatic logic [PayloadW-1:0] word_majority(input logic [PayloadW-1:0] a,
                                                        input logic [PayloadW-1:0] b,
                                                        input logic [PayloadW-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // Channel reached over link l of channel k, and the link of k that reaches m.
  function automatic int peer_of(input int k, input int l);
    return (k + 1 + l) % NumChannels;
  endfunction

  function automatic int link_of(input int k, input int m);
    return (m - k + 3) % NumChannels;
  endfunction

  // The two sources that channel c relays to channel m, lower number first.
  function automatic int relayed_source(input int c, input int m, input int i);
    int found;
    found = 0;
    for (int s = 0; s < NumChannels; s++) begin
      if (s == c || s == m) continue;
      if (found == i) return s;
      found++;
    end
    return -1;
  endfunction

  // EXCHANGE MODEL
  // Agreement is computed per receiving channel from what each link actually carried,
  // so a faulty sender or relay and lost flits need no special case.
  logic [IrqW-1:0] irq_enable_model[NumChannels] = '{default: '1};
  localparam int unsigned DeliveryLoadSlot = CmdDeliverySlot;  // first slot showing the agreed requests

  typedef struct {
    axis_rec_t word;
    longint frame;
    longint deliver_cc;
  } expect_word_t;

  // The model lives in a class so that Verilator calls it instead of inlining it at
  // every unrolled call site.
  class ldr_tb_xmodel;
    static function automatic logic [PayloadW-1:0] line_word(input int k, input int m, input longint frame,
                                                      input int slot);
      int l;
      l = link_of(k, m);
      if (!cmd_log[k][l].exists(frame)) return '0;
      if (!cmd_log[k][l][frame].seen[slot] || cmd_log[k][l][frame].lost[slot]) return '0;
      return cmd_log[k][l][frame].line[slot];
    endfunction

    static function automatic bit own_record(input int k, input longint frame, output record_t rec);
      logic [RecordW-1:0] bits;
      bits = '0;
      if (!cmd_log[k][0].exists(frame)) return 1'b0;
      for (int w = 0; w < RecordWords; w++) begin
        if (!cmd_log[k][0][frame].seen[Cmd1First+w]) return 1'b0;
        bits[PayloadW*w+:PayloadW] = cmd_log[k][0][frame].sent[Cmd1First+w];
      end
      rec = record_t'(bits);
      return 1'b1;
    endfunction

    static function automatic record_t agreed_record(input int m, input int s, input longint frame);
      logic [RecordW-1:0] bits;
      record_t rec;
      if (s == m) begin
        if (!own_record(m, frame, rec)) rec = DefaultRecord;
        return rec;
      end
      for (int w = 0; w < RecordWords; w++) begin
        logic [PayloadW-1:0] copy[3];
        int n;
        copy[0] = line_word(s, m, frame, Cmd1First + w);
        n = 1;
        for (int c = 0; c < NumChannels; c++) begin
          int index;
          if (c == s || c == m) continue;
          index = (relayed_source(c, m, 0) == s) ? 0 : 1;
          copy[n] = line_word(c, m, frame, Cmd2First + RecordWords * index + w);
          n++;
        end
        bits[PayloadW*w+:PayloadW] = word_majority(copy[0], copy[1], copy[2]);
      end
      return record_t'(bits);
    endfunction

    // Round-2 relays of channel c must repeat what c received in round 1.
    static function automatic int check_relays(input int c, input longint frame);
      int bad;
      bad = 0;
      for (int m = 0; m < NumChannels; m++) begin
        if (m == c || !cmd_log[c][link_of(c, m)].exists(frame)) continue;
        for (int i = 0; i < 2; i++) begin
          int s;
          s = relayed_source(c, m, i);
          for (int w = 0; w < RecordWords; w++) begin
            int slot;
            logic [PayloadW-1:0] expected;
            slot = Cmd2First + RecordWords * i + w;
            if (!cmd_log[c][link_of(c, m)][frame].seen[slot]) continue;
            expected = line_word(s, c, frame, Cmd1First + w);
            if (cmd_log[c][link_of(c, m)][frame].sent[slot] !== expected) begin
              if (bad == 0) begin
                fail($sformatf("ch%0d frame %0d relays word %0d of ch%0d to ch%0d as %08h, it received %08h",
                               c, frame, w, s, m, cmd_log[c][link_of(c, m)][frame].sent[slot], expected));
              end
              bad++;
            end
          end
        end
      end
      return bad;
    endfunction

    // A channel sends its own record unchanged on all three links.
    static function automatic int check_round1(input int k, input longint frame);
      for (int l = 1; l < NumLinks; l++) begin
        if (!cmd_log[k][l].exists(frame) || !cmd_log[k][0].exists(frame)) continue;
        for (int w = 0; w < RecordWords; w++) begin
          if (!cmd_log[k][l][frame].seen[Cmd1First+w] || !cmd_log[k][0][frame].seen[Cmd1First+w]) continue;
          if (cmd_log[k][l][frame].sent[Cmd1First+w] !== cmd_log[k][0][frame].sent[Cmd1First+w]) begin
            fail($sformatf("ch%0d frame %0d sends record word %0d as %08h on link 0 and %08h on link %0d", k,
                           frame, w, cmd_log[k][0][frame].sent[Cmd1First+w],
                           cmd_log[k][l][frame].sent[Cmd1First+w], l));
            return 1;
          end
        end
      end
      return 0;
    endfunction

    static function automatic longint slot0_of(input int m, input longint frame);
      foreach (frame_log[m][i]) if (frame_log[m][i].frame == frame) return frame_log[m][i].cc;
      return -1;
    endfunction

    static function automatic logic [IrqW-1:0] irq_req_at(input int k, input longint cc);
      logic [IrqW-1:0] value;
      value = '0;
      foreach (irq_req_log[k][i]) begin
        if (irq_req_log[k][i].cc > cc) break;
        value = irq_req_log[k][i].value;
      end
      return value;
    endfunction


    // Replays channel m's input buffer and output FIFO over every frame its running
    // cluster saw, checks its records and s_axis_tready against the room rule, and returns
    // the m_axis words it must deliver.
    static function automatic void stream_model(input int m, input bit check_input, output expect_word_t expected[$]);
      int pushed;
      int dropped;
      int popped;
      int accepted;
      int moved;
      int ready_index;
      int ready_accepted;
      expected = {};
      pushed = 0;
      dropped = 0;
      popped = 0;
      accepted = 0;
      moved = 0;
      ready_index = 0;
      ready_accepted = 0;

      foreach (frame_log[m][i]) begin
        longint cc0;
        longint deliver;
        longint frame;
        record_t own;
        int level;
        int buffered;
        int carry;
        logic [NumChannels-1:0] excluded;

        frame = frame_log[m][i].frame;
        cc0 = frame_log[m][i].cc;
        if (!own_record(m, frame, own)) break;
        deliver = cc0 + CmdDeliverySlot;

        // s_axis_tready up to and including slot 0, before this frame's move
        while (ready_index < s_ready_log[m].size() && s_ready_log[m][ready_index].cc <= cc0) begin
          longint cc;
          cc = s_ready_log[m][ready_index].cc;
          while (ready_accepted < s_in_log[m].size() && s_in_log[m][ready_accepted].cc < cc) ready_accepted++;
          if (check_input && s_ready_log[m][ready_index].ready != (ready_accepted - moved < 2)) begin
            fail($sformatf("ch%0d s_axis_tready %0b at cc %0d with %0d words buffered", m,
                           s_ready_log[m][ready_index].ready, cc, ready_accepted - moved));
          end
          ready_index++;
        end

        // room rule at slot 0
        while (accepted < s_in_log[m].size() && s_in_log[m][accepted].cc < cc0) accepted++;
        while (popped < m_log[m].size() && m_log[m][popped].cc < cc0) popped++;
        level = pushed - dropped - popped;
        buffered = accepted - moved;
        carry = (level <= 16 - 8) ? (buffered > 2 ? 2 : buffered) : 0;
        if (check_input) begin
          if (int'(own.valid0) + int'(own.valid1) != carry || (own.valid1 && !own.valid0)) begin
            fail($sformatf("ch%0d frame %0d record carries valid1 %b valid0 %b, expected %0d words (%0d buffered, FIFO level %0d), record %064h",
                           m, frame, own.valid1, own.valid0, carry, buffered, level, own));
          end else begin
            if (carry == 0 && buffered > 0) hit("record held back by the room rule");
            if (carry > 0) hit("stream word in record");
            for (int w = 0; w < carry; w++) begin
              axis_rec_t in;
              logic [DataW-1:0] data;
              logic [StrbW-1:0] keep;
              logic last;
              in = s_in_log[m][moved+w];
              data = w == 0 ? own.data0 : own.data1;
              keep = w == 0 ? own.keep0 : own.keep1;
              last = w == 0 ? own.last0 : own.last1;
              if (data !== in.data || keep !== in.keep || last !== in.last) begin
                fail($sformatf("ch%0d frame %0d record word %0d is %016h/%02h/%0b, s_axis gave %016h/%02h/%0b",
                               m, frame, w, data, keep, last, in.data, in.keep, in.last));
              end
            end
          end
        end
        moved += int'(own.valid0) + int'(own.valid1);

        // delivery, source 0 to 3, word 0 before word 1; a pop in the delivery slot frees room
        while (popped < m_log[m].size() && m_log[m][popped].cc <= deliver) popped++;
        excluded = own.health.exclude;
        for (int s = 0; s < NumChannels; s++) begin
          record_t rec;
          if (excluded[s]) continue;
          rec = agreed_record(m, s, frame);
          for (int w = 0; w < StreamWordsPerRecord; w++) begin
            expect_word_t item;
            if (!(w == 0 ? rec.valid0 : rec.valid1)) continue;
            item.word.cc = 0;
            item.word.data = w == 0 ? rec.data0 : rec.data1;
            item.word.keep = w == 0 ? rec.keep0 : rec.keep1;
            item.word.last = w == 0 ? rec.last0 : rec.last1;
            item.word.tid = ChanW'(s);
            item.frame = frame;
            item.deliver_cc = deliver;
            pushed++;
            if (pushed - 1 - dropped - popped >= 16) begin
              dropped++;
              hit("stream word dropped");
            end else begin
              expected.push_back(item);
            end
          end
        end
      end
    endfunction
  endclass

  function automatic logic [PayloadW-1:0] line_word(input int k, input int m, input longint frame,
                                                    input int slot);
    return ldr_tb_xmodel::line_word(k, m, frame, slot);
  endfunction

  function automatic bit own_record(input int k, input longint frame, output record_t rec);
    return ldr_tb_xmodel::own_record(k, frame, rec);
  endfunction

  function automatic record_t agreed_record(input int m, input int s, input longint frame);
    return ldr_tb_xmodel::agreed_record(m, s, frame);
  endfunction

  function automatic int check_relays(input int c, input longint frame);
    return ldr_tb_xmodel::check_relays(c, frame);
  endfunction

  function automatic int check_round1(input int k, input longint frame);
    return ldr_tb_xmodel::check_round1(k, frame);
  endfunction

  function automatic longint slot0_of(input int m, input longint frame);
    return ldr_tb_xmodel::slot0_of(m, frame);
  endfunction

  function automatic logic [IrqW-1:0] irq_req_at(input int k, input longint cc);
    return ldr_tb_xmodel::irq_req_at(k, cc);
  endfunction

  function automatic void stream_model(input int m, input bit check_input, output expect_word_t expected[$]);
    ldr_tb_xmodel::stream_model(m, check_input, expected);
  endfunction

  // CLUSTER CYCLE COUNT
  // Counts a channel's active cycles as frame number times active cycles per frame plus
  // slot, from the markers on its link 0, so every channel on one frame numbers its
  // cycles alike, also after a late join. step() is called at every clock edge and
  // returns 1 when an active cycle ended, with cc naming that cycle.
  class ldr_tb_cluster_clock;
    int chan;
    int slots_per_frame;
    longint cc = 0;
    bit known = 1'b0;
    bit armed = 1'b0;
    bit ran = 1'b0;  // the cluster ran in the cycle that ended
    bit marker = 1'b0;  // that cycle carried the marker, so it was slot 1
    longint frame = 0;
    logic [FrameNumW-1:0] last_frame = '0;
    int rst_low_cycles = 0;

    function new(input int chan_index, input int slots);
      chan = chan_index;
      slots_per_frame = slots;
    endfunction

    function automatic bit step(input logic rst_n, input logic ce, input logic cluster_rst,
                                input logic [FlitW-1:0] flit);
      marker = 1'b0;
      if (!rst_n) begin
        rst_low_cycles++;
        known = 1'b0;
      end else begin
        rst_low_cycles = 0;
      end
      if (cluster_rst === 1'b1 && rst_low_cycles > 1) armed = 1'b1;
      ran = armed && cluster_rst === 1'b0 && rst_n === 1'b1;
      if (rst_n !== 1'b1 || ce !== 1'b1) return 1'b0;

      if (flit == make_flit(flit[FlitW-1-:PayloadW], 1'b1) && flit[FlitW-1-:4] == CtrlMarker) begin
        logic [FrameNumW-1:0] number;
        longint next;
        number = flit[FlitW-5-:FrameNumW];
        if (known) frame += longint'(FrameNumW'(number - last_frame));
        else frame = longint'(number);
        last_frame = number;
        next = frame * slots_per_frame + 1;
        if (known && ran && next != cc + 1) begin
          fail($sformatf("ch%0d marker of frame %0d in cluster cycle %0d, expected in %0d", chan, number,
                         cc + 1, next));
        end
        cc = next;
        known = 1'b1;
        marker = 1'b1;
      end else begin
        cc++;
      end
      if (!known) ran = 1'b0;
      return 1'b1;
    endfunction
  endclass

endpackage
