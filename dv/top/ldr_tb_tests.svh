// Top-level tests, included in the body of ldr_tb_top.

string test_name;
longint unsigned seed;
bit [NumChannels-1:0] fault_free = 4'hf;
localparam int SlotsPerFrame = FrameCycles - 1;
localparam longint Words = longint'(1) << WordsLog2;
localparam realtime FrameTime = FrameCycles * NominalPeriod;

// COMMON STEPS
task automatic cycles(input int n);
  repeat (n) @(posedge clk[0]);
endtask

task automatic power_up(input bit spread_ppm, input int max_stagger);
  int stagger[NumChannels];
  for (int ch = 0; ch < NumChannels; ch++) begin
    real ppm;
    ppm = spread_ppm ? real'(rng_range(0, 200)) - 100.0 : 0.0;
    clock_setup(ch, ppm, real'(rng_range(0, 2083)));
    core_rst_req[ch] = 1'b1;
    for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b1;
    stagger[ch] = int'(rng_range(0, max_stagger));
  end
  for (int ch = 0; ch < NumChannels; ch++) begin
    for (int l = 0; l < NumLinks; l++) begin
      phy_relock(ch, l, int'(rng_range(0, FlitW - 1)));
      phy_phase(ch, l, real'(rng_range(0, 2000)));
    end
  end
  for (int ch = 0; ch < NumChannels; ch++) clock_start(ch);
  cycles(24);

  for (int ch = 0; ch < NumChannels; ch++) begin
    for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b0;
  end
  for (int t = 0; t <= max_stagger; t++) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (stagger[ch] == t) core_rst_req[ch] = 1'b0;
    end
    cycles(1);
  end
endtask

task automatic wait_clusters();
  bit all;
  do begin
    cycles(16);
    all = 1'b1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (running[ch] && !chan_released(ch)) all = 1'b0;
    end
  end while (!all);
  $display("%t clusters released", $realtime);
endtask

function automatic longint max_cc();
  longint value;
  value = 0;
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (running[ch] && chan_cc(ch) > value) value = chan_cc(ch);
  end
  return value;
endfunction

function automatic longint min_cc();
  longint value;
  value = NoCycle;
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (running[ch] && compared[ch] && chan_cc(ch) < value) value = chan_cc(ch);
  end
  return value;
endfunction

// First cluster cycle that no channel has reached yet, with room to spare.
function automatic longint issue_base();
  return max_cc() + 16;
endfunction

task automatic wait_cc(input longint target);
  while (min_cc() < target) cycles(8);
endtask

task automatic run_until_done();
  bit all;
  do begin
    cycles(32);
    all = 1'b1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (running[ch] && !chan_done(ch)) all = 1'b0;
    end
  end while (!all);
  cycles(64);
  compare_channels(min_cc() - 1);
endtask

function automatic longint random_word(input int span);
  return longint'(rng_range(0, span - 1));
endfunction

function automatic logic [AxiAddrW-1:0] word_addr(input longint word);
  return AxiAddrW'(word << 3);
endfunction

// Random strobe, full with the given chance in percent, never empty.
function automatic logic [7:0] random_strobe(input int full_pct);
  logic [7:0] strobe;
  if (int'(rng_range(0, 99)) < full_pct) return 8'hff;
  do strobe = 8'(rng_next()); while (strobe == 8'h00);
  return strobe;
endfunction

// Writes a region with random data and waits for every B.
task automatic fill_region(input longint first, input int words);
  longint cc;
  cc = issue_base();
  for (longint w = first; w < first + words; w += 8) begin
    void'(push_write(cc, 4'h1, word_addr(w), 8, BurstIncr, "fill"));
    cc += 2;
  end
  run_until_done();
endtask

// TEST END
task automatic finish_test();
  string names;
  if (latency_count > 0) begin
    real mean;
    real variance;
    mean = latency_sum / real'(latency_count);
    variance = latency_sq_sum / real'(latency_count) - mean * mean;
    if (variance < 1.0e-9) variance = 0.0;
    $display("METRIC latency_count %0d", latency_count);
    $display("METRIC latency_min %0d", latency_min);
    $display("METRIC latency_max %0d", latency_max);
    $display("METRIC latency_mean %0.3f", mean);
    $display("METRIC latency_variance %0.6f", variance);
    if (latency_min != int'(ReadLatencySlots) || latency_max != int'(ReadLatencySlots)) begin
      fail($sformatf("first-beat latency ranged %0d to %0d", latency_min, latency_max));
    end
  end
  $display("%t %s: %0d R beats and %0d B responses checked", $realtime, test_name, beats_checked, b_checked);
  foreach (cover_hits[name]) names = {names, $sformatf(" %s=%0d", name, cover_hits[name])};
  $display("COVER%s", names);
  if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
  $display("PASS %s", test_name);
  $finish;
endtask

function automatic void require(input string point);
  if (hits(point) == 0) fail($sformatf("cover point '%s' was never reached", point));
endfunction

// FRAME MEASUREMENTS
// Largest edge spread of the given channels over the frames whose markers all lie
// after the given time.
function automatic real max_spread(input bit [NumChannels-1:0] set, input realtime after, output int frames);
  int reference;
  real worst;
  worst = 0.0;
  frames = 0;
  reference = 0;
  while (!set[reference]) reference++;
  foreach (mark_log[reference][i]) begin
    real spread;
    if (mark_log[reference][i].kind != CtrlMarker || mark_log[reference][i].t <= after) continue;
    spread = edge_spread(set, mark_log[reference][i].frame, mark_log[reference][i].t - FrameTime / 2);
    if (spread < 0.0) begin
      // the run may end between two channels' markers of one frame
      if (mark_log[reference][i].t < $realtime - FrameTime / 2) begin
        fail($sformatf("frame %0d has no marker in every channel of %b", mark_log[reference][i].frame, set));
      end
      continue;
    end
    frames++;
    if (spread > worst) worst = spread;
  end
  return worst;
endfunction

// Time of the first frame edge from which the set keeps matching markers within three
// cycles for four frames, or -1.
function automatic realtime lock_time(input bit [NumChannels-1:0] set, input realtime after);
  int reference;
  reference = 0;
  while (!set[reference]) reference++;
  foreach (mark_log[reference][i]) begin
    bit good;
    if (mark_log[reference][i].kind != CtrlMarker || mark_log[reference][i].t <= after) continue;
    good = 1'b1;
    for (int f = 0; f < 4; f++) begin
      real spread;
      spread = edge_spread(set, mark_log[reference][i].frame + FrameNumW'(f),
                           mark_log[reference][i].t + f * FrameTime - FrameTime / 2);
      if (spread < 0.0 || spread > 3.0) good = 1'b0;
    end
    if (good) return mark_log[reference][i].t;
  end
  return -1.0;
endfunction

// TESTS
task automatic test_rw_basic();
  longint cc;
  power_up(1'b0, 4);
  wait_clusters();
  cc = issue_base();
  for (int i = 0; i < 8; i++) begin
    void'(push_write(cc + i * 4, 4'(i), word_addr(i * 16), 8, BurstIncr, "basic write"));
  end
  for (int i = 0; i < 8; i++) begin
    void'(push_read(cc + 200 + i * 3, 4'(i), word_addr(i * 16), 8, BurstIncr, "basic read"));
  end
  for (int i = 0; i < 8; i++) begin
    ldr_tb_aw_cmd write;
    write = push_write(cc + 400 + i * 4, 4'(i), word_addr(i * 16 + 2), 2, BurstIncr, "basic partial");
    write.strb[0] = 8'h0f;
    write.strb[1] = 8'h81;
  end
  for (int i = 0; i < 8; i++) begin
    void'(push_read(cc + 600 + i * 3, 4'(i), word_addr(i * 16), 4, BurstIncr, "basic reread"));
  end
  run_until_done();
  if (beats_checked < 4 * (64 + 32) || b_checked < 4 * 16) fail("too few responses");
endtask

task automatic test_rw_random();
  longint cc;
  power_up(1'b1, 40);
  wait_clusters();
  rready_busy_pct = 30;
  bready_busy_pct = 30;
  wvalid_gap_pct = 20;
  cc = issue_base();
  for (int i = 0; i < 400; i++) begin
    int beats;
    longint word;
    cc += rng_range(0, 5);
    beats = int'(rng_range(1, 16));
    word = random_word(96 - beats) + (rng_range(0, 3) == 0 ? 1024 : 0);
    if (rng_range(0, 99) < 45) begin
      void'(push_read(cc, 4'(rng_range(0, 15)), word_addr(word), beats, BurstIncr, "random read"));
    end else begin
      ldr_tb_aw_cmd write;
      write = push_write(cc, 4'(rng_range(0, 15)), word_addr(word), beats, BurstIncr, "random write");
      for (int b = 0; b < beats; b++) write.strb[b] = random_strobe(60);
    end
  end
  run_until_done();
  require("R backpressure");
  require("B backpressure");
  require("first beat behind R backpressure");
endtask

// Design review finding 2: one word written twice back to back, partial and full.
task automatic test_order();
  logic [7:0] first_strobe[6] = '{8'h01, 8'h01, 8'hff, 8'hff, 8'h01, 8'h0f};
  logic [7:0] second_strobe[6] = '{8'hff, 8'hff, 8'h01, 8'h10, 8'h02, 8'h3c};
  int second_id[6] = '{1, 2, 1, 2, 1, 3};
  longint cc;
  power_up(1'b0, 8);
  wait_clusters();
  rready_busy_pct = 10;
  bready_busy_pct = 10;
  cc = issue_base();
  for (int rep = 0; rep < 4; rep++) begin
    for (int c = 0; c < 6; c++) begin
      longint word;
      ldr_tb_aw_cmd write;
      word = 64 + rep * 8 + c;
      write = push_write(cc, 4'h1, word_addr(word), 1, BurstIncr, "order first");
      write.strb[0] = first_strobe[c];
      write = push_write(cc, 4'(second_id[c]), word_addr(word), 1, BurstIncr, "order second");
      write.strb[0] = second_strobe[c];
      void'(push_read(cc + 1 + rep, 4'h5, word_addr(word), 1, BurstIncr, "order in flight"));
      void'(push_read(cc + 150, 4'h6, word_addr(word), 1, BurstIncr, "order after B"));
      cc += 3;
    end
    cc += 160;
  end

  // overlapping bursts: partial burst, then a full burst over its last half
  for (int rep = 0; rep < 4; rep++) begin
    ldr_tb_aw_cmd write;
    write = push_write(cc, 4'h2, word_addr(200 + rep * 16), 4, BurstIncr, "order partial burst");
    for (int b = 0; b < 4; b++) write.strb[b] = random_strobe(0);
    void'(push_write(cc, 4'(rep), word_addr(202 + rep * 16), 4, BurstIncr, "order full burst"));
    write = push_write(cc, 4'h2, word_addr(203 + rep * 16), 2, BurstIncr, "order partial tail");
    for (int b = 0; b < 2; b++) write.strb[b] = random_strobe(0);
    void'(push_read(cc + 150, 4'h7, word_addr(200 + rep * 16), 8, BurstIncr, "order burst after B"));
    cc += 8;
  end
  run_until_done();
  require("exact read");
endtask

// Design review finding 3: error bursts, each followed by a normal read.
task automatic test_illegal_bursts();
  longint cc;
  ldr_tb_ar_cmd read;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 64);
  fill_region(504, 16);
  rready_busy_pct = 15;
  cc = issue_base();
  read = push_read(cc, 4'h1, word_addr(8), 64, BurstIncr, "ARLEN 63");
  void'(push_read(cc, 4'h2, word_addr(8), 4, BurstIncr, "after ARLEN 63"));
  read = push_read(cc + 400, 4'h3, word_addr(16), 256, BurstIncr, "ARLEN 255");
  void'(push_read(cc + 400, 4'h4, word_addr(16), 4, BurstIncr, "after ARLEN 255"));
  read = push_read(cc + 900, 4'h5, word_addr(24), 4, 2'b10, "WRAP");
  void'(push_read(cc + 900, 4'h6, word_addr(24), 4, BurstIncr, "after WRAP"));
  read = push_read(cc + 1000, 4'h7, word_addr(32), 4, 2'b00, "FIXED");
  void'(push_read(cc + 1000, 4'h8, word_addr(32), 1, BurstIncr, "after FIXED"));
  read = push_read(cc + 1100, 4'h9, word_addr(508), 8, BurstIncr, "4 KiB crossing");
  void'(push_read(cc + 1100, 4'ha, word_addr(508), 4, BurstIncr, "after 4 KiB crossing"));
  for (int i = 0; i < 5; i++) begin
    if (!ar_stream[ar_stream.size() - 2 - 2 * i].illegal) fail("test setup: burst not illegal");
  end

  // illegal writes consume their data and change nothing
  void'(push_write(cc + 1200, 4'h1, word_addr(40), 64, BurstIncr, "AWLEN 63"));
  void'(push_write(cc + 1200, 4'h2, word_addr(48), 4, 2'b10, "AW WRAP"));
  void'(push_write(cc + 1200, 4'h3, word_addr(56), 2, 2'b00, "AW FIXED"));
  void'(push_write(cc + 1200, 4'h4, word_addr(510), 4, BurstIncr, "AW 4 KiB crossing"));
  void'(push_write(cc + 1200, 4'h5, word_addr(0), 1, BurstIncr, "after illegal writes"));
  void'(push_read(cc + 1500, 4'h6, word_addr(40), 16, BurstIncr, "reread after illegal writes"));
  void'(push_read(cc + 1500, 4'h6, word_addr(56), 8, BurstIncr, "reread after illegal writes"));
  void'(push_read(cc + 1500, 4'h6, word_addr(504), 8, BurstIncr, "reread after illegal writes"));
  run_until_done();
  require("illegal read beat");
endtask

// Reads of written data while one kind of fault is applied throughout.
task automatic fault_traffic(input int reads, input longint first, input int span, input bit with_writes);
  longint cc;
  cc = issue_base();
  for (int i = 0; i < reads; i++) begin
    int beats;
    beats = int'(rng_range(1, 8));
    cc += rng_range(1, 6);
    if (with_writes && rng_range(0, 9) == 0) begin
      ldr_tb_aw_cmd write;
      write = push_write(cc, 4'(rng_range(0, 15)), word_addr(first + random_word(span - beats)), beats,
                         BurstIncr, "fault write");
      for (int b = 0; b < beats; b++) write.strb[b] = random_strobe(50);
    end else begin
      void'(push_read(cc, 4'(rng_range(0, 15)), word_addr(first + random_word(span - beats)), beats,
                      BurstIncr, "fault read"));
    end
  end
endtask

// Link CRC errors: single and burst bit errors on random links during reads.
task automatic test_fault_crc();
  longint end_cc;
  power_up(1'b1, 16);
  wait_clusters();
  fill_region(0, 128);
  fault_traffic(500, 0, 128, 1'b1);
  end_cc = ar_stream[ar_stream.size() - 1].issue_cc;
  while (min_cc() < end_cc) begin
    int sender;
    int link;
    logic [FlitW-1:0] mask;
    cycles(int'(rng_range(3, 20)));
    sender = int'(rng_range(0, 3));
    link = int'(rng_range(0, 2));
    mask = '0;
    mask[rng_range(0, FlitW-1)] = 1'b1;
    if (rng_range(0, 3) == 0) mask = {rng_next(), 8'(rng_next())};
    phy_flip(sender, link, mask);
    hit("flit error injected");
  end
  run_until_done();
endtask

// A faulty sender: one channel tampers the payload of its data flits towards one
// neighbour with a valid CRC, a different neighbour each time.
task automatic test_fault_two_faced_share();
  longint end_cc;
  int bad;
  power_up(1'b0, 16);
  wait_clusters();
  fill_region(0, 128);
  bad = int'(rng_range(0, 3));
  fault_traffic(500, 0, 128, 1'b1);
  end_cc = ar_stream[ar_stream.size() - 1].issue_cc;
  while (min_cc() < end_cc) begin
    cycles(int'(rng_range(1, 6)));
    phy_tamper(bad, int'(rng_range(0, 2)), 32'(rng_next()) | 32'h1);
    hit("tampered share sent");
  end
  run_until_done();
endtask

// Corrupted shares in one channel's SRAM, remote for three observers and local for one.
task automatic test_fault_share(input bit with_skew);
  longint cc;
  int late;
  late = 3;
  // The late channel's shares arrive at the edge of the allowed skew. The delay is set
  // before power-up, because a PHY delay changed under traffic replays flits with good
  // CRCs, which shift that link's slots until the next marker.
  if (with_skew) begin
    for (int l = 0; l < NumLinks; l++) phy_delay(late, l, 3);
  end
  power_up(1'b0, 16);
  wait_clusters();
  fill_region(0, 128);
  for (int round = 0; round < 8; round++) begin
    int victim;
    longint words[4];
    victim = with_skew ? int'(rng_range(0, 2)) : round % NumChannels;
    for (int i = 0; i < 4; i++) begin
      logic [ShareW-1:0] share;
      logic [ShareW-1:0] mask;
      words[i] = round * 16 + i * 3;
      share_peek(victim, words[i], share);
      if (share != enc_share(victim, models[0].newest(words[i]))) begin
        fail($sformatf("ch%0d stored share %08h of word %0h, the code gives %08h", victim, share, words[i],
                       enc_share(victim, models[0].newest(words[i]))));
      end
      do mask = 32'(rng_next()); while (mask == '0);
      share_poke(victim, words[i], share ^ mask);
    end
    cc = issue_base();
    for (int i = 0; i < 4; i++) begin
      void'(push_read(cc + i, 4'(i), word_addr(words[i]), 1, BurstIncr,
                      $sformatf("corrupt share of ch%0d", victim)));
    end
    run_until_done();
    for (int i = 0; i < 4; i++) begin
      logic [ShareW-1:0] share;
      share_peek(victim, words[i], share);
      if (share != enc_share(victim, models[0].newest(words[i]))) hit("read with corrupted share");
      else hit("share repaired before the check");
    end
  end
  require("read with corrupted share");
endtask

// Back-to-back 8-beat read bursts, measured over whole frames.
task automatic test_throughput();
  longint cc;
  int frames;
  longint beats;
  real fraction;
  int first_frame;
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 256);
  strict_beats = 1'b1;
  cc = issue_base();
  first_frame = g_chan[0].u_bfm.frame_beats.size() + 1;
  for (int i = 0; i < (6 * SlotsPerFrame) / 8; i++) begin
    void'(push_read(cc, 4'(i), word_addr(random_word(32) * 8), 8, BurstIncr, "throughput"));
  end
  run_until_done();

  // skip the frames where the stream filled and drained
  frames = 0;
  beats = 0;
  for (int f = first_frame; f < first_frame + 3; f++) begin
    beats += g_chan[0].u_bfm.frame_beats[f];
    frames++;
  end
  if (frames < 3) fail($sformatf("only %0d whole frames measured", frames));
  fraction = real'(beats) / real'(frames * SlotsPerFrame);
  $display("METRIC throughput_frame_cycles %0d", FrameCycles);
  $display("METRIC throughput_frames %0d", frames);
  $display("METRIC throughput %0.4f", fraction);
  if (FrameCycles == FrameCyclesFull && fraction < 0.97) begin
    fail($sformatf("R beats in %0.2f%% of active cycles, target 97%%", 100.0 * fraction));
  end
  begin
    int expected;
    expected = 0;
    for (int s = 0; s < SlotsPerFrame; s++) expected += is_proc_slot(s, FrameCycles);
    $display("METRIC throughput_schedule %0.4f", real'(expected) / real'(SlotsPerFrame));
    if (beats != longint'(expected) * frames) begin
      fail($sformatf("%0d beats in %0d frames, the schedule offers %0d a frame", beats, frames, expected));
    end
  end
endtask

// Bursts whose beats meet the frame edge, the command phase and scrub blocks.
task automatic test_burst_split();
  int targets[$];
  power_up(1'b0, 8);
  wait_clusters();
  fill_region(0, 64);
  strict_beats = 1'b1;
  targets = '{0, 1, 8, 32, 40, 47};
  for (int b = 0; b < 4; b++) targets.push_back(FrameCycles / ScrubBlocks - 8 + b * FrameCycles / ScrubBlocks);
  foreach (targets[i]) begin
    longint cc;
    longint slot0;
    int start_slot;
    cc = issue_base();
    slot0 = chan_slot0(0);
    // AR in the slot that puts the first beat three processor slots ahead of the target
    start_slot = (targets[i] - 3 - int'(ArToTx) + 2 * SlotsPerFrame) % SlotsPerFrame;
    while (!is_proc_slot((start_slot + int'(ArToTx)) % SlotsPerFrame, FrameCycles)) begin
      start_slot = (start_slot + SlotsPerFrame - 1) % SlotsPerFrame;
    end
    while (((cc - slot0) % SlotsPerFrame + SlotsPerFrame) % SlotsPerFrame != start_slot) cc++;
    void'(push_read(cc, 4'(i), word_addr(i * 4), 16, BurstIncr, $sformatf("split at slot %0d", targets[i])));
    run_until_done();
  end
endtask

// Receive reset of one link at a time in mid-traffic.
task automatic test_rx_reset();
  longint end_cc;
  power_up(1'b1, 16);
  wait_clusters();
  fill_region(0, 128);
  fault_traffic(600, 0, 128, 1'b1);
  end_cc = ar_stream[ar_stream.size() - 1].issue_cc;
  while (min_cc() < end_cc - 200) begin
    int chan;
    int link;
    cycles(int'(rng_range(100, 400)));
    chan = int'(rng_range(0, 3));
    link = int'(rng_range(0, 2));
    // a reset at a random phase of its clock
    #(real'(rng_range(0, 2000)));
    rx_rst_req[chan][link] = 1'b1;
    cycles(int'(rng_range(16, 40)));
    rx_rst_req[chan][link] = 1'b0;
    hit("link receive reset");
  end
  run_until_done();
endtask

// Core reset of one channel in mid-traffic. Its cluster stays in reset, and the other
// three keep answering with its share missing, then wrong (zeroed), until the end.
task automatic test_core_reset();
  longint end_cc;
  int victim;
  power_up(1'b1, 16);
  wait_clusters();
  fill_region(0, 128);
  victim = int'(rng_range(0, 3));
  fault_traffic(900, 0, 128, 1'b1);
  end_cc = ar_stream[ar_stream.size() - 1].issue_cc;
  wait_cc(min_cc() + 300);
  running[victim] = 1'b0;
  compared[victim] = 1'b0;
  core_rst_req[victim] = 1'b1;
  cycles(20 + int'(rng_range(0, 10)));
  core_rst_req[victim] = 1'b0;
  hit("core reset");
  wait_cc(end_cc);
  run_until_done();
  if (cluster_rst[victim] !== 1'b1) fail($sformatf("ch%0d cluster left reset after a lone core reset", victim));
endtask

// A byte write to a never-written word right after power-up.
task automatic test_fresh_byte_write();
  longint cc;
  ldr_tb_aw_cmd write;
  power_up(1'b1, 16);
  cc = 1;
  for (int i = 0; i < 8; i++) begin
    write = push_write(cc + i, 4'(i), word_addr(300 + i), 1, BurstIncr, "fresh byte write");
    write.strb[0] = 8'h01 << i;
  end
  void'(push_read(cc + 120, 4'h9, word_addr(300), 8, BurstIncr, "fresh reread"));
  wait_clusters();
  run_until_done();
  if (b_log[0].size() < 8) fail("byte writes not answered");
  foreach (b_log[0][i]) begin
    if (b_log[0][i].resp != RespOkay) fail("byte write answered with an error");
  end
endtask

// Health words of every channel's own records, one frame a line.
function automatic void show_health_words();
  longint last;
  last = -1;
  for (int ch = 0; ch < NumChannels; ch++) begin
    foreach (cmd_log[ch][0][f]) if (f > last) last = f;
  end
  for (longint f = 0; f <= last; f++) begin
    string line;
    line = $sformatf("frame %0d health", f);
    for (int ch = 0; ch < NumChannels; ch++) begin
      record_t own;
      if (own_record(ch, f, own)) line = {line, $sformatf(" %08h", own.health)};
      else line = {line, " --------"};
    end
    $display("%s", line);
  end
endfunction

// Initial synchronization from random phases, measured from the last reset release.
task automatic test_sync(input int fault_mode);
  realtime locked;
  real frames;
  int bad;
  bad = 3;
  fault_free = 4'b0111;
  compared = 4'b0111;
  if (fault_mode == 1) begin
    for (int l = 0; l < NumLinks; l++) phy_drop(bad, l, 1'b1);
  end else if (fault_mode == 2) begin
    // each neighbour sees its own edge of the bad channel
    phy_delay(bad, link_to(bad, 0), 0);
    phy_delay(bad, link_to(bad, 1), 20);
    phy_delay(bad, link_to(bad, 2), 40);
  end else begin
    fault_free = 4'hf;
    compared = 4'hf;
  end
  running = fault_free;
  power_up(1'b1, 2 * FrameCycles);
  cycles(12 * FrameCycles);
  locked = lock_time(fault_free, last_release);
  if (locked < 0.0) begin
    fail("channels never locked");
    frames = -1.0;
  end else begin
    frames = (locked - last_release) / FrameTime;
  end
  $display("METRIC frames_to_sync %0.2f", frames);
  if (frames > 8.0) fail($sformatf("lock took %0.2f frames, target 8", frames));
  begin
    int guard;
    bit all;
    guard = 0;
    do begin
      cycles(16);
      all = 1'b1;
      for (int ch = 0; ch < NumChannels; ch++) if (running[ch] && !chan_released(ch)) all = 1'b0;
    end while (!all && ++guard < 24 * FrameCycles / 16);
    if (!all) begin
      show_health_words();
      fail("not every fault-free cluster was released within 24 frames of the lock");
      return;
    end
  end
  begin
    longint cc;
    cc = issue_base();
    for (int i = 0; i < 16; i++) void'(push_read(cc + i * 7, 4'(i), word_addr(i * 8), 4, BurstIncr, "after sync"));
    for (int i = 0; i < 4; i++) void'(push_write(cc + 2 + i * 9, 4'(i), word_addr(i * 8), 2, BurstIncr, "after sync"));
    run_until_done();
  end
  begin
    int measured;
    real spread;
    spread = max_spread(fault_free, locked, measured);
    $display("METRIC edge_spread %0.3f", spread);
    if (spread > 3.0) fail($sformatf("edge spread %0.3f cycles after lock", spread));
  end
endtask

// Frame skew with spread oscillators and one channel showing different edges.
task automatic test_skew(input bit early_late);
  test_skew_ppm(early_late, '{100.0, -100.0, 37.0, -64.0});
endtask

task automatic test_skew_ppm(input bit early_late, input real ppm[NumChannels]);
  realtime locked;
  real spread;
  int measured;
  int bad;
  bad = 3;
  fault_free = 4'b0111;
  compared = 4'b0111;
  running = 4'b0111;
  for (int ch = 0; ch < NumChannels; ch++) clock_setup(ch, ppm[ch], real'(rng_range(0, 2083)));
  if (early_late) begin
    phy_delay(bad, link_to(bad, 0), 0);
    phy_delay(bad, link_to(bad, 1), 5);
    phy_delay(bad, link_to(bad, 2), 2);
  end else begin
    phy_delay(bad, link_to(bad, 0), 3);
    phy_delay(bad, link_to(bad, 1), 0);
    phy_delay(bad, link_to(bad, 2), 6);
  end
  // power_up draws new clock rates, so the spread is set again before the clocks start
  begin
    int stagger;
    for (int ch = 0; ch < NumChannels; ch++) begin
      core_rst_req[ch] = 1'b1;
      for (int l = 0; l < NumLinks; l++) begin
        rx_rst_req[ch][l] = 1'b1;
        phy_relock(ch, l, int'(rng_range(0, FlitW - 1)));
      end
    end
    for (int ch = 0; ch < NumChannels; ch++) clock_start(ch);
    cycles(24);
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b0;
      core_rst_req[ch] = 1'b0;
    end
  end
  wait_clusters();
  fault_traffic(300, 0, 64, 1'b0);
  run_until_done();
  cycles((FrameCycles == FrameCyclesFull ? 12 : 40) * FrameCycles);
  locked = lock_time(fault_free, last_release);
  if (locked < 0.0) fail("channels never locked");
  spread = max_spread(fault_free, locked, measured);
  $display("METRIC edge_spread %0.3f", spread);
  $display("METRIC edge_spread_frames %0d", measured);
  if (spread > 3.0) fail($sformatf("edge spread %0.3f cycles, target 3", spread));
  if (measured < 10) fail($sformatf("only %0d frames measured", measured));
endtask

// MAIN
initial begin
  if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng_seed(seed);
  rs_load("dv/tests/cases/rs_enc_table.hex");
  for (int ch = 0; ch < NumChannels; ch++) begin
    core_rst_req[ch] = 1'b1;
    for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b1;
  end
  $display("test %s seed %0d frame %0d words %0d", test_name, seed, FrameCycles, Words);
  watchdog_limit = 60 * FrameCycles + 40000;
  void'($value$plusargs("watchdog=%d", watchdog_limit));

  case (test_name)
    "top_rw_basic": test_rw_basic();
    "top_rw_random": test_rw_random();
    "top_order": test_order();
    "top_illegal_bursts": test_illegal_bursts();
    "top_fault_crc": test_fault_crc();
    "top_fault_two_faced_share": test_fault_two_faced_share();
    "top_fault_share": test_fault_share(1'b0);
    "top_fault_skew_share": test_fault_share(1'b1);
    "top_throughput": test_throughput();
    "top_burst_split": test_burst_split();
    "top_rx_reset": test_rx_reset();
    "top_core_reset": test_core_reset();
    "top_fresh_byte_write": test_fresh_byte_write();
    "top_sync_clean": test_sync(0);
    "top_sync_silent": test_sync(1);
    "top_sync_two_faced": test_sync(2);
    "top_skew_two_faced": test_skew(1'b0);
    "top_skew_early_late": test_skew(1'b1);
    default: begin
      bit found;
      run_scx_test(test_name, found);
      if (!found) run_fault_test(test_name, found);
      if (!found) run_release_test(test_name, found);
      if (!found) run_review_test(test_name, found);
      if (!found) run_groups_test(test_name, found);
      if (!found) $fatal(1, "unknown test %s", test_name);
    end
  endcase
  finish_test();
end
