// Self-checking testbench of the (4,2) encoder and decoder against galois tables and vectors.
module ldr_codec_tb;
  import ldr_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned TableSize = NumChannels * 2 * 256;
  localparam int unsigned NumPairs = 6;
  localparam int unsigned RandomEncodes = 4096;
  localparam int unsigned ErasureWords = 32;
  localparam int unsigned ResetCycle = 5000;

  typedef logic [NumChannels-1:0][ShareW-1:0] shares_t;
  typedef cw_status_e [NumCodewords-1:0] status_t;
  typedef logic [NumCodewords-1:0][ChanW-1:0] bad_t;
  typedef logic [NumCodewords-1:0][SyndW-1:0] synd_t;

  typedef struct {
    logic                   valid;
    slot_kind_e             kind;
    logic [SlotW-1:0]       tx_slot;
    shares_t                share;
    logic [NumChannels-1:0] erase;
    logic                   check_result;  // false for the bubbles that follow a reset
    logic                   check_synd;
    logic [DataW-1:0]       data;
    status_t                status;
    bad_t                   bad_chan;
    synd_t                  syndrome;
    longint unsigned        cycle;
  } case_t;

  // CLOCK, RESET AND TIME BASE
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  ldr_time_if tbase ();
  ldr_dec_if dec ();
  ldr_res_if res ();

  assign tbase.slot = '0;
  assign tbase.frame = '0;
  assign tbase.frame_edge = 1'b0;
  assign tbase.running = 1'b1;
  assign tbase.started = 1'b1;
  assign tbase.tx_ctrl = CtrlNone;
  assign tbase.tx_state = '0;
  assign tbase.tx_subframe = '0;

  // DESIGN
  ldr_dec u_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (tbase),
      .dec   (dec),
      .res   (res)
  );

  logic [DataW-1:0] enc_data;
  logic [ChanW-1:0] enc_channel;
  logic [ShareW-1:0] enc_share;
  shares_t enc_shares;

  ldr_enc u_enc (
      .data_i      (enc_data),
      .channel_id_i(enc_channel),
      .share_o     (enc_share),
      .shares_o    (enc_shares)
  );

  // REFERENCE TABLES
  logic [SymW-1:0] enc_table[TableSize];
  logic [15:0] pair_message[NumPairs][65536];  // message from the two symbols of a pair
  int unsigned pair_first[NumPairs] = '{0, 0, 0, 1, 1, 2};
  int unsigned pair_second[NumPairs] = '{1, 2, 3, 2, 3, 3};

  function automatic logic [SymW-1:0] ref_symbol(int unsigned k, logic [15:0] message);
    return enc_table[(k*2)*256+message[7:0]] ^ enc_table[(k*2+1)*256+message[15:8]];
  endfunction

  function automatic shares_t ref_encode(logic [DataW-1:0] data);
    shares_t shares;
    for (int j = 0; j < NumCodewords; j++) begin
      for (int k = 0; k < NumChannels; k++) begin
        shares[k][j*SymW+:SymW] = ref_symbol(k, data[16*j+:16]);
      end
    end
    return shares;
  endfunction

  function automatic void build_pair_message();
    for (int m = 0; m < 65536; m++) begin
      for (int p = 0; p < NumPairs; p++) begin
        pair_message[p][{
          ref_symbol(pair_first[p], 16'(m)), ref_symbol(pair_second[p], 16'(m))
        }] = 16'(m);
      end
    end
  endfunction

  function automatic int unsigned pair_index(logic [NumChannels-1:0] live);
    for (int p = 0; p < NumPairs; p++) begin
      if (live[pair_first[p]] && live[pair_second[p]]) begin
        return p;
      end
    end
    return 0;
  endfunction

  // CASE QUEUE
  case_t queue[$];
  int unsigned next_tag;

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic case_t new_case(shares_t share, logic [NumChannels-1:0] erase);
    case_t c;
    c.valid = 1'b1;
    c.kind = slot_kind_e'($urandom_range(int'(SlotScrub), int'(SlotProc)));
    c.tx_slot = SlotW'(next_tag);
    next_tag++;
    c.share = share;
    c.erase = erase;
    c.check_result = 1'b1;
    c.check_synd = 1'b0;
    c.data = '0;
    c.status = '{default: CwClean};
    c.bad_chan = '0;
    c.syndrome = '0;
    c.cycle = 0;
    return c;
  endfunction

  // Erased shares carry garbage, which the decoder must ignore.
  function automatic shares_t scramble_erased(shares_t share, logic [NumChannels-1:0] erase);
    for (int k = 0; k < NumChannels; k++) begin
      if (erase[k]) begin
        share[k] = $urandom;
      end
    end
    return share;
  endfunction

  // Every codeword j, channel k and error value, with a random single error in the others.
  task automatic add_single_errors();
    for (int j = 0; j < NumCodewords; j++) begin
      for (int k = 0; k < NumChannels; k++) begin
        for (int v = 1; v < 256; v++) begin
          logic [DataW-1:0] data = random64();
          shares_t share = ref_encode(data);
          case_t c;
          c = new_case(share, '0);
          c.data = data;
          for (int o = 0; o < NumCodewords; o++) begin
            int unsigned position = (o == j) ? k : $urandom_range(NumChannels - 1);
            logic [SymW-1:0] value = (o == j) ? SymW'(v) : SymW'($urandom_range(255));
            c.share[position][o*SymW+:SymW] ^= value;
            c.status[o]   = (value == '0) ? CwClean : CwCorrected;
            c.bad_chan[o] = (value == '0) ? '0 : ChanW'(position);
          end
          queue.push_back(c);
        end
      end
    end
  endtask

  // All 16 erasure masks, clean and with one further error on a live symbol.
  task automatic add_erasures();
    for (int mask = 0; mask < 16; mask++) begin
      for (int further = 0; further < 2; further++) begin
        for (int w = 0; w < ErasureWords; w++) begin
          logic [NumChannels-1:0] erase = NumChannels'(mask);
          logic [NumChannels-1:0] live = ~erase;
          int unsigned erased = $countones(erase);
          logic [DataW-1:0] data = random64();
          case_t c;
          c = new_case(scramble_erased(ref_encode(data), erase), erase);
          c.data = data;
          for (int j = 0; j < NumCodewords; j++) begin
            int unsigned position;
            if (further != 0 && live != '0) begin
              do begin
                position = $urandom_range(NumChannels - 1);
              end while (!live[position]);
              c.share[position][j*SymW+:SymW] ^= SymW'($urandom_range(255, 1));
            end
            if (erased > 2) begin
              c.status[j] = CwUncorr;
            end else if (further == 0) begin
              c.status[j] = (erased == 0) ? CwClean : CwErased;
            end else if (erased == 0) begin
              c.status[j]   = CwCorrected;
              c.bad_chan[j] = ChanW'(position);
            end else if (erased == 1) begin
              c.status[j] = CwUncorr;
            end else begin
              int unsigned p = pair_index(live);
              c.status[j] = CwErased;
              c.data[16*j+:16] = pair_message[p][{
                c.share[pair_first[p]][j*SymW+:SymW], c.share[pair_second[p]][j*SymW+:SymW]
              }];
            end
          end
          for (int j = 0; j < NumCodewords; j++) begin
            if (c.status[j] == CwUncorr) begin
              c.data = '0;
            end
          end
          queue.push_back(c);
        end
      end
    end
  endtask

  // Decode cases of the galois vector file.
  int unsigned galois_cases;

  task automatic add_vectors(int fd);
    string line;
    string tag;
    while ($fgets(
        line, fd
    ) != 0) begin
      shares_t share;
      logic [NumChannels-1:0] erase;
      logic [DataW-1:0] data;
      int unsigned status[NumCodewords];
      int unsigned bad[NumCodewords];
      logic [SyndW-1:0] synd[NumCodewords];
      case_t c;
      if (line.len() < 2 || line.substr(0, 1) != "D ") begin
        continue;
      end
      if ($sscanf(
              line,
              "%s %h %h %h %h %h %h %d %d %d %d %d %d %d %d %h %h %h %h",
              tag,
              share[0],
              share[1],
              share[2],
              share[3],
              erase,
              data,
              status[0],
              status[1],
              status[2],
              status[3],
              bad[0],
              bad[1],
              bad[2],
              bad[3],
              synd[0],
              synd[1],
              synd[2],
              synd[3]
          ) != 19) begin
        $fatal(1, "malformed vector line: %s", line);
      end
      c = new_case(share, erase);
      c.data = data;
      c.check_synd = 1'b1;
      for (int j = 0; j < NumCodewords; j++) begin
        c.status[j]   = cw_status_e'(status[j]);
        c.bad_chan[j] = ChanW'(bad[j]);
        c.syndrome[j] = synd[j];
      end
      queue.push_back(c);
      galois_cases++;
    end
  endtask

  // ENCODER CHECKS
  task automatic check_encoder(int fd);
    string line;
    string tag;
    int unsigned vectors = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      logic [DataW-1:0] data;
      shares_t expect_shares;
      if (line.len() < 2 || line.substr(0, 1) != "E ") begin
        continue;
      end
      if ($sscanf(
              line,
              "%s %h %h %h %h %h",
              tag,
              data,
              expect_shares[0],
              expect_shares[1],
              expect_shares[2],
              expect_shares[3]
          ) != 6) begin
        $fatal(1, "malformed vector line: %s", line);
      end
      check_encode(data, expect_shares);
      if (ref_encode(data) != expect_shares) begin
        $fatal(1, "encode table disagrees with the vector file for %h", data);
      end
      vectors++;
    end
    if (vectors == 0) begin
      $fatal(1, "no encoder vectors read");
    end
    for (int i = 0; i < RandomEncodes; i++) begin
      logic [DataW-1:0] data = random64();
      check_encode(data, ref_encode(data));
    end
    $display("encoder: %0d galois vectors and %0d table encodes match", vectors, RandomEncodes);
  endtask

  task automatic check_encode(logic [DataW-1:0] data, shares_t expect_shares);
    enc_data = data;
    for (int k = 0; k < NumChannels; k++) begin
      enc_channel = ChanW'(k);
      #1;
      if (enc_shares != expect_shares || enc_share != expect_shares[k]) begin
        $fatal(1, "encode %h channel %0d: got %h, expected %h", data, k, enc_shares, expect_shares);
      end
    end
  endtask

  // DRIVER AND SCOREBOARD
  case_t expected[longint];
  longint unsigned cycle;
  longint active_index;  // index of the last active cycle
  logic prev_active;
  logic prev_reset;
  logic [$bits(res.data)+$bits(res.status)+$bits(res.syndrome)+$bits(res.bad_chan):0] prev_res;
  int unsigned checked;
  int unsigned sent;
  int unsigned slack_cycles;
  longint unsigned latency_min;
  longint unsigned latency_max;

  function automatic logic [$bits(prev_res)-1:0] res_bits();
    return {res.valid, res.data, res.status, res.syndrome, res.bad_chan};
  endfunction

  function automatic void check_result(case_t c);
    if (res.valid !== c.valid) begin
      $fatal(1, "cycle %0d: valid %b, expected %b", cycle, res.valid, c.valid);
    end
    if (!c.valid || !c.check_result) begin
      return;
    end
    if (res.tx_slot !== c.tx_slot || res.kind !== c.kind || res.erase !== c.erase) begin
      $fatal(1, "cycle %0d: tag %0d kind %0d erase %b, expected tag %0d kind %0d erase %b", cycle,
             res.tx_slot, res.kind, res.erase, c.tx_slot, c.kind, c.erase);
    end
    for (int j = 0; j < NumCodewords; j++) begin
      if (res.status[j] !== c.status[j] ||
          (c.status[j] == CwCorrected && res.bad_chan[j] !== c.bad_chan[j]) ||
          (c.check_synd && res.syndrome[j] !== c.syndrome[j])) begin
        $fatal(
            1,
            "cycle %0d tag %0d codeword %0d: status %0d bad %0d syndrome %h, expected %0d %0d %h",
            cycle, c.tx_slot, j, res.status[j], res.bad_chan[j], res.syndrome[j], c.status[j],
            c.bad_chan[j], c.syndrome[j]);
      end
    end
    if (res.data !== c.data) begin
      $fatal(1, "cycle %0d tag %0d: data %h, expected %h (erase %b, shares %h)", cycle, c.tx_slot,
             res.data, c.data, c.erase, c.share);
    end
    if (cycle - c.cycle < latency_min) latency_min = cycle - c.cycle;
    if (cycle - c.cycle > latency_max) latency_max = cycle - c.cycle;
    checked++;
  endfunction

  task automatic drive_idle();
    dec.valid   = 1'($urandom_range(1));
    dec.kind    = SlotProc;
    dec.tx_slot = SlotW'($urandom);
    dec.share   = {$urandom, $urandom, $urandom, $urandom};
    dec.erase   = NumChannels'($urandom);
  endtask

  // One cycle: check what the last edge left, then drive the next cycle.
  task automatic step(logic reset);
    logic active;
    @(negedge clk_i);
    cycle++;

    if (prev_reset) begin
      if (res.valid !== 1'b0) begin
        $fatal(1, "cycle %0d: valid set after reset", cycle);
      end
    end else if (!prev_active && res_bits() !== prev_res) begin
      $fatal(1, "cycle %0d: result changed after a slack cycle", cycle);
    end

    // Bursts of up to two slack cycles, and now and then a longer stop.
    active = ($urandom_range(99) < 80) || (!prev_active && $urandom_range(3) != 0);
    if ($urandom_range(999) == 0) begin
      active = 1'b0;
    end
    tbase.active = active;
    rst_ni = !reset;

    if (active && !prev_reset && !reset) begin
      active_index++;
      if (expected.exists(active_index - 2)) begin
        check_result(expected[active_index-2]);
        expected.delete(active_index - 2);
      end
    end

    if (reset) begin
      drive_idle();
    end else if (active) begin
      case_t c;
      if (queue.size() != 0 && $urandom_range(9) != 0) begin
        c = queue.pop_front();
        sent++;
      end else begin
        c = new_case(ref_encode(random64()), '0);
        c.valid = 1'b0;
      end
      c.cycle = cycle;
      expected[active_index] = c;
      dec.valid = c.valid;
      dec.kind = c.kind;
      dec.tx_slot = c.tx_slot;
      dec.share = c.share;
      dec.erase = c.erase;
    end else begin
      drive_idle();
      slack_cycles++;
    end

    // A reset empties the pipeline: the next two results are bubbles.
    if (reset) begin
      for (longint i = active_index - 1; i <= active_index; i++) begin
        expected[i] = new_case('0, '0);
        expected[i].valid = 1'b0;
      end
    end

    prev_active = active || reset;
    prev_reset  = reset;
    prev_res    = res_bits();
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

  // MAIN
  initial begin
    int fd;
    int unsigned total;
    string path;

    rst_ni = 1'b0;
    tbase.active = 1'b0;
    drive_idle();
    cycle = 0;
    active_index = 0;
    prev_active = 1'b1;
    prev_reset = 1'b1;
    checked = 0;
    sent = 0;
    slack_cycles = 0;
    next_tag = 0;
    galois_cases = 0;
    latency_min = '1;
    latency_max = 0;

    if (!$value$plusargs("cases=%s", path)) begin
      path = "dv/tests/cases";
    end
    $readmemh({path, "/rs_enc_table.hex"}, enc_table);
    for (int i = 0; i < TableSize; i++) begin
      if ($isunknown(enc_table[i])) begin
        $fatal(1, "encode table incomplete at %0d", i);
      end
    end
    build_pair_message();

    fd = $fopen({path, "/rs_vectors.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/rs_vectors.txt", path);
    end
    check_encoder(fd);
    void'($rewind(fd));
    add_vectors(fd);
    $fclose(fd);
    if (galois_cases == 0) begin
      $fatal(1, "no decode vectors read");
    end
    add_single_errors();
    add_erasures();
    total = queue.size();

    repeat (4) step(1'b1);
    while (queue.size() != 0) begin
      step(cycle == ResetCycle || cycle == ResetCycle + 1);
    end
    repeat (8) step(1'b0);

    if (expected.size() > 2 || checked + 0 == 0) begin
      $fatal(1, "%0d results never checked", expected.size());
    end
    // Cases sent just before the reset are dropped by it.
    if (checked + 2 < sent || checked > sent) begin
      $fatal(1, "sent %0d cases, checked %0d results", sent, checked);
    end
    $display("decoder: %0d results checked (%0d galois vectors), %0d of %0d queued", checked,
             galois_cases, sent, total);
    $display("latency: 2 slots, %0d to %0d cycles with %0d slack cycles", latency_min, latency_max,
             slack_cycles);
    $display("PASS codec");
    $finish;
  end

endmodule
