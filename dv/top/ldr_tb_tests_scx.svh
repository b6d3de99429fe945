// Top-level tests of the exchange, streams, interrupts and start.

// COMMON STEPS
task automatic set_lockstep(input bit [NumChannels-1:0] set);
  lockstep_set = set;
  compared = set;
  running = set;
  fault_free = set;
endtask

function automatic logic [7:0] random_keep();
  return rng_range(0, 3) == 0 ? 8'(rng_next()) : 8'hff;
endfunction

task automatic push_stream_words(input int chan, input int words);
  for (int i = 0; i < words; i++) begin
    stream_push(chan, rng_word(), random_keep(), rng_range(0, 3) == 0);
  end
endtask

// Injected errors are meant for the exchange, so the accusation threshold is raised to
// keep the fault policy from excluding a channel on its own.
task automatic relax_accusation();
  bit slverr;
  apb_write(ApbAccuse, 32'h0004_ffff, slverr);
  if (slverr) fail("ACCUSE write answered PSLVERR");
endtask

task automatic wait_frames(input int frames);
  cycles(frames * FrameCycles);
endtask

task automatic wait_streams_drained(input int limit_frames);
  int guard;
  bit busy;
  guard = 0;
  do begin
    cycles(FrameCycles / 4);
    busy = 1'b0;
    for (int ch = 0; ch < NumChannels; ch++) if (s_axis_queue[ch].size() != 0 && axis_running(ch)) busy = 1'b1;
    if (++guard > 4 * limit_frames) begin
      fail("stream words were never all accepted");
      break;
    end
  end while (busy);
  // delivery of the last records, then an empty FIFO
  m_axis_stall_pct = 0;
  wait_frames(4);
endtask

// Channel m's m_axis words against the model, and the records and interrupts it saw.
task automatic check_channel_exchange(input int m, input bit check_input, input longint horizon);
  expect_word_t expected[$];
  int count;
  longint previous_cc;

  stream_model(m, check_input, expected);
  count = 0;
  foreach (expected[i]) if (expected[i].deliver_cc + 2 < horizon) count++;
  if (count > m_log[m].size()) begin
    fail($sformatf("ch%0d delivered %0d m_axis words, the model expects %0d", m, m_log[m].size(), count));
  end
  foreach (m_log[m][i]) begin
    if (i >= expected.size()) begin
      fail($sformatf("ch%0d delivered m_axis word %0d (%016h from ch%0d at cc %0d), the model expects %0d", m, i,
                     m_log[m][i].data, m_log[m][i].tid, m_log[m][i].cc, expected.size()));
      break;
    end
    if (m_log[m][i].data !== expected[i].word.data || m_log[m][i].keep !== expected[i].word.keep ||
        m_log[m][i].last !== expected[i].word.last || m_log[m][i].tid !== expected[i].word.tid) begin
      fail($sformatf("ch%0d m_axis word %0d at cc %0d is %016h/%02h/%0b from ch%0d, expected %016h/%02h/%0b from ch%0d (frame %0d)",
                     m, i, m_log[m][i].cc, m_log[m][i].data, m_log[m][i].keep, m_log[m][i].last, m_log[m][i].tid,
                     expected[i].word.data, expected[i].word.keep, expected[i].word.last, expected[i].word.tid,
                     expected[i].frame));
      break;
    end
    if (m_log[m][i].cc < expected[i].deliver_cc) begin
      fail($sformatf("ch%0d m_axis word %0d left at cc %0d, before the delivery slot at cc %0d", m, i,
                     m_log[m][i].cc, expected[i].deliver_cc));
      break;
    end
    hit("m_axis word checked");
  end

  // interrupts, loaded at the delivery slot and held until the next
  previous_cc = -1;
  foreach (frame_log[m][i]) begin
    record_t own;
    logic [IrqW-1:0] want;
    logic [IrqW:0] seen;
    longint cc0;
    longint frame;
    frame = frame_log[m][i].frame;
    cc0 = frame_log[m][i].cc;
    if (cc0 + DeliveryLoadSlot + 2 >= horizon || !own_record(m, frame, own)) break;
    if (own.irq !== irq_req_at(m, cc0)) begin
      fail($sformatf("ch%0d frame %0d record carries irq %02h, irq_req_i was %02h in slot 0", m, frame, own.irq,
                     irq_req_at(m, cc0)));
    end
    want = '0;
    for (int s = 0; s < NumChannels; s++) begin
      if (!own.health.exclude[s]) want |= agreed_record(m, s, frame).irq & irq_enable_at(s, frame);
    end
    seen = irq_at(m, cc0 + DeliveryLoadSlot);
    if (IrqW'(seen) !== want) begin
      fail($sformatf("ch%0d frame %0d irq_agreed_o %02h after the delivery slot, expected %02h", m, frame,
                     IrqW'(seen), want));
    end
    if (want != '0) hit("agreed interrupt");
  end
  foreach (irq_log[m][i]) begin
    longint slot;
    if (i == 0 || irq_log[m][i].value === irq_log[m][i-1].value) continue;
    slot = -1;
    foreach (frame_log[m][j]) begin
      if (frame_log[m][j].cc <= irq_log[m][i].cc) slot = irq_log[m][i].cc - frame_log[m][j].cc;
    end
    if (slot != DeliveryLoadSlot && slot >= 0) begin
      fail($sformatf("ch%0d irq_agreed_o changed to %02h in slot %0d, not at the delivery slot", m,
                     irq_log[m][i].value, slot));
    end
  end
endtask

// Checks of the exchange over the whole run, for the channels of lockstep_set.
task automatic check_exchange(input bit check_input);
  longint horizon;
  horizon = exchange_horizon();
  compare_exchange(exchange_start(), horizon - 1);
  for (int m = 0; m < NumChannels; m++) begin
    if (!lockstep_set[m]) continue;
    check_channel_exchange(m, check_input, horizon);
    foreach (cmd_log[m][0][f]) begin
      void'(check_round1(m, f));
      if (cmd_log[m][0][f].frame >= 0) void'(check_relays(m, f));
    end
  end

  // a fault-free source is delivered as sent in every fault-free channel
  for (int s = 0; s < NumChannels; s++) begin
    if (!lockstep_set[s]) continue;
    foreach (cmd_log[s][0][f]) begin
      record_t sent;
      if (!own_record(s, f, sent)) continue;
      for (int m = 0; m < NumChannels; m++) begin
        bit complete;
        if (!lockstep_set[m] || m == s) continue;
        if (!cmd_log[m][0].exists(f)) continue;

        // every relay of the frame must have gone out
        complete = 1'b1;
        for (int c = 0; c < NumChannels; c++) begin
          if (c == m || c == s || !lockstep_set[c]) continue;
          if (!cmd_log[c][link_of(c, m)].exists(f) || !cmd_log[c][link_of(c, m)][f].seen[CmdSlots-1]) complete = 1'b0;
        end
        if (!complete) continue;
        if (agreed_record(m, s, f) !== sent) begin
          fail($sformatf("frame %0d: ch%0d would agree on %064h for fault-free ch%0d, which sent %064h", f, m,
                         agreed_record(m, s, f), s, sent));
          break;
        end
      end
    end
  end
endtask

// INTERRUPT ENABLES
// IRQ_SOURCE_ENABLE is committed at the edge that ends the frame of the PREADY cycle.
typedef struct {
  longint frame;
  logic [NumChannels-1:0][IrqW-1:0] value;
} enable_write_t;

enable_write_t enable_writes[$];

function automatic logic [IrqW-1:0] irq_enable_at(input int source, input longint frame);
  logic [IrqW-1:0] value;
  value = irq_enable_model[source];
  foreach (enable_writes[i]) if (enable_writes[i].frame < frame) value = enable_writes[i].value[source];
  return value;
endfunction

function automatic longint current_frame(input int chan);
  return frame_log[chan].size() == 0 ? -1 : frame_log[chan][$].frame;
endfunction

task automatic write_irq_enable(input logic [NumChannels-1:0][IrqW-1:0] value);
  bit slverr;
  apb_write(ApbIrqSourceEnable, value, slverr);
  if (slverr) fail("IRQ_SOURCE_ENABLE write answered PSLVERR");
  enable_writes.push_back('{frame: apb_last_cc / SlotsPerFrame, value: value});
endtask

task automatic send_command(input cmd_op_e op, input int target, input logic [7:0] tag);
  cmd_word_t word;
  bit slverr;
  word = '0;
  word.op = op;
  word.target = ChanW'(target);
  word.seq = tag;
  apb_write(ApbCmd, word, slverr);
  if (slverr) fail($sformatf("command write %0d answered PSLVERR", op));
endtask

// TESTS
// Stream words from every source, with m_axis backpressure phases that fill the FIFO.
task automatic test_stream_all();
  int stall[5] = '{40, 100, 100, 85, 20};
  power_up(1'b1, 40);
  for (int ch = 0; ch < NumChannels; ch++) s_axis_seed(ch, seed * 7 + ch);
  s_axis_gap_pct = 30;
  wait_clusters();
  for (int ch = 0; ch < NumChannels; ch++) push_stream_words(ch, 60);
  foreach (stall[i]) begin
    m_axis_stall_pct = stall[i];
    wait_frames(4);
  end
  wait_streams_drained(80);
  check_exchange(1'b1);
  require("stream word in record");
  require("record held back by the room rule");
  require("m_axis backpressure");
  require("m_axis word checked");
  if (hits("stream word dropped") != 0) fail("a fault-free source lost a stream word");
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (m_log[ch].size() != 4 * 60) fail($sformatf("ch%0d delivered %0d stream words, 240 were sent", ch, m_log[ch].size()));
  end
endtask

// One source shows each neighbour its own stream words, interrupt requests and command,
// then turns honest, and then corrupts only its relays.
task automatic test_scx_two_faced();
  int bad;
  logic [31:0] masks[NumChannels][RecordWords];
  power_up(1'b1, 16);
  for (int ch = 0; ch < NumChannels; ch++) s_axis_seed(ch, seed * 5 + ch);
  bad = int'(rng_range(0, 3));
  set_lockstep(~(4'b1 << bad));
  wait_clusters();
  for (int ch = 0; ch < NumChannels; ch++) push_stream_words(ch, 40);
  m_axis_stall_pct = 30;

  for (int phase = 0; phase < 3; phase++) begin
    cmd_fault_clear_all();
    for (int m = 0; m < NumChannels; m++) begin
      if (m == bad) continue;
      for (int w = 0; w < int'(RecordWords); w++) begin
        masks[m][w] = (w == 6) ? '0 : 32'(rng_next());
        if (w == 5) masks[m][w] &= 32'h0000_ff0f;
        if (phase == 0 && masks[m][w] != 0) cmd_fault(bad, m, 1, w, masks[m][w], 1'b0);
      end
      if (phase == 2) cmd_fault(bad, m, 2, -1, 32'(rng_next()) | 32'h1, 1'b0);
    end
    for (int f = 0; f < 6; f++) begin
      irq_req_drive[bad] = 8'(rng_next());
      for (int ch = 0; ch < NumChannels; ch++) if (ch != bad) irq_req_drive[ch] = rng_range(0, 3) == 0 ? 8'(1 << rng_range(0, 7)) : '0;
      wait_frames(1);
    end
  end
  cmd_fault_clear_all();
  for (int ch = 0; ch < NumChannels; ch++) irq_req_drive[ch] = '0;
  wait_streams_drained(60);
  if (cmd_faults_applied == 0) fail("no command-phase fault was applied");
  check_exchange(1'b1);
  require("agreed interrupt");
  require("m_axis word checked");
endtask

// CRC errors on command-phase flits: one link at a time, then one source on two links.
task automatic test_scx_crc();
  int bad;
  power_up(1'b1, 16);
  for (int ch = 0; ch < NumChannels; ch++) s_axis_seed(ch, seed * 3 + ch);
  wait_clusters();
  relax_accusation();
  for (int ch = 0; ch < NumChannels; ch++) push_stream_words(ch, 40);
  m_axis_stall_pct = 25;

  for (int f = 0; f < 12; f++) begin
    int from;
    int to;
    cmd_fault_clear_all();
    from = int'(rng_range(0, 3));
    to = (from + 1 + int'(rng_range(0, 2))) % NumChannels;
    repeat (3) cmd_fault(from, to, int'(rng_range(1, 2)), int'(rng_range(0, 7)), '0, 1'b1);
    if (rng_range(0, 1) == 0) cmd_fault(from, to, 2, int'(rng_range(8, 15)), '0, 1'b1);
    for (int ch = 0; ch < NumChannels; ch++) irq_req_drive[ch] = rng_range(0, 2) == 0 ? 8'(rng_next()) : '0;
    wait_frames(1);
  end
  cmd_fault_clear_all();
  wait_frames(1);
  check_exchange(1'b1);

  // one source loses the same words on two links, so the others agree on the default
  bad = int'(rng_range(0, 3));
  set_lockstep(~(4'b1 << bad));
  for (int i = 0; i < 2; i++) begin
    int to;
    to = (bad + 1 + i) % NumChannels;
    for (int w = 0; w < 5; w++) cmd_fault(bad, to, 1, w, '0, 1'b1);
  end
  push_stream_words(bad, 8);
  irq_req_drive[bad] = 8'hff;
  wait_frames(6);
  cmd_fault_clear_all();
  irq_req_drive[bad] = '0;
  for (int ch = 0; ch < NumChannels; ch++) irq_req_drive[ch] = '0;
  wait_streams_drained(60);
  check_exchange(1'b1);
  require("m_axis word checked");
endtask

// A noisy channel raises all eight requests every frame until it is excluded by command.
task automatic test_irq_excluded();
  int bad;
  bit slverr;
  logic [31:0] data;
  longint excluded_frame;
  power_up(1'b1, 16);
  bad = int'(rng_range(0, 3));
  wait_clusters();
  apb_read(ApbId, data, slverr);
  if (slverr || data != ApbIdValue) fail($sformatf("ID reads %08h slverr %0b", data, slverr));
  irq_req_drive[bad] = 8'hff;
  wait_frames(3);

  // enables per source and request
  for (int round = 0; round < 4; round++) begin
    write_irq_enable({8'(rng_next()), 8'(rng_next()), 8'(rng_next()), 8'(rng_next())});
    for (int f = 0; f < 2; f++) begin
      for (int ch = 0; ch < NumChannels; ch++) if (ch != bad) irq_req_drive[ch] = 8'(rng_next());
      wait_frames(1);
    end
  end
  write_irq_enable('1);
  for (int ch = 0; ch < NumChannels; ch++) if (ch != bad) irq_req_drive[ch] = '0;

  // irq_o follows IRQ_STATUS under IRQ_ENABLE
  apb_write(ApbIrqEnable, 32'h0ff, slverr);
  if (slverr) fail("IRQ_ENABLE write answered PSLVERR");
  wait_frames(2);
  for (int ch = 0; ch < NumChannels; ch++) if (irq_at(ch, exchange_horizon() - 2) >> IrqW != 1) fail($sformatf("ch%0d irq_o low with requests pending", ch));

  send_command(CmdExclude, bad, 8'h5a);
  excluded_frame = -1;
  for (int f = 0; f < 12 && excluded_frame < 0; f++) begin
    record_t own;
    wait_frames(1);
    for (longint n = current_frame(0) - 2; n <= current_frame(0); n++) begin
      if (excluded_frame < 0 && own_record((bad + 1) % NumChannels, n, own) && own.health.exclude[bad]) excluded_frame = n;
    end
  end
  if (excluded_frame < 0) fail($sformatf("ch%0d was never excluded by the command", bad));
  apb_read(ApbFaultStatus, data, slverr);
  if (slverr || data[3:0] != (4'b1 << bad)) fail($sformatf("FAULT_STATUS reads %08h after excluding ch%0d", data, bad));

  // clear the status and expect no interrupt from now on
  apb_write(ApbIrqStatus, 32'hfff, slverr);
  begin
    longint cleared;
    cleared = apb_last_cc;
    wait_frames(6);
    for (int ch = 0; ch < NumChannels; ch++) begin
      foreach (irq_log[ch][i]) begin
        if (irq_log[ch][i].cc > cleared + 2 && (irq_log[ch][i].irq || irq_log[ch][i].value != '0)) begin
          fail($sformatf("ch%0d shows irq_o %0b irq_agreed_o %02h at cc %0d after the exclusion", ch, irq_log[ch][i].irq,
                         irq_log[ch][i].value, irq_log[ch][i].cc));
          break;
        end
      end
    end
  end
  check_exchange(1'b0);
  require("agreed interrupt");
endtask

// Power-up with one dead channel and the other resets released two frames apart.
task automatic test_start_dead();
  int dead;
  longint first_frame[NumChannels];
  dead = int'(rng_range(0, 3));
  set_lockstep(~(4'b1 << dead));
  for (int ch = 0; ch < NumChannels; ch++) begin
    clock_setup(ch, real'(rng_range(0, 200)) - 100.0, real'(rng_range(0, 2083)));
    core_rst_req[ch] = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      rx_rst_req[ch][l] = 1'b1;
      phy_relock(ch, l, int'(rng_range(0, FlitW - 1)));
    end
  end
  for (int ch = 0; ch < NumChannels; ch++) clock_start(ch);
  cycles(24);
  for (int ch = 0; ch < NumChannels; ch++) for (int l = 0; l < NumLinks; l++) rx_rst_req[ch][l] = 1'b0;
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (ch == dead) continue;
    core_rst_req[ch] = 1'b0;
    wait_frames(2);
  end
  wait_clusters();
  wait_frames(3);
  for (int ch = 0; ch < NumChannels; ch++) begin
    record_t own;
    if (ch == dead) continue;
    if (frame_log[ch].size() == 0) begin
      fail($sformatf("ch%0d logged no frame", ch));
      continue;
    end
    first_frame[ch] = frame_log[ch][0].frame;
    $display("ch%0d cluster released in frame %0d at cc %0d", ch, first_frame[ch], frame_log[ch][0].cc);
    if (first_frame[ch] != first_frame[(dead + 1) % NumChannels]) begin
      fail($sformatf("ch%0d cluster left reset in frame %0d, ch%0d in frame %0d", ch, first_frame[ch],
                     (dead + 1) % NumChannels, first_frame[(dead + 1) % NumChannels]));
    end
    if (own_record(ch, current_frame(ch) - 1, own)) begin
      if (own.health.exclude != (4'b1 << dead) || !own.health.started || !own.health.adopted || !own.health.locked) begin
        fail($sformatf("ch%0d health word %08h after the start, expected ch%0d excluded, started and adopted", ch,
                       own.health, dead));
      end
    end else begin
      fail($sformatf("ch%0d sent no record after the start", ch));
    end
  end
  begin
    longint cc;
    cc = issue_base();
    for (int i = 0; i < 8; i++) void'(push_write(cc + i * 5, 4'(i), word_addr(i * 8), 4, BurstIncr, "after start"));
    for (int i = 0; i < 8; i++) void'(push_read(cc + 200 + i * 5, 4'(i), word_addr(i * 8), 4, BurstIncr, "after start"));
    run_until_done();
  end
  check_exchange(1'b1);
endtask

// Read bursts split by the command phase while every source streams.
task automatic test_burst_split_stream();
  for (int ch = 0; ch < NumChannels; ch++) s_axis_seed(ch, seed * 11 + ch);
  for (int ch = 0; ch < NumChannels; ch++) push_stream_words(ch, 30);
  m_axis_stall_pct = 20;
  test_burst_split();
  wait_streams_drained(40);
  check_exchange(1'b1);
  require("m_axis word checked");
endtask

// Core resets of 1, 2 and 3 cycles in one channel, each followed at once by an access.
task automatic test_core_reset_short();
  int victim;
  longint end_cc;
  power_up(1'b1, 16);
  for (int ch = 0; ch < NumChannels; ch++) s_axis_seed(ch, seed * 13 + ch);
  wait_clusters();
  fill_region(0, 128);
  for (int ch = 0; ch < NumChannels; ch++) push_stream_words(ch, 30);
  m_axis_stall_pct = 20;
  victim = int'(rng_range(0, 3));
  fault_traffic(900, 0, 128, 1'b1);
  end_cc = ar_stream[ar_stream.size() - 1].issue_cc;
  wait_cc(min_cc() + 300);

  // The probes stay on once started, because a valid may not fall without a handshake.
  for (int length = 1; length <= 3; length++) begin
    @(negedge clk[victim]);
    core_rst_req[victim] = 1'b1;
    if (length == 1) begin
      set_lockstep(~(4'b1 << victim));
      s_axis_queue[victim] = {};
    end
    repeat (length) @(posedge clk[victim]);
    #1;
    // the probes are driven from the same edge that ends the reset
    core_rst_req[victim] = 1'b0;
    probe_ports(victim, 1'b1);
    repeat (4) @(posedge clk[victim]);
    hit("short core reset");
    wait_frames(2);
  end
  check_probes(victim);
  wait_cc(end_cc);
  run_until_done();
  wait_streams_drained(40);
  wait_frames(4);
  check_exchange(1'b1);
  if (cluster_rst[victim] !== 1'b1) fail($sformatf("ch%0d cluster left reset after a lone core reset", victim));
  begin
    record_t own;
    if (!own_record(victim, current_frame((victim + 1) % NumChannels) - 1, own)) begin
      fail($sformatf("ch%0d sends no record after its resets", victim));
    end else if (!own.health.locked || !own.health.adopted || !own.health.cluster_hold || own.health.started) begin
      fail($sformatf("ch%0d health word %08h after rejoining, expected locked, adopted and held", victim, own.health));
    end
  end
endtask

// A CRC error on a marker or a slack flit of one link under reads of words whose share
// is corrupted in a third channel. The following shares of that link must not be erased,
// since an erasure and an error together are uncorrectable.
task automatic test_ctrl_crc();
  int holder;
  // beacons are sent only before lock
  for (int ch = 0; ch < NumChannels; ch++) begin
    for (int to = 0; to < NumChannels; to++) if (to != ch) ctrl_fault(ch, to, CtrlBeacon);
  end
  power_up(1'b1, 16);
  wait_clusters();
  relax_accusation();
  fill_region(0, 128);
  holder = int'(rng_range(0, 3));
  for (int round = 0; round < 10; round++) begin
    longint cc;
    int from;
    int to;
    for (int i = 0; i < 16; i++) begin
      logic [ShareW-1:0] share;
      share_peek(holder, round * 8 + i, share);
      share_poke(holder, round * 8 + i, share ^ (32'h1 << rng_range(0, 31)));
    end
    do from = int'(rng_range(0, 3)); while (from == holder);
    do to = int'(rng_range(0, 3)); while (to == holder || to == from);
    ctrl_fault(from, to, round % 2 == 0 ? CtrlMarker : CtrlSlack);
    cc = issue_base();
    for (int i = 0; i < 3 * SlotsPerFrame / 16; i++) begin
      void'(push_read(cc + i * 12, 4'(i), word_addr(round * 8 + (i % 16)), 1, BurstIncr, "control flit error"));
    end
    run_until_done();
  end
  foreach (ctrl_faults_applied[kind]) $display("control flit errors of kind %0d: %0d", kind, ctrl_faults_applied[kind]);
  if (!ctrl_faults_applied.exists(CtrlMarker) || !ctrl_faults_applied.exists(CtrlSlack) ||
      !ctrl_faults_applied.exists(CtrlBeacon)) begin
    fail("a marker, slack or beacon error was never injected");
  end
  check_exchange(1'b1);
endtask

// Probes of a channel's ports while its cluster is held in reset.
task automatic probe_ports(input int chan, input bit on);
  `LDR_TB_CHAN_CALL(u_bfm.probe_ar = on)
  `LDR_TB_CHAN_CALL(u_apb.probe = on)
  `LDR_TB_CHAN_CALL(u_axis.probe = on)
endtask

task automatic check_probes(input int chan);
  int accepted;
  int tried;
  case (chan)
    0: begin accepted = g_chan[0].u_bfm.probe_accepts + g_chan[0].u_apb.probe_accepts + g_chan[0].u_axis.probe_accepts;
      tried = g_chan[0].u_bfm.probe_cycles; end
    1: begin accepted = g_chan[1].u_bfm.probe_accepts + g_chan[1].u_apb.probe_accepts + g_chan[1].u_axis.probe_accepts;
      tried = g_chan[1].u_bfm.probe_cycles; end
    2: begin accepted = g_chan[2].u_bfm.probe_accepts + g_chan[2].u_apb.probe_accepts + g_chan[2].u_axis.probe_accepts;
      tried = g_chan[2].u_bfm.probe_cycles; end
    default: begin accepted = g_chan[3].u_bfm.probe_accepts + g_chan[3].u_apb.probe_accepts + g_chan[3].u_axis.probe_accepts;
      tried = g_chan[3].u_bfm.probe_cycles; end
  endcase
  if (tried < 9) fail($sformatf("ch%0d port probes ran only %0d cycles", chan, tried));
  if (accepted != 0) fail($sformatf("ch%0d accepted %0d transfers while its cluster was in reset", chan, accepted));
endtask

task automatic run_scx_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_stream_all": test_stream_all();
    "top_scx_two_faced": test_scx_two_faced();
    "top_scx_crc": test_scx_crc();
    "top_irq_excluded": test_irq_excluded();
    "top_start_dead": test_start_dead();
    "top_burst_split_stream": test_burst_split_stream();
    "top_skew_two_faced_4096": test_skew_ppm(1'b0, '{100.0, -100.0, 100.0, -100.0});
    "top_skew_early_late_4096": test_skew_ppm(1'b1, '{-100.0, 100.0, -100.0, 100.0});
    "top_core_reset_short": test_core_reset_short();
    "top_ctrl_crc": test_ctrl_crc();
    default: found = 1'b0;
  endcase
endtask
