// Top-level tests of processing groups, included in the body of ldr_tb_top.

localparam int GroupBurstBeats = 8;

// GROUP STEPS
function automatic void groups_require(input int groups);
  if (int'(tb_groups) < groups) $fatal(1, "%s needs a build with Groups of %0d or more", test_name, groups);
endfunction

function automatic int other_group(input int group, input int step);
  return (group + step) % int'(tb_groups);
endfunction

// Back-to-back bursts of one group, all due at once so that ARVALID is never dropped.
function automatic void groups_stream(input int group, input longint cc, input int bursts, input longint first,
                                      input int span, input string tag);
  for (int i = 0; i < bursts; i++) begin
    void'(push_read(cc, 4'(i), word_addr(first + GroupBurstBeats * random_word(span / GroupBurstBeats)),
                    GroupBurstBeats, BurstIncr, tag, group));
  end
endfunction

function automatic ldr_tb_aw_cmd groups_write(input int group, input longint cc, input longint word, input bit full,
                                             input string tag);
  ldr_tb_aw_cmd write;
  write = push_write(cc, 4'(rng_range(0, 15)), word_addr(word), 1, BurstIncr, tag, group);
  if (!full) write.strb[0] = random_strobe(0) & ~8'h80 | 8'h01;
  return write;
endfunction

// AR handshakes of one group in channel 0, by cluster cycle.
function automatic void groups_ar_cycles(input int group, output longint cycles_out[$]);
  cycles_out = {};
  if (group == 0) begin
    foreach (hs_log[0][i]) if (hs_log[0][i].kind == HsAr) cycles_out.push_back(hs_log[0][i].cc);
  end else begin
    foreach (group_hs_log[group][0][i]) if (group_hs_log[group][0][i].kind == HsAr) cycles_out.push_back(group_hs_log[group][0][i].cc);
  end
endfunction

function automatic int groups_r_beats(input int group, input longint first_cc, input longint last_cc);
  int count;
  count = 0;
  if (group == 0) begin
    foreach (r_log[0][i]) if (r_log[0][i].cc >= first_cc && r_log[0][i].cc < last_cc) count++;
  end else begin
    foreach (group_r_log[group][0][i]) if (group_r_log[group][0][i].cc >= first_cc && group_r_log[group][0][i].cc < last_cc) count++;
  end
  return count;
endfunction

function automatic int schedule_proc_slots();
  int slots;
  slots = 0;
  for (int s = 0; s < SlotsPerFrame; s++) slots += is_proc_slot(s, FrameCycles);
  return slots;
endfunction

// Every group that read must have seen only the fixed first-beat latency.
function automatic void groups_check_latency(input bit [TbMaxGroups-1:0] set);
  for (int g = 0; g < int'(tb_groups); g++) begin
    if (!set[g]) continue;
    $display("METRIC latency_group%0d_count %0d", g, group_latency_count[g]);
    if (group_latency_count[g] == 0) begin
      fail($sformatf("group %0d: no first beat measured", g));
    end else if (group_latency_min[g] != int'(ReadLatencySlots) || group_latency_max[g] != int'(ReadLatencySlots)) begin
      fail($sformatf("group %0d: first-beat latency ranged %0d to %0d", g, group_latency_min[g],
                     group_latency_max[g]));
    end
  end
endfunction

// Round robin: while every group holds ARVALID, a group's next burst start waits for at
// most one burst start of each other group.
function automatic void groups_check_rotation(input longint first_cc, input longint last_cc);
  longint starts[TbMaxGroups][$];
  for (int g = 0; g < int'(tb_groups); g++) groups_ar_cycles(g, starts[g]);
  for (int g = 0; g < int'(tb_groups); g++) begin
    for (int i = 1; i < starts[g].size(); i++) begin
      if (starts[g][i-1] < first_cc || starts[g][i] > last_cc) continue;
      for (int h = 0; h < int'(tb_groups); h++) begin
        int between;
        if (h == g) continue;
        between = 0;
        foreach (starts[h][j]) if (starts[h][j] > starts[g][i-1] && starts[h][j] < starts[g][i]) between++;
        if (between > 1) begin
          fail($sformatf("group %0d waited from cc %0d to %0d while group %0d started %0d bursts", g,
                         starts[g][i-1], starts[g][i], h, between));
        end
      end
    end
  end
endfunction

// Cluster cycle of slot 0 of the given frame, as channel 0 counts it. The frame number
// comes from the markers, and the call is made away from a frame edge.
function automatic longint groups_slot0(input int frame);
  int now;
  now = fault_now();
  return chan_slot0(0) + longint'(FrameNumW'(frame - now)) * SlotsPerFrame;
endfunction

task automatic groups_mid_frame();
  while (((min_cc() - chan_slot0(0)) % SlotsPerFrame) < 40 || ((min_cc() - chan_slot0(0)) % SlotsPerFrame) > SlotsPerFrame - 40) begin
    cycles(8);
  end
endtask

// Reads of every listed word by every group, after all writes are answered.
task automatic groups_read_back(input longint words[$], input string tag);
  longint cc;
  cc = issue_base();
  foreach (words[i]) begin
    void'(push_read(cc + i, 4'(i), word_addr(words[i]), 1, BurstIncr, tag, i % int'(tb_groups)));
  end
  run_until_done();
endtask

// ALL GROUPS STREAMING
task automatic test_groups_stream();
  longint cc;
  longint first_cc;
  longint last_cc;
  longint end_cc;
  int bursts;
  int proc_slots;
  int frames;
  longint beats;
  int counts[TbMaxGroups];
  real fraction;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 256);
  strict_beats = 1'b1;

  bursts = (6 * SlotsPerFrame) / GroupBurstBeats / int'(tb_groups) + 8;
  cc = issue_base();
  for (int g = 0; g < int'(tb_groups); g++) groups_stream(g, cc, bursts, 0, 256, "group stream");
  run_until_done();

  // The measured frames start one frame after the first burst and end well before the
  // first group runs dry.
  end_cc = NoCycle;
  for (int g = 0; g < int'(tb_groups); g++) begin
    longint starts[$];
    groups_ar_cycles(g, starts);
    if (starts[$] < end_cc) end_cc = starts[$];
  end
  first_cc = chan_slot0(0);
  while (first_cc > cc + SlotsPerFrame) first_cc -= SlotsPerFrame;
  while (first_cc < cc + SlotsPerFrame) first_cc += SlotsPerFrame;
  frames = 0;
  while (first_cc + (frames + 1) * SlotsPerFrame + int'(ReadLatencySlots) + 32 < end_cc) frames++;
  if (frames > 3) frames = 3;
  last_cc = first_cc + frames * SlotsPerFrame;
  if (frames < 2) fail($sformatf("only %0d whole frames with every group streaming", frames));

  proc_slots = schedule_proc_slots();
  beats = 0;
  foreach (counts[g]) counts[g] = 0;
  for (int g = 0; g < int'(tb_groups); g++) begin
    counts[g] = groups_r_beats(g, first_cc, last_cc);
    beats += counts[g];
    $display("METRIC group%0d_beats %0d", g, counts[g]);
  end
  fraction = real'(beats) / real'(frames * SlotsPerFrame);
  $display("METRIC throughput_frame_cycles %0d", FrameCycles);
  $display("METRIC throughput_frames %0d", frames);
  $display("METRIC throughput %0.4f", fraction);
  $display("METRIC throughput_schedule %0.4f", real'(proc_slots) / real'(SlotsPerFrame));
  if (beats != longint'(proc_slots) * frames) begin
    fail($sformatf("%0d R beats over all groups in %0d frames, the schedule offers %0d a frame", beats, frames,
                   proc_slots));
  end
  if (FrameCycles == FrameCyclesFull && fraction < 0.97) begin
    fail($sformatf("R beats in %0.2f%% of active cycles, target 97%%", 100.0 * fraction));
  end

  // equal bursts and round robin give every group the same share within one burst
  for (int g = 1; g < int'(tb_groups); g++) begin
    if (counts[g] > counts[0] + GroupBurstBeats || counts[g] + GroupBurstBeats < counts[0]) begin
      fail($sformatf("group %0d had %0d beats and group 0 had %0d in the same frames", g, counts[g], counts[0]));
    end
  end
  groups_check_rotation(cc, end_cc);
  groups_check_latency('1);
endtask

// ONE GROUP HOLDING RREADY LOW
task automatic test_groups_rready_low();
  longint cc;
  longint hold_cc;
  longint starts[$];
  int held_starts;
  int bursts;
  int beats;
  int proc_slots;
  groups_require(2);
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 256);
  bursts = (5 * SlotsPerFrame) / GroupBurstBeats / (int'(tb_groups) - 1) + 8;
  cc = issue_base();
  rready_low_until[1] = cc + 4 * SlotsPerFrame;
  for (int g = 0; g < int'(tb_groups); g++) groups_stream(g, cc, bursts, 0, 256, g == 1 ? "stalled group" : "free group");

  // two frames into the hold the stalled group has no credit left
  wait_cc(cc + 4 * SlotsPerFrame);
  hold_cc = cc + 2 * SlotsPerFrame;
  groups_ar_cycles(1, starts);
  held_starts = 0;
  foreach (starts[i]) if (starts[i] >= hold_cc && starts[i] < rready_low_until[1]) held_starts++;
  if (held_starts != 0) fail($sformatf("group 1 started %0d bursts with RREADY low for two frames", held_starts));
  if (starts.size() == 0) fail("group 1 never started a burst");

  // the other groups take every processor slot of the frames in the hold
  proc_slots = schedule_proc_slots();
  beats = 0;
  for (int g = 0; g < int'(tb_groups); g++) if (g != 1) beats += groups_r_beats(g, hold_cc, hold_cc + SlotsPerFrame);
  if (beats + GroupBurstBeats < proc_slots) begin
    fail($sformatf("groups beside a stalled group had %0d R beats in one frame, the schedule offers %0d", beats,
                   proc_slots));
  end
  hit("group held RREADY low");
  run_until_done();
  groups_check_latency('1);
endtask

// ONE GROUP STORMING WRITES
task automatic test_groups_write_storm();
  longint cc;
  int storm;
  int bursts;
  longint words[$];
  groups_require(2);
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 256);
  fill_region(1024, 128);
  storm = int'(tb_groups) - 1;
  bursts = (4 * SlotsPerFrame) / GroupBurstBeats / int'(tb_groups) + 8;
  cc = issue_base();
  for (int g = 0; g < storm; g++) groups_stream(g, cc, bursts, 0, 256, "read beside a write storm");
  for (int i = 0; i < 4 * SlotsPerFrame / 16; i++) begin
    ldr_tb_aw_cmd write;
    longint word;
    word = 1024 + random_word(128 - 16);
    write = push_write(cc, 4'(i), word_addr(word), 16, BurstIncr, "write storm", storm);
    if (i % 3 == 0) for (int b = 0; b < 16; b++) write.strb[b] = random_strobe(50);
  end
  run_until_done();
  for (longint w = 1024; w < 1024 + 128; w++) words.push_back(w);
  groups_read_back(words, "after the write storm");
  groups_check_latency((1 << storm) - 1);
endtask

// CROSS-GROUP PAIRS ON ONE WORD
typedef enum int {
  PairFullFull,
  PairFullPart,
  PairPartFull,
  PairPartPart,
  PairReadFull,
  PairReadPart
} pair_kind_e;

// Two groups touch one word, the second one offset cycles after the first (or before it
// for a negative offset).
function automatic void groups_pair(input pair_kind_e kind, input int first, input int second, input longint cc,
                                   input int offset, input longint word, input string note = "");
  longint cc_first;
  longint cc_second;
  string tag;
  cc_first = offset < 0 ? cc - offset : cc;
  cc_second = cc_first + offset;
  tag = $sformatf("%s%s g%0d g%0d at %0d", note, kind.name(), first, second, offset);
  case (kind)
    PairFullFull, PairFullPart: void'(groups_write(first, cc_first, word, 1'b1, tag));
    PairPartFull, PairPartPart: void'(groups_write(first, cc_first, word, 1'b0, tag));
    default: void'(push_read(cc_first, 4'h1, word_addr(word), 1, BurstIncr, tag, first));
  endcase
  case (kind)
    PairFullFull, PairPartFull, PairReadFull: void'(groups_write(second, cc_second, word, 1'b1, tag));
    default: void'(groups_write(second, cc_second, word, 1'b0, tag));
  endcase
  // a read of a third group in flight, and one by the first group after both writes
  void'(push_read(cc_second + 3, 4'h2, word_addr(word), 1, BurstIncr, tag, other_group(second, 1)));
endfunction

task automatic test_groups_pairs();
  longint cc;
  longint word;
  longint words[$];
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 1024);
  rready_busy_pct = 5;
  bready_busy_pct = 5;
  word = 0;
  cc = issue_base();
  for (int kind = 0; kind <= int'(PairReadPart); kind++) begin
    for (int first = 0; first < int'(tb_groups); first++) begin
      for (int offset = -8; offset <= 8; offset++) begin
        groups_pair(pair_kind_e'(kind), first, other_group(first, 1), cc, offset, word);
        words.push_back(word);
        word++;
        cc += 24;
      end
    end
  end
  run_until_done();
  groups_read_back(words, "pair read back");
  require("exact read");
endtask

// Pairs on the words that the scrubber reads, timed around its reads, so that a
// write-back meets a write of each group in every slot near its write-queue lookup.
task automatic test_groups_pairs_scrub();
  int frame;
  longint words[$];
  int stride;
  groups_require(2);
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, Words);
  stride = FrameCycles / int'(ScrubBlocks);
  for (int round = 0; round < 4; round++) begin
    longint slot0;
    cycles(FrameCycles);
    groups_mid_frame();
    frame = fault_now() + 3;
    slot0 = groups_slot0(frame);
    for (int b = 0; b < int'(ScrubBlocks); b++) begin
      for (int i = 0; i < int'(ScrubBlockSlots); i++) begin
        longint word;
        longint scrub_cc;
        int offset;
        pair_kind_e kind;
        word = scrub_word(frame, 0, b, i, WordsLog2);
        scrub_cc = slot0 + stride - 8 + b * stride + i;
        // write data leads its push by a few cycles, so the sweep starts well before the read
        offset = -24 + 2 * (b % 8) + (i % 2) + 16 * (round % 2);
        kind = pair_kind_e'((round * 2 + b / 8) % 4);
        groups_pair(kind, (b + i) % int'(tb_groups), (b + i + 1) % int'(tb_groups), scrub_cc + offset, 1 + i % 3,
                    word, $sformatf("scrub read at cc %0d, first request at %0d, ", scrub_cc, offset));
        words.push_back(word);
      end
    end
    run_until_done();
  end
  cycles(2 * FrameCycles);
  groups_read_back(words, "read back after scrub");
  hit("pairs around scrub reads");
endtask

// Design review row 11: group A writes w in full and v in part, group B writes v in
// full and w in part, while a third stream keeps the write queue full.
task automatic groups_queue_storm(input int group, input longint cc, input int bank, input longint base, input int frames);
  for (int i = 0; i < frames * SlotsPerFrame / 8; i++) begin
    ldr_tb_ar_cmd read;
    read = push_read(cc, 4'(i), word_addr(base + bank), 8, BurstIncr, "bank storm read", group);
    read.size = 3'd0;
    read.illegal = burst_illegal(read.addr, read.len, read.size, read.burst);
  end
  for (int i = 0; i < frames * SlotsPerFrame / 4; i++) begin
    void'(push_write(cc + i, 4'(i), word_addr(base + 4 * (1 + i % 64) + bank), 1, BurstIncr, "bank storm write", group));
  end
endtask

task automatic test_groups_row11();
  longint cc;
  longint words[$];
  int storm;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 512);
  fill_region(1024, 272);
  storm = int'(tb_groups) - 1;
  for (int rep = 0; rep < 8; rep++) begin
    int bank;
    longint w;
    longint v;
    bank = rep % 4;
    w = 16 * rep + bank;
    v = 16 * rep + 4 + bank;
    cc = issue_base();
    groups_queue_storm(storm, cc, bank, 1024, 2);
    // the sequence starts once the storm has filled the queue
    cc += SlotsPerFrame / 2 + rep;
    void'(groups_write(0, cc, w, 1'b1, "row 11 A full w"));
    void'(groups_write(0, cc, v, 1'b0, "row 11 A part v"));
    void'(groups_write(1, cc + rep % 3, v, 1'b1, "row 11 B full v"));
    void'(groups_write(1, cc + rep % 3, w, 1'b0, "row 11 B part w"));
    void'(push_read(cc + 40, 4'h3, word_addr(w), 1, BurstIncr, "row 11 read in flight", 1));
    run_until_done();
    words = '{w, v};
    groups_read_back(words, "row 11 read back");
  end
  hit("row 11 sequence");
endtask

// Design review row 12: group A's partial write of w, and group B's full write of w
// offset cycles later, for every offset from before the RMW is queued to after its
// merged push.
task automatic test_groups_row12();
  longint cc;
  longint words[$];
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 512);
  cc = issue_base();
  for (int first = 0; first < int'(tb_groups); first++) begin
    for (int offset = -4; offset <= 48; offset++) begin
      longint word;
      word = first * 64 + offset + 4;
      groups_pair(PairPartFull, first, other_group(first, 1), cc, offset, word);
      words.push_back(word);
      cc += 64;
    end
  end
  run_until_done();
  groups_read_back(words, "row 12 read back");
endtask

// RESTART IN MID-TRAFFIC
task automatic test_groups_restart();
  longint cc;
  longint slot0;
  int guard;
  longint starts[$];
  longint first_start[TbMaxGroups];
  fill_region(0, 128);
  wvalid_gap_pct = 30;
  rready_busy_pct = 10;
  cc = issue_base();
  for (int i = 0; i < 300; i++) begin
    int group;
    group = i % int'(tb_groups);
    if (i % 3 == 1) begin
      ldr_tb_aw_cmd write;
      write = push_write(cc + 3 * i, 4'(i), word_addr(random_word(112)), 16, BurstIncr, "write across restart", group);
      for (int b = 0; b < 16; b++) write.strb[b] = random_strobe(70);
    end else begin
      void'(push_read(cc + 3 * i, 4'(i), word_addr(random_word(112)), 16, BurstIncr, "read across restart", group));
    end
  end
  wait_cc(cc + 200);
  fault_send_restart();
  guard = 0;
  while (cluster_rst[fault_reference()] !== 1'b1 && guard++ < 8 * FrameCycles) cycles(1);
  cycles(8);
  fault_note_restart();

  // one read of every group due in each of the first cycles of every frame that may
  // end the hold, so the first one after the release is offered in its first cycle
  slot0 = chan_slot0(0);
  for (int f = 1; f <= int'(RestartHoldFrames) + 3; f++) begin
    for (int o = 0; o < 2; o++) begin
      for (int g = 0; g < int'(tb_groups); g++) begin
        void'(push_read(slot0 + f * SlotsPerFrame + o, 4'(g), word_addr(8 * g), 4, BurstIncr, "first read after release", g));
      end
    end
  end
  guard = 0;
  while (cluster_rst[fault_reference()] !== 1'b0 && guard++ < (int'(RestartHoldFrames) + 8) * FrameCycles) cycles(1);
  fault_drain();

  // the turn is group 0's after a restart, so its read is accepted first
  for (int g = 0; g < int'(tb_groups); g++) begin
    groups_ar_cycles(g, starts);
    first_start[g] = NoCycle;
    foreach (starts[i]) if (starts[i] >= resume_cc[0] && starts[i] < first_start[g]) first_start[g] = starts[i];
    if (first_start[g] == NoCycle || first_start[g] > resume_cc[0] + 8 * int'(tb_groups)) begin
      fail($sformatf("group %0d: first AR after the release at cc %0d taken at cc %0d", g, resume_cc[0],
                     first_start[g]));
    end
    if (g > 0 && first_start[g] <= first_start[0]) begin
      fail($sformatf("group %0d took the first AR after the release at cc %0d, group 0 at cc %0d", g,
                     first_start[g], first_start[0]));
    end
  end
  hit("group read in the first cycle after release");
  groups_check_latency('1);
endtask

// FAULTS
// Reads and some writes of every group over one region.
function automatic void groups_traffic(input int count, input longint first, input int span, input int write_pct,
                                       input int full_pct, input string tag);
  longint cc;
  cc = issue_base();
  for (int i = 0; i < count; i++) begin
    int beats;
    int group;
    beats = int'(rng_range(1, 8));
    group = int'(rng_range(0, tb_groups - 1));
    cc += rng_range(0, 4);
    if (int'(rng_range(0, 99)) < write_pct) begin
      ldr_tb_aw_cmd write;
      write = push_write(cc, 4'(rng_range(0, 15)), word_addr(first + random_word(span - beats)), beats, BurstIncr,
                         {tag, " write"}, group);
      for (int b = 0; b < beats; b++) write.strb[b] = random_strobe(full_pct);
    end else begin
      void'(push_read(cc, 4'(rng_range(0, 15)), word_addr(first + random_word(span - beats)), beats, BurstIncr,
                      {tag, " read"}, group));
    end
  end
endfunction

task automatic test_groups_share();
  int victim;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 128);
  // One channel holds every corrupted share. A second channel's bad shares would be a
  // double fault once the first is excluded by accusation.
  victim = int'(rng_range(0, 3));
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 16; i++) begin
      logic [ShareW-1:0] share;
      logic [ShareW-1:0] mask;
      longint word;
      word = round * 32 + 2 * i;
      share_peek(victim, word, share);
      do mask = 32'(rng_next()); while (mask == '0);
      share_poke(victim, word, share ^ mask);
    end
    groups_traffic(150, round * 32, 32, 10, 50, "corrupt share");
    run_until_done();
  end
  groups_check_latency('1);
endtask

task automatic test_groups_excluded_partial();
  int excluded;
  longint words[$];
  fill_region(0, 64);
  excluded = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, excluded);
  fault_exclude = 4'(1 << excluded);
  fault_expect_state(fault_exclude, "excluded by command");
  rready_busy_pct = 10;
  bready_busy_pct = 10;
  groups_traffic(300, 0, 64, 50, 20, "partial, excluded");
  fault_drain();
  for (longint w = 0; w < 64; w++) words.push_back(w);
  groups_read_back(words, "reread after partial writes");
  groups_check_latency('1);
endtask

task automatic test_groups_crc();
  longint end_cc;
  power_up(1'b1, 16);
  wait_clusters();
  fill_region(0, 128);
  groups_traffic(600, 0, 128, 15, 50, "crc");
  end_cc = issue_base() + 600 * 2;
  while (min_cc() < end_cc) begin
    logic [FlitW-1:0] mask;
    cycles(int'(rng_range(3, 20)));
    mask = '0;
    mask[rng_range(0, FlitW-1)] = 1'b1;
    if (rng_range(0, 3) == 0) mask = {rng_next(), 8'(rng_next())};
    phy_flip(int'(rng_range(0, 3)), int'(rng_range(0, 2)), mask);
    hit("flit error injected");
  end
  run_until_done();
  groups_check_latency('1);
endtask

// One channel's copy of group 1 issues requests of its own, which the other channels
// never see. The other channels must answer every group alike and correctly.
task automatic test_groups_odd_requests();
  int faulty;
  longint cc;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 128);
  faulty = int'(rng_range(0, 3));
  unchecked[faulty] = 1'b1;
  compared[faulty] = 1'b0;
  odd_chan = faulty;
  odd_group = 1;
  groups_traffic(400, 0, 128, 20, 50, "beside an odd copy");

  // the odd copy's own requests, taken out of group 1's stream after they are made
  cc = issue_base();
  for (int i = 0; i < 120; i++) begin
    ldr_tb_aw_cmd write;
    write = push_write(cc + 5 * i, 4'(i), word_addr(random_word(120)), 4, BurstIncr, "odd copy write", 1);
    write.strb[0] = random_strobe(0);
    odd_aw_stream.push_back(group_aw_stream[1].pop_back());
    void'(push_read(cc + 5 * i + 2, 4'(i), word_addr(random_word(120)), 8, BurstIncr, "odd copy read", 1));
    odd_ar_stream.push_back(group_ar_stream[1].pop_back());
  end
  run_until_done();
  groups_check_latency('1);
endtask

string groups_tests[] = '{"top_groups_stream", "top_groups_rready_low", "top_groups_write_storm", "top_groups_pairs",
                          "top_groups_pairs_scrub", "top_groups_row11", "top_groups_row12", "top_groups_share",
                          "top_groups_crc", "top_groups_odd_requests", "top_groups_restart",
                          "top_groups_excluded_partial"};

task automatic run_groups_test(input string name, output bit found);
  found = 1'b0;
  foreach (groups_tests[i]) if (groups_tests[i] == name) found = 1'b1;
  if (!found) return;
  groups_require(2);
  case (name)
    "top_groups_stream": test_groups_stream();
    "top_groups_rready_low": test_groups_rready_low();
    "top_groups_write_storm": test_groups_write_storm();
    "top_groups_pairs": test_groups_pairs();
    "top_groups_pairs_scrub": test_groups_pairs_scrub();
    "top_groups_row11": test_groups_row11();
    "top_groups_row12": test_groups_row12();
    "top_groups_share": test_groups_share();
    "top_groups_crc": test_groups_crc();
    "top_groups_odd_requests": test_groups_odd_requests();
    "top_groups_restart": begin
      fault_start(1'b1);
      test_groups_restart();
    end
    "top_groups_excluded_partial": begin
      fault_start(1'b0);
      test_groups_excluded_partial();
    end
    default: ;
  endcase
endtask
