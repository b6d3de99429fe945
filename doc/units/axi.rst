AXI front end (ldr_axi)
=======================

``ldr_axi`` is the AXI4 target of the shared memory. It turns read bursts into one
exchange read per beat, placed in processor slots in order, and returns the decoded
beats at a constant latency. Writes are merged into 64-bit words, encoded locally and
pushed into the share write queue. A word that is not written whole takes a
read-modify-write (RMW) through the exchange. Every register of the unit advances only
in active cycles (``tbase.active``), and every handshake counts only in an active cycle.

The unit is split into a read front end (``ldr_axi_rd``) and a write front end
(``ldr_axi_wr``). They share the processor slots: the read front end issues both read
beats and RMW reads, and hands RMW results back to the write front end. The burst rules
are in ``ldr_axi_pkg``.

.. list-table:: Module files
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/ldr_axi.sv``
     - unit top, interface connections, decode status
   * - ``rtl/ldr_axi_rd.sv``
     - AR gating, slot issue, result ring, R buffer and credits, R channel
   * - ``rtl/ldr_axi_wr.sv``
     - AW and W, beat merge, word table, RMW queue, write-queue pushes, B channel
   * - ``rtl/ldr_axi_pkg.sv``
     - burst error rule, lane mask, next beat address, unit sizes
   * - ``rtl/chk/ldr_axi_chk.sv``
     - bound checker with the latency monitor and invariants

Read path
---------

An AR handshake is taken in active cycle ``A`` only when all of the following hold:

* ``tbase.started`` is high and ``sched.ar_kind`` is ``SlotProc``.
* No earlier read beat or RMW read will still wait for a processor slot in ``A+1``.
* Fewer than ``MaxOutstandingReads`` (8) bursts are outstanding.
* The R buffer has credits for the whole burst, or one credit for an error burst.
* No error burst is still sending beats.

The accepted burst becomes the open burst. In every active cycle whose
``sched.req_kind`` is ``SlotProc``, the open burst issues its next beat with
``shreq.rd_valid`` and the word address (byte address bits 21..3). When no burst is open,
the oldest waiting RMW read takes the slot. The first beat of a burst therefore issues in
``A+1``, and later beats take the following processor slots. A burst that meets scrub,
command-phase or rebuild slots simply shows gaps on R. A narrow beat (ARSIZE below 3)
reads the word that holds its address, so every beat costs one slot.

Each active cycle writes one entry of a 29-entry ring with the kind of the beat issued in
that cycle (none, read, error or RMW), its RMW index and ``sched.req_slot``. The same
entry is read back 29 active cycles later, which is when ``res`` carries the decoded
word of that slot. A read or RMW result is accepted only if ``res.valid`` is set,
``res.kind`` is ``SlotProc`` and ``res.tx_slot`` equals the recorded slot. Otherwise it
is treated as uncorrectable. The checker asserts that this never happens.

A read result is written into the R buffer in ``A+30`` and RVALID rises in ``A+31``
(``ReadLatency``). A result with any codeword ``CwUncorr`` is returned as SLVERR with
zero data. The timing does not depend on the data, the status or RREADY, because
credits are reserved at AR acceptance. RREADY backpressure only delays later AR
handshakes. When RREADY holds back older beats, the first beat of a burst appears in the
cycle after the last older beat has left.

.. list-table:: Read numbers
   :header-rows: 1

   * - quantity
     - value
   * - AR handshake to first beat request
     - 1 slot
   * - beat request to ``res``
     - 29 slots
   * - AR handshake to first RVALID
     - 31 slots
   * - R buffer
     - 48 beats (``RbufBeats``)
   * - outstanding read bursts
     - 8
   * - longest legal burst
     - 16 beats

ARREADY timing
~~~~~~~~~~~~~~

ARREADY depends on the AR payload, because the credits needed follow ARLEN and the error
rule, but it never depends on ARVALID. The block budget leaves an input-to-output path
only 20% of the clock period (417 ps at 480 MHz), so the payload passes through as little
logic as possible:

* The credit check is registered one cycle ahead. ``credit_fits_q`` holds one bit per
  burst length, and bit ``k`` is set when ``k+1`` credits will be free. It is computed from
  the next value of the used-credit count, so it is exact in every cycle.
* ARREADY selects bit ``ARLEN[3:0]`` of it, or bit 0 for an error burst, and ANDs it with
  the other conditions, which depend on no AXI input. The select takes ``ARLEN[3]``
  first, so the low bits, which start the 4 KiB carry, drive one stage each.
* The 4 KiB check is a carry rather than an add and compare. A legal burst of size ``s``
  crosses when ``ARADDR[s+3:s] + ARLEN[3:0]`` carries out of 4 bits and
  ``ARADDR[11:s+4]`` is all ones, because only the last 16 beats of a page can cross.
  The carry is written from generate and propagate terms, so it is two gates deep.
* The registers that take the error flag and ARLEN of an accepted burst read copies
  gated by ARVALID. They load only with ARVALID high, so this changes nothing, and it
  keeps their fanout off the input ports and the error term.

AWREADY and WREADY depend on no AXI input. In the ASAP7 floorplan timing of
``ldr_top`` (slow corner, ideal clocks) the path from ARLEN to ARREADY meets timing with
only a few picoseconds of slack, so any logic added to it must be checked there.

Error bursts
~~~~~~~~~~~~

A burst is an error burst when it is not INCR, has more than 16 beats, has a size wider
than the bus or crosses a 4 KiB boundary. An error read needs one credit and issues one
beat without a share read (the slot carries a filler). That beat reaches the R buffer at
the constant latency as SLVERR with zero data. The R output repeats it for every beat of
the burst as RREADY allows, with RLAST on the last. ARREADY stays low from the
acceptance of an error burst until its last beat has left, so a 256-beat error burst
cannot hang the AR channel. An error write consumes its W beats, writes nothing and is
answered with SLVERR in order.

Write path
----------

Up to four write bursts can be accepted and not yet answered. W beats are taken for the
oldest burst whose data is not complete. The beat address follows the INCR rule, and the
strobe is masked with the byte lanes of the beat. Beats of one burst that fall in the
same word are merged in a merge register. The register is closed by the last beat of the
burst or by a beat for another word, and then goes to the word table.

The word table has eight entries. A merged word with no strobe bit set is dropped. A word
with all eight strobe bits set is encoded at once (``ldr_enc`` with ``channel_id_i``) and
waits in the table for the write queue. Any other word takes an RMW: its table index
enters the RMW read queue, the read front end issues the exchange read, and the decoded
word comes back 29 slots later. The new bytes are merged over it, the result is encoded
and the entry waits for the write queue. If the RMW read is uncorrectable, the entry is
dropped, the word is left unchanged and the burst is answered with SLVERR.

Pushes use ``shreq.wr_valid`` with ``wr_ready`` backpressure and ``wr_writeback`` low.
When several entries wait, the lowest index goes first.

Ordering
~~~~~~~~

A merged word enters the table only when no table entry holds the same word, full or
partial, pending RMW or waiting to be pushed. The table therefore holds at most one entry
per word, and the writes to one word enter the write queue in AXI order. An RMW read is
issued only after the previous write to its word has been pushed, so it sees that write.
RMWs to different words overlap. The checker asserts that no two valid entries hold the
same word.

A burst is answered once its last word has left the merge register and none of its words
is still in the table. B responses leave in AW order. A read accepted after a B has been
sent sees the whole burst, because every word was pushed before the B and the write queue
forwards queued data to later reads. A read that overlaps an RMW in flight returns the old
value of that word. Exclusive accesses are treated as normal accesses and answered OKAY.

Reset and start
---------------

Every control register is reset synchronously by ``rst_ni``. ARREADY, AWREADY, WREADY,
RVALID, BVALID and the share requests are low while ``rst_ni`` is low, and the ready
signals are also low while ``tbase.started`` is low.

Restart flush
-------------

``flush_i`` is the restart event. It is high for one active cycle, in slot 0 of the
frame after the restart edge, and ``tbase.started`` is low from that slot on. The
cluster is in reset from the same slot, so the unit may drop RVALID and BVALID without
a handshake. In the flush cycle ARREADY, AWREADY, WREADY, RVALID, BVALID and both share
requests are low, and at its end the unit is left as follows.

.. list-table::
   :header-rows: 1

   * - state
     - after the flush
   * - R buffer, read burst list, credits, open burst, error-burst flag, beat counter
     - empty, all 48 credits free
   * - result ring
     - read and error beats forgotten, so their results are never written to the R
       buffer; RMW reads kept
   * - AW, W and B pointers, BVALID
     - reset, so every B response of an accepted burst is discarded and the rest of a
       partly received burst is never accepted
   * - RMW read queue
     - empty, and the RMWs in it, whose exchange read was not issued, are dropped
   * - word table
     - RMWs whose exchange read is in flight or done are kept, merge and are pushed as
       usual; full words of the partly received burst are dropped; full words of
       completely received bursts are kept and pushed
   * - merge register
     - dropped unless it holds the closed last word of a complete burst, which goes on
       to the word table

The partly received burst is the oldest accepted burst that has taken some but not all
of its W beats. Words that are kept are pushed within a few slots, long before the
clusters start again, and they count for no B response. The first AR or AW after
``tbase.started`` rises again is taken in its first processor slot and answered exactly
as after a reset (31 slots to the first beat, B in AW order from the new burst on).

Verification
------------

The bound checker ``ldr_axi_chk`` holds a latency monitor. It ages every accepted burst
in active cycles and requires that, while the oldest unfinished burst has sent no beat,
RVALID is low before the burst is 31 slots old and high from then on. With RREADY high
this is exactly the constant latency. It also checks R and B stability until the
handshake, credit accounting (reserved credits equal buffered beats plus beats in the
ring plus beats still to issue), RLAST placement, the single-entry-per-word rule of the
word table, that share reads are issued only in processor slots, that results come from
the recorded slot, and quiet ports in reset and before start. At a flush the monitor and
its shadow counts start again from empty. ``a_flush_quiet`` requires every handshake and
request to be low in the flush cycle, and ``a_flush_clean`` requires, in the next active
cycle, no credits in use, an empty R buffer, burst list, ring count and RMW queue, no
open burst, the write pointers at zero, no write burst half received and BVALID low.

The checker also keeps the plain form of the AR gate, with the credit need compared
against the free credits and the 4 KiB rule as an add and compare. ``a_arready``
requires ARREADY to equal it in every cycle, in reset too, for whatever payload is on
the AR channel. ``a_burst_rule`` requires the package rule to equal the plain form for the
AR and the AW payload.

The testbench (``dv/axi/ldr_axi_tb.sv``) models the schedule of a 512-cycle frame with
marker, command-phase, scrub and random rebuild slots, 0 to 2 slack cycles per frame and,
in some tests, random stall cycles. It answers every share read 29 active cycles later
from a word-level memory model with correct, corrected and uncorrectable status, drives
filler results of every kind in the other slots, and updates the memory from the pushed
shares. Each pushed share is compared with the share of the expected word taken from the
galois encode table (``dv/tests/cases/rs_enc_table.hex``). Each R beat must match a value
the word held between the AR handshake and the beat. The first beat of every burst must
appear 31 slots after its AR, or in the slot after the older beats have left. The seed
also selects the channel number (seed modulo 4), so the four runs of ``axi_random``
cover the data and the parity channels.

.. list-table:: Tests and proofs
   :header-rows: 1

   * - name
     - what it covers
     - status
   * - ``axi_order``
     - partial then full, full then partial and partial then partial writes to one word,
       with equal and different IDs, a three-write chain, narrow bursts merged into full
       and partial words, and the same with a slow write queue
     - passes
   * - ``axi_long``
     - ARLEN 63 and 255, WRAP, FIXED, 4 KiB crossings and an oversized transfer, for reads
       and writes, each followed by a normal read that must take exactly 31 slots
     - passes
   * - ``axi_uncorr``
     - uncorrectable words in and across bursts, failing RMWs alone and next to a full word
       in one burst, healing by a full write
     - passes
   * - ``axi_reset``
     - four resets in random traffic, an access in the first cycle after reset, and
       requests held while the clusters have not started
     - passes
   * - ``axi_flush``
     - a flush in mid read burst with RREADY mostly low and more bursts queued, in mid
       write burst after half of the beats with the write queue held, and with an RMW
       read in flight; each is followed by a read and a write held during the restart and
       taken in the first cycle after ``tbase.started`` rises. It checks that no R beat
       or B response of an old request appears, that no word of the half-received burst
       is pushed, and that the RMW in flight is written
     - passes
   * - ``axi_credit``
     - with RREADY low, 47 credits taken and a single beat taking the last one, an error
       burst refused until a beat leaves, and a 16-beat burst refused while 8 credits are
       free
     - passes
   * - ``axi_rule``
     - every combination of ``ARADDR[11:0]``, ARLEN, ARSIZE and ARBURST (2^25) through the
       package burst rule, against the testbench model
     - passes
   * - ``axi_random`` (seeds 1 to 4)
     - random reads and writes of every size with random strobes on 48 words, error bursts,
       R, B and write-queue backpressure, stall cycles
     - passes
   * - ``formal-axi``
     - bounded proof, depth 35 from reset (abc bmc3), of ``a_latency``, ``a_credit``,
       ``a_rlast``, ``a_slot``, ``a_result_match``, ``a_arready`` and ``a_burst_rule``
     - passes
   * - ``prove`` task of the same file
     - the same properties unbounded (abc pdr)
     - not closed, see below

The proof harness (``dv/axi/ldr_axi_fv.sv``) ties ``flush_i`` low, so the flush is
covered in simulation only. It leaves free the AR requests, the slot kinds,
the active cycles, ``tbase.started``, RREADY and the decode status. It answers every share
read with a result exactly 29 active cycles later. The request kind of a slot equals the AR
kind of the slot before it, as in the schedule. The RMW request queue, as seen by the read
front end, is a cut point with free values, which covers any write traffic. The
write-side properties are left to simulation, and RDATA is left out of the
stability check, so the data arrays fall outside the cone of influence.

The bound is 35 steps from reset. It checks the no-early-beat half of the latency
property for every burst accepted within the bound, and the on-time half only for
bursts accepted in the first three slots after reset. The run takes about one minute.
Each further step costs several times the previous one, so we did not go deeper. The
proof does fail, as it should, when RVALID is delayed by one slot or when RMW reads are
given priority over an open burst. ARADDR[11:0], ARLEN, ARSIZE and ARBURST are free in
every step, so ``a_arready`` covers every payload in every state reached within the
bound, and it fails when a credit bit is computed one credit short. The unbounded ``prove`` task (abc pdr) ran for about
six minutes without converging and was stopped. Constant latency over long runs
therefore rests on the simulation measurement of every first beat and on the
``a_latency`` assertion, which is active in every test.

Limitations
-----------

* A word of the flushed traffic that is still waiting for ``wr_ready`` keeps the B tag
  of its old burst. If the clusters started again before it is pushed, it would hold
  back the B response of a new burst with the same tag. The restart hold of 18 frames
  makes this impossible in the chip.
* WLAST ends a write burst. A W channel whose WLAST disagrees with AWLEN is not
  detected.
* A merged word with no strobe bit set is dropped, so it costs no slot and no write.
* ARREADY depends combinationally on ``ARADDR[11:0]``, ``ARLEN``, ``ARSIZE`` and
  ``ARBURST``. This path takes most of the 417 ps that the block budget leaves to it.
* Eight RMWs can be in flight, so a stream of partial writes reaches about eight words
  per 31 slots. Full-word writes are limited only by the write queue.
