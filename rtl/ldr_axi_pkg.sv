// Burst rules and sizes shared by the AXI read and write front ends.
package ldr_axi_pkg;
  import ldr_pkg::*;

  // SIZES
  localparam int unsigned LenW = 8;
  localparam int unsigned SizeW = 3;
  localparam int unsigned BurstW = 2;
  localparam int unsigned WordOffsetW = $clog2(StrbW);
  localparam int unsigned BeatW = $clog2(MaxBurstBeats);  // beat index of a legal burst
  localparam int unsigned PageW = 12;  // 4 KiB boundary
  localparam int unsigned MaxSize = WordOffsetW;  // 8-byte beats

  // Share request to decoded word, in slots. The R buffer write takes the last slot.
  localparam int unsigned ResultDelay = ReadLatency - ArToReq - 1;
  localparam int unsigned RingW = $clog2(ResultDelay);

  localparam int unsigned CreditW = $clog2(RbufBeats + 1);
  localparam int unsigned RbufPtrW = $clog2(RbufBeats);
  localparam int unsigned BurstSlots = MaxOutstandingReads;
  localparam int unsigned BurstPtrW = $clog2(BurstSlots);

  localparam int unsigned WordSlots = 8;  // merged write words and RMWs in flight
  localparam int unsigned WordIndexW = $clog2(WordSlots);
  localparam int unsigned WriteBursts = 4;  // AW accepted and B not yet sent
  localparam int unsigned WriteTagW = $clog2(WriteBursts);

  typedef logic [WordAddrW-1:0] word_addr_t;

  // BURST RULES
  function automatic logic [WordOffsetW-1:0] size_mask(input logic [SizeW-1:0] size);
    logic [WordOffsetW-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < WordOffsetW; i++) begin
      if (size > SizeW'(i)) begin
        mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Not INCR, longer than 16 beats, wider than the bus or past a 4 KiB boundary.
  function automatic logic burst_error(input logic [PageW-1:0] offset, input logic [LenW-1:0] len,
                                       input logic [SizeW-1:0] size,
                                       input logic [BurstW-1:0] burst);
    logic [PageW:0] page_end;
    logic [PageW:0] span;
    if (burst != BurstIncr || len >= LenW'(MaxBurstBeats) || size > SizeW'(MaxSize)) begin
      return 1'b1;
    end
    span = (PageW + 1)'(len[BeatW-1:0]) + 1'b1;
    span = span << size;
    page_end = {1'b0, offset[PageW-1:WordOffsetW], offset[WordOffsetW-1:0] & ~size_mask(size)} +
        span;
    return page_end > (PageW + 1)'(1 << PageW);
  endfunction

  // Next beat of an INCR burst: the aligned address plus one transfer.
  function automatic logic [AxiAddrW-1:0] next_addr(input logic [AxiAddrW-1:0] addr,
                                                    input logic [SizeW-1:0] size);
    logic [AxiAddrW-1:0] aligned;
    logic [AxiAddrW-1:0] step;
    aligned = {addr[AxiAddrW-1:WordOffsetW], addr[WordOffsetW-1:0] & ~size_mask(size)};
    step = AxiAddrW'(1) << size;
    return aligned + step;
  endfunction

  // Byte lanes of one beat, from its address up to the end of its aligned transfer.
  function automatic logic [StrbW-1:0] lane_mask(input logic [WordOffsetW-1:0] offset,
                                                 input logic [SizeW-1:0] size);
    logic [StrbW-1:0] lanes;
    logic [WordOffsetW-1:0] aligned;
    aligned = offset & ~size_mask(size);
    lanes   = '0;
    for (int unsigned i = 0; i < StrbW; i++) begin
      if (WordOffsetW'(i) >= offset && ({1'b0, WordOffsetW'(i)} < {1'b0, aligned} + (4'd1 << size)))
      begin
        lanes[i] = 1'b1;
      end
    end
    return lanes;
  endfunction

endpackage
