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
   units/link
   units/xsched
   units/frame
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
from bit 31 down to bit 0, then exclusive-ORed with a coset constant: 0xA5 for data
flits and 0x5A for control flits. The code has Hamming distance 4 over the 40 bits,
and the difference of the two constants is not the syndrome of any single-bit error,
so a single-bit error never turns one class into the other. An all-zero or all-one
line passes neither check. ``ldr_pkg::make_flit`` builds a flit.

A control flit's payload is, from bit 31 down: kind (4 bits), frame number (16),
sender state (4) and sub-frame index (8).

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

Frame schedule
--------------

The schedule is a pure function of the transmit slot number and of configuration
committed at frame edges, identical in every channel. The type of a slot names what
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
     - 1 to 8
     - this channel's single-source record
   * - command round 2
     - 32 to 47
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
of frame ``n + 2``. With the defaults a full-size frame offers 4,095 - 1 - 24 - 64 =
4,006 processor slots, 97.8% of active cycles.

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
   * - A+6 .. A+26
     - PHY (12 cycles), receive alignment and CRC, elastic-buffer write, written count
       through the synchronizer, skew of up to 3.82 cycles
     -
   * - A+27
     - release request for transmit slot ``n`` (``n + 22``, D = 22)
     - ``xrx.rd_*``
   * - A+28
     - released data and erasure mask
     - ``xrx.rd_data``, ``dec``
   * - A+28 .. A+30
     - decoder, three logic stages with registers after the first two
     - ``res`` valid in A+30
   * - A+31
     - R buffer output, RVALID (``ReadLatency`` = 31)
     -

Later beats take the next processor slots in order. A register in this pipeline
advances only in slots, so a slack cycle between two stages changes no count.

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

Faults, exclusion and reintegration
-----------------------------------

Fault capture, the command phase, the scrubber and the register file are not built
yet. The rules below bind them when they are, and the membership model in
:doc:`models` checks them.

* Everything the cluster can read or be interrupted by is agreed data or
  lockstep-identical state.
* A channel leaving reset does not vote until it has adopted the exclusion mask,
  decoder mode and rebuild state that two running channels agree on.
* A command executes on a strict majority of the channels enabled in the executing
  channel's mask, at once on unanimity or after the watchdog otherwise. At a frame
  edge the order is: command, exclusion by accusation, rebuild progress, cluster
  reset release.
* From the exclusion frame edge every channel ignores the excluded channel's interrupt
  requests and stream words, and interrupts have an enable per source and request.
* At the restart edge every cluster-readable status register, counter and agreed
  report copy is cleared in all four channels, and the cluster reset is held until one
  full report rotation has been received.
* A rebuild pass includes its target only if the agreed reports show no uncorrectable
  word in the pass. Otherwise the target stays erased and the addresses are reported,
  so software can rewrite them and repeat the pass.
* The start watchdog counts from the frame edge after the agreed health words first
  show a majority locked, and clears when they stop showing one, so every channel
  releases its cluster on the same frame.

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
