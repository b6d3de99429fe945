Slot schedule and share release (ldr_xsched)
=============================================

``ldr_xsched`` decides what every transmit slot of the frame carries, tells the share
array and the AXI front end the kind of the slots ahead, builds the payload of the three
links, and later releases the four shares of each slot to the decoder. Every channel
runs the same schedule on the same slot numbers, so the shares of one read meet in the
decoder of every channel in the same slot.

All registers of the unit advance only on active cycles (``tbase.active``) and hold
through slack cycles. Every output is meant to be sampled on active cycles only.

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``, ``rst_ni``, ``channel_id_i``
     -
     - core clock, synchronous reset, channel strap (changed only in reset)
   * - ``tbase``
     - ``ldr_time_if.dst``
     - ``active``, ``slot``, ``frame``, ``running``
   * - ``cfg``
     - ``ldr_cfg_if.dst``
     - ``exclude``, ``rebuild_rate``
   * - ``sched``
     - ``ldr_sched_if.src``
     - lookahead kinds to the share array and the AXI front end
   * - ``share_rd``
     - ``ldr_shrd_if.xsched``
     - local share of the current transmit slot
   * - ``tx0``, ``tx1``, ``tx2``
     - ``ldr_xtx_if.xsched``
     - data flit payload per link
   * - ``rx0``, ``rx1``, ``rx2``
     - ``ldr_xrx_if.xsched``
     - elastic-buffer release per link
   * - ``cmd``
     - ``ldr_cmd_if.xsched``
     - command-phase words out and in
   * - ``dec``
     - ``ldr_dec_if.xsched``
     - four shares and erasures of a slot to the decoder

Schedule
--------

The kind of transmit slot ``n`` (0 to ``FrameCycles - 2``) is a pure function of ``n``
and of the effective rebuild rate ``r``. The first matching row wins.

.. list-table::
   :header-rows: 1

   * - kind
     - slots
   * - marker
     - 0
   * - command round 1
     - ``Cmd1First`` to ``Cmd1First + Cmd1Slots - 1`` (1 to 10)
   * - command round 2
     - ``Cmd2First`` to ``Cmd2First + Cmd2Slots - 1`` (34 to 53)
   * - scrub
     - ``(n + 8) mod S < 4`` with ``S = FrameCycles / 16``, that is blocks of 4 at
       ``S - 8 + b * S`` for ``b`` = 0 to 15
   * - rebuild
     - ``r != 0`` and the low ``k = max(1, log2(FrameCycles) - r)`` bits of ``n`` all one
   * - processor
     - every other slot

A frame therefore always holds 1 marker, 30 command and 64 scrub slots. For
``r <= log2(FrameCycles) - 5`` it holds exactly ``2^r - 1`` rebuild slots. At higher
rates some candidates fall on command or scrub slots and keep their own kind, and from
``r = log2(FrameCycles) - 1`` on every odd processor slot is a rebuild slot (2,003 slots
at full size, 211 at 512 cycles).

``FrameCycles`` must be a power of two from ``MinFrameCycles`` to ``2^SlotW``, and the
command slots must not meet the marker or a scrub block. Both are checked at
elaboration.

Rebuild rate
~~~~~~~~~~~~

``cfg.rebuild_rate`` is the agreed rate of the next frame. The register file votes it at
the delivery slot of frame ``n + 1`` from the settings committed at the end of frame
``n``, so a register write in frame ``n`` takes effect at the start of frame ``n + 2``.
The unit keeps the rate of the current frame in a register loaded from
``cfg.rebuild_rate`` in the last slot of each frame. A lookahead whose target wraps into
the next frame reads ``cfg.rebuild_rate`` itself, which is exactly the next frame's
rate. For this to hold, the input must not change from slot ``CmdDeliverySlot + 2`` (80)
to ``FrameCycles - 2``, which the checker asserts. Before the vote it carries the reset
rate, which the unit never reads there.

With the present constants the lookahead reaches at most slot 5 of the next frame, which
is always a marker or round-1 slot, so no rebuild slot is ever promised across a frame
edge. The wrap rule is kept so that the schedule stays correct if the command positions
move.

After a core reset the current frame runs with rate 0, and the rate register is loaded
normally at the end of that frame.

Lookahead
~~~~~~~~~

In the active cycle with local slot ``s``:

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``sched.req_kind``, ``sched.req_slot``
     - kind and number of transmit slot ``(s + ReqToTx) mod (FrameCycles - 1)``
   * - ``sched.ar_kind``
     - kind of transmit slot ``(s + ArToTx) mod (FrameCycles - 1)``

All three are computed in the previous active cycle from ``tbase.slot + 1`` and come
straight from flops. The kind of the current transmit slot is registered in the same
way. This relies on consecutive active cycles carrying consecutive slots, which the
frame clock guarantees while ``tbase.running`` is high. In the first active cycle after
a reset the three outputs show ``SlotMarker``, so nothing is requested in that cycle.

Transmit
--------

In the active cycle of transmit slot ``n`` the three payloads are:

.. list-table::
   :header-rows: 1

   * - kind of ``n``
     - ``tx0/1/2.payload``
   * - command round 1 or 2
     - ``cmd.tx_word[l]`` on link ``l``
   * - processor, scrub, rebuild
     - ``share_rd.data`` if ``share_rd.valid``, otherwise zero
   * - marker
     - don't care (the link sends the marker flit)

In the same cycle the local share enters a delay line of ``ReleaseDelay`` stages
together with ``share_rd.valid``, the slot kind and ``tbase.running``.

Release
-------

Slot ``n`` is released at local slot ``r = n + ReleaseDelay`` and reaches the decoder
one active cycle later.

.. list-table::
   :header-rows: 1

   * - active cycle
     - action
   * - ``n``
     - payload sent, local share and slot kind enter the delay line
   * - ``n + ReleaseDelay``
     - ``rx_l.rd_en``, ``rd_slot = n``, ``rd_frame`` = frame of ``n``
   * - ``n + ReleaseDelay + 1``
     - ``rx_l.rd_data`` and ``rd_ok`` arrive, ``dec`` or ``cmd`` is driven

``rd_frame`` is ``tbase.frame`` when ``r >= ReleaseDelay`` and ``tbase.frame - 1`` when
slot ``n`` was sent in the previous frame. ``rd_slot`` and ``rd_frame`` are prepared one
active cycle ahead and come from flops. ``rd_en`` is asserted on all three links in an
active cycle while ``tbase.running`` is high, and only for a slot that was sent while
``tbase.running`` was high, so the first ``ReleaseDelay`` slots after the schedule comes
into force are never released.

Decoder and command outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - output
     - value for slot ``n``
   * - ``dec.valid``
     - ``share_rd.valid`` of slot ``n`` and ``n`` is a processor, scrub or rebuild slot
   * - ``dec.kind``
     - kind of ``n`` with the rate that was in force when ``n`` was sent
   * - ``dec.tx_slot``
     - ``n``
   * - ``dec.share[c]``
     - local share for ``c = channel_id_i``, otherwise ``rx_l.rd_data`` with
       ``l = (c - channel_id_i - 1) mod 4``
   * - ``dec.erase[c]``
     - ``cfg.exclude[c]``, or for a remote ``c`` a link that was not asked for the slot
       or returned ``rd_ok = 0``
   * - ``cmd.rx_valid``
     - ``n`` is a command slot (``dec.valid`` is then 0)
   * - ``cmd.rx_kind``, ``rx_slot``
     - kind of ``n`` and ``n``
   * - ``cmd.rx_word[l]``, ``rx_ok[l]``
     - ``rx_l.rd_data``, and ``rd_ok`` of a link that was asked for the slot

``dec.valid`` does not depend on ``tbase.running`` or on any link, so a read requested
in a slot always produces a decoder input at the same latency. A share that was not
released is erased instead.

Link ``l`` of channel ``k`` carries channel ``(k + 1 + l) mod 4``:

.. list-table::
   :header-rows: 1

   * - ``channel_id_i``
     - ``dec.share[0]``
     - ``dec.share[1]``
     - ``dec.share[2]``
     - ``dec.share[3]``
   * - 0
     - local
     - link 0
     - link 1
     - link 2
   * - 1
     - link 2
     - local
     - link 0
     - link 1
   * - 2
     - link 1
     - link 2
     - local
     - link 0
   * - 3
     - link 0
     - link 1
     - link 2
     - local

Reset
~~~~~

All control state is reset: the lookahead and current kinds (to ``SlotMarker``), the
rate register (to 0), the release registers and the control bits of the delay line.
The share data in the delay line is not reset. For ``ReleaseDelay`` active cycles after
a reset nothing is released, and for ``ReleaseDelay + 1`` active cycles ``dec.valid``
and ``cmd.rx_valid`` stay low.

Assertions
----------

The bound checker ``ldr_xsched_chk`` holds the following concurrent assertions. The
first eight are also written as single expressions for the proof, where the last two
become assumptions of the proof harness.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_counts``
     - a whole frame holds 1 marker, ``Cmd1Slots + Cmd2Slots`` command and 64 scrub slots
   * - ``a_lookahead``
     - ``req_kind`` and ``req_slot`` equal the kind and number seen ``ReqToTx`` active
       cycles later, ``ar_kind`` the kind seen ``ArToTx`` active cycles later
   * - ``a_release``
     - ``rd_slot`` and ``rd_frame`` follow the release arithmetic, identical on all links
   * - ``a_rd_en``
     - ``rd_en`` is exactly active, running, and the slot was sent while running
   * - ``a_dec``
     - ``dec.tx_slot`` and ``dec.kind`` are those of the slot sent ``ReleaseDelay + 1``
       active cycles earlier
   * - ``a_dec_valid``
     - ``dec.valid`` equals the read made in that slot
   * - ``a_cmd``
     - ``cmd.rx_valid`` exactly for command slots, never with ``dec.valid``
   * - ``a_hold``
     - registered outputs do not move in slack cycles
   * - ``a_rate_steady``
     - the rebuild rate input is stable in slots ``CmdDeliverySlot + 2`` to
       ``FrameCycles - 2``
   * - ``a_time_base``
     - while running, consecutive active cycles carry consecutive slots

The last two state what the unit needs from the register file and the frame clock.

Verification
------------

The testbench ``dv/xsched/tb_xsched.sv`` drives its own time base with 0, 1 or 2 slack
cycles per frame, across the 16-bit frame number wrap, and plays the share array, the
register file and the three links. It keeps an independent schedule model, painted per
rate from the table above, and checks in every active cycle the lookahead, the payload
of each link, the release request against the slot actually sent ``ReleaseDelay``
cycles before, and the decoder or command outputs. Remote data is keyed by channel,
frame and slot, so a misrouted share, a wrong frame or a wrong slot is seen. ``rd_ok``
is random (85 %) and one channel is excluded in a quarter of the frames. Rate writes
land mostly in the last six slots of a frame and commit at the next edge, showing in
slot 0 or slot 1. ``tbase.running`` drops for random frames. Each channel number runs
in turn, each with a core reset in mid-frame while the time base runs on.

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - result
   * - ``make lint-xsched``
     - Verilator ``-Wall`` and slang on the wrapper, 4,096 and 512 cycles
     - clean
   * - ``make test-xsched``
     - 512 cycles, 48 frames per channel number, seeds 1 to 3, and 4,096 cycles, 8
       frames per channel number, seed 4, all with random initial state
     - pass
   * - ``make formal-xsched``
     - k-induction (smtbmc, yices, depth 30) at 512 cycles on the harness
       ``ldr_xsched_fv``, which builds a frame counter with a free choice of 0, 1 or 2
       slack cycles and holds the rate steady from slot ``CmdDeliverySlot + 2`` to the edge. Task ``release``
       proves ``a_release``, ``a_rd_en``, ``a_dec``, ``a_dec_valid``, ``a_cmd`` and
       ``a_hold``, task ``lookahead`` proves ``a_lookahead``
     - pass, unbounded

``a_counts`` is checked in simulation only, on every whole frame of every run. It is
not inductive at any practical depth, because a frame is 511 slots long even at the
smallest size.

Not covered: the unit was not run inside ``ldr_top`` with the real frame clock, share
array and links, and the rule that a lookahead across a frame edge uses the next
frame's rate cannot be observed with the present command positions.
