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
  localparam int unsigned SizeSelW = $clog2(MaxSize + 1);

  // Share request to decoded word, in slots. The R buffer write takes the last slot.
  // The read front end derives its own widths from this and the R buffer and burst sizes.
  localparam int unsigned ResultDelay = ReadLatency - ArToReq - 1;
  localparam int unsigned BurstSlots = MaxOutstandingReads;

  localparam int unsigned WordSlots = 8;  // merged write words and RMWs in flight
  localparam int unsigned WordIndexW = $clog2(WordSlots);
  localparam int unsigned WriteBursts = 4;  // AW accepted and B not yet sent
  localparam int unsigned WriteTagW = $clog2(WriteBursts);

  // kind of the beat issued in a slot, kept in the result ring
  typedef enum logic [1:0] {
    BeatNone  = 2'd0,
    BeatRead  = 2'd1,
    BeatError = 2'd2,
    BeatRmw   = 2'd3
  } beat_kind_e;

  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [MaxBurstBeats-1:0] len_mask_t;  // one bit per legal burst length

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

  // Carry out of a + b from generate and propagate terms, which keeps it two gates deep.
  function automatic logic beat_carry(input logic [BeatW-1:0] a, input logic [BeatW-1:0] b);
    logic carry;
    logic propagate;
    carry = 1'b0;
    for (int unsigned i = 0; i < BeatW; i++) begin
      propagate = 1'b1;
      for (int unsigned j = i + 1; j < BeatW; j++) begin
        propagate = propagate && (a[j] || b[j]);
      end
      carry = carry || (a[i] && b[i] && propagate);
    end
    return carry;
  endfunction

  // Not INCR, longer than 16 beats, wider than the bus or past a 4 KiB boundary.
  // The rule lies between the AR input ports and the credit lookahead flop, so it is written
  // for depth. A legal burst crosses when its beat index in the page plus ARLEN carries out,
  // and only the top 16 beats of a page can carry, so each size needs a 4-bit carry and an
  // AND of the page bits above it. The length and size limits test the upper bits, which is
  // exact while MaxBurstBeats and MaxSize + 1 are powers of two.
  function automatic logic burst_error(input logic [PageW-1:0] offset, input logic [LenW-1:0] len,
                                       input logic [SizeW-1:0] size,
                                       input logic [BurstW-1:0] burst);
    logic page_cross;
    logic size_match;
    logic page_top;
    logic carry;
    page_cross = 1'b0;
    for (int unsigned s = 0; s <= MaxSize; s++) begin
      size_match = (size[SizeSelW-1:0] == SizeSelW'(s));
      page_top = &(offset | PageW'((1 << (s + BeatW)) - 1));
      carry = beat_carry(len[BeatW-1:0], offset[s+:BeatW]);
      page_cross = page_cross || (size_match && page_top && carry);
    end
    return (burst != BurstIncr) || (len[LenW-1:BeatW] != '0) || (size[SizeW-1:SizeSelW] != '0) ||
        page_cross;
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
