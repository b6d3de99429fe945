// TIMED APB ACCESSES
// An access whose setup phase is a given cluster cycle, in a chosen set of channels. The
// APB model starts the setup phase in the first cluster cycle not before issue_cc, so an
// access pushed here completes in cycle setup_cc + 3 as long as the queue is idle.
function automatic int timed_apb_push(input bit [NumChannels-1:0] set, input longint setup_cc, input bit write,
                                      input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
  int tag;
  tag = ++apb_tag;
  for (int c = 0; c < NumChannels; c++) begin
    if (set[c]) apb_queue[c].push_back('{issue_cc: setup_cc, addr: addr, data: data, write: write, tag: tag});
  end
  return tag;
endfunction

function automatic bit timed_apb_done(input bit [NumChannels-1:0] set, input int tag,
                                      output apb_rsp_t answer[NumChannels]);
  bit all;
  all = 1'b1;
  for (int c = 0; c < NumChannels; c++) begin
    bit found;
    if (!set[c]) continue;
    found = 1'b0;
    foreach (apb_done[c][i]) begin
      if (apb_done[c][i].tag == tag) begin
        answer[c] = apb_done[c][i];
        found = 1'b1;
      end
    end
    if (!found) all = 1'b0;
  end
  return all;
endfunction

// Every channel of the set must answer on the same cluster cycle with the same response.
function automatic void timed_apb_check(input bit [NumChannels-1:0] set, input apb_rsp_t answer[NumChannels],
                                        input longint ready_cc, input string what);
  for (int c = 0; c < NumChannels; c++) begin
    if (!set[c]) continue;
    if (answer[c].dropped) fail($sformatf("%s: dropped in ch%0d", what, c));
    if (answer[c].cc != ready_cc) fail($sformatf("%s: ch%0d PREADY in cc %0d, planned %0d", what, c, answer[c].cc, ready_cc));
    if (answer[c].slverr) fail($sformatf("%s: ch%0d answered PSLVERR", what, c));
  end
endfunction

task automatic timed_apb_wait(input bit [NumChannels-1:0] set, input int tag, input longint ready_cc,
                              input string what);
  apb_rsp_t answer[NumChannels];
  int guard;
  guard = 0;
  while (!timed_apb_done(set, tag, answer)) begin
    cycles(4);
    if (++guard > 8 * FrameCycles) begin
      fail($sformatf("%s: never completed", what));
      return;
    end
  end
  timed_apb_check(set, answer, ready_cc, what);
endtask

// Cluster cycle of slot 0 of a frame, from the last frame the reference channel logged.
function automatic longint slot0_cc_of(input longint frame);
  int reference;
  reference = fault_reference();
  return frame_log[reference][$].cc + (frame - frame_log[reference][$].frame) * SlotsPerFrame;
endfunction

function automatic longint last_frame_logged();
  return frame_log[fault_reference()][$].frame;
endfunction

// Command word (record word 5) of a channel's own record without the command watchdog in
// its reserved bits, or -1 when none was logged.
function automatic longint record_command(input int chan, input longint frame);
  record_t own;
  logic [RecordW-1:0] bits;
  if (!own_record(chan, frame, own)) return -1;
  bits = own;
  return longint'(bits[PayloadW*5+:16]);
endfunction

// NARROW TRANSFERS
localparam longint NarrowBase = 320;
localparam int NarrowWords = 24;

// Mostly every lane of the beat, sometimes a subset, rarely none.
function automatic logic [7:0] narrow_strobe(input logic [7:0] lanes);
  int draw;
  draw = int'(rng_range(0, 19));
  if (draw == 0) return '0;
  if (draw > 5) return lanes;
  return lanes & 8'(rng_next());
endfunction

function automatic void narrow_write(input longint cc, input longint byte_addr, input int size, input int beats,
                                     input string tag);
  ldr_tb_aw_cmd write;
  write = push_write(cc, 4'(rng_range(0, 15)), AxiAddrW'(byte_addr), beats, BurstIncr, tag);
  write.size = 3'(size);
  write.illegal = burst_illegal(write.addr, write.len, write.size, write.burst);
  if (write.illegal) fail($sformatf("test setup: narrow write at %0h is illegal", byte_addr));
  for (int b = 0; b < beats; b++) write.strb[b] = size == 3 ? 8'hff : narrow_strobe(beat_lanes(write.addr, write.size, b));
endfunction

function automatic void narrow_read(input longint cc, input longint byte_addr, input int size, input int beats,
                                    input string tag);
  ldr_tb_ar_cmd read;
  read = push_read(cc, 4'(rng_range(0, 15)), AxiAddrW'(byte_addr), beats, BurstIncr, tag);
  read.size = 3'(size);
  read.illegal = burst_illegal(read.addr, read.len, read.size, read.burst);
  if (read.illegal) fail($sformatf("test setup: narrow read at %0h is illegal", byte_addr));
endfunction

// A burst of the given size from a random word and offset that stays inside the region.
function automatic longint narrow_start(input int size, input int beats, input int offset);
  longint span_words;
  span_words = (offset + (longint'(beats) << size) + 7) / 8;
  return (NarrowBase + random_word(NarrowWords - int'(span_words) + 1)) * 8 + offset;
endfunction

typedef struct {
  bit write;
  int size;
  int offset;
  int beats;
} narrow_op_t;

// One round: every size and start offset as a single write and read, narrow INCR bursts
// and full words over the same words, in random order with reads in flight.
function automatic void narrow_round(input longint cc);
  narrow_op_t ops[$];

  for (int size = 0; size < 3; size++) begin
    for (int offset = 0; offset < 8; offset++) begin
      ops.push_back('{1'b1, size, offset, 1});
      ops.push_back('{1'b0, size, offset, 1});
    end
  end
  for (int i = 0; i < 12; i++) begin
    ops.push_back('{1'b1, int'(rng_range(0, 2)), int'(rng_range(0, 7)), int'(rng_range(2, 16))});
    ops.push_back('{1'b0, int'(rng_range(0, 2)), int'(rng_range(0, 7)), int'(rng_range(2, 16))});
  end
  for (int i = 0; i < 16; i++) ops.push_back('{1'b1, 3, 0, int'(rng_range(1, 3))});
  for (int i = ops.size() - 1; i > 0; i--) begin
    narrow_op_t swap;
    int j;
    j = int'(rng_range(0, i));
    swap = ops[i];
    ops[i] = ops[j];
    ops[j] = swap;
  end

  foreach (ops[i]) begin
    longint start;
    cc += rng_range(0, 4);
    start = narrow_start(ops[i].size, ops[i].beats, ops[i].offset);
    if (ops[i].write) begin
      narrow_write(cc, start, ops[i].size, ops[i].beats, $sformatf("write size %0d", ops[i].size));
      hit($sformatf("narrow write size %0d", ops[i].size));
    end else begin
      narrow_read(cc, start, ops[i].size, ops[i].beats, $sformatf("read size %0d in flight", ops[i].size));
      hit($sformatf("narrow read size %0d", ops[i].size));
    end
  end
endfunction

// Reads of every word of the region after all writes have their B, so each has one value.
function automatic void narrow_reread(input longint cc);
  for (longint w = NarrowBase; w < NarrowBase + NarrowWords; w++) begin
    int size;
    size = int'(rng_range(0, 2));
    narrow_read(cc, w * 8 + ((rng_range(0, 7) >> size) << size), size, 1, "reread single");
    cc += 2;
  end
  for (int size = 0; size < 3; size++) begin
    for (int offset = 0; offset < 8; offset++) begin
      narrow_read(cc, narrow_start(size, 16, offset), size, 16, "reread burst");
      cc += 3;
    end
  end
  narrow_read(cc, NarrowBase * 8, 3, NarrowWords < 16 ? NarrowWords : 16, "reread full");
endfunction

task automatic narrow_phase(input int rounds, input string what);
  for (int round = 0; round < rounds; round++) begin
    narrow_round(issue_base());
    fault_drain();
    narrow_reread(issue_base());
    fault_drain();
  end
  fault_wait_edges(1);
  for (longint w = NarrowBase; w < NarrowBase + NarrowWords; w++) begin
    fault_track(w);
    fault_check_shares(w, what);
  end
endtask

task automatic test_narrow();
  int excluded;
  fault_allow_frames(240);
  rready_busy_pct = 15;
  bready_busy_pct = 15;
  wvalid_gap_pct = 10;
  fill_region(NarrowBase, NarrowWords);
  narrow_phase(5, "narrow writes, four channels");

  excluded = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, excluded);
  fault_exclude = 4'(1 << excluded);
  fault_expect_state(fault_exclude, "excluded for the narrow writes");
  narrow_phase(5, "narrow writes, one channel excluded");
  require("exact read");
  for (int size = 0; size < 3; size++) begin
    require($sformatf("narrow write size %0d", size));
    require($sformatf("narrow read size %0d", size));
  end
endtask

// COMMAND WRITE BEFORE A RESTART
// A restart discards every command write completed in the frame that ends at its edge.
// The first round places the second write in the last slot, where its word reaches the
// command phase in the restart's own cycle, and the second at a random slot.
task automatic test_cmd_restart_last_slot();
  bit [NumChannels-1:0] all;
  all = lockstep_set;
  fault_allow_frames(2 * int'(RestartHoldFrames) + 80);
  for (int round = 0; round < 2; round++) begin
    longint frame;
    longint restart_frame;
    longint restart_ready;
    longint late_ready;
    int restart_tag;
    int late_tag;
    int slot;
    int guard;

    // restart written in slot 100 of frame n + 1, so that it executes at the edge ending n + 2
    fault_wait_edges(1);
    cycles(64);
    frame = last_frame_logged();
    restart_frame = frame + 2;
    slot = round == 0 ? SlotsPerFrame - 1 : int'(rng_range(120, SlotsPerFrame - 2));
    restart_ready = slot0_cc_of(frame + 1) + 100;
    late_ready = slot0_cc_of(restart_frame) + slot;
    fault_seq++;
    restart_tag = timed_apb_push(all, restart_ready - 3, 1'b1, RegCmd, 32'(make_command(CmdRestart, 0, fault_seq)));
    fault_seq++;
    late_tag = timed_apb_push(all, late_ready - 3, 1'b1, RegCmd,
                              32'(make_command(CmdExclude, int'(rng_range(0, 3)), fault_seq)));
    timed_apb_wait(all, restart_tag, restart_ready, "restart command write");
    timed_apb_wait(all, late_tag, late_ready, $sformatf("command write in slot %0d before the restart", slot));
    hit($sformatf("command write in %s slot before a restart", round == 0 ? "the last" : "a random"));

    // the restart edge is the one planned
    guard = 0;
    while (cluster_rst[fault_reference()] !== 1'b1 && guard++ < 4 * FrameCycles) cycles(1);
    cycles(8);
    if (longint'(fault_now()) != (restart_frame + 1) % (longint'(1) << FrameNumW)) begin
      fail($sformatf("cluster reset rose in frame %0d, the restart was planned for the edge ending frame %0d",
                     fault_now(), restart_frame));
    end
    fault_wait_restart(2);

    // the discarded word never reaches a record, CMD reads its reset value and nothing executes
    fault_expect_after_restart("after the restart", 1'b0);
    fault_reg_expect(RegCmdStatus, '1, 32'h0, "command status after the restart");
    fault_wait_edges(int'(fault_regs.shadow[RegWatchdog][7:0]) + 4);
    fault_expect_state('0, "no exclusion from the discarded command");
    fault_reg_expect(RegCmd, '1, 32'h0, "command register long after the restart");
    fault_reg_expect(RegCmdStatus, '1, 32'h0, "command status long after the restart");
    fault_reg_expect(RegIrqStatus, 32'h1 << IrqBitCmdDone, 32'h0, "no command completion");
    for (int c = 0; c < NumChannels; c++) begin
      for (longint f = restart_frame + 1; f < last_frame_logged(); f++) begin
        longint word;
        word = record_command(c, f);
        if (word < 0) continue;
        if (word != 0) begin
          fail($sformatf("ch%0d sends command word %08h in frame %0d after the restart", c, word, f));
          break;
        end
        hit("record checked after the restart");
      end
    end
  end
  require("record checked after the restart");
endtask

// COMMAND WATCHDOG AT A LATE JOIN
// Unwrapped frame of the reference channel's last marker.
function automatic longint frame_now();
  return last_frame_logged() + longint'(FrameNumW'(fault_now() - FrameNumW'(last_frame_logged())));
endfunction

task automatic join_wait_frame(input longint frame);
  int guard;
  guard = 0;
  while (frame_now() < frame) begin
    cycles(4);
    if (++guard > 100 * FrameCycles) begin
      fail($sformatf("frame %0d never started", frame));
      return;
    end
  end
endtask

// Core reset of the joiner at a fixed offset into a frame, so that two resets in
// different frames join after the same number of frames.
task automatic join_reset(input int joiner, input longint frame);
  join_wait_frame(frame);
  cycles(200);
  core_rst_req[joiner] = 1'b1;
  cycles(20);
  core_rst_req[joiner] = 1'b0;
endtask

// First frame after the given one whose own record of the joiner shows it adopted, or -1.
function automatic longint join_adopted_frame(input int joiner, input longint after);
  for (longint f = after + 1; f < after + 80; f++) begin
    record_t own;
    if (own_record(joiner, f, own) && own.health.adopted) return f;
  end
  return -1;
endfunction

// Edge at which the command word executes by the command rule, as the reference channel
// sees the agreed records, or -1. The joiner counts as a voter only from the frame after
// its adoption edge, where its own frame numbering is the system's. The count goes on
// across that edge.
function automatic longint join_model_edge(input int reference, input int joiner, input longint first,
                                           input longint last, input longint join_edge, input logic [31:0] word,
                                           input int watchdog);
  int count;
  count = 0;
  for (longint f = first; f <= last; f++) begin
    record_t own;
    bit [NumChannels-1:0] electorate;
    bit [NumChannels-1:0] sent;
    int voters;
    int votes;
    if (!own_record(reference, f, own)) return -1;
    electorate = '0;
    sent = '0;
    for (int s = 0; s < NumChannels; s++) begin
      record_t rec;
      logic [RecordW-1:0] bits;
      if (s == joiner) begin
        if (f <= join_edge || !own_record(joiner, f, rec)) continue;
      end else begin
        rec = agreed_record(reference, s, f);
      end
      bits = rec;
      electorate[s] = rec.health.adopted && !own.health.exclude[s];
      sent[s] = bits[PayloadW*5+:16] == word[15:0];
    end
    voters = $countones(electorate);
    votes = $countones(electorate & sent);
    if (voters != 0 && 2 * votes > voters) count++;
    else count = 0;
    if (count > 0 && (votes == voters || count >= (watchdog > 1 ? watchdog : 1))) return f;
  end
  return -1;
endfunction

// A majority command counts its watchdog while a channel joins. Two channels write an
// exclude command two frames before the joiner's adoption edge, and the third running
// channel withholds its vote until the frame of that edge. The joiner's cluster is held,
// so it never votes, and after the join only three votes of four keep the majority.
task automatic test_cmd_join_watchdog();
  int joiner;
  int withholder;
  int watchdog;
  bit [NumChannels-1:0] voters;
  bit [NumChannels-1:0] others;
  longint reset_frame;
  longint join_delay;
  longint join_edge;
  longint adopted;
  longint ready_cc;
  longint expected_edge;
  int tag;
  cmd_word_t word;
  fault_allow_frames(400);

  joiner = int'(rng_range(0, 3));
  withholder = (joiner + int'(rng_range(1, 3))) % NumChannels;
  others = ~(4'b1 << joiner);
  voters = others & ~(4'b1 << withholder);
  watchdog = 3;
  $display("joiner ch%0d, withholding channel ch%0d", joiner, withholder);

  // The missing flits of the joiner's resets would accuse it by count, so only a mask
  // that differs accuses anybody here.
  fault_reg_write(RegAccuse, 32'h0004_ffff);
  fault_reg_write(RegWatchdog, 32'h0000_0400 | 32'(watchdog));
  running[joiner] = 1'b0;
  compared[joiner] = 1'b0;
  lockstep_set[joiner] = 1'b0;

  // Calibration: a reset with no command gives the frames from the reset to the join.
  // Frame numbers start high enough that the joiner's own numbering before adoption
  // cannot alias the frames searched.
  reset_frame = frame_now() + 2;
  if (reset_frame < 96) reset_frame = 96;
  join_reset(joiner, reset_frame);
  join_wait_frame(reset_frame + 40);
  adopted = join_adopted_frame(joiner, reset_frame);
  if (adopted < 0) begin
    fail($sformatf("ch%0d reset in frame %0d never adopted", joiner, reset_frame));
    return;
  end
  join_delay = adopted - 1 - reset_frame;
  $display("ch%0d reset in frame %0d adopted at the edge ending frame %0d", joiner, reset_frame, adopted - 1);
  if (join_delay < watchdog) begin
    fail($sformatf("test setup: a join %0d frames after the reset leaves no room for the watchdog", join_delay));
    return;
  end

  // Second reset at the same offset, so the join falls on a known edge. The command write
  // is queued first, because it may fall in the frame of the reset, ahead of it.
  reset_frame += 60;
  join_edge = reset_frame + join_delay;
  fault_seq++;
  word = make_command(CmdExclude, withholder, fault_seq);
  join_wait_frame(reset_frame - 1);
  ready_cc = slot0_cc_of(join_edge - watchdog + 1) + 100;
  tag = timed_apb_push(voters, ready_cc - 3, 1'b1, RegCmd, 32'(word));
  join_reset(joiner, reset_frame);
  timed_apb_wait(voters, tag, ready_cc, "majority command write");

  // In the frame of the join edge the voters write the word again, which keeps it from
  // expiring, and the withholding channel writes it for the first time.
  join_wait_frame(join_edge);
  ready_cc = slot0_cc_of(join_edge) + 100;
  tag = timed_apb_push(others, ready_cc - 3, 1'b1, RegCmd, 32'(word));
  timed_apb_wait(others, tag, ready_cc, "command write in the frame of the join");
  join_wait_frame(join_edge + 12);

  adopted = join_adopted_frame(joiner, reset_frame);
  if (adopted != join_edge + 1) begin
    fail($sformatf("test setup: ch%0d adopted at the edge ending frame %0d, planned %0d", joiner, adopted - 1,
                   join_edge));
    return;
  end
  expected_edge = join_model_edge(fault_reference(), joiner, join_edge - watchdog + 2, join_edge + 8, join_edge,
                                  32'(word), watchdog);
  $display("joiner adopted at the edge ending frame %0d, the command executes at the edge ending frame %0d",
           join_edge, expected_edge);
  if (expected_edge <= join_edge) fail($sformatf("test setup: the command executes at frame %0d, not after the join",
                                                 expected_edge));
  hit("majority command across a join edge");
  join_check(joiner, withholder, join_edge, expected_edge);

  // The voters' command executed, so they show it done with their tag.
  lockstep_set = others;
  fault_reg_expect(RegCmdStatus, 32'h0000_ff03, {16'd0, fault_seq, 8'd0}, "command status after the join");
  fault_reg_expect(RegFaultStatus, 32'h0000_000f, 32'(4'b1 << withholder), "exclusion mask after the join");
endtask

// Every channel, the joiner included, holds the same mask in every frame from the join on
// and changes it after the expected edge, nobody accuses, and the joiner stays adopted.
function automatic void join_check(input int joiner, input int withholder, input longint join_edge,
                                   input longint expected_edge);
  for (longint f = join_edge + 1; f <= expected_edge + 6; f++) begin
    logic [NumChannels-1:0] expected;
    expected = f > expected_edge ? 4'b1 << withholder : '0;
    for (int c = 0; c < NumChannels; c++) begin
      record_t own;
      if (!own_record(c, f, own)) begin
        fail($sformatf("ch%0d sent no record in frame %0d", c, f));
        continue;
      end
      if (own.health.exclude != expected || own.health.accuse != '0 || !own.health.adopted) begin
        fail($sformatf("frame %0d: ch%0d%s health %08h (exclude %b, accuse %b, adopted %0b), expected exclude %b",
                       f, c, c == joiner ? " (joiner)" : "", own.health, own.health.exclude, own.health.accuse,
                       own.health.adopted, expected));
      end
    end
  end
endfunction

// LOST WRITE-BACKS
// Narrow 8-beat reads of one word hold its bank in every processor slot, while single
// writes to other words of the bank keep that bank's queue full, so the share array
// stops taking pushes for long stretches and the write-back queues fill.
function automatic void bank_storm(input longint cc, input int bank, input longint base, input int frames);
  for (int i = 0; i < frames * SlotsPerFrame / 8; i++) begin
    narrow_read(cc, (base + bank) * 8, 0, 8, "bank storm read");
  end
  for (int i = 0; i < frames * SlotsPerFrame / 4; i++) begin
    ldr_tb_aw_cmd write;
    write = push_write(cc + i, 4'(i), word_addr(base + 4 * (1 + i % 64) + bank), 1, BurstIncr, "bank storm write");
  end
endfunction

// Count that channel c sent in the lost write-back nibbles of frames n to n + 3, as the
// reference channel agreed them, or -1 when a record is missing.
function automatic longint wb_lost_group(input int reference, input int chan, input longint first);
  logic [15:0] count;
  for (int k = 0; k < 4; k++) begin
    record_t rec;
    logic [PayloadW-1:0] health;
    if (!own_record(reference, first + k, rec) || !own_record(chan, first + k, rec)) return -1;
    rec = agreed_record(reference, chan, first + k);
    health = rec.health;
    count[4*k+:4] = health[31:28];
  end
  return longint'(count);
endfunction

// Value of WB_LOST[c] for a read whose PREADY cycle is ready_cc: the last group whose
// fourth frame delivered before that cycle.
// A read that samples the delivery slot itself may see either group.
function automatic bit wb_lost_expected(input int chan, input longint ready_cc, input longint value,
                                        output longint expected);
  longint frame;
  longint slot;
  longint delivered;
  frame = (ready_cc - 1) / SlotsPerFrame;
  slot = (ready_cc - 1) % SlotsPerFrame;
  delivered = slot > CmdDeliverySlot ? frame : frame - 1;
  expected = wb_lost_group(fault_reference(), chan, (delivered - 3) & ~longint'(3));
  if (expected == value || slot != CmdDeliverySlot) return expected == value;
  expected = wb_lost_group(fault_reference(), chan, (frame - 3) & ~longint'(3));
  return expected == value;
endfunction

// Reads every WB_LOST copy, checks it against the nibbles, and returns the copies.
task automatic wb_lost_read(input string what, output longint counts[NumChannels]);
  for (int c = 0; c < NumChannels; c++) begin
    logic [31:0] data;
    longint expected;
    fault_reg_read(RegWbLost + RegStride * c, data);
    counts[c] = longint'(data);
    if (!wb_lost_expected(c, apb_last_cc, counts[c], expected)) begin
      fail($sformatf("%s: WB_LOST[%0d] reads %08h at cc %0d, the health nibbles give %0d", what, c, data, apb_last_cc,
                     expected));
    end
  end
endtask

// The groups sent by one channel never fall, outside a clear, and every channel sends the
// same, since all of them see the same requests on the same slots.
function automatic void wb_lost_groups_check(input longint first, input longint last, input string what);
  longint previous[NumChannels];
  for (int c = 0; c < NumChannels; c++) previous[c] = 0;
  for (longint n = (first + 3) & ~longint'(3); n + 3 <= last; n += 4) begin
    for (int c = 0; c < NumChannels; c++) begin
      longint count;
      count = wb_lost_group(fault_reference(), c, n);
      if (count < 0) continue;
      if (count < previous[c]) fail($sformatf("%s: ch%0d lost write-back count fell from %0d to %0d in frames %0d to %0d",
                                              what, c, previous[c], count, n, n + 3));
      if (count != wb_lost_group(fault_reference(), fault_reference(), n)) begin
        fail($sformatf("%s: frames %0d to %0d carry lost write-back count %0d from ch%0d and %0d from ch%0d", what, n,
                       n + 3, count, c, wb_lost_group(fault_reference(), fault_reference(), n), fault_reference()));
      end
      previous[c] = count;
    end
  end
endfunction

// The first group that raised a count sets IRQ_STATUS bit 12 in slot 0 of the next frame,
// so irq_o, enabled for that bit alone, rises one or two cluster cycles later.
function automatic void wb_lost_irq_check(input longint first, input longint last);
  longint previous;
  longint rise;
  longint planned;
  int reference;
  reference = fault_reference();
  previous = 0;
  planned = -1;
  for (longint n = (first + 3) & ~longint'(3); n + 3 <= last && planned < 0; n += 4) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (wb_lost_group(reference, c, n) > (n == ((first + 3) & ~longint'(3)) ? 0 : wb_lost_group(reference, c, n - 4))) begin
        planned = slot0_cc_of(n + 4);
      end
    end
  end
  rise = -1;
  foreach (irq_log[reference][i]) begin
    if (irq_log[reference][i].cc >= slot0_cc_of(first) && irq_log[reference][i].irq) begin
      rise = irq_log[reference][i].cc;
      break;
    end
  end
  if (planned < 0) begin
    fail("no lost write-back count rose");
  end else if (rise < planned + 1 || rise > planned + 2) begin
    fail($sformatf("irq_o for WB_LOST rose at cc %0d, the count rose with the delivery before cc %0d", rise, planned));
  end
endfunction

task automatic wb_lost_prepare(output longint first_frame);
  longint counts[NumChannels];
  fault_reg_write(RegIrqStatus, 32'h0000_1fff);
  fault_reg_write(RegIrqEnable, 32'h1 << IrqBitWbLost);
  fault_wait_edges(8);
  wb_lost_read("before the storm", counts);
  foreach (counts[c]) if (counts[c] != 0) fail($sformatf("WB_LOST[%0d] is %0d before the storm", c, counts[c]));
  fault_reg_expect(RegIrqStatus, 32'h1 << IrqBitWbLost, 32'h0, "no WB_LOST event before the storm");
  first_frame = frame_now();
  $display("%t bank storm from frame %0d", $realtime, first_frame);
endtask

// Waits until every loss of the storm is shown, then checks the copies, the event and
// the transport.
task automatic wb_lost_settle(input longint first_frame, input string what, output longint counts[NumChannels]);
  longint storm_end;
  storm_end = frame_now();
  join_wait_frame(4 * ((storm_end + 1) / 4) + 8);
  cycles(int'(CmdDeliverySlot) + 16);
  wb_lost_read(what, counts);
  for (int c = 0; c < NumChannels; c++) begin
    if (counts[c] == 0) fail($sformatf("%s: WB_LOST[%0d] is zero", what, c));
    if (counts[c] != counts[0]) fail($sformatf("%s: WB_LOST[%0d] is %0d, WB_LOST[0] is %0d", what, c, counts[c], counts[0]));
  end
  fault_reg_expect(RegIrqStatus, 32'h1 << IrqBitWbLost, 32'h1 << IrqBitWbLost, $sformatf("%s: WB_LOST event", what));
  wb_lost_groups_check(first_frame, frame_now() - 1, what);
  wb_lost_irq_check(first_frame, frame_now() - 1);
  compare_exchange(exchange_start(), exchange_horizon() - 1);
endtask

task automatic test_wb_lost_scrub();
  int bank;
  longint first_frame;
  longint counts[NumChannels];
  longint later[NumChannels];
  fault_allow_frames(120);
  bank = int'(rng_range(0, 3));
  fault_reg_write(RegScrub, 32'h1);
  fill_region(1024, 272);
  $display("%t region filled in frame %0d", $realtime, frame_now());
  wb_lost_prepare(first_frame);
  bank_storm(issue_base(), bank, 1024, 4);
  fault_drain();
  hit("bank storm under scrub");
  wb_lost_settle(first_frame, "scrub under a bank storm", counts);

  // A lost scrub write-back costs one repair, so at most every scrub read of the storm.
  if (counts[0] > 64 * (frame_now() - first_frame)) fail($sformatf("WB_LOST %0d exceeds the scrub reads", counts[0]));

  // quiet traffic loses nothing more
  fault_traffic(200, 0, 256, 1'b1);
  fault_drain();
  fault_wait_edges(8);
  cycles(int'(CmdDeliverySlot) + 16);
  wb_lost_read("after quiet traffic", later);
  foreach (later[c]) if (later[c] != counts[c]) fail($sformatf("WB_LOST[%0d] went from %0d to %0d without a storm", c,
                                                               counts[c], later[c]));

  // the clear command clears every count
  fault_command_ok(CmdClear, 0);
  fault_clear_counts();
  fault_wait_edges(9);
  cycles(int'(CmdDeliverySlot) + 16);
  wb_lost_read("after the clear command", later);
  foreach (later[c]) if (later[c] != 0) fail($sformatf("WB_LOST[%0d] is %0d after the clear command", c, later[c]));
endtask

// Bits of REBUILD_STATUS as the health words of the deciding frame give them: FAILED when
// a voter other than the target shows rebuild_error, WB_LOST when one shows rebuild_lost.
function automatic logic [1:0] rebuild_decision(input int target, input longint first, input longint last,
                                                output longint deciding);
  int reference;
  logic [1:0] bits;
  reference = fault_reference();
  deciding = -1;
  for (longint f = first; f <= last; f++) begin
    record_t own;
    if (own_record(reference, f, own) && own.health.rebuild_active) deciding = f;
  end
  bits = '0;
  if (deciding < 0) return bits;
  for (int c = 0; c < NumChannels; c++) begin
    record_t rec;
    logic [PayloadW-1:0] health;
    record_t own;
    void'(own_record(reference, deciding, own));
    if (c == target || own.health.exclude[c]) continue;
    rec = agreed_record(reference, c, deciding);
    health = rec.health;
    if (!rec.health.adopted) continue;
    bits[0] |= rec.health.rebuild_error;
    bits[1] |= health[4];
  end
  return bits;
endfunction

task automatic test_wb_lost_rebuild();
  int bank;
  int target;
  longint first_frame;
  longint deciding;
  longint counts[NumChannels];
  longint later[NumChannels];
  logic [1:0] decision;
  logic [31:0] status;
  fault_allow_frames(500);
  bank = int'(rng_range(0, 3));
  target = int'(rng_range(0, 3));
  fill_region(1024, 272);
  fault_reg_write(RegRebuildRate, 32'd7);
  fault_command_ok(CmdExclude, target);
  fault_exclude = 4'(1 << target);
  wb_lost_prepare(first_frame);
  fault_command_ok(CmdReintegrate, target);
  fault_wait_edges(2);
  bank_storm(issue_base(), bank, 1024, 4);
  fault_drain();
  hit("bank storm under rebuild");
  fault_wait_pass(status);
  wb_lost_settle(first_frame, "rebuild under a bank storm", counts);

  // the pass failed on a lost write-back and the target stays excluded
  decision = rebuild_decision(target, first_frame, frame_now(), deciding);
  $display("REBUILD_STATUS %08h, deciding frame %0d, health words give FAILED %0b WB_LOST %0b", status, deciding,
           decision[0], decision[1]);
  if (decision != 2'b11) fail("no voter showed a lost rebuild write-back in the deciding frame");
  fault_reg_expect(RegRebuildStatus, 32'h0000_0007, {29'd0, decision, 1'b0}, "rebuild status after the storm");
  fault_expect_state(fault_exclude, "target stays excluded after a lost write-back");
  fault_reg_expect(RegIrqStatus, (32'h1 << IrqBitInclude) | (32'h1 << IrqBitRebuildDone),
                   32'h1 << IrqBitRebuildDone, "rebuild decided without inclusion");
  for (int c = 0; c < NumChannels; c++) begin
    fault_reg_expect(RegHealth + RegStride * c, 32'h0004_0010, 32'h0004_0010,
                     $sformatf("rebuild_error and rebuild_lost of ch%0d", c));
  end

  // a second pass with no storm includes the target and clears both bits
  first_frame = frame_now();
  fault_command_ok(CmdReintegrate, target);
  fault_wait_pass(status);
  fault_wait_edges(2);
  decision = rebuild_decision(target, first_frame, frame_now(), deciding);
  if (decision != 2'b00) fail($sformatf("second pass: health words give FAILED %0b WB_LOST %0b", decision[0], decision[1]));
  fault_reg_expect(RegRebuildStatus, 32'h0000_0007, 32'h0, "rebuild status after a clean pass");
  fault_exclude = '0;
  fault_expect_state('0, "included after a clean pass");
  cycles(int'(CmdDeliverySlot) + 16);
  wb_lost_read("after the clean pass", later);
  foreach (later[c]) if (later[c] != counts[c]) fail($sformatf("WB_LOST[%0d] went from %0d to %0d in a clean pass", c,
                                                               counts[c], later[c]));
endtask

// DISPATCH
string release_tests[$] = '{"top_narrow", "top_cmd_join_watchdog", "top_wb_lost_scrub", "top_wb_lost_rebuild",
                             "top_cmd_restart_last_slot"};

task automatic run_release_test(input string name, output bit found);
  found = 1'b0;
  foreach (release_tests[i]) if (release_tests[i] == name) found = 1'b1;
  if (!found) return;
  fault_start(1'b1);
  case (name)
    "top_narrow": test_narrow();
    "top_cmd_join_watchdog": test_cmd_join_watchdog();
    "top_cmd_restart_last_slot": test_cmd_restart_last_slot();
    "top_wb_lost_scrub": test_wb_lost_scrub();
    "top_wb_lost_rebuild": test_wb_lost_rebuild();
    default: ;
  endcase
endtask
