// Shared records of the link testbench: what each node sent and what must fail.
package ldr_link_tb_pkg;
  timeunit 1ps / 1fs;
  import ldr_pkg::*;

  localparam int unsigned FrameCycles = 512;
  localparam int unsigned FrameSlots = FrameCycles - 1;
  localparam realtime NominalPeriod = 2083.333;  // ps, 480 MHz

  // key of a transmit slot: node, frame number and slot
  function automatic longint unsigned slot_key(input int unsigned node, input int unsigned frame,
                                               input int unsigned slot);
    return {16'(node), 16'(frame), 32'(slot)};
  endfunction

  logic [PayloadW-1:0] sent[longint unsigned];  // payload each node launched per slot
  bit crc_fail[longint unsigned];  // slots hit by a single-bit error
  bit control_slot[longint unsigned];  // slots that carried a marker or beacon
  realtime edge_time[longint unsigned];  // start of each frame-edge cycle

  // receive checking, per receiving node
  bit strict[2];
  int unsigned releases[2];
  int unsigned released_ok[2];
  int unsigned released_bad[2];
  int unsigned released_control[2];  // marker and beacon slots, never data
  int unsigned crc_fail_seen[2];
  int unsigned crc_pulses[2];
  int unsigned missing_pulses[2];
  int unsigned strict_missing[2];

  // payload pattern of the data slots
  typedef enum int {
    PayloadTagged,    // frame, slot and random bits
    PayloadZero,
    PayloadOnes,
    PayloadConstant,
    PayloadCounter
  } payload_e;

  payload_e payload_mode = PayloadTagged;

  // SCRAMBLER MODEL
  // Word j of the key sequence is bits 32j to 32j+31 of the m-sequence with recurrence
  // b(n+32) = b(n+22) ^ b(n+2) ^ b(n+1) ^ b(n), whose first 32 bits are the seed, the
  // earliest bit in bit 31. Slot s uses word s mod 256.
  localparam logic [31:0] ScramblerSeed = 32'h9E37_79B9;

  function automatic logic [PayloadW-1:0] slot_key_word(input int unsigned slot);
    bit stream[$];
    logic [PayloadW-1:0] word;
    int unsigned index;
    index = slot % BeaconPeriod;
    for (int n = 0; n < 32; n++) stream.push_back(ScramblerSeed[31-n]);
    for (int n = 0; stream.size() < 32 * (index + 1); n++) begin
      stream.push_back(stream[n+22] ^ stream[n+2] ^ stream[n+1] ^ stream[n]);
    end
    for (int n = 0; n < 32; n++) word[31-n] = stream[32*index+n];
    return word;
  endfunction

  logic [PayloadW-1:0] key_cache[int unsigned];

  function automatic logic [PayloadW-1:0] key_of(input int unsigned slot);
    int unsigned index;
    index = slot % BeaconPeriod;
    if (!key_cache.exists(index)) key_cache[index] = slot_key_word(index);
    return key_cache[index];
  endfunction

  // line flit of a data slot
  function automatic logic [FlitW-1:0] data_flit(input logic [PayloadW-1:0] payload,
                                                 input int unsigned slot);
    return make_flit(payload ^ key_of(slot), 1'b0, SlotCosetW'(slot));
  endfunction

  // skew target of node 1 against node 0, in cycles (positive: node 1 later)
  real skew_target = 0.0;
  int unsigned release_delay[2] = '{ReleaseDelay, ReleaseDelay};

endpackage
