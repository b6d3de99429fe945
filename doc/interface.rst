Interface
=========

This page specifies what is seen at the ports of ``ldr_top``: every port, its timing,
its reset behaviour and the outcome wherever two requests can meet on one word or
resource. It is written so that a testbench can be built from it alone. The
transaction-level model in ``dv/top`` follows it.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``IdW``
     - 4
     - AXI ID width
   * - ``WordsLog2``
     - 19
     - log2 of the words per channel; tests use 12
   * - ``FrameCycles``
     - 4096
     - nominal frame length in core cycles, a power of two of at least 512
   * - ``Groups``
     - 1
     - processing groups, 1 to 3, each with its own AXI4 target

With ``WordsLog2`` below 19 the word address is taken from the low bits of
``AxADDR[21:3]`` and the upper bits alias.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``clk_i``
     - 1
     - core clock, 480 MHz in the reference flow
   * - ``rst_ni``
     - 1
     - synchronous reset of the core domain, active low
   * - ``channel_id_i``
     - 2
     - static channel number strap, 0 to 3
   * - ``rx_clk_i[l]``
     - 3
     - receive clock of link ``l``, recovered by its PHY, nominal rate within ±100 ppm
   * - ``rx_rst_ni[l]``
     - 3
     - synchronous reset of link ``l``'s receive domain, active low

A core reset may be of any length, down to one cycle. A link receive reset must be held
for at least 16 cycles of its clock.

* A core reset alone drives ``cluster_rst_o`` high from its first cycle, drops every
  ready and valid output of the AXI target within one cycle, sends zero flits on the
  links (for at least four cycles after a short reset, so that every neighbour drops its
  alignment) and clears all frame state. After it ends the channel zeroes its share array,
  resynchronizes to the running channels (late join) and keeps ``cluster_rst_o`` high.
  A channel that joins a running system keeps its cluster in reset until a restart
  command executes.
* A link receive reset alone clears that link's alignment, slot count and receive
  pointers. The other links and the core are unaffected. That link's shares are
  erasures until it re-aligns and sees a marker, so reads keep their value and
  timing.
* All four channels released from reset together synchronize their frames, zero
  their share arrays and release their clusters on the same frame edge.

Cluster
-------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``cluster_ce_o``
     - out
     - cluster clock enable, high on the ``FrameCycles - 1`` active cycles of every frame
   * - ``cluster_rst_o``
     - out
     - cluster reset, active high, released on a frame edge
   * - ``irq_req_i[7:0]``
     - in
     - interrupt requests of the cluster, sampled in slot 0 of every frame
   * - ``irq_agreed_o[7:0]``
     - out
     - agreed interrupt requests, loaded at the delivery slot of every frame
   * - ``irq_o``
     - out
     - interrupt status ANDed with its enable, any bit

A handshake on any cluster-facing port (AXI, APB, streams) completes only in a cycle
with ``cluster_ce_o`` high. The cluster is clocked through ``cluster_ce_o``, so in the
rest of this page a cycle means such a cluster cycle. Every fault-free channel sees
the same number of cluster cycles in every frame, so identical request streams give
identical responses on identical cluster cycles.

``cluster_rst_o`` is high from the first cycle of a core reset. It falls on the frame
edge chosen by the power-up start (all four channels locked, or three locked and the
start watchdog expired), or, for a channel that joined a running system, at the release
edge of the next restart. A restart raises it in every channel at one edge and releases
it ``RestartHoldFrames`` (18) frames later. These rules are given in
:doc:`specification`, with the command phase, the streams and the interrupts.

AXI4 target
-----------

The AXI4 target has the usual five channels with the ports ``s_axi_aw*``,
``s_axi_w*``, ``s_axi_b*``, ``s_axi_ar*`` and ``s_axi_r*`` listed in ``ldr_top``. The
address is 22 bits (bytes), data 64 bits, strobes 8 bits and the ID ``IdW`` bits.
Every ``s_axi_*`` port is a packed vector ``[Groups-1:0][W-1:0]``, where ``W`` is the
width of one group's signal, and slice ``g`` is the target of processing group ``g``.
With ``Groups`` = 1 the widths are those of release 1.0. Each group's target behaves as
described below, except that another group's bursts and RMW reads can hold its ARREADY
low and another group's writes can delay its B responses, as the specification's section
"Processing groups" sets out.
AxLOCK, AxCACHE and AxPROT are accepted and ignored. An exclusive access is answered
as a normal one with OKAY.

Reads
~~~~~

* At most 8 read bursts are outstanding. Responses come in order, with the ID of the
  burst and RLAST on its last beat.
* The first beat of every read burst is presented on R exactly 32 cluster cycles after
  its AR handshake (``ReadLatency``), whatever the data, faults, erasures, CRC errors
  and scrub activity. With the handshake in cycle ``A``, RVALID of the first beat is
  high in cycle ``A + 32``. The one exception is RREADY backpressure: if beats of
  earlier bursts are still held in the R buffer at ``A + 32``, the first beat follows
  in the cycle after the last of them has left.
* Later beats follow in the next processor slots. A beat is absent (RVALID low) in a
  cycle whose slot belongs to the command phase, a scrub block or the marker, so a
  burst that meets them shows gaps.
* ARREADY is high only when the first beat's slot is free, fewer than 8 bursts are
  outstanding and the R buffer (48 beats) has room for 16 beats, whatever the burst
  asks for. RREADY backpressure stalls new AR handshakes, never a beat already
  accepted. With RREADY held high, ARREADY is never low for want of room.
* ARREADY depends on no AXI input. It is driven from registers, gated only by
  ``rst_ni``, which reaches it combinationally because no port may accept a transfer
  in the first cycle of a reset.
* A read beat whose word is uncorrectable returns zero data with SLVERR. The other
  beats of the burst are unaffected.
* A burst that is not INCR, an INCR burst of more than 16 beats, or a burst that
  crosses a 4 KiB boundary reads no memory and returns ARLEN + 1 beats of zero data
  with SLVERR. Its first beat appears at the constant latency, and no further AR
  handshake happens until its last beat has left.
* A narrow read (ARSIZE below 3) returns, in each beat, the whole 64-bit word that
  holds the beat's address.

Writes
~~~~~~

* Beats of one burst that fall in one 64-bit word are merged. A word whose merged
  strobe is full is written directly. Any other word is written by a read-modify-write
  through the exchange.
* A word whose merged strobe is empty is not written.
* If the read of a read-modify-write is uncorrectable, that word is left unchanged and
  the burst's B response is SLVERR. The other words of the burst are written.
* An illegal write burst (as for reads) consumes its data, writes nothing and answers
  SLVERR.
* B responses leave in AW order, each once every word of its burst is queued for the
  share array.
* AWREADY and WREADY depend on no AXI input. Like ARREADY, they are gated by
  ``rst_ni`` combinationally.

Requests that meet
~~~~~~~~~~~~~~~~~~

Every outcome below is identical in every fault-free channel.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - write, then a read whose AR handshake is after the write's B handshake
     - the read returns the new value
   * - read and a write to the same word in flight at once (AR before the write's B)
     - each beat returns the old or the new value of its word, as the share request of
       that beat falls before or after the write is queued
   * - full write after a partial write to the same word, or the reverse
     - applied in AW order; the later write always wins
   * - two partial writes to the same word
     - applied in AW order, the second merge sees the first
   * - writes to one word with different IDs
     - applied in AW order, B in AW order
   * - scrub or rebuild write-back and a processor write to the same word
     - the processor write wins; the write-back is dropped if the processor write was
       queued in the slot of the scrub read or later
   * - configuration commit and requests in flight
     - configuration written in frame ``n`` is committed at the edge that ends frame
       ``n``, and agreed settings, the schedule included, take effect at the start of
       frame ``n + 2``, so no accepted beat changes slot
   * - read burst that crosses a frame edge, the command phase or a scrub block
     - the first-beat latency is unchanged; later beats show gaps

Two groups on one word
~~~~~~~~~~~~~~~~~~~~~~

With ``Groups`` above 1, each processing group has its own AXI4 target, and every rule
above holds for each target on its own. Requests of different groups to one word are
ordered where they enter the share write queue. Every write to a word is queued in one
order, the same in every fault-free channel, and a read returns the word as that order
has left it at the read's share request. A write whose B handshake comes before another
group's AW or AR handshake is ordered before that request. For two requests in flight
at once the ports give no order, but the outcome is one of those below, and it is the
same in every fault-free channel on the same cluster cycle.

Each group's B responses keep its own AW order, and the B responses of two groups have
no order between them. A wait for another group's request only delays a B response.
Reads keep their constant latency, because contention shows only as ARREADY low.
Every B response below is OKAY unless the read of an RMW is uncorrectable, in which
case that write leaves the word unchanged, answers SLVERR and the other request is
applied alone.

.. list-table::
   :header-rows: 1

   * - requests of groups A and B
     - outcome
   * - full write and full write
     - The word holds the data of one of the two, whole. Either may be queued last.
   * - full write of A, partial write of B
     - The word holds A's data, or A's data with B's bytes. B's bytes over the old word
       never remain. The word holds A's data with B's bytes whenever A's B handshake
       comes before B's AW handshake.
   * - partial write and partial write
     - The word holds the bytes of both, and where the strobes overlap, those of the
       write merged later. The second merge always reads the first.
   * - read of A, write of B (full or partial)
     - Each beat returns the word as it stood before or after B's write was queued, as
       its share request falls before or after that push. A read whose AR handshake
       follows B's B handshake returns B's write.
   * - scrub or rebuild write-back and any of the above
     - The write-back changes nothing seen at the ports. It is dropped if a write of
       either group to the word is queued in the slot of the write-back's write-queue
       lookup or any later slot, up to its own push.
   * - restart and writes not yet queued
     - Every group is flushed at the same edge. A word of a write that is not yet queued
       at the edge is never applied, including one that the write queue has refused. A
       word already queued stays applied.

APB4 registers
--------------

The register file is an APB4 target with a 12-bit byte address and 32-bit registers at
word-aligned offsets. It answers only in cluster cycles, and it reads only agreed or
lockstep-identical state, so a read returns the same data and response in every
fault-free channel on the same cluster cycle.

Every transfer has the usual setup phase followed by an access phase with exactly two
wait states. PREADY is high in the third cluster cycle of the access phase and in no
other cycle. A transfer with its setup phase in cycle ``S`` therefore completes in cycle
``S + 3``.

* PRDATA of a read is the value the register held during the cluster cycle before the
  PREADY cycle. An update made at the end of that cycle is seen by the next read.
* A write takes effect at the end of the PREADY cycle.
* PRDATA is zero in an error response.
* PREADY is low while ``rst_ni`` is low and while the cluster is in reset
  (``cluster_rst_o`` high). An access still open when the cluster reset is asserted,
  including one cut off by a restart, is dropped and changes nothing.
* A transfer is answered with PSLVERR and changes nothing when its address is not the
  offset of a register in the table below (including an address with bits 1..0 not
  zero), when it writes a read-only register, when it writes with PSTRB other than
  ``4'hF`` or when it writes with PPROT[0] low (unprivileged). Reads accept any PPROT
  and ignore PSTRB. PPROT[2:1] are ignored.
* Bits not listed for a register read as zero and ignore writes.

``GROUPS`` reads the ``Groups`` parameter of the build. The reset column of the table
gives the value of the default build (one group).

Configuration registers (RW, ``0x040`` to ``0x058``) are written into shadow registers
and read back from them, so a read returns the last value written even before it is
committed. At the end of the last slot of every frame the shadows are committed. A write
in frame ``n``, the last slot included, is committed at the edge that ends frame ``n``.

* ``LINK_COMP`` and ``IRQ_SOURCE_ENABLE`` take effect from slot 0 of frame ``n + 1``.
* ``SCRUB``, ``REBUILD_RATE``, ``ACCUSE``, ``WATCHDOG`` and ``FRAME_BAND`` are policy
  settings. Their committed values are sent in the record of frame ``n + 1``, and the
  bitwise majority of the channels that have run since the last restart or power-up
  start takes effect at the start of frame ``n + 2`` in every channel. The rule and the
  voters are given in :doc:`specification`, section Agreed policy settings.

``FRAME_BAND.NARROW`` selects the dead band of the locked frame clock. The wide band (0,
the reset value) holds the skew bound at every link phase. The narrow band (1) holds it
only for link phases near a half-cycle step of ``LINK_COMP``, as given in
:doc:`specification`, section Frame skew bound.

A write to ``CMD`` passes the command word, with its reserved bits zero, to the command
phase in the first cluster cycle after the PREADY cycle. It is not held for an edge.
``CMD`` reads back the last word written.

A restart discards every ``CMD`` write whose PREADY cycle falls in the frame that ends at
the restart's edge, the last slot included, and it does so in every channel alike. Such a
write completes with OKAY, but its command is never sent in a record and never reports a
completion. ``CMD`` and ``CMD_STATUS`` read zero from slot 0 of the next frame. A write in
the last slot is the case to note. It reaches the command phase in slot 0 of the next
frame, which is the restart's own cycle, and is dropped there. No slack cycle between
the two lets it through.

``IRQ_STATUS`` bits are set by agreed events only. Bits 7..0 are set in the slot after
the delivery slot of every frame by the agreed requests (``irq_agreed_o``), and bits
12..8 by the fault events in slot 0 after an edge. Bit 12 (``WB_LOST``) is set in slot 0
of frame ``n + 1`` when a ``WB_LOST`` copy loaded at the delivery slot of frame ``n``
is higher than it was. Writing a one clears a bit. When a
set and a clear meet in one cycle the bit stays set. ``IRQ_ENABLE`` acts at once, and
``irq_o`` is high from the cluster cycle after a cycle in which ``IRQ_STATUS &
IRQ_ENABLE`` is nonzero. ``IRQ_STATUS`` and ``irq_o`` are held low while the cluster is
in reset.

``HEALTH[c]`` holds the agreed health word of channel ``c`` from the delivery slot of
every frame. ``REPORT[16c + k]`` holds report slice ``k`` of channel ``c``, loaded at
the delivery slot of every frame ``n`` with ``n mod 16 = k``, so every slice is renewed
once in 16 frames (the slice layout is given in :doc:`specification`). The registers
marked live show the agreed fault state, the stream drop counts and the frame number,
read with the same timing as any other register.

``WB_LOST[c]`` holds the agreed count of scrub and rebuild write-backs lost by channel
``c``. Channel ``c`` sends the count of the edge before frame ``n``, with ``n mod 4 = 0``,
as four nibbles, low nibble first, in bits 31..28 of its health words of frames ``n`` to
``n + 3``. ``WB_LOST[c]`` is loaded with the assembled count at the delivery slot of
frame ``n + 3``, and only when all four nibbles were delivered since the last core reset
or restart. The scrubber passes a loss on in the cycle after it, so a loss in the last
slot of a frame counts for the next frame. A write-back counted in frame ``m`` is
therefore shown from the delivery slot of frame ``4 * floor(m / 4) + 7`` on, at most 7
frames later. Every fault-free channel shows the same four values on the same cluster
cycle.

A restart clears, in its slot-0 cycle, ``IRQ_STATUS``, ``IRQ_ENABLE``, ``CMD``, the
``HEALTH``, ``WB_LOST`` and ``REPORT`` copies and the nibbles gathered for ``WB_LOST``,
and returns every configuration register except ``LINK_COMP`` to its reset value, the
shadow, committed and agreed values alike. ``LINK_COMP`` keeps its shadow and committed
values, so a restart never moves a frame edge. A core reset clears the same state and
also returns ``LINK_COMP`` to its reset value. The restart also clears the lost
write-back count of every channel at its edge, so the counts start again from zero.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - reset
     - fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4c445243``
     - Block identification (ASCII LDRC).

       * ``31:0`` ``VALUE`` identification constant
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010002``
     - Register map version.

       * ``15:0`` ``MINOR`` minor version
       * ``31:16`` ``MAJOR`` major version
   * - ``0x008``
     - ``GROUPS``
     - RO
     - ``0x00000001``
     - Processing groups.

       * ``1:0`` ``COUNT`` number of processing groups (Groups)
   * - ``0x040``
     - ``LINK_COMP``
     - RW
     - ``0x00222222``
     - Link-delay compensation.

       * ``6:0`` ``LINK0`` marker arrival delay of link 0, half cycles
       * ``14:8`` ``LINK1`` marker arrival delay of link 1, half cycles
       * ``22:16`` ``LINK2`` marker arrival delay of link 2, half cycles
   * - ``0x044``
     - ``SCRUB``
     - RW
     - ``0x00000001``
     - Scrubber.

       * ``0`` ``ENABLE`` scrub enable
       * ``5:4`` ``PERIOD`` scrub in frames n with n mod 2**PERIOD equal to 0
   * - ``0x048``
     - ``REBUILD_RATE``
     - RW
     - ``0x00000006``
     - Rebuild slot rate.

       * ``3:0`` ``RATE`` schedule setting while a pass runs
   * - ``0x04c``
     - ``ACCUSE``
     - RW
     - ``0x00040010``
     - Accusation policy.

       * ``15:0`` ``THRESHOLD`` errors per window that accuse a channel
       * ``19:16`` ``WINDOW`` window of 2**WINDOW frames
   * - ``0x050``
     - ``WATCHDOG``
     - RW
     - ``0x00000404``
     - Watchdogs.

       * ``7:0`` ``CMD`` command watchdog, frames
       * ``15:8`` ``START`` start watchdog, frames
   * - ``0x054``
     - ``IRQ_SOURCE_ENABLE``
     - RW
     - ``0xffffffff``
     - Agreed request enables.

       * ``7:0`` ``SOURCE0`` requests 7 to 0 of source channel 0
       * ``15:8`` ``SOURCE1`` requests of source channel 1
       * ``23:16`` ``SOURCE2`` requests of source channel 2
       * ``31:24`` ``SOURCE3`` requests of source channel 3
   * - ``0x058``
     - ``FRAME_BAND``
     - RW
     - ``0x00000000``
     - Locked dead band of the frame clock.

       * ``0`` ``NARROW`` narrow dead band when set, wide band when clear
   * - ``0x080``
     - ``CMD``
     - RW
     - ``0x00000000``
     - Command word.

       * ``3:0`` ``OP`` operation (cmd_op_e)
       * ``5:4`` ``TARGET`` target channel
       * ``15:8`` ``SEQ`` sequence tag
   * - ``0x084``
     - ``CMD_STATUS``
     - RO
     - live
     - Command status.

       * ``0`` ``BUSY`` local command word not yet executed or expired
       * ``1`` ``FAILED`` the command of SEQ expired or had no effect
       * ``15:8`` ``SEQ`` tag of the last command executed or expired
   * - ``0x0c0``
     - ``IRQ_STATUS``
     - W1C
     - ``0x00000000``
     - Interrupt status.

       * ``7:0`` ``REQUEST`` agreed request i seen at a delivery slot
       * ``8`` ``EXCLUDE`` a channel was excluded
       * ``9`` ``INCLUDE`` a channel was included
       * ``10`` ``REBUILD_DONE`` a rebuild pass was decided
       * ``11`` ``CMD_DONE`` a command executed or expired
       * ``12`` ``WB_LOST`` an agreed lost write-back count rose
   * - ``0x0c4``
     - ``IRQ_ENABLE``
     - RW
     - ``0x00000000``
     - Interrupt enable, bits as IRQ_STATUS.

       * ``7:0`` ``REQUEST``
       * ``8`` ``EXCLUDE``
       * ``9`` ``INCLUDE``
       * ``10`` ``REBUILD_DONE``
       * ``11`` ``CMD_DONE``
       * ``12`` ``WB_LOST``
   * - ``0x0c8``
     - ``IRQ_AGREED``
     - RO
     - live
     - Agreed requests of the last delivery.

       * ``7:0`` ``REQUEST`` as on irq_agreed_o
   * - ``0x100``
     - ``FAULT_STATUS``
     - RO
     - live
     - Agreed fault state.

       * ``3:0`` ``EXCLUDE`` exclusion mask
       * ``4`` ``ERASURE`` decoder erasure mode, any channel excluded
       * ``5`` ``ADOPTED`` this channel holds the agreed state
       * ``6`` ``CLUSTER_RUN`` cluster out of reset
       * ``9:8`` ``START_STATE`` 0 waiting, 1 started at power-up, 2 late join held
   * - ``0x104``
     - ``REBUILD_STATUS``
     - RO
     - live
     - Rebuild pass.

       * ``0`` ``ACTIVE`` pass runs or awaits its decision
       * ``1`` ``FAILED`` last pass read an uncorrectable word or lost a write-back
       * ``2`` ``WB_LOST`` last pass failed on a lost rebuild write-back
       * ``5:4`` ``TARGET`` channel being rebuilt
       * ``15:8`` ``PROGRESS`` top 8 bits of the word pointer
   * - ``0x108``
     - ``FRAME``
     - RO
     - live
     - Frame number.

       * ``15:0`` ``NUMBER`` current frame number
   * - ``0x110`` to ``0x11c``
     - ``DROP_COUNT``
     - RO
     - live
     - Stream words dropped, one register per source channel.

       * ``15:0`` ``COUNT`` saturating count
   * - ``0x120`` to ``0x12c``
     - ``WB_LOST``
     - RO
     - ``0x00000000``
     - Agreed lost write-backs, one register per channel.

       * ``15:0`` ``COUNT`` saturating count of scrub and rebuild write-backs lost
   * - ``0x140`` to ``0x14c``
     - ``HEALTH``
     - RO
     - ``0x00000000``
     - Agreed health word, one register per channel.

       * ``3:0`` ``EXCLUDE`` exclusion mask held by the channel
       * ``4`` ``REBUILD_LOST`` rebuild write-back lost in the current or last pass
       * ``7`` ``ERASURE`` decoder mode of the channel
       * ``11:8`` ``ACCUSE`` channels it accuses
       * ``12`` ``LOCKED`` frame clock runs and share array initialized
       * ``13`` ``STARTED`` cluster released since its core reset
       * ``14`` ``ADOPTED`` holds the agreed fault state
       * ``15`` ``REBUILD_ACTIVE`` rebuild pass runs
       * ``17:16`` ``REBUILD_TARGET`` rebuild target
       * ``18`` ``REBUILD_ERROR`` uncorrectable word or lost write-back in the current or last pass
       * ``19`` ``CLUSTER_HOLD`` cluster held by a restart or a late join
       * ``27:20`` ``REBUILD_PROGRESS`` top 8 bits of the rebuild pointer
       * ``31:28`` ``WB_LOST_NIBBLE`` nibble n mod 4 of the lost write-back count, frame n
   * - ``0x400`` to ``0x4fc``
     - ``REPORT``
     - RO
     - ``0x00000000``
     - Agreed report slices, slice k of channel c at index 16c + k.

       * ``31:0`` ``VALUE`` report slice

Streams
-------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``s_axis_tdata_i[63:0]``, ``tkeep_i[7:0]``, ``tlast_i``, ``tvalid_i``
     - in
     - this channel's single-source input
   * - ``s_axis_tready_o``
     - out
     - high in an active cycle while the cluster runs and the two-word input buffer
       has room
   * - ``m_axis_tdata_o[63:0]``, ``tkeep_o[7:0]``, ``tlast_o``
     - out
     - agreed word, keep and last as the source sent them
   * - ``m_axis_tid_o[1:0]``
     - out
     - source channel of the word
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - handshake of the 16-word output FIFO

A word accepted on ``s_axis`` in channel ``k`` is sent in ``k``'s record of the next
frame whose slot 0 finds room for a whole frame's delivery in the output FIFO, and it
appears on ``m_axis`` of every fault-free channel, from the active cycle after the delivery slot of that frame
and on the same cluster cycle in each. Words leave in the order source 0 to 3, word 0
before word 1. The flow control and the drop rule are given in :doc:`specification`.

Links
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``tx_data_o[l]``
     - out
     - one 40-bit flit per core cycle to the PHY of link ``l``
   * - ``rx_valid_i[l]``
     - in
     - receive word valid, in ``rx_clk_i[l]``'s domain
   * - ``rx_data_i[l]``
     - in
     - 40-bit receive word with an unknown fixed bit rotation

Link ``l`` of channel ``k`` connects to channel ``(k + 1 + l) mod 4``. The flit format,
CRC and control flits are given in :doc:`specification`. The PHY adds a fixed
latency of 12 cycles and delivers a continuous word stream in its recovered clock.
``tx_data_o`` is zero while the core domain is in reset.

Timing
------

Every port is timed against the core clock except the receive ports of a link, which are
timed against that link's receive clock. Both clocks are 480 MHz (2,083 ps) in the
reference flow. The budgets below leave 40% of the period to the logic outside the
block on each side, and they give every port a minimum delay as well as a maximum.

.. list-table::
   :header-rows: 1

   * - ports
     - clock
     - maximum delay
     - minimum delay
   * - every input except the clocks and the receive ports
     - ``clk_i``
     - arrives up to 833 ps after the edge
     - changes no earlier than 104 ps after the edge
   * - ``rx_rst_ni[l]``, ``rx_valid_i[l]``, ``rx_data_i[l]``
     - ``rx_clk_i[l]``
     - arrives up to 833 ps after the edge
     - changes no earlier than 104 ps after the edge
   * - every output
     - ``clk_i``
     - valid 833 ps before the next edge
     - held until 104 ps after the edge

A combinational path from an input to an output therefore has 417 ps inside the block
at the slow corner, and its hold requirement is met by the input's own minimum delay.
``channel_id_i`` is a strap that never changes after power-up, so no path from it is
timed. The receive clocks are asynchronous to the core clock, and the block takes care
of every crossing itself.

Combinational paths
~~~~~~~~~~~~~~~~~~~

The outputs below depend on an input in the same cycle. The list is taken from the
synthesized netlist at full size, and every other output comes from a register. Each
path is timed with the budgets above. The longest takes 185 ps (``rst_ni`` to
``s_axi_arready_o``) at the slow corner before placement, against the 417 ps the
budgets leave.

.. list-table::
   :header-rows: 1

   * - output
     - from
     - reason kept
   * - ``cluster_rst_o``
     - ``rst_ni``
     - high from the first cycle of a core reset
   * - ``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_bvalid_o``, ``s_axi_arready_o``,
       ``s_axi_rvalid_o``
     - ``rst_ni``
     - every ready and valid of the AXI target is low from the first cycle of a core
       reset
   * - ``s_axis_tready_o``, ``m_axis_tvalid_o``
     - ``rst_ni``
     - stream handshakes are low from the first cycle of a core reset
   * - ``irq_agreed_o``, ``irq_o``
     - ``rst_ni``
     - interrupt outputs are low from the first cycle of a core reset
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - ``rst_ni``
     - the APB response is low from the first cycle of a core reset

Every one of these paths runs from ``rst_ni`` only. No bus payload, valid or select
reaches an output in the same cycle. ``make synth`` lists the paths with their delays.

Second tier ports and parameters
--------------------------------

The RTL of the second tier is not yet built, and the ports of ``ldr_top`` do not yet
include it. The ports and parameters below are the planned ones. Their behaviour, with the outcome of every pair of
requests that meet on one tier-2 word, is given in :doc:`specification`, section Second
tier. The shared constants are in ``ldr_t2_pkg``.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``T2WordsLog2``
     - 28
     - log2 of the tier-2 words, the same in every channel; tests use 12
   * - ``T2ShareBase``
     - ``0``
     - byte address of the share region at the manager, a multiple of 2,048
   * - ``MgrAddrW``
     - 32
     - manager address width, at least ``T2WordsLog2 + 2`` and enough for the base
   * - ``T2FetchSlots``
     - 1040
     - acceptance to the transmit slot of a tier-2 read's first beat, at most
       ``FrameCycles - 128``; tests use 256 at 512-cycle frames
   * - ``PwbLeaveSlots``
     - 1088
     - close of a pending write to its leave from the buffer; tests use 304 at
       512-cycle frames

Share ``w`` of this channel is held at manager byte address ``T2ShareBase + 4 w``.
No register changes the base, so the zero fill, a restart and every later access use
the same region.

Tier-2 target, per group
~~~~~~~~~~~~~~~~~~~~~~~~

Each group has a second AXI4 target for the tier-2 window, with the same channels,
directions and handshake rules as ``s_axi_*`` and the widths below. Every port is a
packed vector ``[Groups-1:0][W-1:0]`` whose slice ``g`` belongs to group ``g``. The
tier-2 window holds ``2**T2WordsLog2`` words, and with ``T2WordsLog2`` below 28 the word
address is taken from the low bits of ``AxADDR[30:3]``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width per group
   * - ``s2_axi_awid_i``, ``s2_axi_arid_i``
     - in
     - ``IdW``
   * - ``s2_axi_awaddr_i``, ``s2_axi_araddr_i``
     - in
     - 31
   * - ``s2_axi_awlen_i``, ``s2_axi_arlen_i``
     - in
     - 8
   * - ``s2_axi_awsize_i``, ``s2_axi_arsize_i``, ``s2_axi_awprot_i``, ``s2_axi_arprot_i``
     - in
     - 3
   * - ``s2_axi_awburst_i``, ``s2_axi_arburst_i``
     - in
     - 2
   * - ``s2_axi_awlock_i``, ``s2_axi_arlock_i``
     - in
     - 1
   * - ``s2_axi_awcache_i``, ``s2_axi_arcache_i``
     - in
     - 4
   * - ``s2_axi_awvalid_i``, ``s2_axi_wvalid_i``, ``s2_axi_wlast_i``,
       ``s2_axi_arvalid_i``, ``s2_axi_bready_i``, ``s2_axi_rready_i``
     - in
     - 1
   * - ``s2_axi_wdata_i``
     - in
     - 64
   * - ``s2_axi_wstrb_i``
     - in
     - 8
   * - ``s2_axi_awready_o``, ``s2_axi_wready_o``, ``s2_axi_arready_o``,
       ``s2_axi_bvalid_o``, ``s2_axi_rvalid_o``, ``s2_axi_rlast_o``
     - out
     - 1
   * - ``s2_axi_bid_o``, ``s2_axi_rid_o``
     - out
     - ``IdW``
   * - ``s2_axi_bresp_o``, ``s2_axi_rresp_o``
     - out
     - 2
   * - ``s2_axi_rdata_o``
     - out
     - 64

The target keeps the read, write and burst rules of the first tier: 8 read bursts
outstanding, responses in order, INCR bursts of up to 16 beats, partial words written
by read-modify-write through the exchange, and the same SLVERR answers for other bursts
and 4 KiB crossings. Its first beat comes ``T2FetchSlots + 27`` cluster cycles after
the AR handshake (1,067 at full size), with the exception for RREADY backpressure that
the first target has. Until tier 2 opens, every access is answered
with SLVERR.

Controller manager
~~~~~~~~~~~~~~~~~~

One AXI4 manager per channel leads to the LPDDR5 controller. It runs on ``clk_i`` in
every cycle, slack cycles included, and is reset by ``rst_ni``. The controller's port
must be reset with the channel's core reset.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``m_axi_awid_o``, ``m_axi_arid_o``, ``m_axi_bid_i``, ``m_axi_rid_i``
     - out, out, in, in
     - 6
   * - ``m_axi_awaddr_o``, ``m_axi_araddr_o``
     - out
     - ``MgrAddrW``
   * - ``m_axi_awlen_o``, ``m_axi_arlen_o``
     - out
     - 8, at most 15
   * - ``m_axi_awsize_o``, ``m_axi_arsize_o``
     - out
     - 3, always 2 (4 bytes)
   * - ``m_axi_awburst_o``, ``m_axi_arburst_o``
     - out
     - 2, always INCR
   * - ``m_axi_awlock_o``, ``m_axi_arlock_o``
     - out
     - 1, always 0
   * - ``m_axi_awcache_o``, ``m_axi_arcache_o``
     - out
     - 4, always ``4'b0011``
   * - ``m_axi_awprot_o``, ``m_axi_arprot_o``
     - out
     - 3, always ``3'b000``
   * - ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_wlast_o``, ``m_axi_arvalid_o``,
       ``m_axi_bready_o``, ``m_axi_rready_o``
     - out
     - 1
   * - ``m_axi_awready_i``, ``m_axi_wready_i``, ``m_axi_arready_i``, ``m_axi_bvalid_i``,
       ``m_axi_rvalid_i``, ``m_axi_rlast_i``
     - in
     - 1
   * - ``m_axi_wdata_o``, ``m_axi_rdata_i``
     - out, in
     - 32, one share per beat
   * - ``m_axi_wstrb_o``
     - out
     - 4, ``4'hF``, or ``4'h0`` for a word of a scrub block that is not written back
   * - ``m_axi_bresp_i``, ``m_axi_rresp_i``
     - in
     - 2

Every write uses ID 0, so writes and their B responses stay in push order. A read's ID
names its landing entry and allocation (``t2_tag_t``). The manager keeps at most 14
reads and 12 writes outstanding, and ``m_axi_bready_o`` and ``m_axi_rready_o`` are high
in every cycle outside reset. No request crosses a 4 KiB boundary. The
controller must meet the worst case stated in :doc:`specification`, section Controller
service time. Every handshake of ``s2_axi`` is independent of the ``m_axi`` inputs.

Simulation access
-----------------

The testbench may read and write one channel's stored shares through the simulation
model of the SRAM wrapper, to inject corrupted shares. Word ``w`` of a channel is
stored in bank ``w mod 4``, at row ``w / 4``:

``<ldr_top instance>.u_share.gen_bank[B].u_sram.mem[R]``

with ``B = w[1:0]`` and ``R = w[WordsLog2-1:2]``. The bank index must be a constant in
the hierarchical name, so a testbench selects it with a case statement. A write still
in the write queue is not in ``mem`` yet. A backdoor access is safe once the word has
had a few slots with no processor write to its bank.
