Ladder-CCDL specification
=========================

Ladder-CCDL is one channel of a four-channel, Byzantine-resilient shared memory and
cross-channel data link. Four identical chips each hold one instance. Each instance
stores one 32-bit share of every 64-bit word, so a write is encoded locally and needs
no exchange. A read sends the local share to the three other channels over
point-to-point links, gathers their shares and decodes a (4,2) code, so one bad channel
is masked on the fly and at a constant latency. Every channel runs the same request
stream on the same frame cycle, so the four see identical requests without exchanging
them.

The (4,2) fault-masking code, the exchange classes, the median-edge frame clock, the
block scrub and reintegration without realignment follow *A Fault-Tolerant Shared
Memory System Architecture for a Byzantine Resilient Computer* (B. P. Butler, MIT,
1989), sections 3.3, 4.1 and 4.2. Its bus, sizes and timings are not used.

The ports, their timing and the outcome of colliding requests are specified in
:doc:`interface`. The units are described in the pages under ``doc/units``.

.. toctree::
   :maxdepth: 1

   interface
   design_review
   models
   units/codec
   units/share
   units/axi
   units/arb
   units/link
   units/xsched
   units/frame
   units/scx
   units/fault
   units/scrub
   units/regs
   test_plan

Channels and links
------------------

Channels are numbered 0 to 3 by the strap ``channel_id_i``. Link ``l`` of channel
``k`` connects to channel ``(k + 1 + l) mod 4``: link 0 goes to the next channel,
link 1 to the opposite one and link 2 to the previous one. Channel ``k`` is therefore
seen on link 2 of channel ``k+1`` and on link 1 of channel ``k+2``. The channel on
link ``l`` of channel ``k`` is ``(k + 1 + l) mod 4``, and a channel reaches channel
``m`` over link ``(m - k - 1) mod 4``.

Time base
---------

There is one core clock (``clk_i``) and three link receive clocks recovered by the
PHYs, each at the nominal rate within ±100 ppm. Everything except the receive half of
each link runs on the core clock.

A frame is ``FrameCycles`` core cycles nominal (4,096 at full size, at least 512 in
reduced builds). It holds ``FrameCycles - 1`` active cycles, numbered as slots ``0``
to ``FrameCycles - 2``, followed by 0, 1 or 2 slack cycles chosen by the frame clock
(1 nominally). ``cluster_ce_o`` is high exactly on active cycles, so the cluster sees
``FrameCycles - 1`` cycles in every frame.

Every unit that faces the cluster or follows the slot schedule advances only on
active cycles: the AXI front end, the share pipeline, the release of shares, the
decoder and the delay lines. We call an active cycle a slot, and every latency in
this document is counted in slots. A register of these units holds its value through
slack cycles. Link transmit and receive, the elastic-buffer write side and the frame
clock run on every cycle.

Frame numbers are 16 bits and wrap. A transmit slot is named by the pair (frame
number, slot) of the sender at launch.

The (4,2) code
--------------

Each 64-bit word is four codewords. Codeword ``j`` (0 to 3) is built from bits
``16j+15 .. 16j`` of the word. Its message symbols are ``m0 = bits 16j+7 .. 16j`` and
``m1 = bits 16j+15 .. 16j+8``. The code is the Reed-Solomon code over GF(2^8) with
primitive polynomial x^8 + x^4 + x^3 + x^2 + 1, generator roots alpha and alpha^2
(alpha = 0x02), shortened to length 4 and systematic, so a codeword is
``(m0, m1, p0, p1)`` in that order. It is the code that the ``galois`` package builds
as ``ReedSolomon(255, 253, field=GF(2**8))`` with two-symbol messages. (galois 0.4
refuses ``ReedSolomon(4, 2)`` over GF(2^8), because GF(2^8) has no fourth root of
unity, so the shortened form is used.)

Channel ``k`` stores symbol ``k`` of each codeword. Byte ``j`` of a share (bits
``8j+7 .. 8j``) holds symbol ``k`` of codeword ``j``. Channels 0 and 1 therefore hold
the even and odd data bytes, and channels 2 and 3 hold parity.

The worked vectors below were produced by galois (``dv/scripts/rs_vectors.py``).

.. list-table::
   :header-rows: 1

   * - word
     - share 0
     - share 1
     - share 2
     - share 3
   * - ``0000000000000000``
     - ``00000000``
     - ``00000000``
     - ``00000000``
     - ``00000000``
   * - ``ffffffffffffffff``
     - ``ffffffff``
     - ``ffffffff``
     - ``03030303``
     - ``76767676``
   * - ``0123456789abcdef``
     - ``2367abef``
     - ``014589cd``
     - ``8523d472``
     - ``16509adc``
   * - ``8000000000000001``
     - ``00000001``
     - ``80000000``
     - ``2700001c``
     - ``74000030``

The decoder takes four shares and an erasure mask. Erasures are the excluded
channels plus every remote share whose flit was missing, stale or failed its CRC.

.. list-table::
   :header-rows: 1

   * - erasures
     - behaviour
   * - 0 (random mode)
     - corrects any single bad symbol and names its channel; any other nonzero
       syndrome is flagged uncorrectable
   * - 1 (erasure mode)
     - rebuilds the erased symbol and flags any further error instead of
       miscorrecting it
   * - 2
     - rebuilds both erased symbols from the other two, with no check left
   * - 3 or 4
     - uncorrectable

The syndrome reported for codeword ``j`` is ``{S2, S1}`` with ``S1 = r(alpha)`` and
``S2 = r(alpha^2)``, where received symbol ``k`` is the coefficient of ``x^(3-k)`` in
``r`` and erased symbols are set to zero.

The local share is one of the four inputs with no extra weight, so a channel whose
own SRAM is corrupted corrects itself. A word with any uncorrectable codeword is
returned as zero data with SLVERR.

Link flits
----------

A flit is 40 bits: the payload in bits 39..8 and a CRC in bits 7..0. The CRC is CRC-8
with polynomial x^8 + x^2 + x + 1 (0x07), zero initial value, computed over the payload
as sent from bit 31 down to bit 0, then exclusive-ORed with a coset constant. Control
flits use 0x5A. A data flit uses the constant of its transmit slot modulo 4.

.. list-table::
   :header-rows: 1

   * - flit
     - coset constant
   * - control
     - 0x5A
   * - data, slot mod 4 = 0
     - 0xA5
   * - data, slot mod 4 = 1
     - 0x71
   * - data, slot mod 4 = 2
     - 0x28
   * - data, slot mod 4 = 3
     - 0x90

The code has Hamming distance 4 over the 40 bits. The polynomial has the factor x + 1,
so a single-bit error has a syndrome of odd weight, while every constant has even
weight. A single-bit error therefore never turns a flit of one coset into a flit of
another, neither data into control nor one data slot into another. An all-zero or
all-one line passes no check. ``ldr_pkg::make_flit`` builds a flit from the payload as
sent and, for a data flit, the low two bits of its slot.

Data payloads are scrambled so that the line looks random whatever the shares are. The
share of transmit slot ``s`` is sent exclusive-ORed with the key word ``K(s mod 256)``.
The key words are consecutive 32-bit words of the m-sequence ``b`` with
``b(n+32) = b(n+22) ^ b(n+2) ^ b(n+1) ^ b(n)`` (polynomial x^32 + x^22 + x^2 + x + 1),
whose first 32 bits are the seed ``0x9E3779B9``, most significant bit first. ``K(j)`` is
``b(32j) .. b(32j+31)``, with ``b(32j)`` in payload bit 31, so ``K(0)`` is the seed. The
key restarts at every multiple of 256 slots, where a marker or beacon can frame the
receiver. Because the CRC covers the payload as sent, delineation and the class check
need no key, and the class separation above holds on the line unchanged. The scrambler
is additive, so a line bit error flips exactly one bit of the descrambled share.
Delineation takes a data flit of any of the four data cosets, because a receiver that
has not yet seen a marker does not know the slot.

A control flit's payload is, from bit 31 down: kind (4 bits), frame number (16),
sender state (4) and sub-frame index (8). Marker, slack and beacon flits are not
scrambled. An idle flit carries only its kind, and its other 28 bits are the low bits of
the sender's running key word, which advances by one word for every idle flit and every
active cycle.

.. list-table::
   :header-rows: 1

   * - kind
     - value
     - sent
   * - marker
     - 1
     - at slot 0 of every frame by a running channel
   * - slack
     - 2
     - in every slack cycle
   * - idle
     - 3
     - by a channel with no frame yet, between beacons
   * - beacon
     - 4
     - every 256 cycles by a channel that is not locked, with the sub-frame index

A data flit's slot is its position after the last marker. Slack flits hold no slot.
The marker's own slot 0 is released with no share and no missing-flit report. A channel
that is not locked sends a beacon in place of the flit of every 256th cycle, so those
slots carry no share either.
The PHY delivers 40-bit words with an unknown but fixed bit rotation, and the receiver
finds the flit boundary by CRC delineation.

A framed receiver accepts a data flit only with the coset of the slot that the flit
takes. A PHY that sends a flit twice or skips one, with a good CRC, moves every later
flit of the frame by one slot, and each of them fails this check. The receiver stays
aligned, but it treats each such flit as a failed flit, so the slot is an erasure and
the link reports a CRC error. The slip lasts until the next marker or beacon restarts
the slot count. A slip therefore costs the rest of the frame on that link and never
delivers one slot's share as another's. For a slip that starts at transmit slot ``t``
of a frame, with ``F = FrameCycles - 2`` its last slot:

.. list-table::
   :header-rows: 1

   * - PHY fault
     - erased slots
     - CRC errors
     - missing flits
   * - flit of slot ``t`` sent twice
     - ``t+1`` to ``F``
     - ``F - t + 1``
     - 0
   * - flit of slot ``t`` skipped
     - ``t`` to ``F``
     - ``F - t``
     - 1 (slot ``F``)

After a repeat the sender's last data flit lands in the frame tail and fails there too,
which gives the extra CRC error. After a skip the last slot is never written and is
released as missing. The errors count towards accusation like any other link error. A
net slip by a multiple of four flits is not detected.

A corrupted control flit costs only that flit. After the last slot of a frame only slack
and the marker can follow, so the receiver keeps counting through a single failed flit
there. When data follows, the failed flit was the marker, and the frame is based on its
position. Such an inferred marker gives no arrival to the frame clock. After every core
reset the transmitter sends at least ``LossFlits`` (4) zero flits, so every peer loses
alignment whatever the length of the reset.

Frame schedule
--------------

The schedule is a pure function of the transmit slot number and of the agreed settings,
identical in every channel. The type of a slot names what
its flit carries.

.. list-table::
   :header-rows: 1

   * - kind
     - transmit slots
     - payload
   * - marker
     - 0
     - control flit
   * - command round 1
     - 1 to 10
     - this channel's single-source record
   * - command round 2
     - 34 to 53
     - relays of the other sources' records
   * - scrub
     - 16 blocks of 4 slots, block ``b`` at ``S - 8 + b * S`` with ``S = FrameCycles / 16``
     - share of the scrubbed word
   * - rebuild
     - none, or a programmed rate while a rebuild runs
     - share of the rebuilt word
   * - processor
     - every other slot
     - share of a processor read beat or RMW read, or a filler

Scrub slots are reserved whether or not the scrubber runs. Command-phase positions are
fixed parameters. A schedule setting written in frame ``n`` takes effect at the start
of frame ``n + 2``. With the defaults a full-size frame offers 4,095 - 1 - 30 - 64 =
4,000 processor slots, 97.7% of active cycles.

Read pipeline
-------------

Times are slots after the AR handshake (slot ``A``). The transmit slot of the first
beat is ``n = A + 5``, modulo the frame's slot count.

.. list-table::
   :header-rows: 1

   * - slot
     - step
     - interface
   * - A
     - AR handshake; accepted only when transmit slot ``A + 5`` is a free processor slot
     - ``sched.ar_kind``
   * - A+1
     - share read request, while ``sched.req_kind`` is the requester's kind
     - ``shreq.rd_*``
   * - A+2 .. A+4
     - bank decode, write-queue lookup, macro read, bank mux and forward
     -
   * - A+5
     - local share presented, payload chosen, local share enters the delay line
     - ``share_rd``, ``xtx``
   * - A+6
     - flit on ``tx_data_o``
     -
   * - A+6 .. A+27
     - PHY (12 cycles), receive alignment and CRC, elastic-buffer write, written count
       through the synchronizer, frame skew of up to 5 cycles at the frame edge plus up to
       0.82 cycles of drift (section Frame skew bound)
     -
   * - A+28
     - release request for transmit slot ``n`` (``n + 23``, D = 23)
     - ``xrx.rd_*``
   * - A+29
     - released data and erasure mask
     - ``xrx.rd_data``, ``dec``
   * - A+29 .. A+31
     - decoder, three logic stages with registers after the first two
     - ``res`` valid in A+31
   * - A+32
     - R buffer output, RVALID (``ReadLatency`` = 32)
     -

Later beats take the next processor slots in order. A register in this pipeline
advances only in slots, so a slack cycle between two stages changes no count.

The AR handshake in slot ``A`` also requires that no earlier beat or RMW read still waits
for a processor slot in ``A+1``, that fewer than 8 bursts are outstanding, that no error
burst is still sending beats and that the R buffer has room for 16 beats. The last
condition does not depend on the request, so ARREADY is registered one slot ahead from
the next state of the AXI front end and no AXI input reaches it. The burst then reserves
only the credits it needs (one per beat, one for an error burst). With RREADY high at
most 32 credits are in use at a handshake, so the 48-beat buffer never holds back a read.

Ordering and hazards
--------------------

Each channel applies the same operations on the same slots, so every rule below holds
identically in every fault-free channel. A read returns, for each word, the value that
the write queue and the array hold in its share-request slot (A+1): every write pushed
into the write queue in an earlier slot is seen, and a write pushed in the same slot
is not. The outcomes seen at the ports are listed in :doc:`interface`.

Scrub and rebuild write back the share of every word they read and correct. A
write-back is dropped if any processor write to the same word was pushed into the
write queue in the read's request slot or any later slot, up to and including the
write-back's own push slot. The requester returns the share stamp
(``shreq.rd_stamp``) of its read with the write-back, and the share array compares it
with the stamps of processor writes still in its window. A scrub or rebuild read that
is uncorrectable writes nothing back, so a flagged word stays flagged until software
rewrites it.

The write-path model (:doc:`models`) fixed these further rules:

* Every written word, full or partial, is compared with the RMWs in flight as they
  stood at the start of its slot. A word that matches is pushed no earlier than the
  slot after that RMW's merge is pushed, or after the RMW retires as uncorrectable.
* An uncorrectable RMW retires without a push. Its word is unchanged and its burst's
  B response is SLVERR.
* B responses leave in AW order, once every word of the burst is pushed or retired.
* Processor slots are shared by read beats and RMW reads in request order, so neither
  can starve the other.

Write-path model of two groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ordering rules of ldr_arb for two processing groups were checked in a second
write-path model (:doc:`models`, section Write path of two processing groups). These
rules are kept: a push waits for another group's RMW in flight on its word, an RMW is
in flight from the slot it is granted until its merged word is queued, an RMW read
start waits while another group's push to its word is presented to the write queue,
and the scrub and rebuild drop window starts at the write-queue lookup. Removing any of
them brings back a lost write or a hang. We had to fix these further rules:

* A full word that matches another group's RMW in flight waits in its group's front end
  and does not take the group's queue port. A word presented to the write queue is then
  held only by refusals, so the group's own merges behind it never wait for another
  group.
  With the check at the port, two groups that each write one word in full and the
  other in part hang even with an idle write queue.
* An RMW read start waits for every RMW in flight on its word, of any group, and for
  every push to its word presented by any group, its own included. The wait lasts up to
  and including the slot in which that push is queued.
* A push and an RMW read start see the RMW table as it stands at the start of their
  slot. At most one RMW read starts in a slot, chosen by the rotation.
* A group's front end hands on one word a slot, and a merged word takes the group's
  queue port ahead of the next full word. An uncorrectable RMW retires without the port.
* A restart clears every group's front end, queue port and RMWs at one edge. Exchange
  reads of the cleared RMWs are discarded.

The model leaves out AXI reads, bursts of more than one word, B responses, the queue
depth (refusal is free in every slot), three groups and an exchange latency beyond 3
slots. It checks a hang as reachability, so a queue that refuses forever or a rotation
that starves a group is not caught by it. It also decides a slot grant in the slot that
uses it. Where the RTL registers a grant ahead of its slot, the RMW must count as in
flight from the cycle in which the grant is decided, and the wait for a presented push
must be taken in that same cycle.

Processing groups
-----------------

A channel serves ``Groups`` processing groups (1 to 3, a parameter of ``ldr_top``). A
group is one lockstep core cluster in every channel, so in fault-free channels its
requests are identical on identical cluster cycles. Arbitration uses only the groups'
requests and the state they leave in the channel, and needs no exchange. Group ``g``
has its own AXI4 target on slice ``g`` of every ``s_axi_*`` port and its own AXI front
end: AR gating, R buffer and credits, burst and ID order, write merge, RMW table and B
order. The APB port, the streams, the interrupts, ``cluster_ce_o`` and
``cluster_rst_o`` serve every group. With ``Groups`` = 1 the ports are those of
release 1.0, and the read latency is 32 cycles where release 1.0 had 31.

Read slots
~~~~~~~~~~

At most one read burst is issuing in the channel. A processor slot goes to the next beat
of that burst, and when no burst is issuing, to the oldest waiting RMW read of the
group that owns the turn. The owner is a register, group 0 after reset and after a
restart. A group asks for the turn in a slot when its ARVALID is high and not taken and
its front end will have room for a burst in the next slot (fewer than 8 bursts
outstanding, 16 credits free and no error burst sending beats), or when an RMW read of
its own will be the oldest waiting one in the next slot and no hazard below, taken from
the pushes presented and RMWs in flight in this slot, holds that read. An RMW read that a
hazard holds leaves the slot free. At the end of every active cycle:

* the owner keeps the turn while it asks, until a burst of its own has been accepted in
  this turn;
* otherwise the turn passes to the first group that asks, in the order owner + 1,
  owner + 2, and so on modulo ``Groups``;
* if no other group asks, the owner keeps the turn.

ARREADY of group ``g`` in slot ``A`` needs every release 1.0 condition of its own (see
`Read pipeline`_), and further that ``g`` owns the turn in ``A`` and that transmit slot
``A + 5`` is free of the other groups. That holds when no other group has a burst open
in ``A``, or when another group's burst issues its last beat in ``A`` and ``g`` has no
RMW read waiting. The turn and both conditions are registered in slot ``A - 1`` from the
groups' state and held requests (ARVALID stays high until the handshake), so no AXI
input reaches any ARREADY and no slot is left free between bursts of different groups.

The read latency stays 32 slots from each group's AR handshake for every fault case.
Contention shows only as ARREADY low. A group that keeps asking from slot ``S`` owns the
turn after at most ``Groups - 1`` turns of other groups, and a turn holds at most one
burst start and the owner's RMW reads. Its burst is therefore accepted after the burst
issuing in ``S``, at most ``Groups - 1`` further bursts of up to 16 beats, the RMW reads
of those turns and its own RMW reads.

Write pushes
~~~~~~~~~~~~

One processor push per slot enters the share write queue. The push is taken round robin
over the groups that present one, in the order ``p + 1``, ``p + 2`` and so on modulo
``Groups``, where ``p`` is the group that pushed last (0 after reset and after a
restart). A push that is not taken, because another group was chosen or the write queue
was full, is presented again unchanged by its group. A push refused by the write queue
keeps its group chosen until it is taken. Only a restart withdraws a presented push.

Cross-group hazards
~~~~~~~~~~~~~~~~~~~

An RMW is in flight from the slot its exchange read is requested from the share array
until its merged word is pushed or it retires as uncorrectable. Its write-queue lookup
is in the slot after the request, so it sees every push of an earlier slot. Three
rules order the writes of different groups to one word:

* A group does not present a table word for push while another group has an RMW in
  flight on that word. The group presents the lowest ready table entry that is not held
  back.
* An RMW read is not requested while another group presents a push to its word that has
  not been taken.
* An RMW read is not requested while another group has an RMW in flight on its word.

At most one RMW per word is therefore in flight over all groups, and a presented push is
never held back afterwards. A push waits only for an RMW already in flight, and an RMW
read only for a push already presented or an RMW already in flight, so no wait can close
a cycle. Two RMWs of different groups on one word read in turn order, and the second
merges onto the first one's pushed word. Every write to one word thus enters the write
queue in one order, the same in every fault-free channel, and no merged word lands on a
later write of another group. The visibility rule is unchanged: a group's B response is
sent once all the burst's words are pushed, and every read accepted after that B, from
any group, sees the write.

The first and third rules are taken from registers loaded in the slot before. They see
an RMW from its first slot in flight and let it go in the slot after its merged word is
pushed, but an RMW that retires as uncorrectable still holds the other groups' pushes
and RMW reads on its word in the slot after it retires.

Results and restart
~~~~~~~~~~~~~~~~~~~

A decoded word goes back to the group whose beat or RMW read used the slot, and the
share request carries that group in ``shreq.rd_group``. A restart flushes every group in
slot 0 of the new frame, as `Restart`_ describes for one. RMW reads still waiting,
including those held back by a hazard, are dropped, and the turn and the push rotation
return to group 0.

Frame-edge updates
------------------

Fault state, committed configuration, agreed settings and the cluster reset change only
at frame edges.
Such a register is loaded in the active cycle of the last slot of a frame and holds its
new value from the next cycle, through the slack cycles and the whole next frame. An
event of the edge (restart, rebuild start, the events reported to the registers) is one
active cycle long, in slot 0 of the new frame. Decisions at an edge use only the agreed
records delivered in the frame that ends there, and state computed from those, so every
fault-free channel makes the same decision at the same edge.

Command phase and source-congruent exchange
-------------------------------------------

Every frame each channel sends a single-source record of ``RecordWords`` (10) payload
words, 320 bits. The record is built in the active cycle of slot 0 and sent unchanged in
round 1. Its layout is ``ldr_pkg::record_t``, word ``w`` being bits ``32w+31 .. 32w``.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0, 1
     - 63..0
     - stream word 0 (``data0``)
   * - 2, 3
     - 127..64
     - stream word 1 (``data1``)
   * - 4
     - 131..128
     - ``valid0``, ``last0``, ``valid1``, ``last1`` from bit 128 up
   * - 4
     - 139..132, 147..140
     - ``keep0``, ``keep1``
   * - 4
     - 155..148
     - ``irq``, the value of ``irq_req_i`` in slot 0
   * - 4
     - 159..156
     - zero
   * - 5
     - 175..160
     - command word (``cmd_word_t``)
   * - 5
     - 183..176
     - command watchdog count (``cmd_wait_t``), in the reserved bits of the command word
   * - 5
     - 191..184
     - sequence tag of the counted word
   * - 6
     - 223..192
     - health word (``health_t``)
   * - 7
     - 255..224
     - report slice ``n mod 16`` of frame ``n``
   * - 8, 9
     - 319..256
     - committed policy settings (``settings_t``), see Agreed policy settings

The default record is all zeros. It stands for a source that sends nothing, is not
locked and has no command.

Round 1 uses transmit slots ``Cmd1First + w`` (1 to 10) and sends word ``w`` of the own
record on all three links. Round 2 uses transmit slots ``Cmd2First + 10i + w`` (34 to
53), so round 1 is released (slot 33) before round 2 starts.
On the link to channel ``m`` it relays word ``w`` of the record that this channel
received in round 1 from relayed source ``i``, where the two relayed sources are the
channels other than ``m`` and this channel, lower number first (``i`` = 0). Every word
is handled on its own: a round-1 word that was lost (CRC error, missing flit, link not
aligned) is relayed and voted as the default record's word, and so is a lost round-2
word.

For each remote source ``s`` a channel holds three copies of each word: the direct copy
from round 1 and the relays from the two channels other than ``s`` and itself. The
agreed word is their bitwise majority. A channel uses its own record for itself. The
four agreed records are delivered on ``agree`` in the active cycle of slot
``CmdDeliverySlot`` (79): the last round-2 flit is released at slot 76, its data is
registered in slot 77 and the vote is registered in slot 78. With one arbitrarily
faulty channel, every fault-free channel delivers the same four records, and the record
of a fault-free source is delivered as sent. Each lost copy is also counted per link
(``agree.lost``). The agreed records and ``irq_agreed_o`` change in the delivery slot
itself. A channel delivers nothing until it has seen a slot 0 since its core reset.

Input and output streams
~~~~~~~~~~~~~~~~~~~~~~~~

The input stream feeds a buffer of ``StreamWordsPerRecord`` (2) words.
``s_axis_tready_o`` is high in an active cycle when the cluster runs and the buffer has
room, and it depends on nothing else. In slot 0 the buffered words, oldest first, move
into the record as words 0 and 1 if the cluster runs and the output FIFO has at least 8
free entries, which is a whole frame's delivery from four sources. Otherwise they stay
in the buffer and the record carries none. A word accepted in slot 0 itself waits for
the next frame.

The output FIFO holds 16 words with their keep, last and source. At the delivery slot
the agreed words are pushed in the order source 0 to 3, word 0 before word 1, skipping
sources that are excluded in the committed mask and words whose valid bit is clear. A
word that finds the FIFO full is dropped and counted in ``drop_count`` of its source
(16 bits, saturating). Pushed words are seen on ``m_axis`` from the next active cycle,
and nothing is pushed while the cluster is held in reset. Because the FIFO level depends only on agreed words and on
``m_axis_tready_i``, which is lockstep-identical, it is the same in every fault-free
channel, and a fault-free source never loses a word. Only a faulty source that ignores
the room rule can cause drops, and those are identical everywhere. ``m_axis_tvalid_o``
is high in an active cycle while the FIFO holds a word and the cluster runs, with the
source channel on ``m_axis_tid_o``. A word leaves on an active cycle with
``m_axis_tready_i`` high.

Interrupts
~~~~~~~~~~

``irq_agreed_o[i]`` is loaded at the delivery slot with the OR, over the sources ``s``
not excluded in the committed mask, of the agreed ``irq[i]`` of ``s`` ANDed with the
enable of source ``s`` and request ``i``, and holds until the next delivery. ``irq_o``
is raised by the interrupt status register, whose bits are set only by agreed events:
the agreed requests at the delivery slot and the fault events at frame edges. Both are
cleared by the restart and held low while the cluster is in reset.

Health word and reports
-----------------------

The health word (record word 6, ``ldr_pkg::health_t``) carries this channel's view of
itself and of the fault state.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3..0
     - ``exclude``
     - the exclusion mask this channel holds
   * - 4
     - ``rebuild_lost``
     - a rebuild write-back was lost in the current or last pass
   * - 7
     - ``erasure``
     - decoder mode, 1 when any channel is excluded
   * - 11..8
     - ``accuse``
     - channels this channel accuses
   * - 12
     - ``locked``
     - the frame clock runs (``tbase.running``), the share array is initialized, and
       both held at the previous frame edge too
   * - 13
     - ``started``
     - the cluster was released at least once since the core reset
   * - 14
     - ``adopted``
     - the channel holds the agreed fault state and votes
   * - 15
     - ``rebuild_active``
     - a rebuild pass runs or awaits its decision
   * - 17..16
     - ``rebuild_target``
     -
   * - 18
     - ``rebuild_error``
     - an uncorrectable word was read, or a rebuild write-back was lost, in the current
       or last pass
   * - 19
     - ``cluster_hold``
     - the cluster is held in reset by a restart or a late join
   * - 27..20
     - ``rebuild_progress``
     - top 8 bits of the rebuild word pointer
   * - 31..28
     - ``wb_lost``
     - nibble ``n mod 4`` of the lost write-back count, in frame ``n``

Bits 6..5 are zero. ``rebuild_error`` and ``rebuild_lost`` in the health word of frame
``n`` are the values seen in the last slot of frame ``n - 1``, so a change of the rebuild
status made in that slot shows one frame later. The report slice (record word 7) of
frame ``n`` is slice ``n mod 16`` of this channel's local counters and captures, so the
whole report travels once every 16 frames. Counters are 16 bits and saturate. Link CRC errors,
missing flits and lost exchange copies are counted only while the channel is adopted,
so the start-up of the links accuses nobody.

.. list-table::
   :header-rows: 1

   * - slice
     - bits 15..0
     - bits 31..16
   * - 0
     - symbol errors named for channel 0
     - for channel 1
   * - 1
     - for channel 2
     - for channel 3
   * - 2
     - CRC errors on link 0
     - on link 1
   * - 3
     - CRC errors on link 2
     - missing flits on link 0
   * - 4
     - missing flits on link 1
     - on link 2
   * - 5
     - lost exchange copies on link 0
     - on link 1
   * - 6
     - lost exchange copies on link 2
     - uncorrectable words
   * - 7, 8
     - first corrected word: address slice, syndrome slice
     -
   * - 9, 10
     - most recent corrected word
     -
   * - 11, 12
     - first uncorrectable word
     -
   * - 13, 14
     - most recent uncorrectable word
     -
   * - 15
     - uncorrectable words in the last rebuild pass
     - completed scrub passes

A word with both corrected and uncorrectable codewords is captured as uncorrectable
only, while its named symbol errors are still counted. Slice 15 counts, in its low half,
the uncorrectable words of rebuild reads since the last pass started, and in its high
half the scrub passes completed, one at the edge of every scrubbed frame ``n`` in which
the low ``WordsLog2 - 6`` bits of ``n >> p`` are all ones. A capture's address slice
has the layout below. Its syndrome slice holds ``{S2, S1}`` of that codeword in bits
15..0 and the valid bit in bit 31.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 18..0
     - word address
   * - 20..19
     - requester (``requester_e``: 0 processor, 1 scrub, 2 rebuild)
   * - 22..21
     - channel named by the decoder, zero for an uncorrectable word
   * - 24..23
     - codeword index
   * - 26..25
     - processing group of a processor read (``rd_group`` of the request), zero for
       scrub and rebuild
   * - 30..27
     - zero
   * - 31
     - valid

The codeword is the lowest-numbered one that was corrected, or uncorrectable. A symbol
error is counted once per word for each channel that one of its codewords names. Every
decoded word counts, whether it was requested by the processor, the scrubber or the
rebuild.

Agreed policy settings
----------------------

Every setting that changes a decision, an accusation, a command count or what is read or
written in a shared slot is agreed data. Each channel sends its committed settings in
record words 8 and 9 of every frame, and every channel decides with the bitwise majority
of the delivered settings. A joiner therefore uses its peers' settings from the edge
after its first delivery, and a change the peers make after the join reaches the joiner at the same
edge. The covered fields and their place in ``ldr_pkg::settings_t`` are listed below.
Record bit ``256 + b`` carries settings bit ``b``, and bits 63..44 are zero.

.. list-table::
   :header-rows: 1

   * - register field
     - ``settings_t`` field
     - bits
     - used by
   * - ``SCRUB.ENABLE``
     - ``scrub_en``
     - 0
     - scrub reads, completed scrub passes
   * - ``SCRUB.PERIOD``
     - ``scrub_period``
     - 2..1
     - scrub reads, completed scrub passes
   * - ``REBUILD_RATE.RATE``
     - ``rebuild_rate``
     - 6..3
     - slot schedule while a pass runs
   * - ``ACCUSE.THRESHOLD``
     - ``accuse_threshold``
     - 22..7
     - accusation by count
   * - ``ACCUSE.WINDOW``
     - ``accuse_window``
     - 26..23
     - accusation windows
   * - ``WATCHDOG.CMD``
     - ``cmd_watchdog``
     - 34..27
     - command execution and expiry
   * - ``WATCHDOG.START``
     - ``start_watchdog``
     - 42..35
     - power-up start
   * - ``FRAME_BAND.NARROW``
     - ``narrow_band``
     - 43
     - locked dead band of the frame clock

The other writable registers are not covered.

* ``LINK_COMP`` holds the delays of this channel's own links, which differ between
  channels by design. It moves only the channel's own frame edge (see Frame skew
  bound).
* ``IRQ_SOURCE_ENABLE`` and ``IRQ_ENABLE`` only filter what reaches this channel's own
  cluster. A joiner's cluster is held in reset until the restart, and the restart returns
  both to their reset values in every channel.
* ``CMD`` is agreed by the command rule itself.

A read of a covered register returns the value written in this channel, not the agreed
value.

Voters
~~~~~~

Channel ``c`` votes in frame ``n`` when its agreed health word of frame ``n`` shows
``started`` and ``adopted`` with ``cluster_hold`` clear. These are the channels that
have run since the last restart or the power-up start.

* A channel released at the power-up start or at the end of a restart hold votes from
  the frame that starts at that edge.
* A late joiner shows ``cluster_hold`` and has ``started`` clear until the restart
  releases it, so its own settings are left out until then. It still computes the
  majority from the same delivered records as its peers.
* During a restart hold every channel shows ``cluster_hold``, so nobody votes.
* A channel that is not locked sends nothing and is delivered as the default record,
  which does not vote.

Bit ``b`` of the agreed settings is one when more voters send one than zero, zero when
more send zero, and the reset value's bit on a tie. The empty set is a tie, so a frame
without voters, or a frame in which a channel saw no delivery, gives the reset values.
Every channel applies the rule to the same delivered records, so every fault-free
channel, a joiner included, holds the same agreed settings.

We rely on the single-fault hypothesis for the majority. A joiner never votes, so at most
one voter is faulty. With four voters three are fault-free, and with three voters two
are, so the fault-free channels outvote the faulty one whenever they sent the same
settings. Software must therefore write the same settings in every channel, in the same
frame. There are only two voters when two channels are not running. If one of those two
is faulty, a bit on which they differ falls back to its reset value, which the faulty
channel cannot choose.

Timing
~~~~~~

A settings write completed in frame ``n`` (the last slot included) is committed at the
edge that ends frame ``n`` and sent in the record of frame ``n + 1``. The vote is taken
at the delivery slot of frame ``n + 1``, and the agreed value is in force from the start
of frame ``n + 2`` in every channel, the same two-edge rule as the schedule. The
accusation counts, scrub reads and slot schedule of frame ``n + 2``, and the decisions
at the edge that ends it, use the new value. A restart returns every agreed setting to
its reset value in its slot-0 cycle, together with the shadow and committed values.

Commands
--------

Software writes a command word (``cmd_word_t``: operation, target channel and an 8-bit
sequence tag) into the command register. The channel then sends it in every record until
it is executed or expires. Let ``E`` be the channels that are not excluded and whose
agreed health word shows ``adopted``. At a frame edge a command word ``w`` with an
operation other than none executes when a strict majority of ``E`` sent ``w`` in the
frame that ends there: at once when every channel of ``E`` sent it, otherwise once the
command watchdog has counted ``cmd_watchdog`` consecutive frames in which the same word
held a strict majority (a setting of 0 or 1 executes at the first such frame).

Every channel sends its command watchdog in its record, in the reserved bits of the
command word (``cmd_wait_t``): the count reached at the last edge and the sequence tag
of the counted word, both zero while no word is counted. A channel that adopts the agreed
state at an edge (see the late join below) takes the watchdog from the same two channels
whose mask it adopts. If their count is not zero and their tag equals the tag of the
majority word of the frame, the joiner counts on from their count, and otherwise the word
counts its first frame. An adopted channel never takes a count from a record. Every
fault-free channel, the joiner included, therefore executes every command at the same
edge, and a faulty channel that shows a late join in its health word changes no count.
Because the joiner knows the counted word only by its tag, software gives
every new command a tag that differs from the one before. Command words are always
compared without their reserved bits.

A local command word that has not executed by the ``cmd_watchdog + 2``-th frame edge
after it was written expires and is reported as failed. A write in the last slot of a
frame counts as written in the next frame, unless the edge executes a restart (see the
restart below), and a new write replaces a busy word. An executed command clears the
matching local command word at the same edge. The command-done event reports only the
local word, executed or expired. Operation values 0 and 6 to 15 never execute and expire
as failed.

.. list-table::
   :header-rows: 1

   * - operation
     - value
     - effect at the executing edge
   * - exclude
     - 1
     - excludes the target, if no channel is excluded
   * - include
     - 2
     - includes the target, if it is excluded and no pass runs
   * - restart
     - 3
     - starts the restart below
   * - reintegrate
     - 4
     - starts a rebuild pass of the target, if it is excluded and no pass runs
   * - clear
     - 5
     - clears the local counters and captures in every channel

A command whose condition does not hold executes with no effect and is reported as
failed. The exclusion event is reported for an exclusion by command or by accusation,
not for the channels left out at the power-up start or by adoption. The inclusion event
is reported for the include command and for a successful rebuild, and the rebuild event
for both outcomes of a pass. At one edge the order is: command, exclusion by accusation, rebuild decision,
cluster reset release.

Start, late join and adoption
-----------------------------

After a core reset a channel is not adopted and keeps its cluster in reset. Once it is
locked and receives agreed records, it looks at the other channels' agreed health words.

* If at least two other channels show ``started`` and ``adopted``, agree on the
  exclusion mask and the command watchdog and show no pass running, the channel adopts
  that mask and watchdog at the next edge and applies the rules of that edge with them.
  It is then a late joiner and holds its cluster in reset (``cluster_hold``) until a
  restart executes. It decides with the agreed settings, which leave its own settings
  out until that restart. A channel does not adopt while a pass runs, because it could not time
  the pass's end.
* If no channel shows ``started``, the power-up start applies. The start watchdog
  counts frame edges from the edge after the agreed health words first show at least
  three channels locked, and clears when they show fewer. With a first showing in frame
  ``n`` and three channels locked, the clusters are released at the edge that ends frame
  ``n + start_watchdog``. When all four show
  ``locked``, or at least three do and the watchdog has reached ``start_watchdog``,
  every locked channel releases its cluster at the next edge. The channels not shown
  locked are excluded, and every released channel is adopted.

The share array is initialized before a channel shows ``locked``, so no cluster leaves
reset before its zeroing is done. A channel that stops being locked (its frame clock
drops out of lock) clears its agreed state, ``started`` included, and holds its cluster
in reset. It then comes back through late join, or through the power-up start if no
channel runs.

Exclusion
---------

A channel accuses channel ``d`` while its error count for ``d`` reached
``accuse_threshold`` in the current or the previous window of ``2**accuse_window``
frames. Windows end at the edge before a frame number that is a multiple of
``2**accuse_window``, their counts are not cleared by the clear command or the restart,
and a threshold of 0 accuses nobody. A channel never accuses itself by count. The count for ``d`` adds the symbol errors named for ``d`` and the CRC errors,
missing flits and lost exchange copies of the link to ``d``. Errors in the last slot of a
window belong to that window. An adopted channel also accuses every adopted channel
whose agreed mask differs from its own. At a frame edge with no channel excluded, a channel that at least two channels of ``E`` other than
itself accuse is excluded (the lowest number if there were two). Exclusion switches
every decoder to erasure mode for that channel from the next frame on.

Both windows are compared with the threshold in force in the current frame, not with the
one in force when the counts were gathered. The health word of frame ``n`` shows the
accusations of its slot 0, after the edge has ended a window and brought in the
settings of frame ``n``. Errors are counted under every threshold, 0 included. A new
``THRESHOLD`` agreed for frame ``n`` therefore applies to the window that ended at the edge
before ``n`` as well, and a new ``WINDOW`` moves the next window end and clears no count.
For example, with a window of two frames, 4 errors in frames 106 and 107 and a threshold
changed from 0 to 3 for frame 108, the health words of frames 108 and 109 accuse.

Restart
-------

A restart executes at edge ``R``. In slot 0 of the new frame every channel that is
adopted, late joiners included, drives the restart event. The cluster reset is asserted
from that slot. The AXI front end discards every beat and B response of requests
accepted before the edge and returns their credits, drops a partly received write
burst, and lets RMWs past their exchange read finish. A processor write that the share
write queue has refused is withdrawn in the restart slot and never written. This is the
one exception to the share array's rule that a refused write is presented again
unchanged. The words kept in the AXI front end are pushed afresh after that slot. The
APB access in progress is dropped. The input buffer, the output FIFO and the interrupt
state are cleared. Every configuration register except ``LINK_COMP`` returns to its
reset value, the agreed settings included, and every cluster-readable status register,
counter, capture and agreed report copy is cleared, the command status included, so
the restart command itself reports no completion. Every local command word is
dropped at ``R``, together with every command register write completed in the frame that
ends at ``R``, its last slot included, so none of them is sent after the restart.
Exclusions and a running pass are kept. ``LINK_COMP`` is kept too, so a restart never
moves a frame edge, and only a core reset returns it to its reset value. The cluster
reset is released at
edge ``R + RestartHoldFrames`` (18 frames), after the pipelines have drained and one
full report rotation has been received, in the same frame in every channel.

Rebuild and scrub
-----------------

A reintegrate command for channel ``x`` executes at edge ``F`` and starts a pass in
slot 0 of the next frame. ``x`` stays excluded, so every decoder erases its share.
Rebuild slots are scheduled at the agreed rate while the pass runs, from the frame
after the start. The pass reads words 0 to ``2**WordsLog2 - 1`` in order, one per
rebuild slot, and every channel writes back the share of every word whose decode has no
uncorrectable codeword. In ``x`` this rewrites its share from the other three. Processor
writes keep writing all four shares, and the write-back drop rule keeps them from being
overwritten. The pass is done when its last result has been decoded, which happens in
the same slot everywhere. At the edge after the frame that follows that slot, ``x`` is
included if no channel of ``E`` other than ``x`` shows ``rebuild_error`` in that frame's
agreed health words. The pass is done one active cycle after the slot in which the last
word's result is decoded. A rebuild write-back that is lost (see below) sets
``rebuild_error`` as an uncorrectable word does, and it also sets ``rebuild_lost``. A
reintegrate command during a pass is refused, so a pass is never restarted. Otherwise
``x`` stays excluded and the failure is reported, with the addresses in the captures, so
that software can rewrite those words and repeat the pass. A failed pass sets
``REBUILD_STATUS.FAILED``, and it also sets ``REBUILD_STATUS.WB_LOST`` when a channel of
``E`` other than ``x`` shows ``rebuild_lost`` in the deciding frame's agreed health words.
Both bits hold until the next pass is decided or a restart.

The scrubber reads the 16 blocks of 4 scrub slots of every frame ``n`` with
``n mod 2**p == 0`` (``p`` = ``scrub_period``, 0 to 3) while scrubbing is enabled.
Slot ``i`` of block ``b`` reads word ``((n >> p) * 64 + 4b + i) mod 2**WordsLog2``, with
``n`` the frame number of the transmit slot, so the pointer is a function of agreed state
and a rejoining channel scrubs the same words. Scrub writes back like the rebuild. A
word found uncorrectable is never written back, so it stays flagged until software
rewrites it. At full size with ``p = 0`` every word is read once in 8,192 frames, or
33.6 million cycles.

Lost write-backs
~~~~~~~~~~~~~~~~

Scrub and rebuild each hold up to 8 write-backs in their own queue. A write-back is lost
when its queue is full as its decoded word arrives, when its read is never answered
(the share array was zeroing), or when it leaves the queue 64 slots or more after its
read, since the share array no longer checks it against processor writes. A lost
scrub write-back delays the repair of that word to the next scrub pass, so the scrub
bound above can be missed. A lost rebuild write-back fails the pass.

Every channel counts its own lost write-backs, scrub and rebuild together, one per word,
in a 16-bit saturating counter. The counter is cleared by a core reset, by the restart
and by the clear command. It travels in the ``wb_lost`` nibbles of the health word and
becomes the agreed ``WB_LOST`` registers, whose timing is given in :doc:`interface`, so
software sees a missed scrub bound in every channel on the same cluster cycle.

Resets
------

All resets are synchronous. ``rst_ni`` resets the core domain of the channel. Each
link has its own receive reset ``rx_rst_ni[l]``.

* A link receive reset alone clears that link's receive pointers, alignment and
  counters, never an elastic-buffer entry the core may be reading. Until the link has
  re-aligned and received a marker, its shares are missing, which is an erasure on
  that link only.
* A core reset alone takes the channel out of the system. It zeroes its own share
  array, rejoins the frame through late join and keeps its cluster in reset.
* No port accepts a transfer while the logic behind it is in reset, and
  ``cluster_rst_o`` is asserted from the first cycle of a core reset.

At every core reset the share array is written with zero shares, the zero word being
a codeword, before the cluster reset is released. The macros are written in parallel,
one row a cycle, so this takes one pass over a macro's rows.

Single-fault hypothesis
-----------------------

The design masks one arbitrary faulty channel. While a channel is excluded or being
rebuilt, a further fault is detected (erasure mode) but cannot always be masked.

Frame skew bound
----------------

Frame edges of fault-free channels must stay within 3 cycles of each other with
oscillators spread ±100 ppm and one channel sending two-faced markers. The locked rule
that holds them together works on arrival codes in half cycles, and the bound it reaches
depends on the dead band in use, as the results below show.

* Each link samples the marker toggle on both core clock edges. The first sampling edge at
  or after the toggle gives the code, so a remote edge ``t`` cycles after the local one
  reads as ``m = ceil(2 (t + p))`` half cycles, where ``p`` is the fixed fraction of a
  cycle by which the link delay exceeds ``LINK_COMP``.
* ``LINK_COMP`` is programmed in half cycles per link and survives a restart. Its reset
  value of 34 half cycles is the delay of the reference PHY at ``p`` = 0. Programmed to the
  half-cycle step at or below the delay, it leaves ``p`` between 0 and just under half a
  cycle.
* The band is the agreed setting ``FRAME_BAND.NARROW``, voted like the other policy
  settings and in force from the second frame edge after the write, at the same edge in
  every channel. Its reset value 0 selects the wide band.
* The slack is chosen from the median of the three codes, a missing link counting as 0, as
  follows.

.. list-table::
   :header-rows: 1

   * - band
     - links measured
     - slack 2
     - slack 0
     - otherwise
   * - wide
     - any
     - median +4 or more
     - median -2 or less
     - slack 1
   * - narrow
     - 3
     - median +3 or more
     - median -2 or less
     - slack 1
   * - narrow
     - 0 to 2
     - median +2 or more
     - median -1 or less
     - slack 1

A code is only ever late, so a neighbour read as +4 or more is more than a cycle ahead for
every ``p`` below half a cycle, and one read as -2 or less is at least a cycle behind. With
the wide band a channel therefore never steps past the channel it read, whatever a
two-faced channel shows, and the bound holds at every phase. The narrow band steps on +3,
which can pass a neighbour read with ``p`` near half a cycle. A two-faced channel can then
make two close channels overtake each other in turn while the third falls behind, and the
spread has no bound. Near ``p`` = 0 the narrow band holds the edges closer.

A marker of a fault-free channel lost to a link error leaves its receiver with the other
fault-free code and possibly the faulty channel's, and the faulty channel can then hold it
still for that frame. The bounds below therefore assume that at most one fault-free marker,
at one receiver, is lost in any 9 frames with the wide band and in any 65 frames with the
narrow band. With a marker lost in every frame on the same link no bound holds.

We prove the bounds in two parts (:doc:`units/frame`, section Proofs). A frame-level model
of three fault-free channels around the RTL slack rule shows that edges within the bound
are within the bound again one frame later. An induction on one frame clock RTL shows that
a locked channel takes exactly the step the model assumes from the markers it receives, in
either band, and sends its own marker as the model assumes. Both proofs are unbounded, so
the bound holds for every frame after the first one in which all fault-free channels are
locked with their edges within it. The model takes an independent phase for each direction
of each link and has the following results at 4,096 cycles a frame.

.. list-table::
   :header-rows: 1

   * - band
     - fourth channel
     - link phase ``p``
     - result
   * - wide
     - silent or two-faced
     - 0 to 31/64 cycle
     - proved, 4 cycles
   * - wide
     - silent or two-faced, lost markers as above
     - 0 to 31/64 cycle
     - proved, 5 cycles, back within 4 cycles 8 frames after a loss (4-cycle target not met)
   * - narrow
     - silent
     - 0 to 63/64 cycle
     - proved, 3 cycles
   * - narrow
     - two-faced
     - 0 to 6/64 cycle
     - proved, 3 cycles
   * - narrow
     - silent or two-faced, lost markers as above
     - 0 to 6/64 cycle
     - proved, 4 cycles, back within 3 cycles 64 frames after a loss (3-cycle target not met)
   * - narrow
     - two-faced
     - 7/64 cycle and more
     - not met, above 3 cycles at 7/64 one frame after a start within 3 cycles
   * - narrow
     - two-faced
     - 0 to 31/64 cycle
     - not bounded, above 4 cycles 6 frames after aligned edges

At 512 cycles a frame the wide band is proved for 4 cycles at phases up to 31/64, and the
narrow band for 3 cycles with a silent channel at every phase and with a two-faced one up
to 47/64.

Against the 3-cycle requirement these results give the following, without lost markers.

.. list-table::
   :header-rows: 1

   * - band
     - proved bound
     - 3 cycles holds
   * - wide (reset value)
     - 4 cycles at phases 0 to 31/64, with a silent or two-faced channel
     - at no phase set. The model holds 3.92 cycles at phases up to 31/64 and fails 3.83,
       and at 512 cycles a frame it fails 3 cycles
   * - narrow
     - 3 cycles
     - with a silent channel at every phase, and with a two-faced channel at phases 0 to
       6/64 (0 to 47/64 at 512 cycles a frame)

The wide band therefore misses the 3-cycle requirement. The narrow band meets it only on
links whose phase lies in its set, and with a two-faced channel beyond that set it has no
bound. With a lost fault-free marker neither band meets it for the frames given in the
table above.

The release point D = 23 covers the largest of these bounds, 5 cycles after a lost marker
with the wide band, plus the drift of one frame, 5.82 cycles in all. The link's release
margin runs check it, and at that skew every slot is released at D = 23 with no slot to
spare on the side of an early receiver (:doc:`units/link`, Release margin). The read latency
is therefore 32 cycles with either band.

The spread is largest when two channels read a common neighbour with phases far apart. The
frame-unit and top-level runs of the bound therefore give every link direction towards a
higher channel number one phase and every other direction a second one.

The proofs take the following as given:

* Each oscillator is within ±100 ppm, so a channel drifts by at most 0.41 cycles in a
  4,096-cycle frame.
* The marker of a fault-free channel reaches the phase detector
  ``LINK_COMP / 2 + ceil(2 (t + p)) / 2`` cycles after the local edge. Within 3/64 cycle
  before a sampling edge it may be seen on the next one.
* A marker of a fault-free channel arrives once, with its fields as sent, or is lost at one
  receiver no more often than stated above.
* At most one channel is faulty. Its markers may arrive at any time with any fields, and
  differently on each of its links (a two-faced sender).

The model works in steps of 1/64 cycle. A real phase or edge lies between two steps, and
its code is the code of the step below or one more, which the 3/64-cycle capture window of
the model allows. The model therefore covers every phase between its steps, and it proves
the spread to be at most 255 steps (wide), 191 steps (narrow) or 319 and 255 steps with
lost markers, so that the real spread is below 4, 3, 5 and 4 cycles.

The link RTL is checked for the third point and for the delay by a BMC of depth 24, at 16
cycles a frame and a 2-cycle PHY (``make formal-link-marker``). With the receive clock
equal to the core clock, a marker whose flit reaches a receiver in sync arrives exactly
once, with its fields, 6 cycles plus the PHY latency after the sender's edge cycle, and
nothing else arrives. With the 12-cycle PHY this is 18 cycles, which gives the reset value
of 34 half cycles at ``p`` = 0.

Note that ``p`` depends on the PHY and the line, and nothing in this design measures it.
Half a cycle of it can be taken out with ``LINK_COMP``, but the rest cannot, because one
direction of a link cannot be told from the other. The wide band needs ``LINK_COMP`` at the
half-cycle step at or below the delay and nothing more. The narrow band meets its bound
with a two-faced channel only on links whose phase is at most 6/64 cycle (195 ps) past that
step. The start and late join are checked by simulation only, and no proof holds more than
one frame clock RTL instance.

Second tier
-----------

Of the second tier only ``ldr_t2`` is built, as a unit that ``ldr_top`` does not yet
instantiate, and the ports of ``ldr_top`` do not yet include it. This section is the specification that the RTL, the reference model and the
tests are written from. Its ports and parameters are listed in :doc:`interface`, section
Second tier ports and parameters, and its constants are in ``ldr_t2_pkg``.

Each channel has an LPDDR5 device behind a standard memory controller, and the four
devices form a second fault-masked tier. A tier-2 word is 64 bits in the same (4,2) code,
and channel ``k`` stores symbol ``k`` of each codeword as a 32-bit share in its own DRAM.
A write is encoded locally and needs no exchange. A read exchanges shares and decodes them
like a tier-1 read. The DRAM answers each channel at a different time, because of refresh,
row misses and the controller's queue, so every DRAM access is local and its result enters
lockstep only at a deadline fixed by the request. Nothing the cluster sees depends on when
a controller answers.

The tier-1 figures are unchanged: a read latency of 32 slots, R beats in at least 97% of
cycles with tier 2 idle and the tier-2 scrub at its default, and the 34-million-cycle
scrub bound, which are figures of the share SRAM. Tier 2 has its own figures below. None of
the tier-2 figures has been measured, since the RTL does not exist.

Ports and window
~~~~~~~~~~~~~~~~

Each group has a second AXI4 target, ``s2_axi_*``, for the tier-2 window of
``2**T2WordsLog2`` words (2^28 at full size, 2 GiB of system data). It has 64-bit data and
the rules of the first target: 8 read bursts outstanding, responses in order with IDs
echoed, INCR bursts of up to 16 beats, partial words written by read-modify-write through
the exchange, and one SLVERR response for bursts that are not INCR, are longer than 16
beats or cross a 4 KiB boundary. A slow tier-2 read therefore never delays a tier-1
response.

Each channel has one AXI4 manager, ``m_axi_*``, to its controller. It has 32-bit data with
one share per beat and INCR bursts of up to 16 beats, and it runs on the core clock in
every cycle, slack cycles included. Every write uses ID 0, so the controller returns the B
responses in push order. A read uses the ID of its landing entry (``t2_tag_t``). Share
``w`` is held at byte address ``T2ShareBase + 4 w``. The base is a parameter and a multiple
of 2,048, so a tier-2 burst, which stays within a 4 KiB page of the window, never has
its shares cross a 4 KiB boundary at the manager. No register changes the base.

Controller service time
~~~~~~~~~~~~~~~~~~~~~~~

Every deadline of tier 2 rests on one stated worst case of the controller, an integration
requirement. With at most 26 requests outstanding at the manager (14 reads and 12 writes,
each of at most 16 beats), the controller returns the last R beat of a read, or the B of a
write, within ``T2ServiceCycles`` = 1,024 core cycles (2.13 µs at 480 MHz) of the cycle
in which its AR or AW is first presented. The block never has more requests outstanding
than that, and the testbench's controller models draw their latency up to this bound.
The controller also accepts a presented AR or AW in the cycle it is presented while fewer
than 26 requests are outstanding, so ``ARREADY`` and ``AWREADY`` may be low only at that
count, which the block never reaches. Without this a slow handshake would delay every read
queued behind it, and no bound from issue-queue entry would hold. ``WREADY`` may be low at
any time, because the write's whole service counts towards its B.

.. list-table::
   :header-rows: 1

   * - item
     - cycles
     - basis
   * - queue entry, scheduling, PHY and return path
     - 64
     - 133 ns through the controller and PHY
   * - one all-bank refresh
     - 144
     - tRFCab of 280 ns for a 16 Gb die, rounded to 300 ns
   * - 25 requests ahead of this one
     - 800
     - each a row miss in the same bank, tRC of 60 ns plus a bus turnaround, 67 ns
   * - 16 beats of this request on the 32-bit port
     - 16
     -
   * - total
     - 1,024
     -

The figure assumes an LPDDR5 device at 6,400 MT/s whose controller postpones no refresh,
so that at most one all-bank refresh (or its per-bank equivalent) falls into any window
of 2.2 µs against a refresh interval of 3.9 µs. It also assumes that this port alone uses
the device and that the controller serves every request within the per-request time
above whatever order it picks. Slots never outnumber cycles, so a bound in cycles holds in
slots too.

From issue-queue entry the service time is at most 1,028 cycles to the last R beat (one
slot to the lookup, one to the earliest issue, and up to two behind requests that entered
in the same slot). A write request is presented at most 2 cycles after it closes, so its
B arrives at most 1,026 cycles after the close.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - value at full size
   * - ``T2FetchSlots``, acceptance to the first beat's transmit slot
     - 1,040 slots
   * - tier-2 read latency, AR handshake to first RVALID
     - ``T2FetchSlots`` + 27 = 1,067 slots, one constant
   * - tier-2 read throughput, back-to-back 16-beat bursts
     - 128 beats per 1,056 slots, 12.1% of active cycles (about 0.47 GB/s)
   * - pending-write buffer
     - 12 requests of up to 16 words, leave time 1,088 slots after the close
   * - processor writes admitted
     - 96 words per 1,104 slots in aligned runs of 16 (8.7%), 6 scattered words per
       1,088 slots (0.55%)
   * - write-backs admitted
     - 3 scrub blocks and 3 rebuild words per 1,104 slots, which covers 6 blocks and 7
       rebuild words a frame
   * - tier-2 scrub, default
     - 4 blocks of 4 slots a frame, every word in 2^24 frames (143 s)
   * - tier-2 scrub, largest setting
     - 6 blocks of 4 slots a frame, every word in 95 s
   * - tier-2 rebuild pass, largest rate
     - 7 words a frame, 2^28 words in 327 s
   * - zero fill
     - one 16-beat write per 64 cycles, 2^30 cycles (2.24 s)

``T2FetchSlots`` covers the read's path to its landing: acceptance in slot ``A``, issue
queue in ``A + 1``, lookup in ``A + 2``, the DRAM read presented from ``A + 3`` and at most
two cycles later, its last beat within 1,024 cycles, and the landing read two slots before
launch. That needs 1,031 slots, and the remaining 9 are margin. The read pipeline from
launch to RVALID is the tier-1 one, 27 slots. The latency holds for every fault, DRAM
timing, refresh, erasure, CRC error and scrub case, and for every other group's traffic on
either tier, because contention shows only as ARREADY low. ``T2FetchSlots`` must be at most
``FrameCycles - 128``, so that the kind of every slot it reaches is already committed.
Tests at 512-cycle frames use 256 slots with a controller model whose worst case is 240
cycles, and a leave time of 304 slots.

The read throughput is set by the 8 processor landing entries. Each is held from the
acceptance to the launch of its last beat, at least 1,055 slots for a 16-beat burst, and
tier-1 traffic takes none of the reserved slots.

With tier 2 idle and the tier-2 scrub at its default, a full-size frame offers 4,000 - 16
= 3,984 processor slots, 97.3% of active cycles. The largest tier-2 scrub setting leaves
3,976 slots (97.1%), so the tier-1 figure of 97% holds at every setting. Tier-2 reads take
processor slots that tier-1 reads then skip, so the tier-1 figure applies with tier 2 idle.

Slot reservation
~~~~~~~~~~~~~~~~

``ldr_arb`` owns the slot map, because it already owns the processor slots and the rotation
over groups. The map holds one bit for each of the next ``T2FetchSlots`` transmit slots, in
flops, and shifts by one slot in every active cycle. A set bit marks a slot reserved for a
tier-2 beat.

* A tier-2 read accepted in slot ``A`` (a burst on ``s2_axi`` or a tier-2 RMW read) takes
  transmit slot ``A + T2FetchSlots`` for its first beat. That slot must be a processor slot
  and unreserved, and no earlier tier-2 burst may still be placing beats.
* Its later beats take the next processor slots as they enter the map at the far end,
  like a tier-1 burst at the near end. A burst placing beats there holds off every other
  tier-2 acceptance until its last beat is placed.
* Tier-1 bursts and RMW reads skip reserved slots, as they skip scrub slots. A tier-1
  burst that meets a reserved slot shows an RVALID gap. A tier-1 AR handshake in slot
  ``A`` also requires that transmit slot ``A + 5`` is unreserved.
* Tier-2 acceptances have their own turn, kept and passed over the groups by the rule of
  the tier-1 turn (section Read slots), with ``s2_axi`` ARVALID and waiting tier-2 RMW
  reads as the requests. The two tiers place beats at different distances, so they never
  ask for the same slot in one cycle, and the reservation of the far slot always comes
  before the tier-1 beat that would meet it.

``s2_axi`` ARREADY of group ``g`` in slot ``A`` requires that ``g`` owns the tier-2 turn,
that the far slot is free as above, that a processor landing entry is free (8 entries,
shared by the bursts and RMW reads of all groups), and the tier-1 front-end conditions of
its own target: fewer than 8 bursts outstanding, room for 16 beats in its 128-beat R
buffer, and no error burst sending beats. It is registered in ``A - 1`` from counts, the
map and the schedule, which are identical in every fault-free channel, and it depends on
no AXI input and no ``m_axi`` signal.

The cross-group hazard rules (section Cross-group hazards) hold for tier-2 words with the
tier as part of the word address. Tier-2 pushes go to the pending-write buffer through
their own rotation over groups, one push a slot, by the rule of the tier-1 push rotation
(section Write pushes). A tier-2 RMW is in flight from its grant until its merged word is
pushed or it retires as uncorrectable, so other groups' pushes to its word wait for about
``T2FetchSlots + 30`` slots.

Reads
~~~~~

Every tier-2 read (processor beat, RMW read, scrub block or rebuild word) follows the same
path.

#. At its acceptance in slot ``A`` the read is given a landing entry, in acceptance order,
   and enters the local issue queue in ``A + 1``. The queue holds every read that can be
   outstanding (14), so it never refuses one. Scrub and rebuild reads are accepted by the
   schedule ``T2FetchSlots`` slots before their slots, and their addresses are known a frame
   ahead.
#. In ``A + 2`` the read looks up the pending-write buffer for each of its words, as the
   buffer stands after every push of an earlier slot. A word found there takes the newest
   buffered share.
#. The DRAM read is presented from ``A + 3``, never before the lookup, in queue order. The
   manager never has more than 14 reads or 12 writes outstanding. A fault-free controller
   answers in time, so in a fault-free channel a request never waits for this.
#. Until the cut of each beat, slot ``n - 3`` for the beat of transmit slot ``n``, the entry
   snoops every push to its words and takes the newest share pushed. A word with a buffered
   or snooped share ignores the DRAM data.
#. R beats are written into the landing entry named by their ID, each share to its word.
#. In slot ``n - 2`` the beat's share is read from the landing entry, and in slot ``n`` it
   is sent on the three links and enters the local delay line, as a tier-1 share.

A beat's share is therefore the word as the pushes up to and including slot ``n - 3`` left
it. A write that left the buffer before the lookup has its B, so the DRAM read sees it, and
a later one is found in the buffer or snooped. Every fault-free channel takes the same share
whatever order its controller serves reads and writes in.

A beat whose share is not in its landing entry in slot ``n - 2`` is sent as a void control
flit (kind 5, with the fields of a marker). It keeps the slot count, so every receiver
treats it as the slot's flit and erases its share, and the channel erases its own share
in its own decoder. A void flit is not a CRC error and not a missing flit, and it is
counted on its own.

The decoder takes the erasure mask of the slot's tier. A tier-1 slot erases the excluded
channels and every missing, failed or void share. A tier-2 slot erases in addition every
channel that is not a tier-2 holder. The tier of every slot is known from the slot map and
the schedule, which are the same in every channel.

Writes
~~~~~~

Every tier-2 push (a full word, a merged RMW result, or a scrub or rebuild write-back) is
encoded locally and enters the pending-write buffer. A push joins the request opened by
the previous slot's push of the same source when its word follows that push's word within
one aligned 16-word block. Otherwise it opens a request. A request closes with its last
push, which is the one that reaches the end of its block or is followed by a slot without
a joining push. It is then sent to the manager as one INCR write of its words, in push
order on ID 0. The write-backs of one tier-2 scrub block always form one request of four
beats, which closes with the block's last write-back slot, and a word that is not written
back (dropped or uncorrectable) is sent with its strobes low, so the DRAM keeps it.

* The buffer holds 12 requests. Six of them are kept for write-backs, three for scrub
  blocks and three for rebuild words, which at the largest settings number at most 3 scrub
  blocks and 3 rebuild words in any 1,104 slots. Processor pushes take the other 6. A processor push that would open a seventh processor request is
  refused and presented again unchanged.
* Every request leaves the buffer exactly ``PwbLeaveSlots`` (1,088) slots after its close,
  whether or not its B has arrived. By then the controller's B is due (1,026 cycles). A
  request closed in slot ``c`` is found by lookups and snoops up to slot
  ``c + PwbLeaveSlots``, and its room takes a new request from slot
  ``c + PwbLeaveSlots + 1`` on.
* A group's B response on ``s2_axi`` is sent once every word of the burst is pushed, as on
  tier 1, and B responses keep AW order.

The buffer takes one processor push and one write-back in a slot. Processor pushes come
from the groups through the tier-2 rotation of ``ldr_arb``, and write-backs from
``ldr_scrub``, which never waits. The level of the buffer, every refusal and every B to the
cluster therefore depend only on the pushes, which are identical in every fault-free
channel.

Scrub and rebuild write back the share of every tier-2 word they read and correct, as on
tier 1. A write-back is dropped if a push to its word entered the buffer in its read's
lookup slot or later, up to its own push. The write-back of a word decoded in slot ``d`` is
pushed in ``d + 1``, at most 1,069 slots after its lookup, and every entry stays in the
buffer for at least 1,088 slots after its push, so the check always sees the pushes of its
window. A write-back that would be pushed 1,088 slots or more after its lookup is lost and
counted like a tier-1 lost write-back.

Requests are sent in close order, and a scrub block's request closes up to three slots
after its first write-back. A processor push to a word that is in a scrub request still
open therefore clears that word's strobes in it, or the older share would reach the DRAM
after the newer one.

Requests that meet
~~~~~~~~~~~~~~~~~~

Tier-1 and tier-2 words are separate, so requests on the two tiers never meet on a word.
For two requests on one tier-2 word the outcome is as follows, and it is the same in every
fault-free channel on the same cluster cycle. B responses are OKAY unless the read of an
RMW is uncorrectable, in which case that write leaves the word unchanged and answers
SLVERR.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - write, then a read whose AR handshake is after the write's B handshake
     - the read returns the new value
   * - read and a write of one group in flight at once
     - each beat returns the word as the pushes up to its cut (``n - 3``) left it, old or
       new
   * - write and write of one group, full or partial, any IDs
     - applied in AW order, B in AW order, as on tier 1
   * - RMW and RMW of one group
     - applied in AW order, the second merge reads the first
   * - full write and full write of two groups
     - the word holds one of the two, whole
   * - full write of group A and partial write of group B
     - A's data, or A's data with B's bytes, never B's bytes over the old word; A's data
       with B's bytes whenever A's B handshake comes before B's AW handshake
   * - RMW and RMW of two groups
     - the bytes of both, the later merge on top where the strobes overlap
   * - read of group A and write of group B
     - each beat returns the word as the pushes up to its cut left it
   * - scrub or rebuild write-back and any of the above
     - nothing changes at the ports; the write-back is dropped if a push to the word entered
       the buffer in its lookup slot or later
   * - DRAM order of a read and a write to the word
     - no effect; the read takes the buffered or snooped share, and a write that left the
       buffer before the lookup has its B
   * - zero fill and any request
     - no request is answered before tier 2 opens; a joiner's fill may overwrite its own
       shares, which are erased in every decoder until its tier-2 pass, and the pass
       starts after the fill has ended
   * - restart and writes not yet pushed
     - never applied; a pushed word stays applied and leaves the buffer at its time
   * - restart and a tier-2 read not yet launched
     - cancelled; its DRAM read, if sent, completes at the manager and its data is
       dropped by tag

Errors
~~~~~~

Every tier-2 error is local to a channel, so it is counted and never changes what a
fault-free channel's cluster sees.

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - share not landed in slot ``n - 2``
     - void flit sent, the share is an erasure in every decoder including the channel's
       own, counted as a late share
   * - R beat after the landing read of its beat (slot ``n - 2``), or for an entry since
       given to another read
     - dropped, counted as late data
   * - R or B whose ID matches no outstanding request (for example after a reset)
     - dropped, counted as stray
   * - R beat with an error response
     - data dropped, counted; the share is void unless a buffered or snooped share covers it
   * - B after the request's leave time
     - counted as a late B; the stale share is corrected by later reads and the scrub
   * - B with an error response
     - counted
   * - processor push with the buffer full
     - refused and presented again unchanged, in every fault-free channel alike
   * - write-back pushed 1,088 slots or more after its lookup, or refused
     - lost and counted; a lost tier-2 rebuild write-back fails the pass
   * - ``s2_axi`` access before tier 2 opens
     - answered SLVERR: a read takes a landing entry and the far slot like a one-beat read,
       makes no DRAM read, and returns ``ARLEN + 1`` zero beats from the constant latency
       on; a write consumes its data and writes nothing

An illegal burst on ``s2_axi`` is answered in the same way at any time. A late share marks a
fault of its channel, because a fault-free controller meets the stated worst case, and the
code masks it like a corrupted share.

Scrub and rebuild
~~~~~~~~~~~~~~~~~

The schedule gains a slot kind, tier-2 scrub (``SlotT2Scrub``). The agreed setting
``T2_SCRUB.BLOCKS`` (0 to 6, default 4) gives the number of blocks of 4 slots a frame.
Block ``b`` takes transmit slots ``S/2 + 2bS`` to ``S/2 + 2bS + 3``, with
``S = FrameCycles / 16``, for ``b`` below the setting. It is a schedule setting, in force
from the second frame edge after the write. A block reads four consecutive words with one
4-beat DRAM read, accepted ``T2FetchSlots`` slots before its first slot. Block ``b`` of
frame ``n`` reads words ``4 ((2^16 E + n) B + b) + i`` modulo ``2**T2WordsLog2``, where
``B`` is the setting and ``E`` the tier-2 scrub epoch, which counts up at every edge where
the frame number wraps to 0. The epoch travels in report slice 30, so a joined channel
scrubs the same words. A joiner adopts the epoch at the edge after slice 30 of two adopted
channels that agree on it is delivered. Until then it sends void flits in tier-2 scrub
slots and writes nothing back. No tier-2 scrub read is made before tier 2 opens, and the
slots then carry void flits in every channel. With the setting unchanged, every word is
read within ``2**T2WordsLog2 / (4B)`` frames.

A tier-2 rebuild pass uses the rebuild slots of the schedule at the agreed tier-2 rate
``T2_REBUILD_RATE.RATE`` (0 to 3, default 3), one word a slot, each read accepted
``T2FetchSlots`` before its slot. The rate is capped at 3 so that the write-backs fit their
reserved room. A build with shorter frames clamps the agreed block count and rate to the
values whose write-backs fit in any window of ``PwbLeaveSlots + 16`` slots (6 blocks and
rate 3 at full size, 3 blocks and rate 2 at 512-cycle frames).

After a reintegration the rebuild pass covers tier 1 and then tier 2. At the decision of a
successful tier-1 pass the target is included, and if tier 2 is open the pass goes on as a
tier-2 pass of the same target (``rebuild_tier2`` set). The tier-2 pass starts at the
first edge at which the tier-1 pass has been decided a success and the target's agreed
health word of the frame that ends there shows ``t2_filled``, so a fill never overwrites
rebuilt shares. Its rebuild slots begin in the second frame after that edge, so that their
kinds are known ``T2FetchSlots`` ahead, and the frames between carry no rebuild slots. The
target becomes a tier-2 holder at the decision of the tier-2 pass, by the tier-1 rule, and
stays erased on tier-2 beats until then. An executed include command with tier 2 open
starts a tier-2 pass of the target in the same way. A failed tier-2 pass leaves the target
included on tier 1 but not a holder, and software repeats it through an exclude and a
reintegrate command. A channel does not adopt while either pass runs.

Start and fault policy
~~~~~~~~~~~~~~~~~~~~~~

After every core reset a channel fills its whole tier-2 region with zero shares (the zero
word is a codeword) through the manager, at most one 16-beat write per 64 cycles, only
while fewer than 26 requests are outstanding and never ahead of a waiting tier-2 request.
The fill counts as done when every fill write has its B, and the channel then shows
``t2_filled`` in its health word until its next core reset. At full size the fill takes
2^30 cycles, so oscillator spread alone parts the fills of the four channels by up to 53
frames.

Tier 2 opens at a frame edge, decided from the agreed health words of the frame that ends
there, when at least three adopted channels that are not excluded show ``t2_filled`` and
either every such channel does or the fill watchdog has expired. The watchdog counts edges
from the edge after the agreed health words first show three adopted channels filled, and
it clears when they show fewer. The agreed setting
``T2_FILL_WATCHDOG.FRAMES`` (default 64) covers the oscillator spread and 11 frames of
reset-release spread. At the opening edge the holder mask is set to the filled channels.
From that edge every adopted channel accuses each channel that was neither filled nor
excluded at the opening, until that channel is excluded, so a late filler is excluded and
comes back through a rebuild of both tiers. Until tier 2 opens every ``s2_axi`` access is
answered SLVERR.

The agreed tier-2 state travels in the present record. The health word gains
``t2_filled`` (bit 5) and ``rebuild_tier2`` (bit 6), and record bits 159..156 carry the
holder mask that the channel holds. Tier 2 is open while the holder mask is not empty. A
channel leaving reset adopts the holder mask with the exclusion mask, from the same two
channels, but with its own bit cleared, because its core reset lost its pending writes and
restarted its fill. A channel whose holder mask differs from the agreed one is accused like
one whose exclusion mask differs, so a joiner that was still a holder is excluded and comes
back through a rebuild of both tiers. Exclusion removes the channel from the
holder mask at the same edge. The three tier-2 settings take 13 of the spare bits of
``settings_t`` (bits 56..44, ``t2_settings_t``) and are voted like the other policy
settings. The command phase stays at 30 slots.

The tier-2 counters travel in 16 more report slices, so with tier 2 built the report
rotation takes 32 frames, every tier-1 slice is renewed once in 32 frames and
``RestartHoldFrames`` becomes 34. Counters are 16 bits and saturate, and they are counted
only while the channel is adopted and a tier-2 holder or the target of a tier-2 pass.

.. list-table::
   :header-rows: 1

   * - slice
     - bits 15..0
     - bits 31..16
   * - 16
     - late shares (void flits sent)
     - late data
   * - 17
     - stray responses
     - late B
   * - 18
     - read error responses
     - write error responses
   * - 19
     - processor pushes refused
     - tier-2 write-backs lost
   * - 20, 21
     - tier-2 symbol errors named for channels 0 to 3, two a slice
     -
   * - 22
     - void flits received on link 0
     - on link 1
   * - 23
     - void flits received on link 2
     - tier-2 uncorrectable words
   * - 24, 25
     - first uncorrectable tier-2 word: address slice (word address in bits 27..0,
       requester in 29..28, valid in 31), syndrome slice
     -
   * - 26, 27
     - most recent uncorrectable tier-2 word
     -
   * - 28
     - fill pointer, top 16 bits
     - completed tier-2 scrub passes
   * - 29
     - uncorrectable words in the last tier-2 pass
     - zero
   * - 30
     - tier-2 scrub epoch
     - zero
   * - 31
     - zero
     - zero

Tier-2 lost write-backs are also added to the lost write-back count of the health word, so
``WB_LOST`` shows a missed tier-2 scrub bound as well. A channel's tier-2 symbol errors and
the void flits received from it add to its accusation count, like its tier-1 symbol errors
and link errors, since the health word has no room for a separate tier-2 accusation.

Resets
~~~~~~

* A restart flushes the ``s2_axi`` front ends in slot 0 of the new frame like the tier-1
  ones: beats and B responses of requests accepted before the edge are discarded, partial
  write bursts are dropped, waiting RMW reads are dropped, and a push refused by the buffer
  is withdrawn. Every processor read and RMW read whose first beat has not been launched is
  cancelled, and its landing entry and reservations are freed. A read with a beat launched
  completes its exchange in its reserved slots, and an RMW whose read was launched merges
  and pushes, as a tier-1 RMW past its exchange read does. The pending-write buffer with its
  leave times, the scrub and rebuild reads and the reservations of the reads that still
  complete are kept, and every pushed word leaves at its time.
* DRAM transactions already sent complete at the manager, so the flush never waits for the
  DRAM. The data of a cancelled read is dropped by its tag and not counted. No tier-2 read
  is accepted during the restart hold, which is far longer than ``T2FetchSlots``, so the
  manager's outstanding counts stay within their bounds.
* A core reset alone clears the channel's tier-2 state: the issue queue, landing buffer,
  slot map, pending-write buffer, counters, fill state and holder mask. The controller's
  port must be reset with it, so no response of an earlier transaction arrives. A response
  that still does is stray. After the reset the channel fills its region again, rejoins
  through late join and is a tier-2 holder again only at the end of a tier-2 pass. Its
  buffered writes are lost with the reset, which its tier-2 pass repairs.
* No port accepts a transfer while the logic behind it is in reset. Every ``s2_axi`` ready
  and valid output is low from the first cycle of a core reset, gated by ``rst_ni`` as on
  ``s_axi``, and every ``m_axi`` valid and ready output is low while ``rst_ni`` is low.

Registers
~~~~~~~~~

The registers below are planned for tier 2. They are not yet in ``sw/ldr_regs.tsv``, which
describes the built block, and their offsets do not meet the present map.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - reset
     - fields
   * - ``0x05c``
     - ``T2_SCRUB``
     - RW
     - ``0x00000004``
     - Tier-2 scrub, a schedule setting.

       * ``2:0`` ``BLOCKS`` blocks of 4 slots a frame, 0 to 6
   * - ``0x060``
     - ``T2_REBUILD_RATE``
     - RW
     - ``0x00000003``
     - Tier-2 rebuild slot rate, a policy setting.

       * ``1:0`` ``RATE`` tier-2 pass at ``2**RATE - 1`` slots a frame
   * - ``0x064``
     - ``T2_FILL_WATCHDOG``
     - RW
     - ``0x00000040``
     - Fill watchdog, a policy setting.

       * ``7:0`` ``FRAMES`` frames after three fill reports
   * - ``0x10c``
     - ``T2_STATUS``
     - RO
     - live
     - Agreed tier-2 state.

       * ``0`` ``OPEN`` tier 2 is open
       * ``7:4`` ``HOLDERS`` agreed holder mask
       * ``11:8`` ``FILLED`` agreed ``t2_filled`` of channels 0 to 3
       * ``12`` ``PASS`` a tier-2 pass runs or waits for its fill report
   * - ``0x140`` to ``0x14c``
     - ``HEALTH``
     - RO
     - ``0x00000000``
     - Agreed health word, two more fields.

       * ``5`` ``T2_FILLED`` zero fill done since the core reset
       * ``6`` ``REBUILD_TIER2`` the running pass is on tier 2
   * - ``0x0c0``, ``0x0c4``
     - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - W1C, RW
     - ``0x00000000``
     - One more event.

       * ``13`` ``T2_OPEN`` set in slot 0 after the opening edge
   * - ``0x600`` to ``0x6fc``
     - ``T2_REPORT``
     - RO
     - ``0x00000000``
     - Agreed tier-2 report slices, slice ``16 + k`` of channel ``c`` at index ``16c + k``.

       * ``31:0`` ``VALUE`` report slice

The three settings are committed and voted with the other policy settings, and a restart
returns them to their reset values. ``T2_STATUS`` and ``T2_REPORT`` follow the timing of
``FAULT_STATUS`` and ``REPORT``.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - change
   * - ``ldr_t2`` (new)
     - manager port, issue queue, landing buffer with deadlines and tags, pending-write
       buffer with lookup, snoop and fixed leave time, write-back drop check, zero fill,
       tier-2 counters
   * - ``ldr_axi`` (a second instance per group)
     - tier-2 front end: AR gating, 128-beat R buffer and credits, burst and ID order, write
       merge, RMW table and B order, with the tier-2 latency
   * - ``ldr_arb``
     - slot map and tier-2 turn, tier-2 push rotation, hazards on tier-2 words
   * - ``ldr_xsched``
     - tier-2 scrub slot kind, tier-2 share in reserved slots, per-tier erasure masks, void
       flit payload
   * - ``ldr_link``
     - void flit sent in a data slot, received as an erasure and counted
   * - ``ldr_scrub``
     - tier-2 scrub blocks and epoch, tier-2 rebuild pass, prefetch requests
   * - ``ldr_fault``
     - fill report, opening decision, holder mask, late-filler accusation, tier-2 pass
       decision, tier-2 report slices
   * - ``ldr_regs``
     - the registers above
   * - ``ldr_top``
     - ``s2_axi_*`` and ``m_axi_*`` ports and the new parameters

The units talk through ``ldr_t2slot_if`` (grants and launches from the slot map),
``ldr_t2push_if`` (pushes into the pending-write buffer), ``ldr_t2fetch_if`` (scrub and
rebuild prefetch), ``ldr_t2land_if`` (the landing share into ``ldr_xsched``),
``ldr_t2stat_if`` (fill and error events into ``ldr_fault``) and ``ldr_t2ctl_if`` (agreed
tier-2 state and settings).

The landing buffer holds 143 shares (4,576 bits) and each tier-2 R buffer 128 beats
(8,192 bits). The pending-write buffer keeps its shares in 24 places of 16 (12,288 bits),
twice its 12 requests, and each source takes its places in turn. A place is then reused
at least ``PwbLeaveSlots`` after its request left, so a read keeps a pointer from its
lookup to the buffered share instead of copying it, provided ``T2FetchSlots + 32`` is at
most ``PwbLeaveSlots``. Each of these is over the size that may stay in flops. The slot map (1,040 bits), the tags and the request addresses stay
in flops.

Decisions from the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The protocol model of the tier-2 ordering (``dv/model/t2_ordering.m``, run by ``make
model``) has a DRAM that serves reads and writes to one word in either order, two groups
with a full and a partial write each, a write-back and a restart. Each rule below is one of
its switches, and with the switch off the model fails (:doc:`models`). The rules were
taken from the plan before the model ran, and the model changed only the drop rule's name
and its window.

* Lookup before issue (``LookupBeforeIssue``). A read's DRAM request is presented no
  earlier than its lookup of the pending-write buffer, and its DRAM data is ignored
  whenever the lookup or the snoop found a share.
* Snoop until launch (``SnoopUntilLaunch``). From the lookup to its cut a read takes the
  newest share pushed to its word, so a beat returns the word as the pushes before its cut
  left it.
* Leave after B (``LeaveAfterB``). A request leaves the buffer at a fixed time by which its
  B is due. A B that comes later is a fault of its channel and is only counted.
* One write ID (``OneWriteId``). DRAM writes go out in push order on one ID, so they
  complete in push order.
* Drop until push (``DropUntilPush``). A write-back is dropped for any push to its word
  from its read's lookup slot up to and including its own push slot, and in a shared slot
  the processor push counts as first. The model also passes with the window opening at the
  launch instead of the lookup, because the snoop covers the pushes in between, so only
  the end of the window is essential. We keep the lookup as the start, as on tier 1.
* Hazards of two groups (``PushWaitsForRmw``, ``RmwWaitsForPush``, ``RmwWaitsForRmw``,
  ``CheckBeforePort``). The tier-1 rules hold for tier-2 words, and a tier-2 RMW is in
  flight from its grant. With the RMW in flight only from its launch the data stays right
  but the model hangs.
* Restart keeps the buffer (``KeepBuffer``). A restart keeps the pending-write buffer and
  its leave times, so a read or write-back after the restart still sees a pushed word until
  it leaves.
* Restart tag (``RestartTag``). A cancelled read's DRAM data must never land in the next
  owner of its landing entry. The manager read ID therefore carries the entry and a
  generation count that advances at every allocation of the entry (``t2_tag_t``), and the
  data of an older generation is dropped.

Each failing case of the model becomes a top-level test once tier 2 is in ``ldr_top``: a read in every slot
around its write's leave time, a push in every slot between a read's lookup and its launch,
writes to one word in DRAM order, a push in a write-back's own push slot, another group's
full write after an RMW's launch, the three crossed-write hangs of two groups, a restart
after a push, and a restart with a DRAM read outstanding whose data returns after its entry
is given to a new read.
