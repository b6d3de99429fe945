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
* At least 16 credits of the R buffer are free, whatever the burst needs.
* No error burst is still sending beats.

An accepted burst reserves the credits it needs, one per beat or one for an error burst.

The accepted burst becomes the open burst. In every active cycle whose
``sched.req_kind`` is ``SlotProc``, the open burst issues its next beat with
``shreq.rd_valid`` and the word address (byte address bits 21..3). When no burst is open,
the oldest waiting RMW read takes the slot. The first beat of a burst therefore issues in
``A+1``, and later beats take the following processor slots. A burst that meets scrub,
command-phase or rebuild slots simply shows gaps on R. A narrow beat (ARSIZE below 3)
reads the word that holds its address, so every beat costs one slot.

Each active cycle writes one entry of a 30-entry ring with the kind of the beat issued in
that cycle (none, read, error or RMW), its RMW index and ``sched.req_slot``. The same
entry is read back 30 active cycles later, which is when ``res`` carries the decoded
word of that slot. A read or RMW result is accepted only if ``res.valid`` is set,
``res.kind`` is ``SlotProc`` and ``res.tx_slot`` equals the recorded slot. Otherwise it
is treated as uncorrectable. The checker asserts that this never happens.

A read result is written into the R buffer in ``A+31`` and RVALID rises in ``A+32``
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
     - 30 slots
   * - AR handshake to first RVALID
     - 32 slots
   * - R buffer
     - 48 beats (``RbufBeats``)
   * - outstanding read bursts
     - 8
   * - longest legal burst
     - 16 beats

ARREADY timing
~~~~~~~~~~~~~~

The block budget gives an input-to-output path only 20% of the clock period, which a
payload-dependent ARREADY could not keep after placement. ARREADY is therefore taken
from flops only:

* ``room_q`` holds the burst count, credit and error-burst conditions, and
  ``clear_q`` and ``clear_issue_q`` the queue condition for the two cases of the next
  slot (no issue, or an issue). All three are computed from the next state of the
  unit in the cycle before, so they are exact and not a cycle late. The RMW queue
  count of the next cycle comes from the write front end for this.
* The credit test asks for room for 16 beats whatever the request, so neither ARLEN
  nor the error rule reaches ARREADY. They still set the credits that the burst
  reserves, on the path into ``credit_used_q`` and ``room_q``.
* ARREADY is the AND of these flops with ``rst_ni``, ``tbase.active``,
  ``tbase.started``, ``sched.ar_kind``, the flush and a select by ``sched.req_kind``
  between the two queue flops. Every one of these is a flop output of the time base,
  the schedule or the fault policy (the flush is the frame-edge flop ANDed with the
  restart flag).

With RREADY high, a beat leaves the R buffer ``ReadLatency - 1`` slots after it is
issued, and the last beat of the previous burst is issued at the latest in the slot of
the next AR handshake. At most 32 credits are therefore in use when a burst is
accepted, which leaves exactly the 16 that the test asks for. The R buffer must hold at
least ``ReadLatency`` + 16 beats, which elaboration checks, and 48 meets this with no beat
to spare. The conservative test only
holds back AR handshakes while RREADY is stalling, where the exact test would have
accepted a short burst.

AWREADY and WREADY depend on no AXI input either. ``lint-axi`` checks all three
structurally: a Yosys script (``dv/axi/ldr_axi_paths.ys``) takes the combinational
fan-in of the three ready outputs up to the flops and fails if it holds any AXI input
port.

Error bursts
~~~~~~~~~~~~

A burst is an error burst when it is not INCR, has more than 16 beats, has a size wider
than the bus or crosses a 4 KiB boundary. An error read reserves one credit and issues one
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
word comes back 30 slots later. The new bytes are merged over it, the result is encoded
and the entry waits for the write queue. If the RMW read is uncorrectable, the entry is
dropped, the word is left unchanged and the burst is answered with SLVERR.

Pushes use ``shreq.wr_valid`` with ``wr_ready`` backpressure and ``wr_writeback`` low.
When several entries wait, the lowest index goes first. A push that is refused stays on
the port with the same address and share until the write queue takes it, as the share
array requires. The refused entry is therefore kept selected even when a lower entry
becomes ready meanwhile, and ``wr_valid`` stays high through inactive cycles. The push
itself is counted only in an active cycle.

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

Processing groups
-----------------

With ``Groups`` above 1 the top holds one ``ldr_axi`` per group, each with its own share
request interface, and the group arbiter (``ldr_arb``) joins them on the processor port.
The unit itself does not change its rules. It sees the slot schedule through the
arbiter, which shows a slot that another group holds as a marker slot, so its AR gate
and slot issue stay those of release 1.0. Through ``ldr_slot_if`` it reports to the
arbiter:

* ``ar_wait``: ARVALID high and not taken, with room for a burst in the next cycle
  (the next value of the credit, burst-count and error-burst test);
* ``ar_fire``, ``open``, ``open_next`` and ``last_next`` of the burst being issued;
* ``rmw_next``, the word of the oldest waiting RMW read (``rmw_addr``) and the word of
  the RMW read behind it (``rmw_addr_next``), each taken from the merge stage when no
  such read waits. The oldest read of the next cycle is ``rmw_addr_next`` if the oldest
  read starts in this cycle and ``rmw_addr`` otherwise, which ``a_rmw_ask`` checks.
  ``rmw_next`` is also selected by the start of the read, so that ``rmw_hold`` reaches it
  through a select only;
* the word of every table entry, and ``word_flight`` for the entries whose RMW read is
  issued (``word_read_q``, set at the read and cleared when the entry is taken again).

The arbiter returns ``push_blocked``, one bit per table entry, and ``rmw_hold``. A
blocked entry is not chosen for a push, but a push already presented and refused stays
selected, as before. ``rmw_hold`` stops the oldest RMW read from issuing in the slot,
which leaves the slot free, and it does not enter the AR gate. With one group both are
zero and the schedule is passed through unchanged, so the unit behaves exactly as
release 1.0.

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
as after a reset (32 slots to the first beat, B in AW order from the new burst on).

Verification
------------

The bound checker ``ldr_axi_chk`` holds a latency monitor. It ages every accepted burst
in active cycles and requires that, while the oldest unfinished burst has sent no beat,
RVALID is low before the burst is 32 slots old and high from then on (``a_latency``).
This alone would still pass a first beat that older beats held back. The monitor
therefore also keeps ``r_clean_q``, which is set whenever no burst is outstanding and
cleared by a cycle with RVALID high and RREADY low. While it is set, the oldest burst
must never wait for its first beat past 32 slots (``a_on_time``, and the same rule as
an implication in ``a_constant_latency``). Together they say that every burst accepted
while R has not stalled since the read path was last empty has its first RVALID exactly
32 slots after its AR handshake. The checker is bound in every unit and top-level test.

It also checks R and B stability until the handshake, a refused share write held
unchanged in every following cycle until it is taken (``a_push_hold``), credit
accounting (reserved credits equal buffered beats plus beats in the ring plus beats
still to issue), RLAST
placement, the single-entry-per-word rule of the word table, that share reads are issued only in processor slots, that results come from
the recorded slot, and quiet ports in reset and before start. At a flush the monitor and
its shadow counts start again from empty. ``a_flush_quiet`` requires every handshake and
request to be low in the flush cycle, and ``a_flush_clean`` requires, in the next active
cycle, no credits in use, an empty R buffer, burst list, ring count and RMW queue, no
open burst, the write pointers at zero, no write burst half received and BVALID low.

The checker also keeps the plain form of the AR gate, computed from the state of the
same cycle with the conditions listed under the read path. ``a_arready`` requires
ARREADY to equal it in every cycle, in reset too, so the registered lookahead is never
a cycle late or early. ``a_burst_rule`` requires the package rule to equal a plain form
with the 4 KiB check as an add and compare, for the AR and the AW payload.

A further group of assertions states what the unbounded proof needs as invariants. They
hold in simulation too and are checked there:

* ``a_list``: the design's burst list, beat counter and error-burst flag equal the
  monitor's, only the youngest burst can be an error burst, a legal burst has at most 16
  beats, ages fall from the oldest burst to the youngest, the credits in use equal the
  beats still owed by the outstanding bursts, and the ring holds as many read and error
  beats as the shadow count.
* ``a_lookahead``: the three lookahead flops equal their conditions on the present state,
  and a burst is one slot old exactly while its first beat has not issued, in a slot that
  issues.
* ``a_arrival``: for every burst whose first result has not arrived, the beats owed by
  the older bursts equal the buffered beats plus the ring entries due before that
  result, and the first beat of a burst that is 2 to 31 slots old sits in the ring entry
  written in the slot after its handshake. A burst whose first result has arrived finds
  more beats in the R buffer than the older bursts owe. Results arrive in issue order,
  so this holds under any RREADY.
* ``a_pipe`` (only while ``r_clean_q`` is set): the R buffer holds at most one beat, only
  the oldest burst can be older than 31 slots, and the oldest burst finds its first beat
  buffered when it is 32 slots old.

The testbench (``dv/axi/ldr_axi_tb.sv``) models the schedule of a 512-cycle frame with
marker, command-phase, scrub and random rebuild slots, 0 to 2 slack cycles per frame and,
in some tests, random stall cycles. Between slots the slot kinds show the next slot, as
the schedule flops do. It answers every share read 30 active cycles later
from a word-level memory model with correct, corrected and uncorrectable status, drives
filler results of every kind in the other slots, and updates the memory from the pushed
shares. Each pushed share is compared with the share of the expected word taken from the
galois encode table (``dv/tests/cases/rs_enc_table.hex``). Each R beat must match a value
the word held between the AR handshake and the beat. The first beat of every burst must
appear 32 slots after its AR, or in the slot after the older beats have left. The seed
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
       and writes, each followed by a normal read that must take exactly 32 slots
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
     - with RREADY low, 32 credits taken and a 16-beat burst filling the buffer, an error
       burst refused while fewer than 16 credits are free, and a single beat refused while
       15 are free
     - passes
   * - ``axi_stream``
     - 200 back-to-back 8-beat reads with RREADY high and every slot a processor slot, so
       that each AR handshake finds 32 credits in use. Every active cycle from the first
       beat to the last must carry an R beat, and every first beat must take 32 slots
     - passes, 1,600 beats in 1,600 active cycles
   * - ``axi_rule``
     - every combination of ``ARADDR[11:0]``, ARLEN, ARSIZE and ARBURST (2^25) through the
       package burst rule, against the testbench model
     - passes
   * - ``axi_wr_backpressure``
     - 300 full and partial writes to 64 words with ``wr_ready`` high in 10% of the cycles
       and stall cycles, so several words wait and RMW results turn ready while a push is
       refused. The testbench requires every refused push to come back unchanged in the
       next cycle, and the run fails unless 100 pushes were refused with other words
       waiting
     - passes
   * - ``axi_random`` (seeds 1 to 4)
     - random reads and writes of every size with random strobes on 48 words, error bursts,
       R, B and write-queue backpressure, stall cycles
     - passes
   * - ``formal-axi`` (task ``latency``)
     - unbounded proof by one-step induction (smtbmc with bitwuzla) at the harness sizes
       below, with RREADY and the flush free, of ``a_latency``, ``a_on_time``,
       ``a_arrival``, ``a_pipe``, ``a_list``, ``a_lookahead``, ``a_credit``, ``a_rlast``,
       ``a_slot``, ``a_result_match``, ``a_arready``, ``a_burst_rule``,
       ``a_flush_quiet`` and the harness's ``a_due``
     - passes, 4 s
   * - ``formal-axi`` (task ``turnover``)
     - cover at the harness sizes: the R buffer fills under backpressure and its write
       pointer laps, then a flush, then a new read with its first beat on R
     - reached at step 23, 2 s
   * - ``formal-axi-prove`` (task ``lemmas``)
     - unbounded proof by one-step induction of ``a_list``, ``a_lookahead``, ``a_credit``,
       ``a_rlast``, ``a_arready`` and ``a_due`` at the package sizes, with RREADY and the
       flush free
     - passes, 4 minutes
   * - ``formal-axi-full`` (task ``rules``)
     - bounded proof, depth 36 from reset (abc bmc3), of the ``latency`` task's properties
       other than the invariants ``a_arrival``, ``a_pipe``, ``a_list`` and
       ``a_lookahead``, at the package sizes
     - passes, 12 minutes (10 minutes of process time on a loaded machine)

The proof harness (``dv/axi/ldr_axi_fv.sv``) leaves free the AR requests, the slot
kinds, the active cycles, ``tbase.started``, the flush, RREADY and the decode status. It
answers every share read with a result exactly ``ResultDelay`` active cycles later. The
request kind of a slot equals the AR kind of the slot before it, as in the schedule. RMW
pushes into the RMW queue are a cut point with free values, which covers any write
traffic as the read front end sees it. RDATA is left out of the stability check, so the
data arrays fall outside the cone of influence, and the proofs are about timing, not
data. The write-side properties are left to simulation. The harness asserts one
property of its own, ``a_due``: every read or RMW entry of the result ring has its
result in the harness delay line, which the induction cannot infer from the ring.

``ldr_axi`` and ``ldr_axi_rd`` take the R buffer size, the number of outstanding bursts,
the longest legal burst and the result delay as parameters, whose defaults are the
package values. Only the harness changes them, and the CI tasks run at these sizes:

.. list-table:: Proof sizes
   :header-rows: 1

   * - quantity
     - package
     - harness
   * - R buffer (``RbufBeats``)
     - 48 beats
     - 9 beats
   * - outstanding bursts (``BurstSlots``)
     - 8
     - 4
   * - longest legal burst (``MaxBurstBeats``)
     - 16 beats
     - 4 beats
   * - request to result (``ResultDelay``)
     - 30 slots
     - 3 slots
   * - AR handshake to first RVALID (``ReadLatency``)
     - 32 slots
     - 5 slots

The harness sizes run the same RTL through the same paths, for these reasons:

* Every width and wrap follows the parameters, and no generate branch depends on them.
  The R buffer and the ring are not a power of two at either size, so their pointers
  wrap by compare. The burst list is a power of two at both sizes and wraps by overflow.
* The R buffer keeps the full-size relation ``RbufBeats = ReadLatency + MaxBurstBeats``
  (48 = 32 + 16, 9 = 5 + 4), the smallest buffer the credit rule allows. With RREADY high
  no burst is held back by credits, and under backpressure the buffer fills to the last
  credit as at full size.
* At both sizes fewer bursts may be outstanding than there are slots in ``ReadLatency``,
  so the burst limit holds back a stream of short bursts.
* The package burst rule is not changed. Bursts of 5 to 16 beats, which it accepts, are
  left out by an assumption on ARLEN, and longer bursts still take the error path. The
  rule itself is checked at full size by ``a_burst_rule`` in the ``rules`` task and by
  ``axi_rule`` over every input.

At these sizes the whole property set is inductive in one step, so it holds at any
depth, through any number of R-buffer turnovers, flushes and stalls. The ``turnover``
cover shows that the harness reaches such a turnover. Once the latency properties hold,
every burst accepted while R has not stalled since the read path was last empty has its
first RVALID exactly ``ReadLatency`` slots after its AR handshake, and the first beat of
a burst held back by older beats appears in the slot after they have left. Inactive
cycles are pure stutter steps, so a longer induction would gain nothing, and the
invariants are written to be inductive in one step. A fault that breaks an invariant
shows up as a failed induction step rather than as a trace. A result ring that wraps one
entry early and a credit test one beat too loose were both caught this way, and by a
bounded run within 6 steps.

At the package sizes the proofs are split. ``formal-axi-prove`` proves the burst list,
credit and lookahead invariants by induction. ``formal-axi-full`` checks the latency
properties to 36 steps, which covers the early half of the
latency property for every burst accepted within the bound and the on-time half for
bursts accepted in the first three slots, but not a turnover of the 48-beat buffer,
which would need about 82 steps. The induction of the latency properties at the package
sizes did not close. With the invariants above and RREADY free it ran for 15 minutes
with bitwuzla without a result and was stopped. Constant latency at full size over long
runs therefore rests on the proof at the harness sizes, on the ``a_on_time``,
``a_arrival`` and ``a_pipe`` assertions in every simulation, and on the measurement of
every first beat in the top-level tests.

Limitations
-----------

* A word of the flushed traffic that is still waiting for ``wr_ready`` keeps the B tag
  of its old burst. If the clusters started again before it is pushed, it would hold
  back the B response of a new burst with the same tag. The restart hold of 18 frames
  makes this impossible in the chip.
* The flush lowers ``wr_valid`` even when the push on the port was refused. This is how
  a word of the partly received burst is dropped, and it is the restart exception to
  the share array's hold rule. The words that are kept stay in the table and are pushed
  after the flush, lowest index first, so the withdrawn word may come back as a new push.
* WLAST ends a write burst. A W channel whose WLAST disagrees with AWLEN is not
  detected.
* A merged word with no strobe bit set is dropped, so it costs no slot and no write.
* Every burst waits for room for 16 beats. Under RREADY backpressure a short burst is
  therefore refused where an exact credit test would have accepted it. With RREADY
  high this never happens.
* Eight RMWs can be in flight, so a stream of partial writes reaches about eight words
  per 32 slots. Full-word writes are limited only by the write queue.
