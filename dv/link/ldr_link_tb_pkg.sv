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

  // skew target of node 1 against node 0, in cycles (positive: node 1 later)
  real skew_target = 0.0;
  int unsigned release_delay[2] = '{ReleaseDelay, ReleaseDelay};

endpackage
