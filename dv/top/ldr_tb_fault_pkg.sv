// Reference model of the fault state, counters, captures and registers of one channel.
`timescale 1ps / 1fs
package ldr_tb_fault_pkg;
  import ldr_pkg::*;
  import ldr_tb_pkg::*;

  // GF(2^8)
  localparam logic [7:0] GfPolyLow = 8'h1d;  // x^8 + x^4 + x^3 + x^2 + 1

  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? GfPolyLow : 8'h00);
    end
    return product;
  endfunction

  function automatic logic [7:0] gf_alpha_pow(input int exponent);
    logic [7:0] value;
    value = 8'h01;
    for (int i = 0; i < exponent; i++) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  // CODEWORD DECODE
  // Symbol k is the coefficient of x^(3-k), and erased symbols enter as zero.
  typedef struct {
    cw_status_e status;
    int named;  // channel corrected, -1 for none
    logic [SyndW-1:0] syndrome;  // {S2, S1}
  } cw_result_t;

  function automatic logic [SyndW-1:0] cw_syndrome(input logic [3:0][7:0] received,
                                                   input logic [NumChannels-1:0] erase);
    logic [7:0] s1;
    logic [7:0] s2;
    s1 = '0;
    s2 = '0;
    for (int k = 0; k < NumChannels; k++) begin
      if (erase[k]) continue;
      s1 ^= gf_mul(received[k], gf_alpha_pow(3 - k));
      s2 ^= gf_mul(received[k], gf_alpha_pow(2 * (3 - k)));
    end
    return {s2, s1};
  endfunction

  // The single-error and single-erasure tests are the syndrome ratios of the code, so
  // a double error that looks like a single one is miscorrected here as in any decoder.
  function automatic cw_result_t cw_decode(input logic [3:0][7:0] received, input logic [NumChannels-1:0] erase);
    cw_result_t result;
    logic [7:0] s1;
    logic [7:0] s2;
    result.syndrome = cw_syndrome(received, erase);
    result.named = -1;
    {s2, s1} = result.syndrome;
    case ($countones(erase))
      0: begin
        if (result.syndrome == '0) begin
          result.status = CwClean;
        end else begin
          result.status = CwUncorr;
          for (int k = 0; k < NumChannels; k++) begin
            if (s1 != '0 && s2 == gf_mul(s1, gf_alpha_pow(3 - k))) begin
              result.status = CwCorrected;
              result.named = k;
            end
          end
        end
      end
      1: begin
        int x;
        x = 0;
        while (!erase[x]) x++;
        result.status = (s2 == gf_mul(s1, gf_alpha_pow(3 - x))) ? CwErased : CwUncorr;
      end
      2: result.status = CwErased;
      default: result.status = CwUncorr;
    endcase
    return result;
  endfunction

  // WORD DECODE
  typedef struct {
    bit uncorrectable;
    bit corrected;
    bit [NumChannels-1:0] named;  // channels named by any codeword
    int capture_cw;  // lowest uncorrectable codeword, else lowest corrected one
    int capture_chan;
    logic [SyndW-1:0] capture_syndrome;
  } word_result_t;

  function automatic word_result_t word_decode(input logic [3:0][ShareW-1:0] shares,
                                               input logic [NumChannels-1:0] erase);
    word_result_t result;
    cw_result_t cw[NumCodewords];
    result.uncorrectable = 1'b0;
    result.corrected = 1'b0;
    result.named = '0;
    result.capture_cw = -1;
    result.capture_chan = 0;
    result.capture_syndrome = '0;
    for (int j = 0; j < NumCodewords; j++) begin
      logic [3:0][7:0] received;
      for (int k = 0; k < NumChannels; k++) received[k] = shares[k][8*j+:8];
      cw[j] = cw_decode(received, erase);
      if (cw[j].status == CwUncorr) result.uncorrectable = 1'b1;
      if (cw[j].status == CwCorrected) begin
        result.corrected = 1'b1;
        result.named[cw[j].named] = 1'b1;
      end
    end
    for (int j = NumCodewords - 1; j >= 0; j--) begin
      if (result.uncorrectable ? cw[j].status == CwUncorr : cw[j].status == CwCorrected) begin
        result.capture_cw = j;
        result.capture_syndrome = cw[j].syndrome;
        result.capture_chan = result.uncorrectable ? 0 : cw[j].named;
      end
    end
    return result;
  endfunction

  function automatic logic [3:0][ShareW-1:0] encode_word(input logic [DataW-1:0] word);
    logic [3:0][ShareW-1:0] shares;
    for (int k = 0; k < NumChannels; k++) shares[k] = enc_share(k, word);
    return shares;
  endfunction

  // CAPTURES AND COUNTERS
  typedef struct {
    bit valid;
    longint word;
    requester_e requester;
    int chan;
    int cw;
    logic [SyndW-1:0] syndrome;
  } capture_t;

  localparam int unsigned CaptureFirstCorr = 0;
  localparam int unsigned CaptureLastCorr = 1;
  localparam int unsigned CaptureFirstUncorr = 2;
  localparam int unsigned CaptureLastUncorr = 3;

  function automatic logic [PayloadW-1:0] capture_address_slice(input capture_t capture);
    logic [PayloadW-1:0] value;
    value = '0;
    if (!capture.valid) return value;
    value[18:0] = 19'(capture.word);
    value[20:19] = capture.requester;
    value[22:21] = 2'(capture.chan);
    value[24:23] = 2'(capture.cw);
    value[31] = 1'b1;
    return value;
  endfunction

  function automatic logic [PayloadW-1:0] capture_syndrome_slice(input capture_t capture);
    logic [PayloadW-1:0] value;
    value = '0;
    if (!capture.valid) return value;
    value[SyndW-1:0] = capture.syndrome;
    value[31] = 1'b1;
    return value;
  endfunction

  function automatic logic [ErrCountW-1:0] saturate(input longint count);
    return (count >= (longint'(1) << ErrCountW)) ? '1 : ErrCountW'(count);
  endfunction

  // Local counters and captures of one channel, driven by the decodes the test knows of.
  class ldr_tb_fault_counts;
    longint symbol_errors[NumChannels];
    longint crc_errors[NumLinks];
    longint missing[NumLinks];
    longint lost[NumLinks];
    longint uncorrectable;
    longint rebuild_uncorrectable;
    longint scrub_passes;
    capture_t captures[4];

    function new();
      clear();
    endfunction

    function automatic void clear();
      foreach (symbol_errors[k]) symbol_errors[k] = 0;
      foreach (crc_errors[l]) begin
        crc_errors[l] = 0;
        missing[l] = 0;
        lost[l] = 0;
      end
      uncorrectable = 0;
      rebuild_uncorrectable = 0;
      scrub_passes = 0;
      foreach (captures[i]) captures[i].valid = 1'b0;
    endfunction

    function automatic void note_decode(input longint word, input requester_e requester,
                                        input word_result_t result);
      capture_t capture;
      for (int k = 0; k < NumChannels; k++) begin
        if (result.named[k]) symbol_errors[k]++;
      end
      if (!result.uncorrectable && !result.corrected) return;
      capture.valid = 1'b1;
      capture.word = word;
      capture.requester = requester;
      capture.chan = result.capture_chan;
      capture.cw = result.capture_cw;
      capture.syndrome = result.capture_syndrome;
      if (result.uncorrectable) begin
        uncorrectable++;
        if (requester == ReqRebuild) rebuild_uncorrectable++;
        if (!captures[CaptureFirstUncorr].valid) captures[CaptureFirstUncorr] = capture;
        captures[CaptureLastUncorr] = capture;
      end else begin
        if (!captures[CaptureFirstCorr].valid) captures[CaptureFirstCorr] = capture;
        captures[CaptureLastCorr] = capture;
      end
    endfunction

    function automatic logic [PayloadW-1:0] report_slice(input int index);
      case (index)
        0: return {saturate(symbol_errors[1]), saturate(symbol_errors[0])};
        1: return {saturate(symbol_errors[3]), saturate(symbol_errors[2])};
        2: return {saturate(crc_errors[1]), saturate(crc_errors[0])};
        3: return {saturate(missing[0]), saturate(crc_errors[2])};
        4: return {saturate(missing[2]), saturate(missing[1])};
        5: return {saturate(lost[1]), saturate(lost[0])};
        6: return {saturate(uncorrectable), saturate(lost[2])};
        7: return capture_address_slice(captures[CaptureFirstCorr]);
        8: return capture_syndrome_slice(captures[CaptureFirstCorr]);
        9: return capture_address_slice(captures[CaptureLastCorr]);
        10: return capture_syndrome_slice(captures[CaptureLastCorr]);
        11: return capture_address_slice(captures[CaptureFirstUncorr]);
        12: return capture_syndrome_slice(captures[CaptureFirstUncorr]);
        13: return capture_address_slice(captures[CaptureLastUncorr]);
        14: return capture_syndrome_slice(captures[CaptureLastUncorr]);
        default: return {saturate(scrub_passes), saturate(rebuild_uncorrectable)};
      endcase
    endfunction
  endclass

  // SHARE IMAGE
  // Shares as the test expects them in each channel, kept only for the words a test
  // corrupts, scrubs or rebuilds.
  class ldr_tb_share_image;
    logic [3:0][ShareW-1:0] shares[longint];

    function automatic void set_word(input longint word, input logic [DataW-1:0] value);
      shares[word] = encode_word(value);
    endfunction

    function automatic void corrupt(input int chan, input longint word, input logic [ShareW-1:0] mask);
      shares[word][chan] ^= mask;
    endfunction

    function automatic word_result_t decode(input longint word, input logic [NumChannels-1:0] erase);
      return word_decode(shares[word], erase);
    endfunction

    // Write-back of a scrub or rebuild decode, which rewrites every share from the word.
    function automatic void repair(input longint word, input logic [DataW-1:0] value);
      shares[word] = encode_word(value);
    endfunction
  endclass

  // SCRUB POINTER
  function automatic longint scrub_word(input int frame, input int period, input int block, input int index,
                                        input int words_log2);
    longint base;
    base = longint'(frame >> period) * ScrubBlocks * ScrubBlockSlots;
    return (base + block * ScrubBlockSlots + index) % (longint'(1) << words_log2);
  endfunction

  function automatic bit scrub_frame(input int frame, input int period);
    return (frame % (1 << period)) == 0;
  endfunction


  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegGroups = 12'h008;
  localparam logic [ApbAddrW-1:0] RegLinkComp = 12'h040;
  localparam logic [ApbAddrW-1:0] RegScrub = 12'h044;
  localparam logic [ApbAddrW-1:0] RegRebuildRate = 12'h048;
  localparam logic [ApbAddrW-1:0] RegAccuse = 12'h04c;
  localparam logic [ApbAddrW-1:0] RegWatchdog = 12'h050;
  localparam logic [ApbAddrW-1:0] RegIrqSourceEnable = 12'h054;
  localparam logic [ApbAddrW-1:0] RegFrameBand = 12'h058;
  localparam logic [ApbAddrW-1:0] RegCmd = 12'h080;
  localparam logic [ApbAddrW-1:0] RegCmdStatus = 12'h084;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h0c0;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h0c4;
  localparam logic [ApbAddrW-1:0] RegIrqAgreed = 12'h0c8;
  localparam logic [ApbAddrW-1:0] RegFaultStatus = 12'h100;
  localparam logic [ApbAddrW-1:0] RegRebuildStatus = 12'h104;
  localparam logic [ApbAddrW-1:0] RegFrame = 12'h108;
  localparam logic [ApbAddrW-1:0] RegDropCount = 12'h110;
  localparam logic [ApbAddrW-1:0] RegWbLost = 12'h120;
  localparam logic [ApbAddrW-1:0] RegHealth = 12'h140;
  localparam logic [ApbAddrW-1:0] RegReport = 12'h400;
  localparam int unsigned RegStride = 4;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqBitExclude = 8;
  localparam int unsigned IrqBitInclude = 9;
  localparam int unsigned IrqBitRebuildDone = 10;
  localparam int unsigned IrqBitCmdDone = 11;
  localparam int unsigned IrqBitWbLost = 12;

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessLive  // read-only, no reset value to check
  } reg_access_e;

  typedef struct {
    string name;
    logic [ApbAddrW-1:0] offset;
    int count;
    reg_access_e access;
    logic [31:0] reset;
    logic [31:0] mask;  // implemented bits
  } reg_desc_t;

  function automatic void reg_map(output reg_desc_t map[$]);
    map = {};
    map.push_back('{"ID", RegId, 1, AccessRo, 32'h4c44_5243, 32'hffff_ffff});
    map.push_back('{"VERSION", RegVersion, 1, AccessRo, 32'h0001_0002, 32'hffff_ffff});
    map.push_back('{"GROUPS", RegGroups, 1, AccessRo, 32'h0000_0001, 32'h0000_0003});
    map.push_back('{"LINK_COMP", RegLinkComp, 1, AccessRw, 32'h0022_2222, 32'h007f_7f7f});
    map.push_back('{"SCRUB", RegScrub, 1, AccessRw, 32'h0000_0001, 32'h0000_0031});
    map.push_back('{"REBUILD_RATE", RegRebuildRate, 1, AccessRw, 32'h0000_0006, 32'h0000_000f});
    map.push_back('{"ACCUSE", RegAccuse, 1, AccessRw, 32'h0004_0010, 32'h000f_ffff});
    map.push_back('{"WATCHDOG", RegWatchdog, 1, AccessRw, 32'h0000_0404, 32'h0000_ffff});
    map.push_back('{"IRQ_SOURCE_ENABLE", RegIrqSourceEnable, 1, AccessRw, 32'hffff_ffff, 32'hffff_ffff});
    map.push_back('{"FRAME_BAND", RegFrameBand, 1, AccessRw, 32'h0000_0000, 32'h0000_0001});
    map.push_back('{"CMD", RegCmd, 1, AccessRw, 32'h0000_0000, 32'h0000_ff3f});
    map.push_back('{"CMD_STATUS", RegCmdStatus, 1, AccessLive, 32'h0, 32'h0000_ff03});
    map.push_back('{"IRQ_STATUS", RegIrqStatus, 1, AccessW1c, 32'h0000_0000, 32'h0000_1fff});
    map.push_back('{"IRQ_ENABLE", RegIrqEnable, 1, AccessRw, 32'h0000_0000, 32'h0000_1fff});
    map.push_back('{"IRQ_AGREED", RegIrqAgreed, 1, AccessLive, 32'h0, 32'h0000_00ff});
    map.push_back('{"FAULT_STATUS", RegFaultStatus, 1, AccessLive, 32'h0, 32'h0000_037f});
    map.push_back('{"REBUILD_STATUS", RegRebuildStatus, 1, AccessLive, 32'h0, 32'h0000_ff37});
    map.push_back('{"FRAME", RegFrame, 1, AccessLive, 32'h0, 32'h0000_ffff});
    map.push_back('{"DROP_COUNT", RegDropCount, 4, AccessLive, 32'h0, 32'h0000_ffff});
    map.push_back('{"WB_LOST", RegWbLost, 4, AccessRo, 32'h0, 32'h0000_ffff});
    map.push_back('{"HEALTH", RegHealth, 4, AccessRo, 32'h0, 32'hffff_ff9f});
    map.push_back('{"REPORT", RegReport, 64, AccessRo, 32'h0, 32'hffff_ffff});
  endfunction

  function automatic bit reg_mapped(input logic [ApbAddrW-1:0] addr, output reg_desc_t desc);
    reg_desc_t map[$];
    reg_map(map);
    foreach (map[i]) begin
      if (addr >= map[i].offset && addr < map[i].offset + RegStride * map[i].count &&
          addr % RegStride == 0) begin
        desc = map[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Shadow values of the writable registers as software sees them. Committed values
  // are tracked by the tests that observe their effect.
  class ldr_tb_reg_model;
    logic [31:0] shadow[logic [ApbAddrW-1:0]];

    function new();
      reset();
    endfunction

    function automatic void reset();
      reg_desc_t map[$];
      reg_map(map);
      shadow.delete();
      foreach (map[i]) begin
        if (map[i].access == AccessRw) shadow[map[i].offset] = map[i].reset;
      end
    endfunction

    // A restart leaves LINK_COMP alone.
    function automatic void restart();
      logic [31:0] link_comp;
      link_comp = shadow[RegLinkComp];
      reset();
      shadow[RegLinkComp] = link_comp;
    endfunction

    // Expected PSLVERR of a write, and the shadow update when there is none.
    function automatic bit write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
      reg_desc_t desc;
      if (!reg_mapped(addr, desc)) return 1'b1;
      if (desc.access != AccessRw && desc.access != AccessW1c) return 1'b1;
      if (desc.access == AccessRw) shadow[addr] = data & desc.mask;
      return 1'b0;
    endfunction

    // Writes with a partial strobe or without privilege are refused wherever they go.
    function automatic bit write_ext(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb, input logic [2:0] prot);
      if (strb != 4'hf || !prot[0]) return 1'b1;
      return write(addr, data);
    endfunction

    function automatic bit read_known(input logic [ApbAddrW-1:0] addr, output logic [31:0] value);
      reg_desc_t desc;
      value = '0;
      if (!reg_mapped(addr, desc)) return 1'b0;
      if (desc.access == AccessRw) begin
        value = shadow[addr];
        return 1'b1;
      end
      if (desc.access == AccessRo && (desc.name == "ID" || desc.name == "VERSION" || desc.name == "GROUPS")) begin
        value = desc.reset;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // HEALTH WORD
  function automatic health_t health_expected(input bit [NumChannels-1:0] exclude, input bit [NumChannels-1:0] accuse,
                                              input bit locked, input bit started, input bit adopted,
                                              input bit rebuild_active, input int rebuild_target,
                                              input bit rebuild_error, input bit cluster_hold,
                                              input logic [7:0] rebuild_progress);
    health_t health;
    health = '0;
    health.exclude = exclude;
    health.erasure = exclude != '0;
    health.accuse = accuse;
    health.locked = locked;
    health.started = started;
    health.adopted = adopted;
    health.rebuild_active = rebuild_active;
    health.rebuild_target = ChanW'(rebuild_target);
    health.rebuild_error = rebuild_error;
    health.cluster_hold = cluster_hold;
    health.rebuild_progress = rebuild_progress;
    return health;
  endfunction

  // COMMANDS
  function automatic cmd_word_t make_command(input cmd_op_e op, input int target, input logic [7:0] seq);
    cmd_word_t word;
    word = '0;
    word.op = op;
    word.target = ChanW'(target);
    word.seq = seq;
    return word;
  endfunction

  // Outcome of one frame edge for a command word: 0 no execution, 1 at once, 2 after the
  // watchdog. sent[c] marks the channels whose agreed record carried the word.
  function automatic int command_executes(input bit [NumChannels-1:0] electorate, input bit [NumChannels-1:0] sent,
                                          input int watchdog_count, input int watchdog_limit);
    int voters;
    int votes;
    voters = $countones(electorate);
    votes = $countones(electorate & sent);
    if (voters == 0 || 2 * votes <= voters) return 0;
    if (votes == voters) return 1;
    return (watchdog_count >= watchdog_limit) ? 2 : 0;
  endfunction

  // Whether the condition of an executing command holds.
  function automatic bit command_effective(input cmd_word_t word, input bit [NumChannels-1:0] exclude,
                                           input bit pass_running);
    case (word.op)
      CmdExclude: return exclude == '0;
      CmdInclude: return exclude[word.target] && !pass_running;
      CmdReintegrate: return exclude[word.target] && !pass_running;
      CmdRestart, CmdClear: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Exclusion by accusation at an edge with nothing excluded: the lowest channel that at
  // least two voters other than itself accuse, or -1.
  function automatic int accusation_victim(input bit [NumChannels-1:0] electorate,
                                           input bit [NumChannels-1:0] accuse[NumChannels],
                                           input bit [NumChannels-1:0] exclude);
    if (exclude != '0) return -1;
    for (int d = 0; d < NumChannels; d++) begin
      int count;
      count = 0;
      for (int c = 0; c < NumChannels; c++) begin
        if (c != d && electorate[c] && accuse[c][d]) count++;
      end
      if (count >= 2) return d;
    end
    return -1;
  endfunction

endpackage
