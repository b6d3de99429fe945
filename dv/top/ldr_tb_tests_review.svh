// Top-level tests of the agreed policy settings, link compensation, restart and link slips.

// FRAME LOOKUPS
// Time of the marker a channel launched for a frame number, or -1.
function automatic realtime review_marker_time(input int chan, input longint frame);
  for (int i = mark_log[chan].size() - 1; i >= 0; i--) begin
    if (mark_log[chan][i].kind == CtrlMarker && mark_log[chan][i].frame == FrameNumW'(frame)) return mark_log[chan][i].t;
  end
  return -1.0;
endfunction

// Frame ended by the channel's frame edge nearest to now. It is taken from the testbench's
// own count of the channel's active cycles, which names frame and slot in the cycle they
// start. The last marker on the line would name the new frame only a cycle or two after
// its edge, and a change seen in that gap would be given to the wrong frame.
function automatic longint review_edge_frame(input int chan);
  longint cc;
  cc = axis_cc(chan);
  return cc / SlotsPerFrame - (cc % SlotsPerFrame < SlotsPerFrame / 2 ? 1 : 0);
endfunction

// Largest edge spread of a set over the reference channel's frames launched between two
// times, and the number of frames measured.
function automatic real review_spread(input bit [NumChannels-1:0] set, input realtime first, input realtime last,
                                      output int frames);
  int reference;
  real worst;
  worst = 0.0;
  frames = 0;
  reference = 0;
  while (!set[reference]) reference++;
  foreach (mark_log[reference][i]) begin
    real spread;
    if (mark_log[reference][i].kind != CtrlMarker || mark_log[reference][i].t < first ||
        mark_log[reference][i].t > last) continue;
    spread = edge_spread(set, mark_log[reference][i].frame, mark_log[reference][i].t - FrameTime / 2);
    if (spread < 0.0) begin
      fail($sformatf("frame %0d has no marker in every channel of %b", mark_log[reference][i].frame, set));
      continue;
    end
    frames++;
    if (spread > worst) worst = spread;
  end
  return worst;
endfunction

`include "ldr_tb_share_probe.svh"

// CLUSTER RESET TRANSITIONS
// Frame whose edge brings the first rise and the following fall of every channel's cluster
// reset, found by polling each cycle until every channel of the set has fallen again.
task automatic review_watch_restart(input bit [NumChannels-1:0] set, input int frames,
                                    output longint rise[NumChannels], output longint fall[NumChannels]);
  bit done;
  int guard;
  logic previous[NumChannels];
  for (int c = 0; c < NumChannels; c++) begin
    rise[c] = -1;
    fall[c] = -1;
    previous[c] = cluster_rst[c];
  end
  guard = 0;
  do begin
    cycles(1);
    done = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (previous[c] !== 1'b1 && cluster_rst[c] === 1'b1 && rise[c] < 0) rise[c] = review_edge_frame(c);
      if (previous[c] === 1'b1 && cluster_rst[c] === 1'b0 && fall[c] < 0) fall[c] = review_edge_frame(c);
      previous[c] = cluster_rst[c];
      if (set[c] && fall[c] < 0) done = 1'b0;
    end
    if (++guard > frames * FrameCycles) begin
      fail($sformatf("cluster reset of %b not released within %0d frames", set, frames));
      return;
    end
  end while (!done);
endtask

// COMMAND MODEL
// Edge (the frame it ends) at which a command word executes by the command rule, from the
// records that the reference channel agreed, or -1.
function automatic longint review_command_edge(input int reference, input longint first, input longint last,
                                               input cmd_word_t word, input int watchdog);
  int count;
  count = 0;
  for (longint f = first; f <= last; f++) begin
    record_t own;
    bit [NumChannels-1:0] electorate;
    bit [NumChannels-1:0] sent;
    int outcome;
    if (!own_record(reference, f, own)) return -1;
    for (int s = 0; s < NumChannels; s++) begin
      record_t rec;
      logic [RecordW-1:0] bits;
      rec = agreed_record(reference, s, f);
      bits = rec;
      electorate[s] = rec.health.adopted && !own.health.exclude[s];
      sent[s] = bits[PayloadW*5+:16] == word[15:0];
    end
    count = 2 * $countones(electorate & sent) > $countones(electorate) ? count + 1 : 0;
    outcome = command_executes(electorate, sent, count, watchdog > 1 ? watchdog : 1);
    if (outcome != 0) return f;
  end
  return -1;
endfunction

// A set of channels writes one register with its PREADY in a given cluster cycle.
task automatic review_timed_write(input bit [NumChannels-1:0] set, input longint ready_cc,
                                  input logic [ApbAddrW-1:0] addr, input logic [31:0] data, input string what);
  int tag;
  tag = timed_apb_push(set, ready_cc - 3, 1'b1, addr, data);
  timed_apb_wait(set, tag, ready_cc, what);
endtask

// POLICY SETTINGS AT A LATE JOIN
// A late joiner must decide with the settings agreed by the channels that ran before it,
// not with its own reset values. The joiner's reset would accuse it by count, so the
// threshold is 0 while it joins, and the peers then lower it to 3. Two round-1 words from
// the faulty channel fail their CRC towards the joiner and one peer in the frames around
// that write, which makes both accuse the faulty channel exactly when the new threshold
// takes effect, at the start of the second frame after the write.
task automatic test_review_join_policy();
  int joiner;
  int faulty;
  int accuser;
  int bystander;
  bit [NumChannels-1:0] others;
  bit [NumChannels-1:0] voters;
  longint reset_frame;
  longint adopted;
  longint write_frame;
  longint command_frame;
  longint expected_edge;
  longint rise[NumChannels];
  longint fall[NumChannels];
  cmd_word_t word;
  cmd_word_t dissent;
  fault_allow_frames(700);

  joiner = int'(rng_range(0, 3));
  faulty = (joiner + int'(rng_range(1, 3))) % NumChannels;
  accuser = -1;
  bystander = -1;
  for (int c = 0; c < NumChannels; c++) begin
    if (c == joiner || c == faulty) continue;
    if (accuser < 0) accuser = c;
    else bystander = c;
  end
  if (rng_range(0, 1) == 1) begin
    int swap;
    swap = accuser;
    accuser = bystander;
    bystander = swap;
  end
  others = ~(4'b1 << joiner);
  $display("joiner ch%0d, faulty ch%0d, accusing peer ch%0d, bystander ch%0d", joiner, faulty, accuser, bystander);

  // Settings before the join
  fault_reg_write(RegAccuse, {12'd0, 4'd1, 16'd0});
  fault_reg_write(RegWatchdog, {16'd0, 8'd6, 8'd5});
  fault_reg_write(RegScrub, 32'h0000_0021);
  fault_reg_write(RegRebuildRate, 32'd3);
  // Narrow band before the join
  fault_reg_write(RegFrameBand, 32'd1);
  fault_wait_edges(3);

  // Late join
  running[joiner] = 1'b0;
  compared[joiner] = 1'b0;
  lockstep_set[joiner] = 1'b0;
  reset_frame = frame_now() + 2;
  if (reset_frame < 96) reset_frame = 96;
  join_reset(joiner, reset_frame);
  adopted = -1;
  for (int frame = 0; frame < 60 && adopted < 0; frame++) begin
    fault_wait_edges(1);
    adopted = join_adopted_frame(joiner, reset_frame);
  end
  if (adopted < 0) begin
    fail($sformatf("ch%0d reset in frame %0d never adopted", joiner, reset_frame));
    return;
  end
  $display("ch%0d reset in frame %0d, adopted from frame %0d", joiner, reset_frame, adopted);
  hit("late join");

  // Peers rewrite the settings in frame n while the faulty channel sends bad words
  write_frame = adopted + 6;
  join_wait_frame(write_frame - 2);
  cycles(int'(Cmd2First + Cmd2Slots) + 40);
  for (int w = 0; w < 2; w++) begin
    cmd_fault(faulty, joiner, 1, w, 32'h0, 1'b1);
    cmd_fault(faulty, accuser, 1, w, 32'h0, 1'b1);
  end
  join_wait_frame(write_frame);
  review_timed_write(others, slot0_cc_of(write_frame) + 100, RegAccuse, {12'd0, 4'd1, 16'd3}, "ACCUSE rewrite");
  review_timed_write(others, slot0_cc_of(write_frame) + 120, RegWatchdog, {16'd0, 8'd7, 8'd3}, "WATCHDOG rewrite");
  review_timed_write(others, slot0_cc_of(write_frame) + 140, RegScrub, 32'h0000_0011, "SCRUB rewrite");
  review_timed_write(others, slot0_cc_of(write_frame) + 160, RegRebuildRate, 32'd4, "REBUILD_RATE rewrite");
  void'(fault_regs.write(RegAccuse, {12'd0, 4'd1, 16'd3}));
  void'(fault_regs.write(RegWatchdog, {16'd0, 8'd7, 8'd3}));
  void'(fault_regs.write(RegScrub, 32'h0000_0011));
  void'(fault_regs.write(RegRebuildRate, 32'd4));
  join_wait_frame(write_frame + 1);
  cycles(int'(Cmd2First + Cmd2Slots) + 40);
  cmd_fault_clear(faulty, -1);
  join_wait_frame(write_frame + 6);

  // Accusation and exclusion, the same in every fault-free channel
  for (longint f = write_frame - 1; f <= write_frame + 3; f++) begin
    string line;
    line = $sformatf("frame %0d health and record words 9, 8:", f);
    for (int c = 0; c < NumChannels; c++) begin
      record_t own;
      logic [RecordW-1:0] bits;
      if (!own_record(c, f, own)) continue;
      bits = own;
      line = {line, $sformatf(" ch%0d %08h %016h", c, own.health, 64'(bits >> (PayloadW * 8)))};
    end
    $display("%s", line);
  end
  for (longint f = adopted; f <= write_frame + 5; f++) begin
    for (int c = 0; c < NumChannels; c++) begin
      record_t own;
      logic [NumChannels-1:0] accuse;
      logic [NumChannels-1:0] exclude;
      if (!own_record(c, f, own)) begin
        fail($sformatf("ch%0d sent no record in frame %0d", c, f));
        continue;
      end
      accuse = '0;
      if (f == write_frame + 2 && (c == joiner || c == accuser)) accuse = 4'b1 << faulty;
      exclude = f > write_frame + 2 ? 4'b1 << faulty : '0;
      if ((f <= write_frame + 2 && own.health.accuse != accuse) || (c != faulty && own.health.exclude != exclude) ||
          !own.health.adopted) begin
        fail($sformatf("frame %0d: ch%0d%s health %08h (accuse %b, exclude %b), expected accuse %b, exclude %b", f, c,
                       c == joiner ? " (joiner)" : "", own.health, own.health.accuse, own.health.exclude, accuse,
                       exclude));
      end
      if (c == joiner && !own.health.cluster_hold) fail($sformatf("frame %0d: joiner not held", f));
      if (c != joiner && own.settings.narrow_band !== 1'b1) begin
        fail($sformatf("frame %0d: ch%0d record shows narrow band %0b, expected 1", f, c,
                       own.settings.narrow_band));
      end
    end
  end
  hit("accusation in the joiner's first frames");

  // Restart by a majority of the electorate, while the faulty channel sends another word
  fault_seq++;
  word = make_command(CmdRestart, 0, fault_seq);
  fault_seq++;
  dissent = make_command(CmdInclude, faulty, fault_seq);
  voters = others & ~(4'b1 << faulty);
  command_frame = frame_now() + 1;
  join_wait_frame(command_frame);
  begin
    int tag_voters;
    int tag_faulty;
    tag_voters = timed_apb_push(voters, slot0_cc_of(command_frame) + 97, 1'b1, RegCmd, 32'(word));
    tag_faulty = timed_apb_push(4'b1 << faulty, slot0_cc_of(command_frame) + 97, 1'b1, RegCmd, 32'(dissent));
    timed_apb_wait(voters, tag_voters, slot0_cc_of(command_frame) + 100, "restart command write");
    timed_apb_wait(4'b1 << faulty, tag_faulty, slot0_cc_of(command_frame) + 100, "dissenting command write");
  end
  lockstep_set = others;
  review_watch_restart(4'hf, 40, rise, fall);
  fault_note_restart();
  expected_edge = review_command_edge(accuser, command_frame + 1, command_frame + 12, word, 3);
  $display("restart executes by the model at the edge ending frame %0d; cluster reset rise %0d %0d %0d %0d, fall %0d %0d %0d %0d",
           expected_edge, rise[0], rise[1], rise[2], rise[3], fall[0], fall[1], fall[2], fall[3]);
  if (expected_edge != command_frame + 3) begin
    fail($sformatf("the records give the restart at the edge ending frame %0d, the watchdog of 3 gives %0d",
                   expected_edge, command_frame + 3));
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (c != joiner && rise[c] != expected_edge) begin
      fail($sformatf("ch%0d cluster reset rose in frame %0d, expected %0d", c, rise[c], expected_edge));
    end
    if (fall[c] != expected_edge + longint'(RestartHoldFrames)) begin
      fail($sformatf("ch%0d%s cluster reset fell in frame %0d, expected %0d", c, c == joiner ? " (joiner)" : "",
                     fall[c], expected_edge + longint'(RestartHoldFrames)));
    end
  end
  hit("majority restart with a joiner");

  // Every channel runs again, the faulty one still excluded
  set_lockstep(4'hf);
  fault_exclude = 4'b1 << faulty;
  fault_command_ok(CmdInclude, faulty);
  fault_exclude = '0;
  fault_expect_state('0, "faulty channel included after the restart");

  // Majority command against the faulty channel's word, with the watchdog rewritten by all
  fault_wait_edges(1);
  command_frame = frame_now() + 1;
  join_wait_frame(command_frame);
  review_timed_write(4'hf, slot0_cc_of(command_frame) + 100, RegWatchdog, {16'd0, 8'd4, 8'd2}, "WATCHDOG after the restart");
  void'(fault_regs.write(RegWatchdog, {16'd0, 8'd4, 8'd2}));
  fault_seq++;
  word = make_command(CmdClear, 0, fault_seq);
  fault_seq++;
  dissent = make_command(CmdExclude, joiner, fault_seq);
  voters = ~(4'b1 << faulty);
  join_wait_frame(command_frame + 1);
  begin
    int tag_voters;
    int tag_faulty;
    tag_voters = timed_apb_push(voters, slot0_cc_of(command_frame + 1) + 97, 1'b1, RegCmd, 32'(word));
    tag_faulty = timed_apb_push(4'b1 << faulty, slot0_cc_of(command_frame + 1) + 97, 1'b1, RegCmd, 32'(dissent));
    timed_apb_wait(voters, tag_voters, slot0_cc_of(command_frame + 1) + 100, "clear command write");
    timed_apb_wait(4'b1 << faulty, tag_faulty, slot0_cc_of(command_frame + 1) + 100, "dissenting command write");
  end
  join_wait_frame(command_frame + 9);
  expected_edge = review_command_edge(joiner, command_frame + 2, command_frame + 8, word, 2);
  $display("clear executes by the model at the edge ending frame %0d", expected_edge);
  if (expected_edge != command_frame + 3) begin
    fail($sformatf("the records give the clear at the edge ending frame %0d, the watchdog of 2 gives %0d",
                   expected_edge, command_frame + 3));
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (c == faulty) continue;
    for (longint f = command_frame + 2; f <= expected_edge + 1; f++) begin
      longint sent;
      sent = record_command(c, f);
      if (sent != (f <= expected_edge ? longint'(word[15:0]) : 0)) begin
        fail($sformatf("ch%0d%s sends command %04h in frame %0d, the clear executes at the edge ending frame %0d", c,
                       c == joiner ? " (joiner)" : "", sent, f, expected_edge));
      end
    end
  end
  fault_clear_counts();
  hit("majority command against a faulty word");

  lockstep_set = voters;
  fault_reg_expect(RegCmdStatus, 32'h0000_ff03, {16'd0, word.seq, 8'd0}, "command status of the clear");
  set_lockstep(4'hf);
  fault_expect_state('0, "nobody excluded at the end");
endtask

// LINK COMPENSATION ACROSS A RESTART
// The links into one channel are two cycles longer, and its LINK_COMP is raised to match.
// A restart keeps the setting, so no frame edge may move against the others.
function automatic void review_offsets(input int reference, input realtime first, input realtime last,
                                       output real offset[NumChannels], output int frames);
  real sum[NumChannels];
  for (int c = 0; c < NumChannels; c++) sum[c] = 0.0;
  frames = 0;
  foreach (mark_log[reference][i]) begin
    bit complete;
    real delta[NumChannels];
    if (mark_log[reference][i].kind != CtrlMarker || mark_log[reference][i].t < first ||
        mark_log[reference][i].t > last) continue;
    complete = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      realtime t;
      t = review_marker_time(c, longint'(mark_log[reference][i].frame));
      if (t < 0.0) complete = 1'b0;
      else delta[c] = (t - mark_log[reference][i].t) / NominalPeriod;
    end
    if (!complete) continue;
    for (int c = 0; c < NumChannels; c++) sum[c] += delta[c];
    frames++;
  end
  for (int c = 0; c < NumChannels; c++) offset[c] = frames == 0 ? 0.0 : sum[c] / real'(frames);
endfunction

task automatic test_review_restart_linkcomp();
  int biased;
  int reference;
  int unit;
  int frames;
  int measured;
  logic [31:0] value;
  logic [31:0] data;
  real spread;
  real worst;
  real offset_before[NumChannels];
  real offset_after[NumChannels];
  realtime start;
  realtime restart_time;
  realtime release_time;
  longint rise[NumChannels];
  longint fall[NumChannels];
  fault_allow_frames(200);

  // Half cycles once LINK_COMP has a seventh bit
  unit = LinkCompW > 6 ? 1 : 2;
  biased = int'(rng_range(0, 3));
  reference = (biased + 1) % NumChannels;
  value = '0;
  for (int l = 0; l < NumLinks; l++) value[8*l+:8] = 8'(int'(LinkCompReset) + 4 / unit);
  $display("ch%0d LINK_COMP %08h, reset value %0d per link", biased, value, LinkCompReset);
  lockstep_set = 4'b1 << biased;
  fault_reg_write(RegLinkComp, value);
  lockstep_set = 4'hf;
  for (int c = 0; c < NumChannels; c++) if (c != biased) phy_delay(c, link_to(c, biased), 2);
  fault_wait_edges(12);
  fault_command_ok(CmdClear, 0);
  fault_clear_counts();
  fault_traffic(300, 0, 256, 1'b1);
  fault_drain();

  // Offsets before the restart
  start = $realtime;
  fault_wait_edges(16);
  review_offsets(reference, start, $realtime, offset_before, frames);

  // Restart
  restart_time = $realtime;
  fault_send_restart();
  review_watch_restart(4'hf, 40, rise, fall);
  fault_note_restart();
  release_time = $realtime;
  for (int c = 0; c < NumChannels; c++) begin
    if (rise[c] != rise[reference] || fall[c] != fall[reference]) begin
      fail($sformatf("ch%0d cluster reset from frame %0d to %0d, ch%0d from %0d to %0d", c, rise[c], fall[c],
                     reference, rise[reference], fall[reference]));
    end
  end

  // Offsets after the release, and the spread throughout
  fault_wait_edges(16);
  review_offsets(reference, release_time, $realtime, offset_after, measured);
  worst = review_spread(4'hf, start, $realtime - FrameTime / 2, frames);
  spread = review_spread(4'hf, restart_time, release_time, measured);
  $display("METRIC edge_spread %0.3f", worst);
  $display("edge spread %0.3f cycles through the restart, %0.3f over %0d frames in all", spread, worst, frames);
  if (worst > 3.0) fail($sformatf("edge spread %0.3f cycles, target 3", worst));
  for (int c = 0; c < NumChannels; c++) begin
    $display("ch%0d edge against ch%0d: %0.3f cycles before the restart, %0.3f after", c, reference, offset_before[c],
             offset_after[c]);
    if (offset_after[c] - offset_before[c] > 0.5 || offset_before[c] - offset_after[c] > 0.5) begin
      fail($sformatf("ch%0d frame edge moved by %0.3f cycles across the restart", c, offset_after[c] - offset_before[c]));
    end
  end

  // Reads over the longer links, and the setting itself
  fault_traffic(300, 0, 256, 1'b1);
  fault_drain();
  lockstep_set = 4'b1 << biased;
  fault_reg_read(RegLinkComp, data);
  if (data != value) fail($sformatf("ch%0d LINK_COMP reads %08h after the restart, written %08h", biased, data, value));
  lockstep_set = 4'hf;
  hit("restart with a biased LINK_COMP");
endtask

// RESTART DURING A WRITE STORM
// Narrow reads hold one bank in every processor slot while single writes keep its queue at
// the level at which the share array refuses pushes. The three slots before a frame edge
// carry no read, because their reads would serve the marker and round-1 slots of the next
// frame, so every queue drains by three there, and one processor push a slot cannot hold
// it at the refusal level. A refusal in the last slot needs a scrub write-back to the
// stormed bank taken together with a processor write in the slot before, and which
// write-back heads the scrub queue then depends on how many pushes were taken since scrub
// block 14 was read. The storm therefore places a gap, a burst of reads to another bank, in
// front of block 14 and tries one gap length a frame until the probe shows a refused write in
// the last slot. It keeps that length through the restart edge. Reads sit on planned
// processor slots and the command phase empties the scrub queue. The writes take the words
// in the same order every frame, 44 writes apart, so no write waits on an earlier one to its
// word and every frame of a round sees the same write supply.
localparam longint StormBase = 1024;
localparam int StormWindowWords = 11;  // written words in each 64-word scrub window
localparam int StormWords = 4 * StormWindowWords;
localparam int StormGapSlot = (FrameCycles / ScrubBlocks) * 15 - 11;  // 3 slots before block 14
localparam int StormGapMax = 16;
localparam int StormTries = StormGapMax + 1;  // every gap length
localparam int StormRounds = 8;
localparam int RefuseLevel = 6;  // wr_ready is low while a bank queue holds this many
localparam int StormGapGuess[4] = '{4, 6, 7, 8};  // first gap per bank, from a slot-level model

// Written words of a bank. They stay below offset 48 of their scrub window, so no processor
// write drops the write-backs of blocks 12 to 15, which are the ones near the edge.
function automatic longint storm_word(input int bank, input int index);
  return StormBase + 64 * (index / StormWindowWords) + 4 * (1 + index % StormWindowWords) + bank;
endfunction

function automatic longint storm_frame_after(input longint cc);
  longint slot0;
  slot0 = chan_slot0(0);
  return slot0 + ((cc - slot0) / SlotsPerFrame + 1) * SlotsPerFrame;
endfunction

// One frame of the storm from the cluster cycle of its slot 0. Each read burst is issued for
// the transmit slot its first beat takes, so the reads tile the processor slots exactly.
function automatic void storm_frame(input longint start, input int bank, input int gap);
  int slots[$];
  int first;
  int i;
  for (int t = 0; t < SlotsPerFrame; t++) if (is_proc_slot(t, FrameCycles)) slots.push_back(t);
  first = 0;
  while (slots[first] < StormGapSlot) first++;
  i = 0;
  while (i < slots.size()) begin
    int beats;
    longint word;
    word = StormBase + bank;
    beats = 8;
    if (i < first) begin
      beats = first - i;
    end else if (i < first + gap) begin
      word = StormBase + (bank + 2) % 4;
      beats = first + gap - i;
    end
    if (beats > 8) beats = 8;
    if (beats > slots.size() - i) beats = slots.size() - i;
    narrow_read(start + slots[i] - ArToTx, word * 8, 0, beats, "bank storm read");
    i += beats;
  end
  for (int k = 0; k < SlotsPerFrame / 4; k++) begin
    void'(push_write(start + 4 * k, 4'(k), word_addr(storm_word(bank, k % StormWords)), 1, BurstIncr,
                     "bank storm write"));
  end
endfunction

// Storms a bank until a frame ends on a refused write, sends the restart and keeps the
// working gap up to the edge.
task automatic storm_until_refused(input int bank, output int gap);
  int tries[$];
  longint start[$];
  int planned[$];
  int tried;
  tries.push_back(StormGapGuess[bank]);
  for (int d = 1; d <= StormGapMax; d++) begin
    if (StormGapGuess[bank] + d <= StormGapMax) tries.push_back(StormGapGuess[bank] + d);
    if (StormGapGuess[bank] - d >= 0) tries.push_back(StormGapGuess[bank] - d);
  end

  // warm-up frame, then one gap a frame, planned a frame ahead
  start.push_back(storm_frame_after(issue_base()));
  planned.push_back(-1);
  storm_frame(start[0], bank, tries[0]);
  start.push_back(start[0] + SlotsPerFrame);
  planned.push_back(tries[0]);
  storm_frame(start[1], bank, tries[0]);
  tried = 1;
  gap = -1;
  while (gap < 0) begin
    longint next;
    int ends;
    ends = probe_frame_ends;
    wait_cc(start[0] + SlotsPerFrame + 8);
    if (probe_frame_ends == ends) fail("share probe saw no frame end");
    if (planned[0] >= 0) begin
      $display("%t bank %0d, gap %0d: %0d entries in the last slot, write %s", $realtime, bank, planned[0],
               probe_end_level[bank], probe_end_refused ? "refused" : "taken");
      if (probe_end_refused && probe_end_level[bank] >= RefuseLevel) gap = planned[0];
      else if (tried >= StormTries) gap = planned[0];
    end
    next = start[start.size() - 1] + SlotsPerFrame;
    void'(start.pop_front());
    void'(planned.pop_front());
    if (gap >= 0) break;
    start.push_back(next);
    planned.push_back(tries[tried]);
    storm_frame(next, bank, tries[tried]);
    tried++;
  end

  // The restart is written after the round-1 slots, so its command goes out in the next
  // frame and executes at an edge that the chosen gap reaches.
  begin
    longint next;
    next = start[start.size() - 1] + SlotsPerFrame;
    storm_frame(next, bank, gap);
    wait_cc(start[0] + 64);
    fault_send_restart();
    for (int f = 1; f <= 6; f++) storm_frame(next + f * SlotsPerFrame, bank, gap);
  end
endtask

task automatic test_review_restart_storm();
  int first;
  fault_allow_frames(500);
  fill_region(StormBase, 256);
  first = int'(rng_range(0, 3));
  wvalid_gap_pct = 0;
  for (int round = 0; round < StormRounds; round++) begin
    int bank;
    int gap;
    int restarts;
    longint cc;
    longint rise[NumChannels];
    longint fall[NumChannels];
    bank = (first + round) % 4;
    $display("%t storm on bank %0d", $realtime, bank);
    restarts = probe_restarts;
    storm_until_refused(bank, gap);
    review_watch_restart(4'hf, 40, rise, fall);
    fault_note_restart();
    $display("%t round %0d, bank %0d, gap %0d: %0d entries at the restart edge, write %s", $realtime, round, bank,
             gap, probe_edge_level[bank], probe_edge_withdrawn ? "refused and withdrawn" :
             probe_edge_refused ? "refused" : "taken");
    if (probe_restarts != restarts + 1) begin
      fail($sformatf("share probe saw %0d restart slots in round %0d", probe_restarts - restarts, round));
    end else if (!probe_edge_withdrawn || probe_edge_level[bank] < RefuseLevel) begin
      fail($sformatf("round %0d: bank %0d queue held %0d entries at the restart edge, write %s", round, bank,
                     probe_edge_level[bank], probe_edge_refused ? "refused" : "taken"));
    end else begin
      hit("write queue refusing at a restart");
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (rise[c] != rise[0] || fall[c] != fall[0]) fail($sformatf("ch%0d cluster reset from frame %0d to %0d, ch0 from %0d to %0d",
                                                                 c, rise[c], fall[c], rise[0], fall[0]));
    end
    hit("restart in a bank storm");

    // reads of the stormed words and the rest of their bursts
    cc = issue_base();
    for (int i = 0; i < StormWords; i++) begin
      void'(push_read(cc + 3 * i, 4'(i), word_addr(storm_word(bank, i)), 1, BurstIncr, "stormed word"));
      void'(push_read(cc + 3 * i + 1, 4'(i), word_addr(storm_word(bank, i)), 2, BurstIncr, "stormed burst"));
    end
    void'(push_read(cc + 200, 4'hf, word_addr(StormBase + bank), 8, BurstIncr, "storm read word"));
    fault_drain();
  end
  require("write queue refusing at a restart");
  fault_expect_state('0, "nobody excluded after the storms");
endtask

// A FLIT REPEATED OR DROPPED
// Report slice halves: symbol errors per channel (0 to 3), CRC errors (4 to 6), missing
// flits (7 to 9) and lost copies (10 to 12) per link, then uncorrectable words (13).
task automatic review_report_half(input int chan, input int index, output longint count);
  logic [31:0] data;
  fault_reg_read(RegReport + RegStride * (int'(ReportSlices) * chan + index / 2), data);
  count = longint'(index % 2 == 0 ? data[15:0] : data[31:16]);
endtask

task automatic test_review_phy_slip(input bit repeated);
  int sender;
  int receiver;
  int link;
  int rx_link;
  longint crc_errors;
  longint missing;
  fault_allow_frames(200);
  fill_region(0, 256);
  sender = int'(rng_range(0, 3));
  receiver = (sender + 1 + int'(rng_range(0, 2))) % NumChannels;
  link = link_of(sender, receiver);
  rx_link = link_of(receiver, sender);
  if (repeated) $display("ch%0d to ch%0d: one flit repeated", sender, receiver);
  else $display("ch%0d to ch%0d: one flit dropped", sender, receiver);

  // a dropped flit needs a delay to take back
  if (!repeated) begin
    phy_delay(sender, link, 1);
    fault_wait_edges(4);
    fault_command_ok(CmdClear, 0);
    fault_clear_counts();
  end

  // the slip in mid-frame, under read traffic
  fault_traffic(700, 0, 256, 1'b0);
  fault_wait_edges(1);
  cycles(SlotsPerFrame / 2 + int'(rng_range(0, SlotsPerFrame / 4)));
  phy_delay(sender, link, repeated ? 1 : 0);
  hit(repeated ? "flit repeated" : "flit dropped");
  fault_drain();
  fault_expect_state('0, "nobody excluded after a slip");

  // the link error shows in the reports of the receiver, and nothing else does
  fault_wait_edges(int'(ReportSlices) + 2);
  crc_errors = 0;
  missing = 0;
  for (int c = 0; c < NumChannels; c++) begin
    for (int index = 0; index < 14; index++) begin
      longint count;
      review_report_half(c, index, count);
      if (c == receiver && index == 4 + rx_link) crc_errors = count;
      else if (c == receiver && index == 7 + rx_link) missing = count;
      else if (count != 0 && !(c == receiver && index == 10 + rx_link)) begin
        fail($sformatf("ch%0d report half %0d reads %0d after the slip", c, index, count));
      end
    end
  end

  // Every later slot of the frame fails its CRC, and a drop leaves the last slot missing.
  $display("ch%0d link %0d: %0d CRC errors, %0d missing flits", receiver, rx_link, crc_errors, missing);
  if (crc_errors == 0 || crc_errors + missing > SlotsPerFrame) begin
    fail($sformatf("ch%0d link %0d reports %0d CRC errors after the slip", receiver, rx_link, crc_errors));
  end
  if (missing != (repeated ? 0 : 1)) fail($sformatf("ch%0d link %0d reports %0d missing flits after the slip", receiver,
                                                   rx_link, missing));
endtask

// FRAME SKEW AT THE WORST LINK PHASES
// Channels 0 to 2 are fault-free and channel 3 is silent or two-faced. The two directions
// between channels 0 and 1 take every pair of phases, and for each pair the three clocks
// take every sign of 100 ppm. A phase is changed only while its link relocks.
task automatic test_review_skew(input bit two_faced, input bit worst_only);
  real phases[3] = '{0.0, 0.5, 0.95};
  int bad;
  int settle;
  int window;
  real worst;
  int total;
  bad = 3;
  settle = 1;
  window = FrameCycles == FrameCyclesFull ? 4 : 5;
  set_lockstep(4'b0111);
  watchdog_limit = 1000 * FrameCycles * (FrameCycles == FrameCyclesFull ? 1 : 2);

  // Power-up with the link phases at zero
  for (int ch = 0; ch < NumChannels; ch++) begin
    clock_setup(ch, 0.0, real'(rng_range(0, 2083)));
    core_rst_req[ch] = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      rx_rst_req[ch][l] = 1'b1;
      phy_relock(ch, l, int'(rng_range(0, FlitW - 1)));
      phy_phase(ch, l, 0.0);
    end
  end
  if (two_faced) begin
    phy_delay(bad, link_to(bad, 0), 3);
    phy_delay(bad, link_to(bad, 1), 0);
    phy_delay(bad, link_to(bad, 2), 6);
  end else begin
    for (int l = 0; l < NumLinks; l++) phy_drop(bad, l, 1'b1);
  end
  for (int ch = 0; ch < NumChannels; ch++) clock_start(ch);
  cycles(24);
  for (int ch = 0; ch < NumChannels; ch++) begin
    for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b0;
    core_rst_req[ch] = 1'b0;
  end
  wait_clusters();
  relax_accusation();
  wait_frames(4);

  worst = 0.0;
  total = 0;
  for (int pair = 0; pair < 9; pair++) begin
    real forward;
    real backward;
    forward = phases[pair/3];
    backward = phases[pair%3];
    if (worst_only && !(forward == 0.0 && backward == 0.95)) continue;
    phy_relock(0, link_to(0, 1), int'(rng_range(0, FlitW - 1)));
    phy_relock(1, link_to(1, 0), int'(rng_range(0, FlitW - 1)));
    phy_phase(0, link_to(0, 1), forward * NominalPeriod);
    phy_phase(1, link_to(1, 0), backward * NominalPeriod);
    wait_frames(3);
    for (int signs = 0; signs < 8; signs++) begin
      realtime first;
      real spread;
      int frames;
      for (int ch = 0; ch < 3; ch++) clock_setup(ch, signs[ch] ? -100.0 : 100.0, 0.0);
      clock_setup(bad, signs[0] ^ signs[1] ^ signs[2] ? -100.0 : 100.0, 0.0);
      wait_frames(settle);
      first = $realtime;
      wait_frames(window);
      spread = review_spread(4'b0111, first, $realtime - FrameTime / 2, frames);
      $display("phases %0.2f and %0.2f, ppm %s%s%s: edge spread %0.3f cycles over %0d frames", forward, backward,
               signs[0] ? "-" : "+", signs[1] ? "-" : "+", signs[2] ? "-" : "+", spread, frames);
      if (frames < window - 2) fail($sformatf("only %0d frames measured", frames));
      if (spread > 3.0) fail($sformatf("edge spread %0.3f cycles at phases %0.2f and %0.2f, signs %03b, target 3",
                                       spread, forward, backward, signs));
      if (spread > worst) worst = spread;
      total += frames;
    end
  end
  $display("METRIC edge_spread %0.3f", worst);
  $display("METRIC edge_spread_frames %0d", total);
  for (int ch = 0; ch < 3; ch++) if (!chan_released(ch)) fail($sformatf("ch%0d cluster not running", ch));
  fault_traffic(200, 0, 64, 1'b0);
  run_until_done();
endtask

// OVERTAKING AT LINK PHASES NEAR HALF A CYCLE PAST A STEP
// Every recovered clock lags its sender by 0.95 to 0.99 cycle, which is 0.45 to 0.49 cycle
// past the half-cycle step of the reset LINK_COMP, so a receiver reads a remote edge up to
// a cycle late. Channels 0 and 1 run slow and half a cycle apart, channel 2 runs fast, and
// channel 3 is two-faced. After four honest frames it times its marker to show channels 0
// and 1 a late edge and channel 2 an early one. The lower of channels 0 and 1 then takes
// the other's code as its median and steps past it, while channel 2 gets no help to follow
// the pair. The same moves are also played with the recovered clocks 0.45 to 0.49 cycle
// behind, and a third run has no faulty channel, with channel 3 running slow as well.
localparam int OvertakeBad = 3;
localparam int OvertakeBase = 6;  // cycles on every link of the two-faced channel
localparam int OvertakeLate = 8;  // codes shown to channels 0 and 1
localparam int OvertakeEarly = -8;  // codes shown to channel 2
localparam int OvertakeSettle = 4;
localparam int OvertakeFrames = 20;
localparam real WideBandBound = 4.0;  // cycles

// Latest marker of a channel with the given frame number, waiting up to two frames for it.
task automatic review_wait_marker(input int chan, input longint frame, output realtime t);
  int guard;
  guard = 0;
  t = review_marker_time(chan, frame);
  while (t < 0.0) begin
    cycles(16);
    t = review_marker_time(chan, frame);
    if (++guard > FrameCycles / 8) begin
      fail($sformatf("ch%0d sent no marker of frame %0d", chan, frame));
      return;
    end
  end
endtask

task automatic test_review_skew_overtake(input real lag_base, input bit two_faced);
  real ppm[NumChannels] = '{-100.0, -100.0, 100.0, 100.0};
  real lag[NumChannels][NumLinks];  // recovered clock behind the sender, cycles
  bit [NumChannels-1:0] measured;
  realtime start_delay;
  realtime edge_time[NumChannels];
  longint frame;
  logic [31:0] value;
  int late[NumChannels];
  int lower;
  int overtakes;
  real settled;
  real worst;
  measured = two_faced ? 4'b0111 : 4'b1111;
  set_lockstep(measured);
  running[OvertakeBad] = 1'b1;
  unchecked[OvertakeBad] = two_faced;
  if (!two_faced) ppm[OvertakeBad] = -100.0;
  late = '{default: OvertakeBase};
  error_limit = 1000;
  watchdog_limit = longint'(OvertakeSettle + OvertakeFrames + 40) * FrameCycles + 40000;

  // Power-up with channels 0, 3 and 1 a quarter of a cycle apart
  start_delay = real'(rng_range(0, 1041));
  for (int ch = 0; ch < NumChannels; ch++) begin
    realtime delay;
    case (ch)
      0: delay = start_delay;
      1: delay = start_delay + NominalPeriod / 2.0;
      OvertakeBad: delay = start_delay + NominalPeriod / 4.0;
      default: delay = real'(rng_range(0, 2083));
    endcase
    clock_setup(ch, ppm[ch], delay);
    core_rst_req[ch] = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      rx_rst_req[ch][l] = 1'b1;
      lag[ch][l] = lag_base + 0.01 * real'(rng_range(0, 4));
      phy_relock(ch, l, int'(rng_range(0, FlitW - 1)));
      phy_phase(ch, l, lag[ch][l] * NominalPeriod);
    end
  end
  for (int ch = 0; ch < NumChannels; ch++) begin
    $display("ch%0d %0.0f ppm, links to ch%0d ch%0d ch%0d lie %0.2f %0.2f %0.2f cycles past LINK_COMP", ch, ppm[ch],
             peer_of(ch, 0), peer_of(ch, 1), peer_of(ch, 2), lag[ch][0], lag[ch][1], lag[ch][2]);
  end
  for (int ch = 0; ch < NumChannels; ch++) clock_start(ch);
  cycles(24);
  for (int ch = 0; ch < NumChannels; ch++) begin
    for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b0;
    core_rst_req[ch] = 1'b0;
  end
  wait_clusters();
  fault_reg_write(RegAccuse, {12'd0, 4'd4, 16'd0});

  // The two-faced channel's links get a base delay, which each receiver's LINK_COMP takes
  // out from the same frame on, so that its marker can also be shown early
  if (two_faced) begin
    fault_wait_edges(1);
    for (int r = 0; r < NumChannels; r++) begin
      if (r == OvertakeBad) continue;
      value = '0;
      for (int l = 0; l < NumLinks; l++) value[8*l+:8] = 8'(LinkCompReset);
      value[8*link_of(r, OvertakeBad)+:8] = 8'(int'(LinkCompReset) + 2 * OvertakeBase);
      lockstep_set = 4'b1 << r;
      fault_reg_write(RegLinkComp, value);
    end
    lockstep_set = measured;
    review_wait_marker(OvertakeBad, longint'(fault_now()), edge_time[OvertakeBad]);
    while ($realtime < edge_time[OvertakeBad] + FrameTime / 2) cycles(16);
    for (int l = 0; l < NumLinks; l++) phy_delay(OvertakeBad, l, OvertakeBase);
  end

  // Honest frames, then the attack. Each delay is set in mid-frame for the next marker.
  frame = longint'(fault_now()) + 1;
  lower = -1;
  overtakes = 0;
  settled = 0.0;
  worst = 0.0;
  for (int k = 0; k < OvertakeSettle + OvertakeFrames; k++) begin
    real spread;
    string line;
    for (int c = 0; c < NumChannels; c++) review_wait_marker(c, frame + k, edge_time[c]);
    spread = edge_spread(measured, FrameNumW'(frame + k), edge_time[0] - FrameTime / 2);
    if (spread > WideBandBound && settled <= WideBandBound && worst <= WideBandBound) begin
      fail($sformatf("frame %0d: edge spread %0.3f cycles, wide-band bound %0.1f", frame + k, spread, WideBandBound));
    end
    if (k < OvertakeSettle && spread > settled) settled = spread;
    if (k >= OvertakeSettle && spread > worst) worst = spread;
    if (k > OvertakeSettle && (edge_time[0] < edge_time[1] ? 0 : 1) != lower) overtakes++;
    lower = edge_time[0] < edge_time[1] ? 0 : 1;

    while ($realtime < edge_time[OvertakeBad] + FrameTime / 2) cycles(16);
    for (int r = 0; r < NumChannels; r++) begin
      int link;
      int target;
      real offset;
      if (r == OvertakeBad || !two_faced || k < OvertakeSettle - 1) continue;
      link = link_to(OvertakeBad, r);
      target = r == 2 ? OvertakeEarly : OvertakeLate;
      offset = (edge_time[OvertakeBad] - edge_time[r]) / NominalPeriod;
      late[r] = OvertakeBase + int'($floor(real'(target) / 2.0 - offset - lag[OvertakeBad][link] + 0.5));
      if (late[r] < 0) late[r] = 0;
      if (late[r] > OvertakeBase + 12) late[r] = OvertakeBase + 12;
      phy_delay(OvertakeBad, link, late[r]);
    end

    line = $sformatf("frame %0d edges after ch2:", frame + k);
    for (int c = 0; c < NumChannels; c++) begin
      line = {line, $sformatf(" ch%0d %0.2f", c, (edge_time[c] - edge_time[2]) / NominalPeriod)};
    end
    line = {line, $sformatf(", spread %0.3f, ch%0d below ch%0d", spread, lower, 1 - lower)};
    if (two_faced) line = {line, $sformatf(", ch3 delays %0d %0d %0d next", late[0], late[1], late[2])};
    $display("%s", line);
    if (k >= OvertakeSettle - 1) fault_traffic(150, 0, 256, 1'b1);
  end
  $display("METRIC edge_spread %0.3f", worst > settled ? worst : settled);
  $display("METRIC edge_spread_target %0.1f", WideBandBound);
  $display("edge spread %0.3f cycles in the first %0d frames and %0.3f cycles in the next %0d", settled,
           OvertakeSettle, worst, OvertakeFrames);
  $display("channels 0 and 1 overtook each other %0d times", overtakes);

  // Honest markers again, then every read answered alike
  if (two_faced) for (int l = 0; l < NumLinks; l++) phy_delay(OvertakeBad, l, OvertakeBase);
  wait_frames(2);
  for (int c = 0; c < NumChannels; c++) begin
    if (cluster_rst[c] !== 1'b0) begin
      fail($sformatf("ch%0d cluster back in reset after the attack", c));
      return;
    end
  end
  run_until_done();
endtask

// DISPATCH
string review_tests[$] = '{"top_review_join_policy", "top_review_restart_linkcomp", "top_review_restart_storm",
                            "top_review_phy_repeat", "top_review_phy_drop", "top_review_skew_silent",
                            "top_review_skew_two_faced", "top_review_skew_silent_4096",
                            "top_review_skew_overtake", "top_review_skew_overtake_step",
                            "top_review_skew_overtake_honest"};

task automatic run_review_test(input string name, output bit found);
  found = 1'b0;
  foreach (review_tests[i]) if (review_tests[i] == name) found = 1'b1;
  if (!found) return;
  if (name.substr(0, 15) != "top_review_skew_") fault_start(1'b1);
  case (name)
    "top_review_join_policy": test_review_join_policy();
    "top_review_restart_linkcomp": test_review_restart_linkcomp();
    "top_review_restart_storm": test_review_restart_storm();
    "top_review_phy_repeat": test_review_phy_slip(1'b1);
    "top_review_phy_drop": test_review_phy_slip(1'b0);
    "top_review_skew_silent": test_review_skew(1'b0, 1'b0);
    "top_review_skew_two_faced": test_review_skew(1'b1, 1'b0);
    "top_review_skew_silent_4096": test_review_skew(1'b0, 1'b1);
    "top_review_skew_overtake": test_review_skew_overtake(0.95, 1'b1);
    "top_review_skew_overtake_step": test_review_skew_overtake(0.45, 1'b1);
    "top_review_skew_overtake_honest": test_review_skew_overtake(0.95, 1'b0);
    default: ;
  endcase
endtask
