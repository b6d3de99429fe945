// Second-tier sizes, deadlines and record fields of one Ladder-CCDL channel.
package ldr_t2_pkg;
  import ldr_pkg::*;

  // Not every build uses every shared constant.
  /* verilator lint_off UNUSEDPARAM */

  // ADDRESSES
  localparam int unsigned T2WordAddrW = 28;  // full-size tier-2 word address
  localparam int unsigned T2AxiAddrW = T2WordAddrW + 3;  // byte address of the tier-2 window
  localparam int unsigned MgrAddrW = 32;  // default manager address width
  localparam int unsigned MgrDataW = ShareW;  // one share per beat
  localparam int unsigned MgrStrbW = MgrDataW / 8;
  localparam int unsigned ShareBytes = ShareW / 8;
  localparam int unsigned ShareBaseAlign = 2048;  // no 16-beat burst crosses 4 KiB
  localparam int unsigned MgrBlockWords = MaxBurstBeats;  // aligned words of one manager burst

  // CONTROLLER BUDGET, IN CORE CYCLES
  // The worst case that the deadline assumes, at most MgrMaxRequests outstanding.
  localparam int unsigned CtrlFixedCycles = 64;  // queue entry, scheduling, PHY
  localparam int unsigned CtrlRefreshCycles = 144;  // one all-bank refresh, 300 ns
  localparam int unsigned CtrlPerRequestCycles = 32;  // row miss in the same bank, 67 ns
  localparam int unsigned MgrMaxReads = 14;
  localparam int unsigned MgrMaxWrites = 12;
  localparam int unsigned MgrMaxRequests = MgrMaxReads + MgrMaxWrites;
  localparam int unsigned T2ServiceCycles = CtrlFixedCycles + CtrlRefreshCycles + MaxBurstBeats +
      (MgrMaxRequests - 1) * CtrlPerRequestCycles;  // 1024
  localparam int unsigned MgrReadIdW = 6;
  localparam int unsigned MgrWriteId = 0;  // every write on one ID, so B returns in push order

  // READ PIPELINE, IN SLOTS FROM THE ACCEPTANCE
  localparam int unsigned T2ArToQueue = 1;
  localparam int unsigned T2ArToLookup = 2;  // pending-write lookup, no DRAM read before it
  localparam int unsigned T2ArToIssue = 3;  // earliest ARVALID at the manager
  localparam int unsigned T2IssueOrderSlots = 2;  // same-slot entries of prefetch and processor
  localparam int unsigned T2LandingReadSlots = 2;  // landing entry to the transmit payload
  localparam int unsigned T2FetchSlotsFull = 1040;
  localparam int unsigned T2FetchSlotsMin = T2ArToIssue + T2IssueOrderSlots + T2ServiceCycles +
      T2LandingReadSlots;  // 1031 at full size
  localparam int unsigned T2FetchFrameMargin = 128;  // T2FetchSlots at most FrameCycles minus this
  localparam int unsigned T2PipeSlots = ReadLatency - ArToTx;  // launch to RVALID, as tier 1

  // LANDING BUFFER AND ISSUE QUEUE
  localparam int unsigned T2ProcEntries = MaxOutstandingReads;  // processor and RMW bursts
  localparam int unsigned T2ScrubEntries = 3;  // tier-2 scrub blocks
  localparam int unsigned T2RebuildEntries = 3;  // tier-2 rebuild words
  localparam int unsigned T2LandingEntries = T2ProcEntries + T2ScrubEntries + T2RebuildEntries;
  localparam int unsigned T2LandingIndexW = $clog2(T2LandingEntries);
  localparam int unsigned T2LandingBeats = T2ProcEntries * MaxBurstBeats +
      T2ScrubEntries * ScrubBlockSlots + T2RebuildEntries;
  localparam int unsigned T2GenerationW = MgrReadIdW - T2LandingIndexW;
  localparam int unsigned T2BeatW = $clog2(MaxBurstBeats);
  localparam int unsigned T2RbufBeats = T2ProcEntries * MaxBurstBeats;  // per group

  // PENDING-WRITE BUFFER
  localparam int unsigned PwbRequests = MgrMaxWrites;
  localparam int unsigned PwbWords = PwbRequests * MgrBlockWords;
  localparam int unsigned PwbReservedRequests = 6;  // 3 scrub blocks and 3 rebuild words
  localparam int unsigned PwbProcRequests = PwbRequests - PwbReservedRequests;
  localparam int unsigned PwbLeaveSlotsFull = 1088;  // request close to leave
  localparam int unsigned PwbIndexW = $clog2(PwbRequests);
  localparam int unsigned PwbPlaces = 2 * PwbRequests;  // data places, two for each request
  localparam int unsigned PwbPlaceW = $clog2(PwbPlaces);
  localparam int unsigned MgrReadCountW = $clog2(MgrMaxReads + 1);
  localparam int unsigned PwbScrubRequests = T2ScrubEntries;  // kept for scrub write-backs
  localparam int unsigned PwbRebuildRequests = T2RebuildEntries;  // kept for rebuild write-backs
  localparam int unsigned T2StampW = 12;  // slot stamp, wider than any write-back age

  // SCRUB, REBUILD AND FILL
  localparam int unsigned T2ScrubBlocksMax = 6;
  localparam int unsigned T2RebuildRateMax = 3;  // 2**r - 1 slots a frame
  localparam int unsigned FillGapCycles = 64;  // one 16-beat zero write per 64 cycles at most
  localparam int unsigned T2ReportSlices = 16;  // report slices ReportSlices and up

  // SCHEDULE AND FLITS
  localparam logic [2:0] SlotT2Scrub = 3'd6;  // next to slot_kind_e
  localparam logic [3:0] CtrlVoid = 4'd5;  // next to ctrl_kind_e, a share missed its landing

  // AGREED STATE IN THE RECORD
  localparam int unsigned HealthT2FilledBit = 5;
  localparam int unsigned HealthRebuildTier2Bit = 6;
  localparam int unsigned RecordT2HolderLsb = 156;  // four spare bits of record word 4

  // Tier-2 policy settings, the low bits of the spare field of settings_t
  typedef struct packed {
    logic [7:0] fill_watchdog;  // frames
    logic [1:0] rebuild_rate;   // tier-2 pass rate, capped at T2RebuildRateMax
    logic [2:0] scrub_blocks;   // tier-2 scrub blocks of 4 slots a frame
  } t2_settings_t;

  localparam int unsigned T2SettingsLsb = 44;
  localparam int unsigned T2SettingsW = $bits(t2_settings_t);
  localparam t2_settings_t T2SettingsReset = '{
      fill_watchdog: 8'd64,
      rebuild_rate: 2'd3,
      scrub_blocks: 3'd4
  };

  // TYPES
  typedef logic [T2WordAddrW-1:0] t2_word_addr_t;

  typedef enum logic [1:0] {
    T2ReadProc    = 2'd0,
    T2ReadRmw     = 2'd1,
    T2ReadScrub   = 2'd2,
    T2ReadRebuild = 2'd3
  } t2_read_kind_e;

  // manager read ID: landing entry and its allocation count
  typedef struct packed {
    logic [T2GenerationW-1:0]   generation;
    logic [T2LandingIndexW-1:0] entry;
  } t2_tag_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
