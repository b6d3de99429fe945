// Elastic-buffer geometry, delineation counts and record layouts of the link.
package ldr_link_pkg;
  import ldr_pkg::*;

  // POSITIONS AND BUFFER
  localparam int unsigned PosW = $clog2(BeaconPeriod);  // a beacon slot is a multiple of 2^PosW
  localparam int unsigned EbufDepth = 64;
  localparam int unsigned EbufAddrW = $clog2(EbufDepth);
  localparam int unsigned TagFrameW = 8;
  localparam int unsigned ReadWindow = 48;  // oldest position the core may still release
  localparam int unsigned GuardLimit = 56;  // writes this far past the release pointer are refused
  localparam int unsigned StepLimit = 2;  // largest written-count step seen in one core cycle

  // DELINEATION
  localparam int unsigned OffsetW = $clog2(FlitW);
  localparam int unsigned PresyncFlits = 4;
  localparam int unsigned LossFlits = 4;
  localparam int unsigned CountW = 3;
  localparam int unsigned MarkerGap = 8;  // receive cycles between two accepted markers
  localparam int unsigned GapW = 4;
  localparam int unsigned MaxSlackRun = 2;  // slack flits in a row, more is a failure
  localparam int unsigned SlackRunW = 2;
  localparam int unsigned CrcCountW = 6;
  localparam int unsigned CrcStepLimit = 4;  // larger error-count steps mean a receive reset
  localparam int unsigned PrimeCycles = 3;
  localparam int unsigned PrimeW = 2;

  // SCRAMBLER
  // Data payloads are XORed with word (slot mod 256) of an m-sequence of x^32 + x^22 + x^2 +
  // x + 1, and idle flits carry the running word, so the line looks random for any payload.
  localparam logic [PayloadW-1:0] ScramblerSeed = 32'h9E37_79B9;
  localparam int unsigned QuietFlits = LossFlits;  // zero flits sent after a core reset

  function automatic logic [PayloadW-1:0] scrambler_step(input logic [PayloadW-1:0] key);
    logic [PayloadW-1:0] bits;
    bits = key;
    for (int i = 0; i < PayloadW; i++) begin
      bits = {bits[PayloadW-2:0], bits[PayloadW-1] ^ bits[PayloadW-2] ^ bits[PayloadW-3] ^ bits[9]};
    end
    return bits;
  endfunction

  localparam logic [PayloadW-1:0] ScramblerFirst = scrambler_step(ScramblerSeed);  // slot 1

  // key word of slot index (slot mod 256), for monitors that read payloads off the line
  function automatic logic [PayloadW-1:0] scrambler_word(input logic [PosW-1:0] index);
    logic [PayloadW-1:0] word;
    word = ScramblerSeed;
    for (int i = 1; i < BeaconPeriod; i++) begin
      if (i <= int'(index)) begin
        word = scrambler_step(word);
      end
    end
    return word;
  endfunction

  typedef enum logic [1:0] {
    AlignHunt    = 2'd0,
    AlignPresync = 2'd1,
    AlignSync    = 2'd2
  } align_state_e;

  typedef struct packed {
    logic [TagFrameW-1:0] frame;
    logic [SlotW-1:0]     slot;
  } ebuf_tag_t;

  typedef struct packed {
    logic [PayloadW-1:0] data;
    ebuf_tag_t           tag;
    logic                data_ok;  // passed the CRC as a data flit
  } ebuf_entry_t;

  // marker fields handed to the core, with the position of the marker flit
  typedef struct packed {
    ctrl_kind_e           kind;
    logic [FrameNumW-1:0] frame;
    logic [3:0]           state;
    logic [SubframeW-1:0] subframe;
    logic                 base_valid;
    logic [PosW-1:0]      base;
    logic                 seen;        // a received flit, not a marker inferred from a lost one
  } marker_hold_t;

endpackage
