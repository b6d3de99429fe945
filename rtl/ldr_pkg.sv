// Shared widths, field layouts and schedule constants of one Ladder-CCDL channel.
package ldr_pkg;

  // Not every build uses every shared constant.
  /* verilator lint_off UNUSEDPARAM */

  // CHANNELS AND CODE
  localparam int unsigned NumChannels = 4;
  localparam int unsigned NumLinks = 3;
  localparam int unsigned ChanW = 2;
  localparam int unsigned DataW = 64;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned ShareW = 32;
  localparam int unsigned SymW = 8;
  localparam int unsigned NumCodewords = 4;  // one per 16-bit half of a word
  localparam int unsigned SyndW = 16;  // two syndrome symbols per codeword

  // ADDRESSES
  localparam int unsigned AxiAddrW = 22;  // byte address, 4 MiB
  localparam int unsigned WordAddrW = 19;  // full-size word address
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // TIME BASE
  localparam int unsigned SlotW = 12;
  localparam int unsigned FrameNumW = 16;
  localparam int unsigned FrameCyclesFull = 4096;
  localparam int unsigned BeaconPeriod = 256;
  localparam int unsigned SubframeW = 8;
  localparam int unsigned StampW = 8;  // active-cycle stamp for write-back ordering
  localparam int unsigned IrqW = 8;

  // PROCESSING GROUPS
  localparam int unsigned MaxGroups = 3;
  localparam int unsigned GroupW = 2;

  // READ PIPELINE, IN SLOTS
  localparam int unsigned ArToReq = 1;  // AR handshake to share request
  localparam int unsigned ReqToTx = 4;  // share request to flit launch
  localparam int unsigned ArToTx = ArToReq + ReqToTx;
  localparam int unsigned ReleaseDelay = 23;  // launch to release of all four shares (D)
  localparam int unsigned DecodeStages = 3;
  localparam int unsigned ReadLatency = 32;  // AR handshake to first RVALID
  localparam int unsigned RbufBeats = 48;
  localparam int unsigned MaxOutstandingReads = 8;
  localparam int unsigned MaxBurstBeats = 16;

  // FRAME SCHEDULE, IN TRANSMIT SLOTS
  localparam int unsigned MarkerSlot = 0;
  localparam int unsigned Cmd1First = 1;
  localparam int unsigned Cmd1Slots = 10;
  localparam int unsigned Cmd2First = 34;
  localparam int unsigned Cmd2Slots = 20;
  localparam int unsigned CmdDeliverySlot = Cmd2First + Cmd2Slots + ReleaseDelay + 2;
  localparam int unsigned ScrubBlocks = 16;
  localparam int unsigned ScrubBlockSlots = 4;
  localparam int unsigned MinFrameCycles = 512;

  typedef enum logic [2:0] {
    SlotMarker  = 3'd0,
    SlotCmd1    = 3'd1,
    SlotCmd2    = 3'd2,
    SlotScrub   = 3'd3,
    SlotRebuild = 3'd4,
    SlotProc    = 3'd5
  } slot_kind_e;

  // LINK FLITS
  localparam int unsigned FlitW = 40;
  localparam int unsigned PayloadW = 32;
  localparam int unsigned CrcW = 8;
  localparam logic [CrcW-1:0] CrcPoly = 8'h07;  // x^8 + x^2 + x + 1, zero initial value
  localparam logic [CrcW-1:0] CrcCosetCtrl = 8'h5A;

  // A data flit's coset follows its slot, so a flit that a PHY repeats or drops fails the
  // check in the slot it lands on. Every constant has even weight and a single-bit error
  // has an odd syndrome, so no single-bit error moves a flit from one coset to another.
  localparam int unsigned SlotCosets = 4;
  localparam int unsigned SlotCosetW = $clog2(SlotCosets);

  // A function rather than a packed array constant, which the gate-level simulator cannot read
  function automatic logic [CrcW-1:0] crc_coset_data(input logic [SlotCosetW-1:0] slot_low);
    case (slot_low)
      2'd0: return 8'hA5;
      2'd1: return 8'h71;
      2'd2: return 8'h28;
      default: return 8'h90;
    endcase
  endfunction

  typedef enum logic [3:0] {
    CtrlNone   = 4'd0,
    CtrlMarker = 4'd1,
    CtrlSlack  = 4'd2,
    CtrlIdle   = 4'd3,
    CtrlBeacon = 4'd4
  } ctrl_kind_e;

  // control flit payload
  typedef struct packed {
    ctrl_kind_e           kind;
    logic [FrameNumW-1:0] frame;
    logic [3:0]           state;
    logic [SubframeW-1:0] subframe;
  } ctrl_payload_t;

  function automatic logic [CrcW-1:0] crc8(input logic [PayloadW-1:0] payload);
    logic [CrcW-1:0] crc;
    crc = '0;
    for (int i = PayloadW - 1; i >= 0; i--) begin
      if (crc[CrcW-1] ^ payload[i]) begin
        crc = {crc[CrcW-2:0], 1'b0} ^ CrcPoly;
      end else begin
        crc = {crc[CrcW-2:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // slot_low is the transmit slot mod SlotCosets, used for data flits only
  function automatic logic [FlitW-1:0] make_flit(input logic [PayloadW-1:0] payload,
                                                  input logic is_ctrl,
                                                  input logic [SlotCosetW-1:0] slot_low = '0);
    logic [CrcW-1:0] coset;
    coset = is_ctrl ? CrcCosetCtrl : crc_coset_data(slot_low);
    return {payload, crc8(payload) ^ coset};
  endfunction

  // data flit of any slot, for monitors that do not count slots
  function automatic logic is_data_flit(input logic [FlitW-1:0] flit);
    logic [CrcW-1:0] syndrome;
    logic            found;
    syndrome = flit[CrcW-1:0] ^ crc8(flit[FlitW-1-:PayloadW]);
    found = 1'b0;
    for (int i = 0; i < SlotCosets; i++) begin
      found |= syndrome == crc_coset_data(SlotCosetW'(i));
    end
    return found;
  endfunction

  // DECODER STATUS
  typedef enum logic [1:0] {
    CwClean     = 2'd0,
    CwCorrected = 2'd1,
    CwErased    = 2'd2,  // erased symbols rebuilt, no error found
    CwUncorr    = 2'd3
  } cw_status_e;

  // COMMITTED CONFIGURATION DEFAULTS
  localparam int unsigned LinkCompW = 7;
  localparam logic [LinkCompW-1:0] LinkCompReset = 7'd34;  // marker arrival delay of an aligned sender, half cycles

  // AXI RESPONSES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] BurstIncr = 2'b01;


  // COMMAND PHASE
  // Round-1 slot Cmd1First + w carries record word w. Round 2 relays, on the link to channel m,
  // the records of the two sources other than m and this channel, lower channel number first.
  localparam int unsigned RecordWords = Cmd1Slots;
  localparam int unsigned RecordW = RecordWords * PayloadW;
  localparam int unsigned StreamWordsPerRecord = 2;
  localparam int unsigned ReportSlices = 16;  // report slice of frame n is n mod ReportSlices
  localparam int unsigned ReportIndexW = $clog2(ReportSlices);
  localparam int unsigned ErrCountW = 16;  // saturating error counters
  localparam int unsigned WbLostNibbleW = 4;  // health-word share of the lost write-back count
  localparam int unsigned WbLostFrames = ErrCountW / WbLostNibbleW;  // frames per sent count
  localparam int unsigned RestartHoldFrames = ReportSlices + 2;

  typedef enum logic [3:0] {
    CmdNone        = 4'd0,
    CmdExclude     = 4'd1,
    CmdInclude     = 4'd2,
    CmdRestart     = 4'd3,
    CmdReintegrate = 4'd4,
    CmdClear       = 4'd5
  } cmd_op_e;

  typedef struct packed {
    logic [15:0] reserved;  // zero, cmd_wait_t in a record
    logic [7:0]  seq;  // software tag, echoed in the command status
    logic [1:0]  spare;  // zero
    logic [1:0]  target;
    cmd_op_e     op;
  } cmd_word_t;

  // Command watchdog state, sent in the reserved bits of the record's command word
  typedef struct packed {
    logic [7:0] seq;  // tag of the counted word
    logic [7:0] count;  // frames counted up to the last edge, 0 when none
  } cmd_wait_t;

  typedef enum logic [1:0] {
    ReqProc    = 2'd0,
    ReqScrub   = 2'd1,
    ReqRebuild = 2'd2
  } requester_e;

  // health status, record word 6
  typedef struct packed {
    logic [3:0]             wb_lost;  // nibble frame mod 4 of the lost write-back count
    logic [7:0]             rebuild_progress;  // rebuild pointer, top 8 bits
    logic                   cluster_hold;  // cluster reset held by restart or late join
    logic                   rebuild_error;  // uncorrectable word in the current or last pass
    logic [ChanW-1:0]       rebuild_target;
    logic                   rebuild_active;
    logic                   adopted;  // holds the agreed fault state and votes
    logic                   started;  // cluster released at least once since core reset
    logic                   locked;  // frame clock running
    logic [NumChannels-1:0] accuse;
    logic                   erasure;  // decoder mode, any channel excluded
    logic [1:0]             spare_mode;  // zero
    logic                   rebuild_lost;  // rebuild write-back lost in the current or last pass
    logic [NumChannels-1:0] exclude;
  } health_t;

  // agreed policy settings, record words 8 and 9
  typedef struct packed {
    logic [19:0]          spare;  // zero
    logic                 narrow_band;  // locked dead band for link phases near a step
    logic [7:0]           start_watchdog;  // frames
    logic [7:0]           cmd_watchdog;  // frames
    logic [3:0]           accuse_window;  // window of 2**w frames
    logic [ErrCountW-1:0] accuse_threshold;  // errors per window that accuse
    logic [3:0]           rebuild_rate;  // schedule setting while a pass runs
    logic [1:0]           scrub_period;  // scrub in frames where frame mod 2**p is 0
    logic                 scrub_en;
  } settings_t;

  // spare, band, start and command watchdogs, accusation window and threshold, rebuild rate,
  // scrub
  localparam settings_t SettingsReset = {20'd0, 1'b0, 8'd4, 8'd4, 4'd4, 16'd16, 4'd6, 2'd0, 1'b1};

  // record of one source, words 0 to 9 from the low end
  typedef struct packed {
    settings_t              settings;  // words 9 and 8
    logic [PayloadW-1:0]    report;  // word 7, rotating report slice
    health_t                health;  // word 6
    cmd_word_t              command;  // word 5
    logic [3:0]             spare;  // word 4, zero
    logic [IrqW-1:0]        irq;
    logic [StrbW-1:0]       keep1;
    logic [StrbW-1:0]       keep0;
    logic                   last1;
    logic                   valid1;
    logic                   last0;
    logic                   valid0;
    logic [DataW-1:0]       data1;  // words 3 and 2
    logic [DataW-1:0]       data0;  // words 1 and 0
  } record_t;

  // Lost copies vote as this record.
  localparam record_t DefaultRecord = '0;

  /* verilator lint_on UNUSEDPARAM */

endpackage
