// Top-level tests of the fault life cycle and registers.

localparam longint FaultWords = longint'(1) << WordsLog2;

ldr_tb_fault_pkg::ldr_tb_fault_counts fault_counts[NumChannels];
ldr_tb_fault_pkg::ldr_tb_share_image fault_image = new();
ldr_tb_fault_pkg::ldr_tb_reg_model fault_regs = new();
bit [NumChannels-1:0] fault_exclude = '0;  // committed exclusion mask the decoders use
logic [7:0] fault_seq = 8'h40;

// BUS SERVICE
// Every register access and drain of these tests runs in this one process. Verilator
// inlines a timed task at each call site, so a single call site keeps the build small.
typedef enum int {
  FaultOpRead,
  FaultOpWrite,
  FaultOpDrain
} fault_op_e;

fault_op_e fault_op;
logic [ApbAddrW-1:0] fault_op_addr;
logic [31:0] fault_op_data;
logic [3:0] fault_op_strb;
logic [2:0] fault_op_prot;
bit fault_op_slverr;
bit fault_op_busy = 1'b0;

initial begin
  forever begin
    wait (fault_op_busy);
    if (fault_op == FaultOpDrain) begin
      run_until_done();
    end else begin
      apb_access_ext(fault_op == FaultOpWrite, fault_op_addr, fault_op_data, fault_op_strb, fault_op_prot,
                     fault_op_data, fault_op_slverr);
    end
    fault_op_busy = 1'b0;
  end
end

task automatic fault_service(input fault_op_e op, input logic [ApbAddrW-1:0] addr, inout logic [31:0] data,
                             input logic [3:0] strb, input logic [2:0] prot, output bit slverr);
  wait (!fault_op_busy);
  fault_op = op;
  fault_op_addr = addr;
  fault_op_data = data;
  fault_op_strb = strb;
  fault_op_prot = prot;
  fault_op_busy = 1'b1;
  wait (!fault_op_busy);
  data = fault_op_data;
  slverr = fault_op_slverr;
endtask

task automatic fault_apb_read_ext(input logic [ApbAddrW-1:0] addr, input logic [3:0] strb, input logic [2:0] prot,
                                  output logic [31:0] data, output bit slverr);
  data = '0;
  fault_service(FaultOpRead, addr, data, strb, prot, slverr);
endtask

task automatic fault_apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data, output bit slverr);
  fault_apb_read_ext(addr, 4'h0, 3'b001, data, slverr);
endtask

task automatic fault_drain();
  logic [31:0] data;
  bit slverr;
  fault_service(FaultOpDrain, '0, data, 4'h0, 3'b001, slverr);
endtask

// REGISTER ACCESS
task automatic fault_reg_write_ext(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input logic [2:0] prot);
  bit slverr;
  bit expected;
  logic [31:0] value;
  expected = fault_regs.write_ext(addr, data, strb, prot);
  value = data;
  fault_service(FaultOpWrite, addr, value, strb, prot, slverr);
  if (!expected && addr == RegScrub) fault_note_scrub(fault_now() + 2, data);
  if (slverr != expected) begin
    fail($sformatf("APB write %08h to %03h with PSTRB %h PPROT %03b answered PSLVERR %0b, expected %0b", data, addr,
                   strb, prot, slverr, expected));
  end
endtask

task automatic fault_reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
  fault_reg_write_ext(addr, data, 4'hf, 3'b001);
endtask

task automatic fault_reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
  bit slverr;
  fault_apb_read(addr, data, slverr);
  if (slverr) fail($sformatf("APB read of %03h answered PSLVERR", addr));
endtask

task automatic fault_reg_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] mask,
                                input logic [31:0] expected, input string what);
  logic [31:0] data;
  fault_reg_read(addr, data);
  if ((data & mask) != (expected & mask)) begin
    fail($sformatf("%s: register %03h reads %08h, expected %08h under mask %08h", what, addr, data, expected,
                   mask));
  end
endtask

// FRAMES
function automatic int fault_reference();
  for (int c = 0; c < NumChannels; c++) begin
    if (lockstep_set[c]) return c;
  end
  return 0;
endfunction

function automatic int fault_markers(input int chan);
  int count;
  count = 0;
  foreach (mark_log[chan][i]) begin
    if (mark_log[chan][i].kind == CtrlMarker) count++;
  end
  return count;
endfunction

task automatic fault_wait_edges(input int edges);
  int reference;
  int first;
  reference = fault_reference();
  first = fault_markers(reference);
  while (fault_markers(reference) < first + edges) cycles(4);
endtask

// Frame number of the last marker the reference channel sent, without a bus access.
function automatic int fault_now();
  int reference;
  reference = fault_reference();
  for (int i = mark_log[reference].size() - 1; i >= 0; i--) begin
    if (mark_log[reference][i].kind == CtrlMarker) return int'(mark_log[reference][i].frame);
  end
  return -1;
endfunction

task automatic fault_frame(output int frame);
  logic [31:0] data;
  fault_reg_read(RegFrame, data);
  frame = int'(data[FrameNumW-1:0]);
endtask

// Lets the run go on for the given number of frames past the current watchdog use.
function automatic void fault_allow_frames(input int frames);
  watchdog_limit = tick + longint'(frames) * FrameCycles + 40000;
endfunction

// MODEL UPKEEP
function automatic void fault_model_selfcheck();
  for (int n = 0; n < 32; n++) begin
    logic [DataW-1:0] value;
    logic [3:0][ShareW-1:0] shares;
    word_result_t result;
    value = rng_word();
    shares = encode_word(value);
    result = word_decode(shares, '0);
    if (result.corrected || result.uncorrectable) fail("model: an encoded word does not decode clean");
    for (int k = 0; k < NumChannels; k++) begin
      logic [3:0][ShareW-1:0] bad;
      bad = shares;
      bad[k] ^= 32'h1 << n;
      result = word_decode(bad, '0);
      if (!result.corrected || result.uncorrectable || result.named != 4'(1 << k)) begin
        fail($sformatf("model: a single error in channel %0d is not named", k));
      end
      result = word_decode(bad, 4'(1 << ((k + 1) % NumChannels)));
      if (!result.uncorrectable) fail("model: an error with one erasure is not flagged");
      result = word_decode(bad, 4'(1 << k));
      if (result.uncorrectable || result.corrected) fail("model: an erased bad share is not rebuilt");
    end
  end
endfunction

function automatic void fault_clear_counts();
  for (int c = 0; c < NumChannels; c++) fault_counts[c].clear();
endfunction

// SCRUB PASSES
// Committed SCRUB values by first frame, and the last frame whose edge cleared the counters.
int fault_scrub_from[$] = '{0};
logic [31:0] fault_scrub_value[$] = '{32'h1};
int fault_cleared_frame = 0;

function automatic void fault_note_scrub(input int from_frame, input logic [31:0] value);
  fault_scrub_from.push_back(from_frame);
  fault_scrub_value.push_back(value & 32'h0000_0031);
endfunction

// Passes counted at the edges that end the frames after the clear and before the given one.
function automatic longint fault_scrub_passes(input int before_frame);
  longint passes;
  int last_group;
  passes = 0;
  last_group = (1 << (WordsLog2 - 6)) - 1;
  for (int m = fault_cleared_frame + 1; m < before_frame; m++) begin
    logic [31:0] setting;
    int period;
    setting = 32'h1;
    foreach (fault_scrub_from[i]) if (fault_scrub_from[i] <= m) setting = fault_scrub_value[i];
    period = int'(setting[5:4]);
    if (setting[0] && m % (1 << period) == 0 && ((m >> period) & last_group) == last_group) passes++;
  end
  return passes;
endfunction

// Frame whose delivery loaded the report copies of the given slice that a read now sees.
// A read is kept out of the slice's own frame, where the copy changes at the delivery slot.
task automatic fault_report_frame(input int slice, output int frame);
  frame = fault_now();
  if (frame % int'(ReportSlices) == slice) begin
    fault_wait_edges(1);
    frame = fault_now();
  end
  frame -= (frame - slice + int'(ReportSlices)) % int'(ReportSlices);
endtask

// The restart clears the counters at its edge and returns SCRUB to its reset value.
// Called a few cycles after the cluster reset rises, in the first frame of the hold.
function automatic void fault_note_restart();
  fault_cleared_frame = fault_now() - 1;
  fault_note_scrub(fault_now(), 32'h1);
  fault_clear_counts();
endfunction

// Image of a word as written, for the words a test corrupts or checks.
function automatic logic [DataW-1:0] fault_newest(input longint word);
  return models[fault_reference()].newest(word);
endfunction

function automatic void fault_track(input longint word);
  fault_image.set_word(word, fault_newest(word));
endfunction

// A decode of the word by every channel whose cluster or scrubber read it.
function automatic void fault_note_decode(input longint word, input requester_e requester,
                                          input bit [NumChannels-1:0] readers);
  word_result_t result;
  if (!fault_image.shares.exists(word)) fault_track(word);
  result = fault_image.decode(word, fault_exclude);
  if (result.uncorrectable || result.corrected) begin
    $display("model: word %0h by %s, %s, codeword %0d, syndrome %04h", word % FaultWords, requester.name(),
             result.uncorrectable ? "uncorrectable" : "corrected", result.capture_cw, result.capture_syndrome);
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (readers[c]) fault_counts[c].note_decode(word % FaultWords, requester, result);
  end
endfunction

task automatic fault_corrupt(input int chan, input longint word, input logic [ShareW-1:0] mask);
  logic [ShareW-1:0] share;
  if (!fault_image.shares.exists(word)) fault_track(word);
  share_peek(chan, word, share);
  if (share != fault_image.shares[word][chan]) begin
    fail($sformatf("ch%0d holds share %08h of word %0h before corruption, expected %08h", chan, share, word,
                   fault_image.shares[word][chan]));
  end
  share_poke(chan, word, share ^ mask);
  fault_image.corrupt(chan, word, mask);
endtask

task automatic fault_check_shares(input longint word, input string what);
  for (int k = 0; k < NumChannels; k++) begin
    logic [ShareW-1:0] share;
    share_peek(k, word, share);
    if (share != fault_image.shares[word][k]) begin
      fail($sformatf("%s: ch%0d share of word %0h is %08h, expected %08h", what, k, word, share,
                     fault_image.shares[word][k]));
    end
  end
endtask

// A mask with a nonzero byte in every codeword picked by the given bits.
function automatic logic [ShareW-1:0] fault_mask(input logic [NumCodewords-1:0] codewords);
  logic [ShareW-1:0] mask;
  mask = '0;
  for (int j = 0; j < NumCodewords; j++) begin
    if (codewords[j]) mask[8*j+:8] = 8'(rng_range(1, 255));
  end
  return mask;
endfunction

// COMMANDS
// Writes the command in every lockstep channel and waits for it to execute or expire.
task automatic fault_command(input cmd_op_e op, input int target, output bit failed);
  cmd_word_t word;
  logic [31:0] status;
  int limit;
  fault_seq++;
  word = make_command(op, target, fault_seq);
  fault_reg_write(RegCmd, 32'(word));
  limit = int'(fault_regs.shadow[RegWatchdog][7:0]) + 4;
  failed = 1'b1;
  for (int frame = 0; frame <= limit; frame++) begin
    fault_wait_edges(1);
    cycles(8);
    fault_reg_read(RegCmdStatus, status);
    if (!status[0] && status[15:8] == fault_seq) begin
      failed = status[1];
      if (op == CmdClear && !failed) fault_cleared_frame = fault_now() - 1;
      return;
    end
  end
  fail($sformatf("command %s of ch%0d (seq %02h) neither executed nor expired in %0d frames", op.name(),
                 target, fault_seq, limit));
endtask

task automatic fault_command_ok(input cmd_op_e op, input int target);
  bit failed;
  fault_command(op, target, failed);
  if (failed) fail($sformatf("command %s of ch%0d reported failed", op.name(), target));
endtask

// The HEALTH copies follow an edge at the delivery slot of the next frame, so the check
// starts past that slot.
task automatic fault_expect_state(input bit [NumChannels-1:0] exclude, input string what);
  fault_wait_edges(1);
  cycles(int'(CmdDeliverySlot) + 8);
  fault_reg_expect(RegFaultStatus, 32'h0000_007f, {25'd0, 1'b1, 1'b1, exclude != '0, exclude}, what);
  for (int c = 0; c < NumChannels; c++) begin
    if (!lockstep_set[c] && !exclude[c]) continue;
    fault_reg_expect(RegHealth + RegStride * c, 32'h0000_408f, {17'd0, 1'b1, 6'd0, exclude != '0, 3'd0, exclude},
                     $sformatf("%s, health of ch%0d", what, c));
  end
endtask

// REPORTS
// The copies are renewed once in 16 frames, so they are read after a full rotation
// with no decode in between.
task automatic fault_check_reports(input bit [NumChannels-1:0] sources, input string what);
  fault_wait_edges(int'(ReportSlices) + 2);
  for (int c = 0; c < NumChannels; c++) begin
    if (!sources[c]) continue;
    for (int k = 0; k < int'(ReportSlices); k++) begin
      if (k == int'(ReportSlices) - 1) begin
        int frame;
        fault_report_frame(k, frame);
        fault_counts[c].scrub_passes = fault_scrub_passes(frame);
      end
      fault_reg_expect(RegReport + RegStride * (int'(ReportSlices) * c + k), '1, fault_counts[c].report_slice(k),
                       $sformatf("%s, report slice %0d of ch%0d", what, k, c));
    end
  end
endtask

// READS
task automatic fault_read_words(input longint words[$], input string tag);
  longint cc;
  cc = issue_base();
  foreach (words[i]) void'(push_read(cc + 3 * i, 4'(i), word_addr(words[i]), 1, BurstIncr, tag));
  fault_drain();
  foreach (words[i]) fault_note_decode(words[i], ReqProc, running);
endtask

// A read of an uncorrectable word, alone on the bus. The BFM expects SLVERR with zero
// data on every beat of a burst marked illegal, which is the response this read must give.
task automatic fault_read_flagged(input longint word, input string tag);
  ldr_tb_ar_cmd read;
  read = push_read(issue_base(), 4'hc, word_addr(word), 1, BurstIncr, tag);
  read.illegal = 1'b1;
  fault_drain();
  fault_note_decode(word, ReqProc, running);
  hit("uncorrectable read");
endtask

// START
task automatic fault_start(input bit scrub_on);
  for (int c = 0; c < NumChannels; c++) fault_counts[c] = new();
  fault_model_selfcheck();
  lockstep_set = 4'hf;
  power_up(1'b0, 8);
  wait_clusters();
  fault_wait_edges(2);
  for (int c = 0; c < NumChannels; c++) begin
    fault_reg_expect(RegHealth + RegStride * c, 32'h0000_7000, 32'h0000_7000,
                     $sformatf("ch%0d locked, started and adopted after power-up", c));
  end
  if (!scrub_on) begin
    fault_reg_write(RegScrub, 32'h0);
    fault_wait_edges(3);
  end
  fault_command_ok(CmdClear, 0);
  fault_clear_counts();
endtask

// Frame numbers ahead of the scrubber, so that a region is reached in a known frame.
task automatic fault_scrub_region(input int lead, output int frame, output longint base);
  int now;
  fault_frame(now);
  frame = (now + lead + 3) & ~3;
  base = scrub_word(frame, 0, 0, 0, WordsLog2);

  // keep a group before and four groups from the base inside the array
  while (base < 64 || base + 256 > FaultWords) begin
    frame += 4;
    base = scrub_word(frame, 0, 0, 0, WordsLog2);
  end
endtask

// FAULT LIFE CYCLE
task automatic test_self_distrust();
  int victim;
  longint words[$];
  bit [NumChannels-1:0] exclude;
  fault_reg_write(RegAccuse, {12'd0, 4'd4, 16'd3});
  fill_region(256, 32);
  victim = int'(rng_range(0, 3));
  for (int i = 0; i < 4; i++) begin
    words.push_back(256 + 7 * i);
    fault_track(words[i]);
    fault_corrupt(victim, words[i], fault_mask(4'(rng_range(1, 15))));
  end
  fault_wait_edges(2);
  fault_read_words(words, "own share corrupted");

  // every channel names the victim, so it is excluded by accusation
  exclude = '0;
  for (int frame = 0; frame < 40 && exclude == '0; frame++) begin
    logic [31:0] status;
    fault_wait_edges(1);
    fault_reg_read(RegFaultStatus, status);
    exclude = status[3:0];
  end
  if (exclude != 4'(1 << victim)) begin
    fail($sformatf("ch%0d named itself in four words and the exclusion mask is %b", victim, exclude));
  end
  fault_exclude = exclude;
  fault_expect_state(exclude, "after self-distrust");
  fault_reg_expect(RegIrqStatus, 32'h1 << IrqBitExclude, 32'h1 << IrqBitExclude, "exclusion event");

  // erasure mode rebuilds the share and names no channel
  fault_read_words(words, "own share erased");
  fault_check_reports(4'hf, "self-distrust");
  for (int c = 0; c < NumChannels; c++) begin
    if (fault_counts[c].symbol_errors[victim] != 4) fail("test setup: the victim was not named four times");
  end
endtask

task automatic test_partial_excluded();
  int excluded;
  longint cc;
  fill_region(0, 64);
  excluded = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, excluded);
  fault_exclude = 4'(1 << excluded);
  fault_expect_state(fault_exclude, "excluded by command");

  rready_busy_pct = 10;
  bready_busy_pct = 10;
  cc = issue_base();
  for (int i = 0; i < 48; i++) begin
    ldr_tb_aw_cmd write;
    int beats;
    beats = int'(rng_range(1, 4));
    write = push_write(cc, 4'(i), word_addr(random_word(64 - beats)), beats, BurstIncr, "partial, excluded");
    for (int b = 0; b < beats; b++) write.strb[b] = random_strobe(20);
    void'(push_read(cc + 2, 4'(i), word_addr(random_word(60)), 4, BurstIncr, "read among partial writes"));
    cc += rng_range(2, 12);
  end
  fault_drain();
  void'(push_read(issue_base(), 4'h3, word_addr(0), 16, BurstIncr, "reread after partial writes"));
  void'(push_read(issue_base() + 2, 4'h4, word_addr(16), 16, BurstIncr, "reread after partial writes"));
  void'(push_read(issue_base() + 4, 4'h5, word_addr(32), 16, BurstIncr, "reread after partial writes"));
  void'(push_read(issue_base() + 6, 4'h6, word_addr(48), 16, BurstIncr, "reread after partial writes"));
  fault_drain();

  // the excluded channel keeps storing its own share of every write
  fault_wait_edges(1);
  for (longint w = 0; w < 64; w++) begin
    fault_track(w);
    fault_check_shares(w, "partial write while excluded");
  end
endtask

// Reintegration of a channel with stale shares while scrub, rebuild and the cores touch
// the same words.
task automatic test_reint_scrub();
  int target;
  int frame;
  longint base;
  logic [31:0] status;
  fault_allow_frames(400);
  fault_scrub_region(20, frame, base);
  fill_region(0, 128);
  fill_region(base, 64);
  target = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, target);
  fault_exclude = 4'(1 << target);
  for (longint w = 0; w < 128; w++) begin
    fault_track(w);
    fault_corrupt(target, w, fault_mask(4'hf));
  end
  for (longint w = base; w < base + 64; w++) begin
    fault_track(w);
    fault_corrupt(target, w, fault_mask(4'h5));
  end

  // start the pass as the scrubber reaches the second region
  begin
    int now;
    fault_frame(now);
    if (now > frame - 2) fail($sformatf("test setup: frame %0d is past the scrub frame %0d", now, frame));
    while (now < frame - 2) begin
      fault_wait_edges(1);
      fault_frame(now);
    end
  end
  fault_seq++;
  fault_reg_write(RegCmd, 32'(make_command(CmdReintegrate, target, fault_seq)));
  fault_traffic(300, 0, 128, 1'b1);
  fault_traffic(200, base, 64, 1'b1);
  fault_drain();
  hit("traffic during rebuild");

  for (int frame_count = 0; frame_count < 360; frame_count++) begin
    fault_wait_edges(4);
    fault_reg_read(RegRebuildStatus, status);
    if (!status[0]) break;
  end
  if (status[0]) fail("rebuild pass still active after 1,440 frames");
  if (status[1]) fail("rebuild pass of stale shares reported an uncorrectable word");
  fault_wait_edges(2);
  fault_exclude = '0;
  fault_expect_state('0, "after reintegration");
  fault_reg_expect(RegIrqStatus, (32'h1 << IrqBitInclude) | (32'h1 << IrqBitRebuildDone),
                   (32'h1 << IrqBitInclude) | (32'h1 << IrqBitRebuildDone), "include and rebuild events");
  for (longint w = 0; w < 128; w++) begin
    fault_track(w);
    fault_check_shares(w, "rebuilt under traffic");
  end
  for (longint w = base; w < base + 64; w++) begin
    fault_track(w);
    fault_check_shares(w, "rebuilt as the scrubber passed");
  end
  fault_traffic(200, 0, 128, 1'b0);
  fault_drain();
endtask

task automatic test_erasure_second();
  int excluded;
  int faulty;
  longint word;
  logic [ShareW-1:0] mask;
  fill_region(512, 16);
  excluded = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, excluded);
  fault_exclude = 4'(1 << excluded);
  fault_command_ok(CmdClear, 0);
  fault_clear_counts();

  faulty = (excluded + int'(rng_range(1, 3))) % NumChannels;
  word = 512 + rng_range(0, 15);
  fault_track(word);
  mask = fault_mask(4'(rng_range(1, 15)));
  fault_corrupt(faulty, word, mask);
  fault_wait_edges(1);
  if (!fault_image.decode(word, fault_exclude).uncorrectable) fail("test setup: the word is not uncorrectable");
  fault_read_flagged(word, "second error in erasure mode");
  begin
    longint neighbour[$];
    neighbour.push_back(word == 512 ? word + 1 : word - 1);
    fault_read_words(neighbour, "neighbour of the flagged word");
  end
  fault_check_shares(word, "flagged word after reads");
  fault_check_reports(4'hf, "second error in erasure mode");
endtask

task automatic test_scrub_repair();
  int frame;
  longint base;
  longint words[NumChannels][$];
  fault_reg_write(RegScrub, 32'h1);
  fault_scrub_region(10, frame, base);
  fill_region(base, 256);
  for (int k = 0; k < NumChannels; k++) begin
    for (int i = 0; i < 4; i++) begin
      longint word;
      word = base + 64 * i + 16 * k + rng_range(0, 15);
      words[k].push_back(word);
      fault_track(word);
      fault_corrupt(k, word, fault_mask(4'(rng_range(1, 15))));
    end
  end
  begin
    int now;
    fault_frame(now);
    if (now >= frame) fail($sformatf("test setup: frame %0d is past the scrub frame %0d", now, frame));
    while (now < frame + 5) begin
      fault_wait_edges(1);
      fault_frame(now);
    end
  end

  // the scrubber reads in word order, so the model sees the decodes in that order
  for (longint w = base; w < base + 256; w++) begin
    if (!fault_image.shares.exists(w)) continue;
    fault_note_decode(w, ReqScrub, 4'hf);
    fault_track(w);
    fault_check_shares(w, "after a scrub pass");
  end
  fault_read_words(words[0], "read after scrub");
  fault_check_reports(4'hf, "scrub repair");
endtask

// Two bad shares in random mode, chosen so that every touched codeword is flagged.
task automatic fault_make_uncorrectable(input longint word, input int first, input int second);
  logic [ShareW-1:0] first_mask;
  logic [ShareW-1:0] second_mask;
  logic [3:0][ShareW-1:0] shares;
  word_result_t result;
  fault_track(word);
  do begin
    first_mask = fault_mask(4'hf);
    second_mask = fault_mask(4'hf);
    shares = fault_image.shares[word];
    shares[first] ^= first_mask;
    shares[second] ^= second_mask;
    result = word_decode(shares, '0);
  end while (!result.uncorrectable || result.corrected);
  fault_corrupt(first, word, first_mask);
  fault_corrupt(second, word, second_mask);
endtask

task automatic test_uncorr_scrub();
  int frame;
  longint base;
  longint word;
  fault_reg_write(RegScrub, 32'h1);
  fault_scrub_region(10, frame, base);
  fill_region(base, 64);
  word = base + rng_range(0, 63);
  fault_make_uncorrectable(word, 0, int'(rng_range(1, 3)));
  begin
    int now;
    fault_frame(now);
    if (now >= frame) fail($sformatf("test setup: frame %0d is past the scrub frame %0d", now, frame));
    while (now < frame + 2) begin
      fault_wait_edges(1);
      fault_frame(now);
    end
  end
  fault_note_decode(word, ReqScrub, 4'hf);
  fault_check_shares(word, "uncorrectable word after scrub");
  fault_read_flagged(word, "uncorrectable after scrub");
  fault_check_shares(word, "uncorrectable word after a read");
  fault_check_reports(4'hf, "uncorrectable under scrub");
endtask

task automatic fault_wait_pass(output logic [31:0] status);
  for (int frame_count = 0; frame_count < 360; frame_count++) begin
    fault_wait_edges(4);
    fault_reg_read(RegRebuildStatus, status);
    if (!status[0]) return;
  end
  fail("rebuild pass still active after 1,440 frames");
endtask

task automatic test_uncorr_rebuild();
  int target;
  int faulty;
  longint word;
  longint stale[$];
  logic [31:0] status;
  fault_allow_frames(1600);
  fill_region(1024, 64);
  target = int'(rng_range(0, 3));
  fault_command_ok(CmdExclude, target);
  fault_exclude = 4'(1 << target);
  fault_command_ok(CmdClear, 0);
  fault_clear_counts();

  faulty = (target + int'(rng_range(1, 3))) % NumChannels;
  word = 1024 + rng_range(0, 63);
  fault_track(word);
  fault_corrupt(faulty, word, fault_mask(4'(rng_range(1, 15))));
  for (int i = 0; i < 8; i++) begin
    longint other;
    other = 1024 + 8 * i;
    if (other == word) continue;
    stale.push_back(other);
    fault_track(other);
    fault_corrupt(target, other, fault_mask(4'hf));
  end

  fault_command_ok(CmdReintegrate, target);
  fault_wait_pass(status);
  if (!status[1]) fail("rebuild pass over an uncorrectable word did not report it");
  fault_wait_edges(2);
  fault_expect_state(fault_exclude, "target stays excluded after a failed pass");
  fault_reg_expect(RegIrqStatus, (32'h1 << IrqBitInclude) | (32'h1 << IrqBitRebuildDone),
                   32'h1 << IrqBitRebuildDone, "rebuild decided without inclusion");

  // every other word was rewritten, the flagged one was not
  for (longint w = 0; w < FaultWords; w++) begin
    if (w == word) continue;
    if (fault_image.shares.exists(w)) fault_track(w);
  end
  fault_note_decode(word, ReqRebuild, 4'hf);
  foreach (stale[i]) fault_check_shares(stale[i], "rebuilt beside a flagged word");
  fault_check_shares(word, "flagged word after a rebuild pass");
  fault_read_flagged(word, "uncorrectable after rebuild");
  fault_check_reports(4'hf, "uncorrectable under rebuild");

  // software rewrites the word and repeats the pass
  void'(push_write(issue_base(), 4'h2, word_addr(word), 1, BurstIncr, "rewrite of a flagged word"));
  fault_drain();
  fault_command_ok(CmdReintegrate, target);
  fault_wait_pass(status);
  if (status[1]) fail("repeated pass reported an uncorrectable word");
  fault_wait_edges(2);
  fault_exclude = '0;
  fault_expect_state('0, "included after the repeated pass");
  fault_track(word);
  fault_check_shares(word, "rewritten word after the repeated pass");
endtask

// Waits for the cluster reset of every lockstep channel to rise, then to fall.
task automatic fault_wait_restart(input int frames);
  bit all;
  int guard;
  guard = 0;
  do begin
    cycles(1);
    all = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (lockstep_set[c] && cluster_rst[c] !== 1'b1) all = 1'b0;
    end
    if (++guard > frames * FrameCycles) begin
      fail("restart never asserted the cluster reset");
      return;
    end
  end while (!all);
  hit("restart");
  cycles(8);
  fault_note_restart();
  guard = 0;
  do begin
    cycles(1);
    all = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (lockstep_set[c] && cluster_rst[c] !== 1'b0) all = 1'b0;
    end
    if (++guard > (int'(RestartHoldFrames) + 2) * FrameCycles) begin
      fail("cluster reset not released within the restart hold");
      return;
    end
  end while (!all);
endtask

// A read queued while the clusters are in reset, so that its setup phase is the first
// cluster cycle after the release.
task automatic fault_first_access(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
  int tag;
  int reference;
  int guard;
  bit all;
  apb_rsp_t answer[NumChannels];
  longint release_cc;
  tag = ++apb_tag;
  reference = fault_reference();
  for (int c = 0; c < NumChannels; c++) begin
    if (lockstep_set[c]) apb_queue[c].push_back('{issue_cc: 0, addr: addr, data: '0, write: 1'b0, tag: tag});
  end
  guard = 0;
  while (cluster_rst[reference] !== 1'b0) begin
    cycles(1);
    if (++guard > (int'(RestartHoldFrames) + 40) * FrameCycles) begin
      fail("clusters never released for the first access");
      data = '0;
      return;
    end
  end
  release_cc = axis_cc(reference);
  guard = 0;
  do begin
    cycles(1);
    all = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      bit found;
      if (!lockstep_set[c]) continue;
      found = 1'b0;
      foreach (apb_done[c][i]) begin
        if (apb_done[c][i].tag == tag) begin
          answer[c] = apb_done[c][i];
          found = 1'b1;
        end
      end
      if (!found) all = 1'b0;
    end
    if (++guard > 64) begin
      fail($sformatf("first access to %03h after release not answered in 64 cycles", addr));
      data = '0;
      return;
    end
  end while (!all);
  for (int c = 0; c < NumChannels; c++) begin
    if (!lockstep_set[c]) continue;
    if (answer[c].cc != answer[reference].cc || answer[c].data !== answer[reference].data ||
        answer[c].slverr != answer[reference].slverr) begin
      fail($sformatf("first access to %03h: ch%0d at cc %0d %08h, ch%0d at cc %0d %08h", addr, reference,
                     answer[reference].cc, answer[reference].data, c, answer[c].cc, answer[c].data));
    end
  end
  if (answer[reference].slverr || answer[reference].dropped) fail($sformatf("first access to %03h refused", addr));
  // The BFM registers PSEL after a cluster cycle ends, so its earliest setup phase is the
  // second cluster cycle and the access completes three cycles later.
  if (answer[reference].cc > release_cc + 5) begin
    fail($sformatf("first access after release completed at cc %0d, release near cc %0d", answer[reference].cc,
                   release_cc));
  end
  data = answer[reference].data;
  hit("access in the first cycle after release");
endtask

task automatic fault_send_restart();
  fault_seq++;
  fault_reg_write(RegCmd, 32'(make_command(CmdRestart, 0, fault_seq)));
endtask

// Register state that a restart returns to reset, checked in every lockstep channel.
task automatic fault_expect_after_restart(input string what, input bit reports);
  reg_desc_t map[$];
  fault_regs.restart();
  reg_map(map);
  foreach (map[i]) begin
    logic [31:0] expected;
    if (map[i].access == AccessLive || map[i].name == "REPORT" || map[i].name == "HEALTH") continue;
    void'(fault_regs.read_known(map[i].offset, expected));
    if (map[i].access == AccessW1c) expected = '0;
    fault_reg_expect(map[i].offset, '1, expected, $sformatf("%s, %s", what, map[i].name));
  end
  if (!reports) return;
  for (int k = 0; k < int'(NumChannels * ReportSlices); k++) begin
    logic [31:0] expected;
    expected = '0;
    if (k % int'(ReportSlices) == int'(ReportSlices) - 1) begin
      int frame;
      fault_report_frame(k % int'(ReportSlices), frame);
      expected[31:16] = saturate(fault_scrub_passes(frame));
    end
    fault_reg_expect(RegReport + RegStride * k, '1, expected, $sformatf("%s, report word %0d cleared", what, k));
  end
endtask

task automatic test_rejoin_cycle();
  int victim;
  fault_allow_frames(1200);
  fill_region(0, 64);
  victim = int'(rng_range(0, 3));

  // core reset of one channel, which rejoins late and holds its cluster
  running[victim] = 1'b0;
  compared[victim] = 1'b0;
  lockstep_set[victim] = 1'b0;
  core_rst_req[victim] = 1'b1;
  cycles(20);
  core_rst_req[victim] = 1'b0;
  for (int frame = 0; frame < 40; frame++) begin
    logic [31:0] health;
    fault_wait_edges(1);
    fault_reg_read(RegHealth + RegStride * victim, health);
    if (health[14] && health[19]) break;
  end
  fault_reg_expect(RegHealth + RegStride * victim, 32'h0008_7000, 32'h0008_5000,
                   "late joiner adopted, locked, not started and held");
  hit("late join");

  // restart from the three running channels
  fault_send_restart();
  lockstep_set[victim] = 1'b1;
  fault_wait_restart(int'(fault_regs.shadow[RegWatchdog][7:0]) + 6);
  running[victim] = 1'b1;
  compared[victim] = 1'b1;
  fault_expect_after_restart("after restart", 1'b0);
  for (int c = 0; c < NumChannels; c++) begin
    fault_reg_expect(RegHealth + RegStride * c, 32'h0008_7000, 32'h0000_7000,
                     $sformatf("ch%0d started and adopted after restart", c));
  end

  // The missing flits of the reset may already have excluded the victim by accusation.
  begin
    logic [31:0] status;
    fault_reg_read(RegFaultStatus, status);
    if (status[3:0] == '0) fault_command_ok(CmdExclude, victim);
    else if (status[3:0] != 4'(1 << victim)) fail($sformatf("exclusion mask %b after the rejoin", status[3:0]));
  end
  fault_exclude = 4'(1 << victim);
  fault_command_ok(CmdReintegrate, victim);
  begin
    logic [31:0] status;
    fault_wait_pass(status);
    if (status[1]) fail("rebuild after rejoin reported an uncorrectable word");
  end
  fault_wait_edges(2);
  fault_exclude = '0;
  fault_expect_state('0, "four channels after rebuild");
  for (longint w = 0; w < 64; w++) begin
    fault_track(w);
    fault_check_shares(w, "rebuilt after rejoin");
  end
  fault_traffic(200, 0, 64, 1'b1);
  fault_drain();
endtask

// Restart with traffic in flight, then an access in the first cluster cycle after release.
task automatic test_restart_traffic(input bit writes);
  longint cc;
  fill_region(0, 128);
  wvalid_gap_pct = writes ? 50 : 0;
  rready_busy_pct = writes ? 0 : 20;
  cc = issue_base();
  for (int i = 0; i < 600; i++) begin
    if (writes) begin
      ldr_tb_aw_cmd write;
      write = push_write(cc + 4 * i, 4'(i), word_addr(random_word(112)), 16, BurstIncr, "write across restart");
      for (int b = 0; b < 16; b++) write.strb[b] = random_strobe(70);
    end else begin
      void'(push_read(cc + 2 * i, 4'(i), word_addr(random_word(112)), 16, BurstIncr, "read across restart"));
    end
  end
  wait_cc(cc + 20);
  fault_send_restart();
  begin
    logic [31:0] status;
    int guard;
    guard = 0;
    while (cluster_rst[fault_reference()] !== 1'b1 && guard++ < 8 * FrameCycles) cycles(1);
    cycles(8);
    fault_note_restart();
    fault_first_access(RegFaultStatus, status);
    if ((status & 32'h60) != 32'h60) fail($sformatf("fault status %08h in the first cycle after release", status));
  end
  fault_expect_after_restart("after restart", 1'b1);
  void'(push_read(issue_base(), 4'h1, word_addr(0), 8, BurstIncr, "first read after restart"));
  fault_drain();
endtask

task automatic test_rejoin_excluded();
  int excluded;
  int victim;
  fault_allow_frames(200);
  excluded = int'(rng_range(0, 3));
  victim = (excluded + int'(rng_range(1, 3))) % NumChannels;
  fault_command_ok(CmdExclude, excluded);
  fault_exclude = 4'(1 << excluded);

  running[victim] = 1'b0;
  compared[victim] = 1'b0;
  lockstep_set[victim] = 1'b0;
  core_rst_req[victim] = 1'b1;
  cycles(24);
  core_rst_req[victim] = 1'b0;
  fault_wait_edges(30);

  // the joiner adopts the mask held by the others
  fault_reg_expect(RegHealth + RegStride * victim, 32'h0008_708f, {12'd0, 1'b1, 4'd0, 3'b101, 4'd0, 1'b1, 3'd0,
                   fault_exclude}, "late joiner with a channel excluded");
  fault_expect_state(fault_exclude, "running channels after the late join");

  // words untouched since the reset read correctly
  fault_traffic(150, 0, 64, 1'b0);
  fault_drain();

  // A word written while the joiner is held has its stale zero share beside the erased
  // one, which the decoders must flag rather than mask.
  for (int i = 0; i < 8; i++) begin
    void'(push_write(issue_base() + 2 * i, 4'(i), word_addr(1024 + i), 1, BurstIncr, "written beside a held joiner"));
  end
  fault_drain();
  for (int i = 0; i < 8; i++) begin
    longint word;
    longint words[$];
    word = 1024 + i;
    fault_track(word);
    fault_image.shares[word][victim] = '0;
    if (fault_image.decode(word, fault_exclude).uncorrectable) begin
      fault_read_flagged(word, "double fault beside a held joiner");
    end else begin
      words = '{word};
      fault_read_words(words, "written beside a held joiner");
    end
  end
endtask

task automatic test_fresh_partial_faulty();
  int faulty;
  longint cc;
  faulty = int'(rng_range(0, 3));
  cc = issue_base();
  for (int i = 0; i < 8; i++) begin
    ldr_tb_aw_cmd write;
    longint word;
    word = 2048 + 3 * i;
    fault_track(word);
    fault_corrupt(faulty, word, fault_mask(4'(rng_range(1, 15))));
    write = push_write(cc + 6 * i, 4'(i), word_addr(word), 1, BurstIncr, "fresh partial, faulty share");
    write.strb[0] = random_strobe(0);
  end
  for (int i = 0; i < 8; i++) begin
    void'(push_read(cc + 300 + i, 4'(i), word_addr(2048 + 3 * i), 1, BurstIncr, "reread fresh partial"));
  end
  fault_drain();
  fault_wait_edges(1);
  for (int i = 0; i < 8; i++) begin
    fault_track(2048 + 3 * i);
    fault_check_shares(2048 + 3 * i, "fresh partial write over a faulty share");
  end
endtask

// Cover time of the default scrub, from seeded errors in every word.
task automatic test_scrub_cover();
  longint group_words;
  longint groups;
  longint pending[$];
  longint first_frame;
  longint last_frame;
  longint full;
  int frame_count;
  group_words = ScrubBlocks * ScrubBlockSlots;
  groups = FaultWords / group_words;
  fault_allow_frames(int'(groups) * 3 + 60);

  // Seed with the scrubber off, so that it starts on a frame edge. Accusation is off too,
  // because every channel is named for a quarter of the words and would be excluded.
  fault_reg_write(RegAccuse, 32'h0004_0000);
  fault_reg_write(RegScrub, 32'h0);
  fault_wait_edges(3);
  for (longint w = 0; w < FaultWords; w++) begin
    fault_image.set_word(w, '0);
    fault_corrupt(int'(w % NumChannels), w, 32'h0000_0100);
  end
  fault_reg_write(RegScrub, 32'h1);

  // A frame scrubs one aligned group of 64 words, so the first word of every group is
  // sampled once a frame and the whole array is checked at the end.
  for (longint g = 0; g < groups; g++) pending.push_back(g * group_words);
  first_frame = -1;
  last_frame = -1;
  frame_count = 0;
  while (pending.size() != 0) begin
    fault_wait_edges(1);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      logic [ShareW-1:0] share;
      share_peek(int'(pending[i] % NumChannels), pending[i], share);
      if (share == '0) begin
        pending.delete(i);
        if (first_frame < 0) first_frame = frame_count;
        last_frame = frame_count;
      end
    end
    if (++frame_count > 3 * groups) begin
      fail($sformatf("%0d of %0d sampled words scrubbed after %0d frames", groups - pending.size(), groups,
                     frame_count));
      return;
    end
  end

  // frames between the first and the last repair, counted inclusively, scale with the words
  full = (last_frame - first_frame + 1) * (longint'(1) << (WordAddrW - WordsLog2)) * FrameCyclesFull;
  $display("METRIC scrub_cover_frames %0d", last_frame - first_frame + 1);
  $display("METRIC scrub_cover_cycles_full %0d", full);
  if (full > 34_000_000) fail($sformatf("scrub covers every word in %0d cycles at full size, target 34000000", full));

  fault_wait_edges(2);
  begin
    int missed;
    missed = 0;
    for (longint w = 0; w < FaultWords; w++) begin
      logic [ShareW-1:0] share;
      share_peek(int'(w % NumChannels), w, share);
      if (share != '0 && missed++ < 8) fail($sformatf("word %0h not scrubbed after the sampled words were", w));
    end
    if (missed != 0) fail($sformatf("%0d words not scrubbed", missed));
  end
endtask

// REGISTERS
task automatic fault_read_all(input string what);
  reg_desc_t map[$];
  reg_map(map);
  foreach (map[i]) begin
    for (int n = 0; n < map[i].count; n++) begin
      logic [31:0] data;
      logic [31:0] expected;
      fault_reg_read(map[i].offset + RegStride * n, data);
      if ((data & ~map[i].mask) != '0) begin
        fail($sformatf("%s: %s[%0d] reads %08h with unlisted bits set", what, map[i].name, n, data));
      end
      if (fault_regs.read_known(map[i].offset + RegStride * n, expected) && data != expected) begin
        fail($sformatf("%s: %s reads %08h, expected %08h", what, map[i].name, data, expected));
      end
    end
  end
endtask

task automatic test_regs_lockstep();
  int bad;
  fault_read_all("after power-up");

  // a two-faced health word and a lost relay, both from one channel, and link CRC errors
  bad = int'(rng_range(0, 3));
  cmd_fault(bad, (bad + 1) % NumChannels, 1, 6, 32'h0000_0f0f, 1'b0);
  cmd_fault(bad, (bad + 2) % NumChannels, 2, int'(rng_range(0, 15)), '0, 1'b1);
  for (int round = 0; round < 6; round++) begin
    phy_flip(bad, int'(rng_range(0, 2)), 40'h1 << rng_range(0, FlitW - 1));
    fault_read_all($sformatf("two-faced health word, round %0d", round));
    fault_wait_edges(1);
  end
  cmd_fault_clear_all();
  fault_wait_edges(2);
  fault_expect_state('0, "after two-faced health words");
  hit("two-faced health word");
endtask

// Waits for the start of the given frame, as seen on the reference channel's markers.
task automatic fault_wait_frame(input int frame);
  int guard;
  guard = 0;
  while (fault_now() != frame % (1 << FrameNumW)) begin
    cycles(1);
    if (++guard > 80 * FrameCycles) begin
      fail($sformatf("frame %0d never started", frame));
      return;
    end
  end
endtask

// Write-to-effect timing of the frame-edge fields. Every write is placed away from the
// frame edges, so the frame it completes in is the one the markers show.
task automatic test_regs_commit();
  int frame;
  int written;
  longint base;

  // source enables act from the delivery of the frame after the write
  for (int c = 0; c < NumChannels; c++) irq_req_drive[c] = 8'h81;
  fault_wait_edges(2);
  cycles(int'(CmdDeliverySlot) + 16);
  if (g_chan[0].irq_agreed !== 8'h81) fail("agreed requests not raised by every source");
  cycles(int'(rng_range(0, FrameCycles / 2)));
  fault_reg_write(RegIrqSourceEnable, 32'h0101_0101);
  written = fault_now();
  fault_reg_expect(RegIrqSourceEnable, '1, 32'h0101_0101, "shadow read back before the commit");
  fault_wait_frame(written + 1);
  cycles(4);
  if (g_chan[0].irq_agreed !== 8'h81) begin
    fail($sformatf("agreed requests %02h before the first delivery after the commit", g_chan[0].irq_agreed));
  end
  cycles(int'(CmdDeliverySlot) + 16);
  if (g_chan[0].irq_agreed !== 8'h01) begin
    fail($sformatf("agreed requests %02h after the enables were committed", g_chan[0].irq_agreed));
  end
  fault_reg_expect(RegIrqAgreed, 32'hff, 32'h01, "agreed requests in the register");
  hit("source enable commit");

  // the scrub enable written in frame n acts from frame n + 2
  fault_scrub_region(8, frame, base);
  fill_region(base - 64, 320);
  // One channel per block, so that no channel is named often enough to be accused.
  for (int i = -1; i < 4; i++) begin
    for (int b = 0; b < 4; b++) begin
      fault_track(base + 64 * i + 4 * b);
      fault_corrupt(b, base + 64 * i + 4 * b, 32'h0000_0001);
    end
  end
  if (fault_now() >= frame - 2) fail($sformatf("test setup: frame %0d too close to the scrub frame %0d",
                                               fault_now(), frame));
  fault_wait_frame(frame - 1);
  cycles(int'(rng_range(8, FrameCycles / 2)));
  fault_reg_write(RegScrub, 32'h1);
  written = fault_now();
  fault_wait_frame(frame + 5);
  for (int i = -1; i < 4; i++) begin
    for (int b = 0; b < 4; b++) begin
      logic [ShareW-1:0] share;
      longint word;
      bit repaired;
      word = base + 64 * i + 4 * b;
      share_peek(b, word, share);
      repaired = share == enc_share(b, fault_newest(word));
      if ((frame + i >= written + 2) != repaired) begin
        fail($sformatf("scrub enabled in frame %0d: word %0h of frame %0d %s", written, word, frame + i,
                       repaired ? "repaired" : "not repaired"));
      end
    end
  end
  hit("scrub enable commit");

  // the groups before the enable keep their errors, which would fail the rebuild below
  for (int i = -1; i < 4; i++) begin
    if (frame + i >= written + 2) continue;
    for (int b = 0; b < 4; b++) fault_corrupt(b, base + 64 * i + 4 * b, 32'h0000_0001);
  end

  // the rebuild rate, a schedule setting, acts from frame n + 2
  begin
    int target;
    int progress[4];
    logic [31:0] status;
    target = int'(rng_range(0, 3));
    fault_allow_frames(200);
    fault_reg_write(RegRebuildRate, 32'd8);
    fault_command_ok(CmdExclude, target);
    fault_command_ok(CmdReintegrate, target);
    fault_wait_edges(2);
    cycles(int'(rng_range(8, FrameCycles / 2)));
    fault_reg_write(RegRebuildRate, 32'd1);
    written = fault_now();
    for (int f = 0; f < 4; f++) begin
      fault_wait_frame(written + 1 + f);
      fault_reg_read(RegRebuildStatus, status);
      progress[f] = int'(status[15:8]);
    end
    $display("rebuild progress at the starts of frames n+1 to n+4: %0d %0d %0d %0d", progress[0], progress[1],
             progress[2], progress[3]);
    if (progress[1] - progress[0] < 8) fail("rebuild rate changed before frame n + 2");
    if (progress[2] - progress[1] > 2 || progress[3] - progress[2] > 2) begin
      fail("rebuild rate unchanged from frame n + 2");
    end
    fault_reg_write(RegRebuildRate, 32'd8);
    fault_wait_pass(status);
    fault_wait_edges(2);
    fault_expect_state('0, "included after the rate test");
    hit("rebuild rate commit");
  end
endtask

task automatic test_regs_slverr();
  logic [ApbAddrW-1:0] bad_addresses[$];
  fault_read_all("before refused accesses");
  bad_addresses = '{12'h00c, 12'h03c, 12'h05c, 12'h07c, 12'h088, 12'h0cc, 12'h10c, 12'h130, 12'h150, 12'h500,
                    12'hffc, 12'h041, 12'h042, 12'h081, 12'h0c1, 12'h403};
  foreach (bad_addresses[i]) begin
    logic [31:0] data;
    bit slverr;
    fault_apb_read(bad_addresses[i], data, slverr);
    if (!slverr || data != '0) fail($sformatf("read of unmapped %03h: PSLVERR %0b, data %08h", bad_addresses[i],
                                               slverr, data));
    fault_reg_write(bad_addresses[i], 32'hffff_ffff);
  end
  fault_reg_write(RegId, 32'h0);
  fault_reg_write(RegVersion, 32'hffff_ffff);
  fault_reg_write(RegGroups, 32'h3);
  fault_reg_write(RegCmdStatus, 32'hffff_ffff);
  fault_reg_write(RegIrqAgreed, 32'hff);
  fault_reg_write(RegFaultStatus, 32'h0f);
  fault_reg_write(RegRebuildStatus, 32'h1);
  fault_reg_write(RegFrame, 32'h0);
  fault_reg_write(RegDropCount, 32'h1);
  fault_reg_write(RegHealth + 4, 32'h1);
  fault_reg_write(RegReport + 8, 32'h1);
  fault_read_all("after refused addresses");

  // PSTRB and PPROT: partial or unprivileged writes are refused, reads ignore both
  for (int i = 0; i < 40; i++) begin
    logic [ApbAddrW-1:0] targets[4];
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [2:0] prot;
    bit slverr;
    targets = '{RegScrub, RegIrqEnable, RegIrqSourceEnable, RegRebuildRate};
    addr = targets[rng_range(0, 3)];
    data = 32'(rng_next());
    if (addr == RegScrub) data &= 32'h0000_0031;
    strb = rng_range(0, 2) == 0 ? 4'(rng_next()) : 4'hf;
    prot = 3'(rng_next());
    fault_reg_write_ext(addr, data, strb, prot);
    fault_reg_expect(addr, '1, fault_regs.shadow[addr], $sformatf("after a write with PSTRB %h PPROT %03b", strb,
                                                                  prot));
    fault_apb_read_ext(RegId, 4'(rng_next()), 3'(rng_next()), data, slverr);
    if (slverr || data != 32'h4c44_5243) fail($sformatf("ID read with random PSTRB and PPROT: PSLVERR %0b, data %08h",
                                                       slverr, data));
  end
  hit("PSTRB and PPROT");
  fault_read_all("after refused accesses");
  fault_wait_edges(3);
  fault_expect_state('0, "nothing excluded after refused accesses");
endtask

task automatic test_regs_reset();
  int victim;
  logic [31:0] data;

  // an access in the first cluster cycle after the power-up release
  for (int c = 0; c < NumChannels; c++) fault_counts[c] = new();
  lockstep_set = 4'hf;
  power_up(1'b0, 8);
  fault_first_access(RegFaultStatus, data);
  if ((data & 32'h0000_037f) != 32'h0000_0160) fail($sformatf("fault status %08h at the power-up release", data));
  wait_clusters();
  fault_read_all("after power-up");

  fault_reg_write(RegScrub, 32'h21);
  fault_reg_write(RegIrqEnable, 32'h0300);
  victim = int'(rng_range(0, 3));

  // a core reset of one channel while the others run accesses
  fork
    begin
      for (int i = 0; i < 24; i++) fault_read_all("beside a core reset");
    end
    begin
      cycles(int'(rng_range(0, 60)));
      apb_drop_ok = 1'b1;
      lockstep_set[victim] = 1'b0;
      running[victim] = 1'b0;
      compared[victim] = 1'b0;
      core_rst_req[victim] = 1'b1;
      cycles(20);
      core_rst_req[victim] = 1'b0;
      hit("core reset beside accesses");
    end
  join
  apb_queue[victim] = {};
  apb_drop_ok = 1'b0;
  fault_reg_expect(RegScrub, '1, 32'h21, "configuration beside a core reset");
  fault_reg_expect(RegIrqEnable, '1, 32'h0300, "interrupt enable beside a core reset");

  // restart, then an access in the first cluster cycle after release in all four
  fault_wait_edges(8);
  fault_send_restart();
  lockstep_set[victim] = 1'b1;
  begin
    int guard;
    guard = 0;
    while (cluster_rst[(victim + 1) % NumChannels] !== 1'b1 && guard++ < 12 * FrameCycles) cycles(1);
    cycles(1);
    $display("second cycle of the restart reset: irq_o %b%b%b%b, m_axis_tvalid %b%b%b%b, s_axis_tready %b%b%b%b",
             g_chan[3].irq, g_chan[2].irq, g_chan[1].irq, g_chan[0].irq, g_chan[3].m_axis_tvalid,
             g_chan[2].m_axis_tvalid, g_chan[1].m_axis_tvalid, g_chan[0].m_axis_tvalid, g_chan[3].s_axis_tready,
             g_chan[2].s_axis_tready, g_chan[1].s_axis_tready, g_chan[0].s_axis_tready);
    cycles(7);
    fault_note_restart();
  end
  fault_first_access(RegScrub, data);
  if (data != 32'h1) fail($sformatf("SCRUB reads %08h in the first cycle after the restart", data));
  running[victim] = 1'b1;
  compared[victim] = 1'b1;
  fault_expect_after_restart("after restart", 1'b0);
endtask

// Tests that start with the scrubber off, so that decode counts are exact.
string fault_quiet_tests[$] = '{"top_self_distrust", "top_erasure_second", "top_uncorr_rebuild",
                               "top_fresh_partial_faulty", "top_regs_commit"};

string fault_tests[$] = '{"top_self_distrust", "top_partial_excluded", "top_reint_scrub", "top_erasure_second",
                         "top_scrub_repair", "top_uncorr_scrub", "top_uncorr_rebuild", "top_rejoin_cycle",
                         "top_restart_read", "top_restart_write", "top_rejoin_excluded", "top_fresh_partial_faulty",
                         "top_scrub_cover", "top_regs_lockstep", "top_regs_commit", "top_regs_slverr",
                         "top_regs_reset"};

task automatic run_fault_test(input string name, output bit found);
  bit quiet;
  found = 1'b0;
  quiet = 1'b0;
  foreach (fault_tests[i]) if (fault_tests[i] == name) found = 1'b1;
  foreach (fault_quiet_tests[i]) if (fault_quiet_tests[i] == name) quiet = 1'b1;
  if (!found) return;

  // one start for every test but the reset test, which watches the power-up release itself
  if (name != "top_regs_reset") fault_start(!quiet);
  case (name)
    "top_self_distrust": test_self_distrust();
    "top_partial_excluded": test_partial_excluded();
    "top_reint_scrub": test_reint_scrub();
    "top_erasure_second": test_erasure_second();
    "top_scrub_repair": test_scrub_repair();
    "top_uncorr_scrub": test_uncorr_scrub();
    "top_uncorr_rebuild": test_uncorr_rebuild();
    "top_rejoin_cycle": test_rejoin_cycle();
    "top_restart_read": test_restart_traffic(1'b0);
    "top_restart_write": test_restart_traffic(1'b1);
    "top_rejoin_excluded": test_rejoin_excluded();
    "top_fresh_partial_faulty": test_fresh_partial_faulty();
    "top_scrub_cover": test_scrub_cover();
    "top_regs_lockstep": test_regs_lockstep();
    "top_regs_commit": test_regs_commit();
    "top_regs_slverr": test_regs_slverr();
    "top_regs_reset": test_regs_reset();
    default: ;
  endcase
endtask
