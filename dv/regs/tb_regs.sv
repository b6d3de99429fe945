// Register file testbench with an APB master and a model of the register map.
module tb_regs
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles  = MinFrameCycles,
    parameter int unsigned RandomFrames = 40
);

  localparam int unsigned LastSlot = FrameCycles - 2;
  localparam int unsigned WaitStates = 2;
  localparam logic [31:0] CmdMask = 32'h0000_ff3f;
  localparam logic [31:0] IrqBits = 32'h0000_1fff;

  typedef enum int {
    Ro,
    Rw,
    W1c
  } access_e;

  typedef enum int {
    ApbOkay,
    ApbError,
    ApbDropped
  } apb_result_e;

  typedef struct {
    string           name;
    int              offset;
    int              count;
    access_e access;
    bit              live;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_desc_t;

  // MAP FROM THE INTERFACE PAGE
  reg_desc_t map[$];

  function automatic void add(string name, int offset, int count, access_e access, bit live,
                              logic [31:0] reset, logic [31:0] mask);
    map.push_back('{name, offset, count, access, live, reset, mask});
  endfunction

  function automatic void build_map();
    add("ID", 'h000, 1, Ro, 0, 32'h4c44_5243, '1);
    add("VERSION", 'h004, 1, Ro, 0, 32'h0001_0002, '1);
    add("GROUPS", 'h008, 1, Ro, 0, 32'h0000_0001, 32'h0000_0003);
    add("LINK_COMP", 'h040, 1, Rw, 0, 32'h0022_2222, 32'h007f_7f7f);
    add("SCRUB", 'h044, 1, Rw, 0, 32'h0000_0001, 32'h0000_0031);
    add("REBUILD_RATE", 'h048, 1, Rw, 0, 32'h0000_0006, 32'h0000_000f);
    add("ACCUSE", 'h04c, 1, Rw, 0, 32'h0004_0010, 32'h000f_ffff);
    add("WATCHDOG", 'h050, 1, Rw, 0, 32'h0000_0404, 32'h0000_ffff);
    add("IRQ_SOURCE_ENABLE", 'h054, 1, Rw, 0, 32'hffff_ffff, 32'hffff_ffff);
    add("FRAME_BAND", 'h058, 1, Rw, 0, 32'h0, 32'h0000_0001);
    add("CMD", 'h080, 1, Rw, 0, 32'h0, CmdMask);
    add("CMD_STATUS", 'h084, 1, Ro, 1, 32'h0, 32'h0000_ff03);
    add("IRQ_STATUS", 'h0c0, 1, W1c, 0, 32'h0, IrqBits);
    add("IRQ_ENABLE", 'h0c4, 1, Rw, 0, 32'h0, IrqBits);
    add("IRQ_AGREED", 'h0c8, 1, Ro, 1, 32'h0, 32'h0000_00ff);
    add("FAULT_STATUS", 'h100, 1, Ro, 1, 32'h0, 32'h0000_037f);
    add("REBUILD_STATUS", 'h104, 1, Ro, 1, 32'h0, 32'h0000_ff37);
    add("FRAME", 'h108, 1, Ro, 1, 32'h0, 32'h0000_ffff);
    add("DROP_COUNT", 'h110, 4, Ro, 1, 32'h0, 32'h0000_ffff);
    add("WB_LOST", 'h120, 4, Ro, 0, 32'h0, 32'h0000_ffff);
    add("HEALTH", 'h140, 4, Ro, 0, 32'h0, '1);
    add("REPORT", 'h400, 64, Ro, 0, 32'h0, '1);
  endfunction

  function automatic int find(int addr);
    foreach (map[i]) begin
      if (addr >= map[i].offset && addr < map[i].offset + 4 * map[i].count && addr % 4 == 0) begin
        return i;
      end
    end
    return -1;
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic active;
  logic [SlotW-1:0] slot;
  logic [FrameNumW-1:0] frame;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic agree_valid;
  record_t [NumChannels-1:0] agree_rec;
  logic [NumChannels-1:0] exclude;
  logic adopted;
  logic cluster_run;
  logic rebuild_active;
  logic [ChanW-1:0] rebuild_target;
  logic [7:0] rebuild_progress;
  logic rebuild_failed;
  logic rebuild_wb_lost;
  logic cmd_busy;
  logic [7:0] cmd_seq;
  logic cmd_failed;
  logic [1:0] start_state;
  logic restart;
  logic [3:0] events;
  logic [NumChannels-1:0][ErrCountW-1:0] drop_count;
  logic [IrqW-1:0] irq_agreed;
  logic deliver;
  logic [NumLinks-1:0][LinkCompW-1:0] link_comp;
  settings_t own_settings;
  logic scrub_en;
  logic [1:0] scrub_period;
  logic [3:0] rebuild_rate;
  logic [ErrCountW-1:0] accuse_threshold;
  logic [3:0] accuse_window;
  logic [7:0] cmd_watchdog;
  logic [7:0] start_watchdog;
  logic narrow_band;
  logic [NumChannels-1:0][IrqW-1:0] irq_enable;
  logic cmd_write;
  cmd_word_t cmd_word;
  logic irq;

  ldr_regs_wrap #(
      .FrameCycles(FrameCycles)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .channel_id_i      (2'd1),
      .active_i          (active),
      .slot_i            (slot),
      .frame_i           (frame),
      .paddr_i           (paddr),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .agree_valid_i     (agree_valid),
      .agree_rec_i       (agree_rec),
      .exclude_i         (exclude),
      .adopted_i         (adopted),
      .cluster_run_i     (cluster_run),
      .rebuild_active_i  (rebuild_active),
      .rebuild_target_i  (rebuild_target),
      .rebuild_progress_i(rebuild_progress),
      .rebuild_failed_i  (rebuild_failed),
      .rebuild_wb_lost_i (rebuild_wb_lost),
      .cmd_busy_i        (cmd_busy),
      .cmd_seq_i         (cmd_seq),
      .cmd_failed_i      (cmd_failed),
      .start_state_i     (start_state),
      .restart_i         (restart),
      .events_i          (events),
      .drop_count_i      (drop_count),
      .irq_agreed_i      (irq_agreed),
      .deliver_i         (deliver),
      .link_comp_o       (link_comp),
      .own_settings_o    (own_settings),
      .scrub_en_o        (scrub_en),
      .scrub_period_o    (scrub_period),
      .rebuild_rate_o    (rebuild_rate),
      .accuse_threshold_o(accuse_threshold),
      .accuse_window_o   (accuse_window),
      .cmd_watchdog_o    (cmd_watchdog),
      .start_watchdog_o  (start_watchdog),
      .narrow_band_o     (narrow_band),
      .irq_enable_o      (irq_enable),
      .cmd_write_o       (cmd_write),
      .cmd_word_o        (cmd_word),
      .irq_o             (irq)
  );

  // FAILURE AND COUNTS
  int cycle;
  int checks;
  int reads_checked;
  int writes_done;
  int errors_seen;
  int commits_seen;
  int cmd_pulses;
  int irq_high_cycles;
  int drops_seen;
  int votes_full;  // deliveries with four voters
  int votes_split;  // deliveries with a bit tied between voters
  int votes_empty;

  task automatic fail(string what);
    $display("FAIL tb_regs: cycle %0d frame %0d slot %0d: %s", cycle, frame, slot, what);
    $fatal(1);
  endtask

  // TIME BASE
  // Slots 0 to FrameCycles - 2 are active, then 0 to 2 slack cycles.
  int slack_left;
  int slack_choice;
  bit in_slack;

  assign active = !in_slack;

  // STIMULUS CONTROLS
  bit run_next = 1'b1;  // cluster_run loaded at the next edge
  bit restart_next = 1'b0;  // restart at slot 0 of the next frame
  bit events_on = 1'b1;
  bit deliver_on = 1'b1;
  int irq_rate = 4;

  // Directed band vote. The delivery of band_frame carries band_bits with only band_voters
  // voting, and every other delivery carries band_hold from four voters.
  bit band_forced = 1'b0;
  logic [FrameNumW-1:0] band_frame;
  logic [NumChannels-1:0] band_bits;
  logic [NumChannels-1:0] band_voters;
  bit band_hold;

  // Settings of the channels differ from a common value in a few bits, so that majorities,
  // ties and unanimous votes all occur.
  settings_t common_settings;

  function automatic record_t random_record();
    record_t rec;
    rec = '0;
    rec.settings = common_settings;
    if ($urandom_range(0, 2) == 0) rec.settings ^= settings_t'({$urandom, $urandom} & {$urandom, $urandom});
    rec.settings.spare = '0;
    rec.health = '{
        wb_lost: 4'($urandom),
        rebuild_progress: 8'($urandom),
        cluster_hold: 1'($urandom),
        rebuild_error: 1'($urandom),
        rebuild_target: 2'($urandom),
        rebuild_active: 1'($urandom),
        adopted: 1'($urandom),
        started: 1'($urandom),
        locked: 1'($urandom),
        accuse: 4'($urandom),
        erasure: 1'($urandom),
        spare_mode: '0,
        rebuild_lost: 1'($urandom),
        exclude : 4'($urandom)
    };
    if ($urandom_range(0, 3) != 0) begin
      rec.health.started = 1'b1;
      rec.health.adopted = 1'b1;
      rec.health.cluster_hold = 1'b0;
    end
    rec.report = $urandom;
    rec.irq = 8'($urandom);
    return rec;
  endfunction

  // Inputs change just after the clock edge. Frame-edge state changes after the active
  // cycle of the last slot, events are one active cycle long.
  always @(posedge clk) begin
    bit was_last;
    bit was_deliver;
    #1;
    cycle++;
    was_last = active && slot == SlotW'(LastSlot);
    was_deliver = deliver;
    restart = 1'b0;
    events = '0;
    deliver = 1'b0;
    agree_valid = 1'b0;
    if (in_slack) begin
      slack_left--;
      if (slack_left == 0) begin
        in_slack = 1'b0;
        slot = '0;
        frame++;
      end
    end else if (slot == SlotW'(LastSlot)) begin
      slack_choice = $urandom_range(0, 2);
      if (slack_choice == 0) begin
        slot = '0;
        frame++;
      end else begin
        in_slack   = 1'b1;
        slack_left = slack_choice;
      end
    end else begin
      slot++;
    end

    if (was_deliver) begin
      irq_agreed = ($urandom_range(0, irq_rate) == 0) ? 8'($urandom) : '0;
      for (int s = 0; s < NumChannels; s++) begin
        if ($urandom_range(0, 3) == 0) drop_count[s] = drop_count[s] + 1'b1;
      end
    end

    if (was_last) begin
      cluster_run = run_next;
      exclude = 4'($urandom);
      adopted = 1'($urandom);
      rebuild_active = 1'($urandom);
      rebuild_target = 2'($urandom);
      rebuild_progress = 8'($urandom);
      rebuild_failed = 1'($urandom);
      rebuild_wb_lost = 1'($urandom);
      cmd_busy = 1'($urandom);
      cmd_seq = 8'($urandom);
      cmd_failed = 1'($urandom);
      start_state = 2'($urandom);
    end

    if (!in_slack && slot == '0) begin
      if (restart_next) begin
        restart = 1'b1;
        restart_next = 1'b0;
      end else if (events_on) begin
        events = 4'($urandom) & 4'($urandom);
      end
    end
    if (deliver_on && !in_slack && slot == SlotW'(CmdDeliverySlot)) begin
      deliver = 1'b1;
      agree_valid = 1'b1;
      if ($urandom_range(0, 3) == 0) common_settings = settings_t'({$urandom, $urandom});
      for (int c = 0; c < NumChannels; c++) agree_rec[c] = random_record();
      // a restart hold, with nobody voting
      if ($urandom_range(0, 7) == 0) begin
        for (int c = 0; c < NumChannels; c++) agree_rec[c].health.cluster_hold = 1'b1;
      end
      if (band_forced) begin
        for (int c = 0; c < NumChannels; c++) begin
          bit votes;
          int which;
          votes = frame != band_frame || band_voters[c];
          which = $urandom_range(0, 2);
          agree_rec[c].settings.narrow_band = frame == band_frame ? band_bits[c] : band_hold;
          agree_rec[c].health.started = 1'b1;
          agree_rec[c].health.adopted = 1'b1;
          agree_rec[c].health.cluster_hold = 1'b0;
          // a non-voter fails one of the three conditions
          if (!votes) begin
            case (which)
              0: agree_rec[c].health.started = 1'b0;
              1: agree_rec[c].health.adopted = 1'b0;
              default: agree_rec[c].health.cluster_hold = 1'b1;
            endcase
          end
        end
      end
    end
  end

  // MODEL STATE
  logic [31:0] shadow[int];
  logic [31:0] committed[int];
  settings_t next_settings;  // vote of the delivery, for the next frame
  settings_t agreed_settings;
  logic [31:0] health_copy[NumChannels];
  logic [31:0] report_copy[NumChannels][ReportSlices];
  logic [31:0] wb_copy[NumChannels];
  logic [3:0] wb_nibble[NumChannels][4];
  int wb_nibbles;  // nibbles of the current group delivered in order
  bit wb_event_due;  // a count rose, IRQ_STATUS bit 12 at the next slot 0
  int wb_loads;
  int wb_events;
  logic [31:0] irq_status;
  logic [31:0] irq_en;
  logic [31:0] cmd_value;
  bit cmd_pulse_due;
  bit irq_due;
  bit delivered;
  int access_cycles;  // active cycles of the open access phase without PREADY
  logic [31:0] read_before;  // read value in the previous active cycle
  int handshake_slot;
  logic [FrameNumW-1:0] handshake_frame;

  function automatic bit is_config(int offset);
    return offset >= 'h040 && offset <= 'h058;
  endfunction

  // Register fields of the settings, as the interface page places them.
  function automatic settings_t settings_of(input logic [31:0] scrub, input logic [31:0] rate,
                                            input logic [31:0] accuse, input logic [31:0] watchdog,
                                            input logic [31:0] band);
    settings_t value;
    value = '0;
    value.scrub_en = scrub[0];
    value.scrub_period = scrub[5:4];
    value.rebuild_rate = rate[3:0];
    value.accuse_threshold = accuse[15:0];
    value.accuse_window = accuse[19:16];
    value.cmd_watchdog = watchdog[7:0];
    value.start_watchdog = watchdog[15:8];
    value.narrow_band = band[0];
    return value;
  endfunction

  function automatic settings_t reset_settings();
    return settings_of(map[find('h044)].reset, map[find('h048)].reset, map[find('h04c)].reset,
                       map[find('h050)].reset, map[find('h058)].reset);
  endfunction

  // Voters show started, adopted and no cluster hold. A bit follows the larger side and
  // takes the reset value on a tie, which includes an empty set.
  function automatic settings_t vote_settings(input record_t rec[NumChannels]);
    settings_t value;
    settings_t fallback;
    int voters;
    bit split;
    fallback = reset_settings();
    value = '0;
    voters = 0;
    split = 1'b0;
    foreach (rec[c]) begin
      if (rec[c].health.started && rec[c].health.adopted && !rec[c].health.cluster_hold) voters++;
    end
    for (int b = 0; b < $bits(settings_t); b++) begin
      int ones;
      ones = 0;
      foreach (rec[c]) begin
        if (rec[c].health.started && rec[c].health.adopted && !rec[c].health.cluster_hold &&
            rec[c].settings[b])
          ones++;
      end
      if (2 * ones > voters) value[b] = 1'b1;
      else if (2 * ones < voters) value[b] = 1'b0;
      else begin
        value[b] = fallback[b];
        if (voters != 0) split = 1'b1;
      end
    end
    if (voters == 4) votes_full++;
    if (voters == 0) votes_empty++;
    if (split) votes_split++;
    return value;
  endfunction

  // A restart leaves LINK_COMP alone, only the core reset returns it to its reset value.
  function automatic void model_reset(bit core);
    next_settings = reset_settings();
    agreed_settings = reset_settings();
    foreach (map[i]) begin
      if (map[i].access == Rw && (core || map[i].offset != 'h040)) begin
        shadow[map[i].offset] = map[i].reset;
        if (is_config(map[i].offset)) committed[map[i].offset] = map[i].reset;
      end
    end
    irq_status = '0;
    irq_en = '0;
    cmd_value = '0;
    cmd_pulse_due = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      health_copy[c] = '0;
      wb_copy[c] = '0;
      for (int k = 0; k < ReportSlices; k++) report_copy[c][k] = '0;
    end
    wb_nibbles = 0;
    wb_event_due = 1'b0;
  endfunction

  function automatic logic [31:0] model_read(int addr);
    int i;
    int index;
    i = find(addr);
    if (i < 0) return '0;
    index = (addr - map[i].offset) / 4;
    case (map[i].name)
      "ID", "VERSION", "GROUPS": return map[i].reset;
      "CMD": return cmd_value;
      "IRQ_STATUS": return irq_status;
      "IRQ_ENABLE": return irq_en;
      "CMD_STATUS": return {16'(0), cmd_seq, 6'(0), cmd_failed, cmd_busy};
      "IRQ_AGREED": return 32'(irq_agreed);
      "FAULT_STATUS": return {22'(0), start_state, 1'b0, cluster_run, adopted, |exclude, exclude};
      "REBUILD_STATUS":
      return {
        16'(0),
        rebuild_progress,
        2'(0),
        rebuild_target,
        1'b0,
        rebuild_wb_lost,
        rebuild_failed,
        rebuild_active
      };
      "WB_LOST": return wb_copy[index];
      "FRAME": return 32'(frame);
      "DROP_COUNT": return 32'(drop_count[index]);
      "HEALTH": return health_copy[index];
      "REPORT": return report_copy[index/ReportSlices][index%ReportSlices];
      default: return shadow[map[i].offset];
    endcase
  endfunction

  function automatic bit expect_error(int addr, bit write, logic [3:0] strb, logic [2:0] prot);
    int i;
    i = find(addr);
    if (i < 0) return 1'b1;
    if (!write) return 1'b0;
    return map[i].access == Ro || strb != 4'hf || !prot[0];
  endfunction

  // Committed own fields, and the agreed settings in force.
  task automatic check_committed();
    logic [31:0] lc;
    settings_t own;
    lc = committed['h040];
    for (int l = 0; l < NumLinks; l++) begin
      if (link_comp[l] != lc[8*l+:LinkCompW])
        fail($sformatf("link_comp[%0d] %0d", l, link_comp[l]));
    end
    own = settings_of(committed['h044], committed['h048], committed['h04c], committed['h050],
                      committed['h058]);
    if (own_settings != own) fail($sformatf("own settings %016h, expected %016h", own_settings, own));
    if (scrub_en != agreed_settings.scrub_en || scrub_period != agreed_settings.scrub_period)
      fail("scrub fields");
    if (rebuild_rate != next_settings.rebuild_rate) fail("rebuild_rate");
    if (accuse_threshold != agreed_settings.accuse_threshold ||
        accuse_window != agreed_settings.accuse_window)
      fail("accuse fields");
    if (cmd_watchdog != agreed_settings.cmd_watchdog ||
        start_watchdog != agreed_settings.start_watchdog)
      fail("watchdog fields");
    if (narrow_band != agreed_settings.narrow_band) fail("narrow_band");
    if (irq_enable != committed['h054]) fail("irq_enable");
  endtask

  // PER-CYCLE CHECK AND MODEL UPDATE
  // Outputs are checked in the second half of a cycle against the state of that cycle, then
  // the model takes the updates made at its end.
  bit check_on = 1'b0;

  always @(negedge clk) begin
    bit live;
    bit access;
    bit expect_ready;
    bit handshake;
    bit error;
    int i;
    logic [31:0] clear;
    logic [31:0] set;
    if (!rst_n) begin
      if (pready) fail("PREADY in reset");
      model_reset(1'b1);
      access_cycles = 0;
      irq_due = 1'b0;
      delivered = 1'b0;
      read_before = '0;
    end else if (check_on) begin
      checks++;
      live = active && cluster_run && !restart;
      access = psel && penable;

      // handshake timing and response
      expect_ready = live && access && access_cycles == WaitStates;
      if (pready != expect_ready) fail($sformatf("PREADY %0d, expected %0d", pready, expect_ready));
      handshake = expect_ready;
      error = handshake && expect_error(paddr, pwrite, pstrb, pprot);
      if (pslverr != error) fail($sformatf("PSLVERR %0d at 0x%03h", pslverr, paddr));
      if (handshake && !pwrite && !error && prdata != read_before)
        fail($sformatf("read 0x%03h gave %08h, expected %08h", paddr, prdata, read_before));
      if (handshake && error && prdata != '0) fail("error response with data");
      if (handshake && !pwrite && !error) reads_checked++;
      if (handshake) begin
        handshake_slot  = slot;
        handshake_frame = frame;
      end
      if (error) errors_seen++;

      // configuration, command pulse and interrupt line
      check_committed();
      if (active && cmd_write != (cmd_pulse_due && !restart))
        fail($sformatf("cmd_write %0d", cmd_write));
      if (!active && cmd_write) fail("cmd_write in a slack cycle");
      if (active && cmd_write && cmd_word != cmd_value) fail("cmd_word");
      if (active && cmd_write) cmd_pulses++;
      if (irq != (irq_due && cluster_run))
        fail($sformatf("irq_o %0d, expected %0d", irq, irq_due && cluster_run));
      if (irq) irq_high_cycles++;

      if (active) begin
        read_before = model_read(paddr);
        if (!live || !access || handshake) access_cycles = 0;
        else access_cycles++;

        if (restart) begin
          model_reset(1'b0);
          irq_status = '0;
          irq_due = 1'b0;
        end else begin
          irq_due = cluster_run && (irq_status & irq_en) != 0;
          clear = '0;
          cmd_pulse_due = 1'b0;
          if (handshake && pwrite && !error) begin
            writes_done++;
            i = find(paddr);
            case (map[i].name)
              "CMD": begin
                cmd_value = pwdata & CmdMask;
                cmd_pulse_due = 1'b1;
              end
              "IRQ_STATUS": clear = pwdata & IrqBits;
              "IRQ_ENABLE": irq_en = pwdata & IrqBits;
              default: shadow[paddr] = pwdata & map[i].mask;
            endcase
          end
          if (slot == SlotW'(LastSlot)) begin
            foreach (committed[offset]) committed[offset] = shadow[offset];
            agreed_settings = next_settings;
            next_settings = reset_settings();
            commits_seen++;
          end
          set = {
            19'(0),
            wb_event_due && slot == '0,
            events[3],
            events[2],
            events[1],
            events[0],
            delivered ? irq_agreed : 8'(0)
          };
          if (wb_event_due && slot == '0) begin
            wb_event_due = 1'b0;
            wb_events++;
          end
          irq_status = cluster_run ? ((irq_status & ~clear) | set) : '0;
          if (agree_valid) begin
            record_t rec[NumChannels];
            foreach (rec[c]) rec[c] = agree_rec[c];
            next_settings = vote_settings(rec);
            for (int c = 0; c < NumChannels; c++) begin
              health_copy[c] = 32'(agree_rec[c].health);
              report_copy[c][frame%ReportSlices] = agree_rec[c].report;
            end
            // lost write-back counts, one nibble a frame, taken only as a whole group
            if (frame % 4 == 0 || frame % 4 == wb_nibbles) begin
              for (int c = 0; c < NumChannels; c++) begin
                wb_nibble[c][frame%4] = agree_rec[c].health.wb_lost;
              end
              wb_nibbles = frame % 4 + 1;
            end else begin
              wb_nibbles = 0;
            end
            if (wb_nibbles == 4) begin
              for (int c = 0; c < NumChannels; c++) begin
                logic [31:0] count;
                count = {16'(0), wb_nibble[c][3], wb_nibble[c][2], wb_nibble[c][1], wb_nibble[c][0]};
                if (count > wb_copy[c]) wb_event_due = 1'b1;
                wb_copy[c] = count;
              end
              wb_nibbles = 0;
              wb_loads++;
            end
          end
        end
        delivered = deliver;
      end
    end
  end

  // APB MASTER
  // The master moves only after an active cycle, like the clock-gated cluster, and gives
  // up a transfer when the cluster reset is asserted.
  logic snap_ready;
  logic snap_error;
  logic snap_reset;
  logic [31:0] snap_rdata;

  always @(negedge clk) begin
    if (active) begin
      snap_ready = pready;
      snap_error = pslverr;
      snap_rdata = prdata;
      snap_reset = !rst_n || !cluster_run;
    end
  end

  task automatic cluster_step();
    bit was_active;
    do begin
      was_active = active;
      @(posedge clk);
      #2;
    end while (!was_active);
  endtask

  task automatic cluster_steps(int count);
    repeat (count) cluster_step();
  endtask

  task automatic apb_access(input int addr, input bit write, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [31:0] rdata, output apb_result_e result);
    paddr = ApbAddrW'(addr);
    pwrite = write;
    pwdata = data;
    pstrb = strb;
    pprot = prot;
    psel = 1'b1;
    penable = 1'b0;
    forever begin
      cluster_step();
      if (snap_reset) begin
        result = ApbDropped;
        break;
      end
      if (penable && snap_ready) begin
        rdata  = snap_rdata;
        result = snap_error ? ApbError : ApbOkay;
        break;
      end
      penable = 1'b1;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = ApbAddrW'($urandom);
    pwdata = $urandom;
  endtask

  task automatic apb_write(int addr, logic [31:0] data, output apb_result_e result);
    logic [31:0] unused;
    apb_access(addr, 1'b1, data, 4'hf, 3'b001, unused, result);
  endtask

  task automatic apb_read(int addr, output logic [31:0] data, output apb_result_e result);
    apb_access(addr, 1'b0, $urandom, 4'h0, 3'($urandom), data, result);
  endtask

  task automatic expect_result(string what, apb_result_e got, apb_result_e want);
    if (got != want) fail($sformatf("%s: response %s, expected %s", what, got.name(), want.name()));
  endtask

  // Waits until the master is about to start a setup phase whose PREADY lands in slot
  // target, counting the active cycles from the current one.
  task automatic align_handshake(int target);
    int setup_slot;
    setup_slot = (target - (WaitStates + 1) + int'(FrameCycles - 1)) % int'(FrameCycles - 1);
    while (!(active && slot == SlotW'(setup_slot))) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic wait_slot(int target);
    align_handshake(target + WaitStates + 1);
  endtask

  task automatic wait_frames(int count);
    repeat (count) begin
      wait_slot(1);
      cluster_step();
    end
  endtask

  // TESTS
  apb_result_e result;
  logic [31:0] value;

  task automatic read_all(string what);
    foreach (map[i]) begin
      for (int n = 0; n < map[i].count; n++) begin
        apb_read(map[i].offset + 4 * n, value, result);
        expect_result($sformatf("%s read %s[%0d]", what, map[i].name, n), result, ApbOkay);
      end
    end
  endtask

  task automatic check_reset_values(string what, bit restart = 1'b0);
    foreach (map[i]) begin
      if (map[i].live || (restart && map[i].offset == 'h040)) continue;
      for (int n = 0; n < map[i].count; n++) begin
        apb_read(map[i].offset + 4 * n, value, result);
        expect_result($sformatf("%s read", what), result, ApbOkay);
        if (value != map[i].reset)
          fail($sformatf(
               "%s: %s[%0d] %08h, expected %08h", what, map[i].name, n, value, map[i].reset));
      end
    end
  endtask

  task automatic test_reset_values();
    // every register that has a reset value, read in one frame after reset
    check_reset_values("reset");
    events_on  = 1'b1;
    deliver_on = 1'b1;
    $display("PASS regs_reset_values");
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    foreach (map[i]) begin
      for (int n = 0; n < map[i].count; n++) begin
        data = $urandom;
        apb_write(map[i].offset + 4 * n, data, result);
        expect_result($sformatf("write %s", map[i].name), result,
                      map[i].access == Ro ? ApbError : ApbOkay);
        apb_read(map[i].offset + 4 * n, value, result);
        expect_result("read back", result, ApbOkay);
        if (map[i].access == Rw && value != (data & map[i].mask))
          fail($sformatf("%s read back %08h after %08h", map[i].name, value, data));
      end
    end
    $display("PASS regs_read_write");
  endtask

  task automatic test_errors();
    int addr;
    int start_count;
    start_count = errors_seen;
    // unmapped and unaligned addresses, both directions
    for (int n = 0; n < 40; n++) begin
      do addr = $urandom_range(0, 4095); while (find(addr) >= 0);
      apb_access(addr, 1'($urandom), $urandom, 4'hf, 3'b001, value, result);
      expect_result($sformatf("unmapped 0x%03h", addr), result, ApbError);
    end
    // partial strobes and unprivileged writes to writable registers
    foreach (map[i]) begin
      if (map[i].access == Ro) continue;
      apb_access(map[i].offset, 1'b1, $urandom, 4'($urandom_range(0, 14)), 3'b001, value, result);
      expect_result("partial strobe", result, ApbError);
      apb_access(map[i].offset, 1'b1, $urandom, 4'hf, 3'($urandom) & 3'b110, value, result);
      expect_result("unprivileged write", result, ApbError);
    end
    read_all("after errors");
    if (errors_seen - start_count < 40) fail("too few error responses seen");
    $display("PASS regs_errors");
  endtask

  // Writes every configuration register with its handshake in the last slot, in slot 0 and
  // in the middle of a frame. The per-cycle check compares the committed outputs.
  task automatic test_commit();
    int targets[3];
    int start_count;
    start_count = commits_seen;
    targets = '{LastSlot, 0, FrameCycles / 2};
    foreach (targets[t]) begin
      foreach (map[i]) begin
        if (!is_config(map[i].offset)) continue;
        align_handshake(targets[t]);
        apb_write(map[i].offset, $urandom, result);
        expect_result("config write", result, ApbOkay);
        if (handshake_slot != targets[t])
          fail($sformatf("handshake in slot %0d, aimed at %0d", handshake_slot, targets[t]));
      end
    end
    wait_frames(1);
    if (commits_seen - start_count < 3) fail("no frame edges seen");
    $display("PASS regs_commit");
  endtask

  // FRAME_BAND through write, commit, vote and effect. Each case writes NARROW in frame n
  // and sets the records delivered in frame n + 1. Expected values are worked out by hand
  // from the vote rule. More ones than zeros among the voters gives 1, and anything else,
  // a tie or no voter included, gives the reset value 0.
  typedef struct {
    logic [NumChannels-1:0] voters;
    logic [NumChannels-1:0] bits;
    bit written;
    bit expected;
  } band_case_t;

  task automatic test_frame_band();
    band_case_t cases[$];
    int targets[3];
    bit own_before;
    logic [FrameNumW-1:0] written_frame;
    cases = '{
        '{4'b1111, 4'b1111, 1'b1, 1'b1},  // unanimous
        '{4'b1111, 4'b0111, 1'b1, 1'b1},  // three to one
        '{4'b1111, 4'b0011, 1'b1, 1'b0},  // tie of four
        '{4'b1111, 4'b1111, 1'b0, 1'b1},  // own write not carried by the records
        '{4'b1111, 4'b0001, 1'b0, 1'b0},  // one to three
        '{4'b0111, 4'b0110, 1'b1, 1'b1},  // two to one among three voters
        '{4'b0011, 4'b0001, 1'b1, 1'b0},  // tie of two
        '{4'b0000, 4'b1111, 1'b1, 1'b0},  // no voter
        '{4'b0100, 4'b0100, 1'b1, 1'b1},  // one voter
        '{4'b0011, 4'b1100, 1'b1, 1'b0}  // ones only from non-voters
    };
    targets = '{FrameCycles / 2, LastSlot, 0};

    // reset value in force
    band_forced = 1'b1;
    band_hold = 1'b0;
    band_frame = frame - 1'b1;
    apb_write('h058, 32'h0, result);
    expect_result("FRAME_BAND write", result, ApbOkay);
    wait_frames(3);
    if (narrow_band || own_settings.narrow_band) fail("band not at its reset value");
    own_before = 1'b0;

    foreach (cases[k]) begin
      align_handshake(targets[k%3]);
      apb_write('h058, ($urandom & 32'hffff_fffe) | 32'(cases[k].written), result);
      expect_result("FRAME_BAND write", result, ApbOkay);
      written_frame = handshake_frame;
      band_frame = written_frame + 1'b1;
      band_voters = cases[k].voters;
      band_bits = cases[k].bits;

      // read back, before the edge except after a last-slot write
      apb_read('h058, value, result);
      expect_result("FRAME_BAND read", result, ApbOkay);
      if (value != 32'(cases[k].written))
        fail($sformatf("FRAME_BAND case %0d read %08h", k, value));

      // committed at the edge that ends frame n, in force from the edge that ends n + 1
      while (!(active && slot == '0 && frame == FrameNumW'(written_frame + 2))) begin
        if (active && frame == written_frame && own_settings.narrow_band != own_before)
          fail($sformatf("FRAME_BAND case %0d committed before the edge", k));
        if (active && frame == band_frame) begin
          if (own_settings.narrow_band != cases[k].written)
            fail($sformatf("FRAME_BAND case %0d not committed at the edge", k));
          if (narrow_band != band_hold)
            fail($sformatf("FRAME_BAND case %0d in force before the second edge", k));
        end
        @(posedge clk);
        #2;
      end
      if (narrow_band != cases[k].expected)
        fail($sformatf(
             "FRAME_BAND case %0d: band %0d, expected %0d", k, narrow_band, cases[k].expected));
      own_before = cases[k].written;
      band_hold  = cases[k].expected;
    end
    band_forced = 1'b0;
    $display("PASS regs_frame_band");
  endtask

  task automatic test_command();
    int start_count;
    start_count = cmd_pulses;
    for (int n = 0; n < 8; n++) begin
      if (n % 2 == 0) align_handshake(LastSlot);
      apb_write('h080, $urandom, result);
      expect_result("command write", result, ApbOkay);
      apb_read('h084, value, result);
      apb_read('h080, value, result);
    end
    cluster_steps(2);
    if (cmd_pulses - start_count != 8)
      fail($sformatf("%0d command pulses", cmd_pulses - start_count));
    $display("PASS regs_command");
  endtask

  task automatic test_interrupts();
    int high_before;
    high_before = irq_high_cycles;
    apb_write('h0c4, 32'hfff, result);
    irq_rate = 1;
    repeat (6) begin
      wait_frames(1);
      apb_read('h0c0, value, result);
      apb_read('h0c8, value, result);
      // a clear that lands on the slot after the delivery meets a set
      align_handshake(CmdDeliverySlot + 1);
      apb_write('h0c0, IrqBits, result);
      apb_read('h0c0, value, result);
      apb_write('h0c0, $urandom, result);
      apb_read('h0c0, value, result);
    end
    apb_write('h0c4, 32'($urandom), result);
    wait_frames(2);
    apb_write('h0c4, 32'h0, result);
    irq_rate = 4;
    if (irq_high_cycles == high_before) fail("irq_o never rose");
    $display("PASS regs_interrupts");
  endtask

  task automatic test_agreed_copies();
    wait_frames(ReportSlices + 1);
    read_all("agreed copies");
    $display("PASS regs_agreed_copies");
  endtask

  // A restart with an access open across slot 0. The cluster reset is asserted from the
  // same edge, as the fault policy does, and lifted two frames later.
  task automatic test_restart(bit command_at_edge);
    apb_write('h0c4, IrqBits, result);
    foreach (map[i]) begin
      if (map[i].access != Ro) apb_write(map[i].offset, $urandom | 32'h1, result);
    end
    for (int n = 0; n < 8; n++) begin
      wait_frames(1);
      apb_read('h0c0, value, result);
      if (value != '0) break;
    end
    if (value == '0) fail("no interrupt status to clear");
    apb_read('h140, value, result);
    events_on = 1'b0;
    deliver_on = 1'b0;
    restart_next = 1'b1;
    run_next = 1'b0;
    if (command_at_edge) begin
      // its command pulse would fall on the restart cycle
      align_handshake(LastSlot);
      apb_write('h080, 32'h0000_a513, result);
      expect_result("command before the restart", result, ApbOkay);
    end else begin
      align_handshake(1);
      apb_write('h044, 32'h30, result);
      expect_result("write across the restart", result, ApbDropped);
      drops_seen++;
    end
    run_next = 1'b1;
    wait_frames(2);
    check_reset_values("after restart", 1'b1);
    apb_read('h040, value, result);
    if (value == map[find('h040)].reset || value != shadow['h040])
      fail($sformatf("LINK_COMP %08h after restart", value));
    events_on  = 1'b1;
    deliver_on = 1'b1;
    $display("PASS regs_restart");
  endtask

  task automatic test_cluster_reset();
    // no PREADY while the cluster is in reset, then a normal access
    run_next = 1'b0;
    wait_frames(1);
    apb_read('h000, value, result);
    expect_result("read in cluster reset", result, ApbDropped);
    // the per-cycle check fails on any PREADY while the controls stay up
    paddr = '0;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b1;
    cluster_steps(40);
    psel = 1'b0;
    penable = 1'b0;
    run_next = 1'b1;
    wait_frames(1);
    apb_read('h000, value, result);
    expect_result("read after cluster reset", result, ApbOkay);
    $display("PASS regs_cluster_reset");
  endtask

  // Core reset in the middle of a transfer, then an access from the first cycle after it.
  task automatic test_core_reset();
    apb_write('h040, $urandom, result);
    fork
      apb_write('h048, 32'h3, result);
      begin
        cluster_step();
        rst_n = 1'b0;
        repeat (16) begin
          @(posedge clk);
          #2;
          if (pready) fail("PREADY in reset");
        end
      end
    join
    expect_result("write cut by reset", result, ApbDropped);
    do begin
      @(posedge clk);
      #2;
    end while (!active);
    rst_n = 1'b1;
    apb_read('h048, value, result);
    expect_result("first access after reset", result, ApbOkay);
    if (value != 32'h6) fail("first read after reset");
    apb_read('h040, value, result);
    if (value != map[find('h040)].reset) fail("LINK_COMP after reset");
    $display("PASS regs_core_reset");
  endtask

  task automatic test_random();
    int addr;
    int i;
    for (int n = 0; n < RandomFrames * 24; n++) begin
      if ($urandom_range(0, 3) == 0) begin
        addr = $urandom_range(0, 4095) & ~3;
      end else begin
        i = $urandom_range(0, map.size() - 1);
        addr = map[i].offset + 4 * $urandom_range(0, map[i].count - 1);
      end
      if ($urandom_range(0, 9) == 0) cluster_steps($urandom_range(1, FrameCycles / 4));
      apb_access(addr, 1'($urandom), $urandom, ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hf,
                 3'($urandom) | 3'($urandom_range(0, 3) != 0), value, result);
    end
    $display("PASS regs_random");
  endtask

  initial begin
    build_map();
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    slot = '0;
    frame = 16'hfff0;
    in_slack = 1'b0;
    slack_left = 0;
    restart = 1'b0;
    events = '0;
    deliver = 1'b0;
    agree_valid = 1'b0;
    agree_rec = '0;
    irq_agreed = '0;
    drop_count = '0;
    cluster_run = 1'b1;
    exclude = '0;
    adopted = 1'b0;
    rebuild_active = 1'b0;
    rebuild_target = '0;
    rebuild_progress = '0;
    rebuild_failed = 1'b0;
    rebuild_wb_lost = 1'b0;
    cmd_busy = 1'b0;
    cmd_seq = '0;
    cmd_failed = 1'b0;
    start_state = '0;

    events_on = 1'b0;
    deliver_on = 1'b0;
    repeat (20) @(posedge clk);
    #2;
    rst_n = 1'b1;
    check_on = 1'b1;

    test_reset_values();
    test_read_write();
    test_errors();
    test_commit();
    test_frame_band();
    test_command();
    test_interrupts();
    test_agreed_copies();
    test_restart(1'b0);
    test_restart(1'b1);
    test_cluster_reset();
    test_core_reset();
    test_random();

    if (reads_checked < 300 || writes_done < 60 || commits_seen < 20 || drops_seen == 0 ||
        wb_loads < 4 || wb_events < 2 || votes_full == 0 || votes_split == 0 || votes_empty == 0)
      fail($sformatf(
           "too little traffic: %0d reads, %0d writes, %0d commits",
           reads_checked,
           writes_done,
           commits_seen
           ));
    $display(
        "PASS tb_regs FrameCycles %0d: %0d cycle checks, %0d reads, %0d writes, %0d errors, %0d commits, %0d commands",
        FrameCycles, checks, reads_checked, writes_done, errors_seen, commits_seen, cmd_pulses);
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    fail("time-out");
  end

endmodule
