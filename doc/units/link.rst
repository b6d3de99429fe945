ldr_link
========

Each channel has three ``ldr_link`` instances, one per neighbour. A link sends one
40-bit flit per core cycle, finds the flit boundary in the words its PHY delivers,
counts slots after each marker and writes every slot into an elastic buffer on the
recovered receive clock. The core reads that buffer at a fixed slot distance and trusts
an entry only when a synchronized written count shows it. Marker arrivals cross into the
core domain for the frame clock, together with the fields the marker carries.

The receive half runs on ``rx_clk_i`` with ``rx_rst_ni``. Everything else, including
the read side of the buffer, runs on ``clk_i`` with ``rst_ni``. Signals cross between
the two only through ``ldr_sync_bit`` and ``ldr_sync_gray``, plus two data paths that
are held stable while a synchronized count or toggle announces them. The block
constraints (``syn/constraint.sdc``) bound every path between a receive clock and the
core clock to 1,500 ps, as :doc:`layout` explains.

.. list-table:: Files
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/ldr_link.sv``
     - transmit register, crossings, marker hand-over, release, status
   * - ``rtl/ldr_link_rx.sv``
     - delineation, slot counting, buffer write, marker hold register
   * - ``rtl/ldr_link_ebuf.sv``
     - 64-entry buffer array, written on the receive clock, read asynchronously
   * - ``rtl/ldr_link_pkg.sv``
     - buffer geometry, delineation counts, entry and marker records
   * - ``rtl/ldr_sync_bit.sv``, ``rtl/ldr_sync_gray.sv``
     - synchronizer wrappers
   * - ``rtl/chk/ldr_link_chk.sv``
     - bound assertions
   * - ``dv/common/ldr_phy_model.sv``
     - PHY model for the unit and top-level testbenches

The only parameter is ``FrameCycles``, which must match the frame clock. The receive
side uses it to know where a frame can end.

Transmit
--------

``tx_data_o`` is a register. At the end of every core cycle it loads one of:

* ``make_flit(tx.payload ^ key, 0, slot)`` when ``tbase.tx_ctrl`` is ``CtrlNone``, with
  the low two bits of ``tbase.slot`` choosing the data coset;
* ``make_flit({CtrlIdle, key[27:0]}, 1)`` for an idle flit;
* otherwise a control flit whose payload is ``{tbase.tx_ctrl, tbase.frame,
  tbase.tx_state, tbase.tx_subframe}``.

``key`` is the scrambler word. It is the seed ``ScramblerSeed`` in an active cycle whose
slot is a multiple of 256, and otherwise the running register ``tx_key_q``, which steps
once (32 bits of the m-sequence) in every active cycle and every idle cycle. Slot ``s``
therefore carries ``K(s mod 256)``. ``ldr_link_pkg::scrambler_step`` computes the step,
and ``scrambler_word`` gives ``K(j)`` for a monitor that reads shares off the line.

``tx_data_o`` is zero during a core reset and for ``QuietFlits`` = 4 cycles after it,
so a peer sees at least ``LossFlits`` failed flits and loses alignment even after a
one-cycle reset. The payload of transmit slot ``n`` is on ``tx_data_o`` in the cycle
after slot ``n``, which is slot ``A+6`` of the read pipeline.

Receive alignment
-----------------

The PHY delivers 40-bit words that are the serial stream cut at an unknown bit offset.
The receiver keeps the previous word and takes a 40-bit window out of the 80-bit pair
at its current offset, so a flit is complete in the cycle its last bits arrive. The
window's syndrome is compared with the control coset and the four data cosets in that
same cycle, straight from ``rx_data_i``, and the five results are registered. We added
no input register in front of the shift, because the read budget has no cycle for it.

A window is good when it passes the check of any data coset, or passes the control
check with a kind a sender can produce. The aligner does not know the slot, so the slot
check is left to slot counting. Three control cases count as failures even with a
correct CRC: an unknown kind, a marker or beacon fewer than ``MarkerGap`` cycles after
the last one, and a third slack flit in a row.

The scrambler makes the line independent of the shares. Without it a regular payload
stream (all zero after a core reset, constant or counting) could pass a check at some
wrong offset often enough to hold the aligner in sync there. With it a window at a wrong
offset passes one of the five checks about once in 51 flits, at no fixed spacing, so a
false presync is rare and a false sync is lost within a few flits. The data cosets also
change from slot to slot. With them no regular line (zero, one, constant, counting,
walking-one or alternating payloads) passes a check at a wrong rotation in two windows
in a row, where one data coset lets a counting line pass 63 in a row. This is what a
payload stream equal to the key would leave on the line. ``dv/link/flit_cosets.py``,
run by ``make test-link``, checks it together with the coset rules.

.. list-table:: Delineation
   :header-rows: 1

   * - state
     - good window
     - failed window
   * - hunt
     - go to presync with a count of 1
     - slip the offset by one bit (a word with ``rx_valid_i`` low does not slip)
   * - presync
     - count, sync after ``PresyncFlits`` = 4 good windows in a row
     - slip the offset, back to hunt
   * - sync
     - clear the failure count
     - count, back to hunt (slipping) after ``LossFlits`` = 4 failures in a row

A word with ``rx_valid_i`` low is a failure. Hunting tries one offset per cycle, so a
link with live traffic aligns within 40 + 4 cycles of a clean lock, and then needs a
marker before it writes any slot.

Slot counting and the buffer write
----------------------------------

In sync, every flit goes through a second receive stage:

* A marker sets the slot count to 0 and takes the frame number from the flit. A beacon
  does the same with slot ``subframe * BeaconPeriod``. Either is written to the buffer
  as the entry of that slot, marked as not data.
* A data flit and a failed flit each take the next slot. A failed flit is written with
  its data flag clear, and its CRC failure is counted. A data flit is written
  descrambled, with the key of its slot, which the receive side steps along with the
  slot count and restarts at each marker, beacon and multiple of 256.
* Once framed, a data flit counts as data only if its coset is that of the slot it
  takes, the slot count plus one modulo 4 (slot 1 after a parked flit). Otherwise it is
  a failed flit like any other.
* Slack and idle flits hold no slot.

Before the first marker after alignment the link is not framed and writes nothing.

Once the slot count reaches ``FrameCycles - 2``, only slack and a marker can follow.

* A failed flit there is *parked*. It takes the next position, written as slot 0 of the
  next frame with the data flag clear, but no slot.
* If good data follows, the parked flit was the marker. The data is slot 1 of the next
  frame, and the link hands over an inferred marker whose base is the parked position.
* If good slack or a marker follows, the parked flit was slack, and its position stays
  unused.
* A second failure, or data with nothing parked, drops framing until the next marker.

A lost marker, slack flit or beacon therefore costs that flit only. A beacon inside a
frame (slot 256, 512 and so on) takes its slot like any flit, so losing it costs that
slot.

Slipped flits
-------------

A PHY that repeats or skips a flit with a good CRC leaves the aligner in sync, but every
later data flit of the frame then carries the coset of a neighbouring slot. Slot
counting fails each of them, so its slot is written with the data flag clear and one
``crc_error`` pulse follows, as for a bit error. The frame tail handles the end of the
frame as usual. After a repeat the sender's last data flit arrives in the tail, fails,
is parked and is then taken as slack. After a skip the last slot is never written, so
its release finds a stale tag and reports it missing. The next marker restarts the slot
count and the link is clean again. The counts per slip are given in the specification,
section "Link flits".

The check needs no extra stage. The first stage registers four coset matches instead of
one, and the second stage selects one of them with the low two bits of the slot count.
Neither the release nor the core side changes, so the read latency is that of the
timing budget below.

Every framed flit that holds a slot also takes the next *position*, a free-running
8-bit count on the receive side. The buffer address is the low six bits of the
position. Each entry carries its tag (low eight frame bits and the 12-bit slot) and a
data flag that is set only for a data flit with a good CRC. The position of each marker
and beacon is the base of its frame. ``PosW`` is 8 so that a beacon slot, a multiple of
256, adds nothing to its base.

The written count published to the core is the position of the newest entry. It
changes in the same receive edge as the entry, by at most one, and crosses through
``ldr_sync_gray``.

Refused writes
--------------

The core publishes a release pointer, the position after the newest entry it released
(see below), through a second ``ldr_sync_gray``. The receive side refuses a write whose
position is ``GuardLimit`` = 56 or more past the synchronized pointer, because the entry
it would overwrite (64 positions back) may not have been released yet. A refused write
also drops framing, so nothing is written until the next marker is accepted. A marker
that is refused this way still reaches the frame clock, but with no base.

Release
-------

xsched drives ``rd_en``, ``rd_slot`` and ``rd_frame`` in an active cycle. In that cycle
the link picks the base of ``rd_frame`` from the two newest accepted markers, or from a
marker that is being handed over in the same cycle. The entry position is the base plus
``rd_slot``. ``rd_data`` and ``rd_ok`` are registered and hold through slack cycles.

.. list-table:: Release outcome
   :header-rows: 1

   * - condition
     - ``rd_ok``
     - ``rd_data``
     - ``stat.missing``
   * - no base for ``rd_frame``, or the written count does not cover the position
     - 0
     - 0
     - pulse
   * - covered, tag mismatch (stale entry)
     - 0
     - entry data
     - pulse
   * - covered, tag match, data flag clear (failed CRC, marker, beacon)
     - 0
     - entry data
     - none
   * - covered, tag match, data flag set
     - 1
     - entry data
     - none

A position is covered when the synchronized written count is between the position and
the position plus ``ReadWindow`` - 1 = 47. The lower bound is the rule that no entry is
read before its write is seen. The upper bound keeps the read clear of the next write to
the same address, since the receive side writes at most one entry per receive cycle and
the count lags it by about three. Timing alone never qualifies a read.

A written count that moves by more than ``StepLimit`` = 2 in one core cycle means that
the receive side was reset, so both bases are dropped until the next marker.

The release pointer follows the position after the newest covered release. It moves by
one step a cycle, up or down, so that its Gray code changes one bit at a time. While no
base is valid, or a release finds no base, it follows the written count instead, so a
link that has not been read for a while is not refused for ever.

Marker hand-over
----------------

An accepted marker or beacon loads a hold register on the receive side with its kind,
frame, state, sub-frame, base and a base-valid flag, and flips a toggle. The toggle
crosses through ``ldr_sync_half``, which has two flops on the rising edge and, beside them,
two on the falling edge followed by a rising-edge flop. The first of the two outputs to
change is the arrival. The cycle after the core sees it change, ``marker.arrive`` is high
for one cycle, with ``marker.early`` set when the falling-edge output changed, which means
the toggle was sampled half a cycle earlier. ``marker.kind``, ``frame``, ``state`` and
``subframe`` take the held values, which stay until the next arrival. The toggle is
ignored for the first ``PrimeCycles`` = 3 cycles after a core reset, and a toggle change
whose hold register carries no marker kind (a receive reset) is not an arrival.

An inferred marker flips the toggle too, with its ``seen`` flag clear. It gives the core
a frame base, but no ``marker.arrive``, because it is known one flit after the marker
would have arrived and its time would mislead the phase detector. The frame clock sees
that link as missing for one frame.

We measured the marker latency ``L`` from the sender's frame-edge cycle to
``marker.arrive`` at a receiver with an aligned frame and clocks 30 ppm apart, so that
the phase sweeps. ``L`` follows the recovered clock phase less the receiver's frame skew
(``x``, in cycles). In half cycles (twice the cycle less ``marker.early``) the code is
one offset plus ``floor(2x)``, so a link whose ``x`` sweeps one cycle spans three codes
and one cycle of ``L``. At the testbench's phases of 0.37 and 0.61 ``L`` is 17 to 18 and
18 to 19 cycles. ``ldr_pkg::LinkCompReset`` is 34 half cycles, which matches the shorter
link.

Link status
-----------

``stat.aligned`` and ``marker.aligned`` are the synchronized sync state.
``stat.crc_error`` pulses once per failed flit with ``rx_valid_i`` high, counted in
sync. The failures cross as a 6-bit Gray count, and the core pulses once per cycle
until it has caught up. A step of more than ``CrcStepLimit`` = 4 is taken as a receive
reset and produces no pulses. ``stat.missing`` is described above.

Resets
------

A receive reset clears the aligner, framing, positions, the hold register, the failure
count and the receive side of the synchronizers. It does not touch the buffer entries.
The written count returns to zero, which the core reads as a restart, and the link is
missing until it has aligned and accepted a marker. A core reset clears the transmit
register, the release side and the core side of the synchronizers, and is followed by
the quiet flits described under `Transmit`_. No release is trusted until a marker
arrives after it.

Before the quiet flits, a core reset shorter than ``LossFlits`` cycles sent fewer than
four zero flits. A peer stayed in sync through them, counted them as failed slots and kept
the reset channel's last marker state fresh in its frame clock for up to a frame, while
a longer reset made the peer lose alignment at once. The quiet flits make every reset
length look the same.

Timing budget
-------------

Slots are counted from the AR handshake (slot ``A``) as in the specification's read
pipeline, for a sender and receiver with aligned frames.

.. list-table::
   :header-rows: 1

   * - slot
     - step
   * - A+5
     - payload on ``tx.payload``, loaded into ``tx_data_o`` at the end of the slot
   * - A+18
     - last bits of the flit on ``rx_data_i``, window and CRC check registered
   * - A+19
     - slot counting, buffer write and written count registered
   * - A+20, A+21
     - written count through the two synchronizer stages
   * - A+28
     - release request for transmit slot ``A+5`` (D = 23), ``rd_data`` and ``rd_ok``
       valid in A+29

The recovered clock phase adds up to one cycle to the receive steps.

.. list-table:: Release margin, D = 23
   :header-rows: 1

   * - receiver frame against sender
     - earliest delay with every slot released
     - latest delay with every slot released
   * - 5.82 cycles ahead
     - 23 (no slot of margin)
     - 64 or more
   * - 5.82 cycles behind
     - 12 (11 slots of margin)
     - 57

The skew of 5.82 cycles is the frame clock's bound after a lost marker (5 cycles) plus the
drift of one frame.

Clock-domain crossings
----------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - crossing
   * - written count (8 bits)
     - receive to core
     - ``ldr_sync_gray``
   * - failure count (6 bits)
     - receive to core
     - ``ldr_sync_gray``
   * - release pointer (8 bits)
     - core to receive
     - ``ldr_sync_gray``
   * - marker toggle, sync state
     - receive to core
     - ``ldr_sync_bit``
   * - buffer entries
     - receive to core
     - held, announced by the written count, maximum delay of one core period
   * - marker hold register
     - receive to core
     - held, announced by the toggle, maximum delay of one core period

PHY model
---------

``ldr_phy_model`` (testbench code, ``timeprecision 1fs``) stands for one direction of a
SerDes lane. ``rx_clk_o`` is ``tx_clk_i`` delayed by a programmable phase. The word on
``rx_data_o`` during cycle ``c`` of that clock carries the flit that was on
``tx_data_i`` during cycle ``c - Latency`` (12), cut from the serial stream at the
current rotation so that the flit's last bits share the word with the start of the next
flit. Data change 5 ps after the recovered edge.

Verilator takes the right-hand side of a delayed nonblocking assignment when the delay
ends. With a phase of half a cycle or more the recovered edge would then show the level
of the next transmit edge, and the clock would run half a cycle early. The parameter
``ExactPhase`` (default 0) avoids this by scheduling such an edge from the next transmit
edge with the opposite level, so every phase up to one cycle holds. The link and
top-level testbenches set it. The gate-level testbench runs in Icarus and keeps the
default.

.. list-table::
   :header-rows: 1

   * - task
     - effect
   * - ``relock(rotation)``
     - ``rx_valid_o`` low with random data for 6 cycles, then the new rotation (0 to 39,
       or -1 for a random one)
   * - ``set_phase(offset)``
     - recovered clock delay in picoseconds; call it while dropped or relocking
   * - ``set_drop(on)``
     - ``rx_valid_o`` low and random data while on
   * - ``flip_bits(mask)``
     - XOR into the next flit to enter the line, before rotation
   * - ``tamper_payload(mask)``
     - XOR into the payload of the next data flit and rebuild its CRC, as a faulty sender
   * - ``set_extra_delay(cycles)``
     - whole cycles added to the latency, for a late or two-faced sender
   * - ``repeat_flit()``
     - the next data flit to enter the line is sent twice, and the line stays one flit
       later
   * - ``drop_flit()``
     - the next data flit to enter the line is skipped, and the line stays one flit
       earlier

``set_extra_delay`` moves the 40-bit words, not the flits, so a change in traffic
breaks the flit at the seam unless the rotation is 0, and it lands on whatever flit is
passing. ``repeat_flit`` and ``drop_flit`` act on a whole data flit with its CRC
intact. Both keep the extra delay and add their own offset (``slip``), and they count in
``repeats_done`` and ``drops_done``.

``last_fault_flit``, ``flips_done`` and ``tampers_done`` let a testbench find the flit a
fault landed on, and ``last_fault_flit`` also holds the repeated or skipped flit. The
model declares its own time unit and the RTL declares none, so a testbench that
compiles both must set a default time scale (Verilator ``--timescale 1ps/1fs`` or
``-Wno-TIMESCALEMOD``).

Verification
------------

The testbench (``make test-link``) connects two nodes back to back through two PHY
models. Each node has its own core clock, a frame counter of 512 cycles with slack, a
release model at delay D and the link. Node 1 picks its slack to hold a skew target
against node 0. Every transmitted slot is logged, and every release with ``rd_ok`` must
return the logged payload. In a clean window every slot must be released except those
hit by a single-bit error and the marker and beacon slots. Runs start from random
register state (``+verilator+rand+reset+2``) with fixed seeds and assertions on.

.. list-table::
   :header-rows: 1

   * - run
     - what it checks
   * - ``traffic``
     - clocks at +100 and -100 ppm, random rotation at every lock. Clean traffic both
       ways. 40 single-bit errors, each one ``crc_error`` pulse and an erasure of its own
       slot only. 20 tampered payloads, delivered with ``rd_ok``. A 30-cycle drop, a
       relock, receive resets at random phases and late in a frame, core resets of
       either node, beacons, a listening sender with a relock, and a sender 1 to 8 cycles
       late. Recovery within 4 frames each.
   * - ``latency``
     - clocks 30 ppm apart, 598 arrivals over both links. At each receiver ``L`` must
       span at most one cycle and the half-cycle code at most three values, with
       arrivals on both clock edges. Every code away from a half-cycle boundary must be
       ``floor(2x)`` plus one offset shared by both links (35). Every arrival carries the
       fields sent, and none is false
   * - ``margin_ahead``, ``margin_behind``
     - skew of -5.82 and +5.82 cycles, three PHY phases, release delay swept down and up
       from 23; D = 23 must release every slot
   * - ``marker_gap``
     - one data flit per frame, 8 down to 1 slots after the marker, turned into a
       marker or beacon with a good control CRC. Each must give one ``crc_error`` pulse
       and an erasure of its own slot, with one arrival per frame and every other slot
       released
   * - ``control_loss``
     - single-bit errors on 8 markers (senders with slack 1 and with 0 to 2), 6 slack
       flits and 8 beacons (slot 0 and slot 256). The receiver stays strict throughout,
       so every data slot must be released, with one ``crc_error`` pulse per lost flit
   * - ``slack_run``
     - node 0 ends eight frames with three or four slack flits in a row, four of each.
       Node 1 must show one ``crc_error`` pulse for each slack flit past the second, 12
       in all, erase no data slot and keep its marker arrivals
   * - ``short_reset``
     - core resets of 1, 2 and 3 cycles of either node. The peer must lose alignment
       within 40 cycles, and the link must then release every slot
   * - ``payloads``
     - all-zero, all-one, constant and counting payloads, 40 relocks each with the
       rotation moved by 17 or 23 bits, so that the receiver hunts across many false
       offsets. Every entry into sync must be at the PHY rotation, no marker arrival may
       be false, and every slot must be released after each relock. Without the
       scrambler and with a single data coset a counting payload holds a false lock
   * - ``slip``
     - 8 repeated and 8 skipped data flits, alternating between the nodes, each at a
       random slot in mid-frame. The receiver must erase exactly the slots listed in
       the specification, give exactly that many ``crc_error`` and ``missing`` pulses,
       release no slot with another slot's data, keep one marker arrival per frame and
       release the next frame in full. The other direction must stay clean. The run
       fails with the slot check removed, because slipped shares are then released
       with ``rd_ok``
   * - ``make formal-link``
     - unbounded proof (abc pdr) on the receive half: positions step by at most one, a
       write goes to the next position and respects the guard, the written count and
       failure count change one Gray bit at a time, the hold register changes only with
       the toggle, the aligner state is legal, and an entry is written as data only if
       its flit carried the coset of the slot in its tag

The ``marker_gap`` run covers the spacing rule of the delineation. A marker-like flit
that got past it would restart the slot count, and a spurious beacon would re-tag the
slots after it, so that they are released with ``rd_ok`` and the wrong data.

The bound checker asserts that a release is covered by the written count, that every
such entry was written at least 1.5 core periods earlier, that the written count and
positions step by at most one, that writes respect the guard, that all three Gray
registers change one bit at a time, that ``arrive`` is a single-cycle pulse, that the
marker fields and hold register change only with an arrival, and that an entry is
written as data only under the coset of its tagged slot (``a_slot_coset``). It also
asserts that ``tx_data_o`` is zero for ``QuietFlits`` cycles after every core reset and
that an arrival always comes from a received marker or beacon, never an inferred one.

The ``traffic``, ``marker_gap``, ``control_loss``, ``short_reset``, ``payloads`` and
``slip`` runs also passed with 20 further seeds each (101 to 120) after the slot check
went in. That sweep was run on the testbench of the time, before the PHY model had
``ExactPhase``, so a link phase of half a cycle or more ran half a cycle early in it. We
did not prove anything across the two clocks, and we ran no gate-level simulation and no
CDC tool. The rule that a refused write drops framing, and the follower behaviour of the
release pointer, are covered only by the recovery checks above.

Known weaknesses
----------------

* A net slip of four flits, or a multiple of four, passes the slot check.
* A slip costs the rest of its frame on that link, and each slipped flit counts towards
  accusing the sender.
* The scrambler alone can be cancelled by a payload stream equal to the key sequence,
  but the line then still carries the slot cosets, which keep it from being regular. A
  stream built to satisfy the check at one wrong offset could still hold a false lock.
  Shares and fillers are not such a stream.
* A link whose marker was inferred is missing for the frame clock for one frame.
* Two failed flits at the end of one frame still cost the link that frame.
* Clearing the bases on a written-count jump is a second line of defence. The refused
  writes already keep a receive reset from writing under a read, and no test fails
  without it.
