Register file (ldr_regs)
========================

``ldr_regs`` is the APB4 target of the channel. It holds the configuration that software
writes, commits it at frame edges, votes the agreed policy settings from the delivered
records, passes command words to the command phase, and keeps copies of the agreed health words, report slices and lost write-back
counts. Every value it can
return is agreed or lockstep-identical, so the four channels answer every read with the
same data on the same cluster cycle. The register map and the bus timing are given in
:doc:`../interface`, and the C header ``sw/ldr_regs.h`` is generated from the same table.

All registers of the unit advance only on active cycles (``tbase.active``) and hold
through slack cycles. ``channel_id_i`` is not used, because nothing local may be read.

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``Groups``
     - parameter
     - processing groups of the build, read in ``GROUPS`` (1 to ``MaxGroups``)
   * - ``clk_i``, ``rst_ni``, ``channel_id_i``
     -
     - core clock, synchronous reset, channel strap (unused)
   * - ``tbase``
     - ``ldr_time_if.dst``
     - ``active``, ``slot``, ``frame``, ``frame_edge``
   * - ``apb``
     - ``ldr_apb_if.target``
     - APB4 from the cluster
   * - ``agree``
     - ``ldr_agree_if.dst``
     - ``valid`` and the health, report and settings words of the four records
   * - ``fstat``
     - ``ldr_fstat_if.dst``
     - agreed fault state, ``restart`` and the four events
   * - ``sstat``
     - ``ldr_sstat_if.dst``
     - ``drop_count``, ``irq_agreed``, ``deliver``
   * - ``regcfg``
     - ``ldr_regcfg_if.regs``
     - own committed ``link_comp``, ``irq_enable`` and ``own_settings``, agreed
       settings, ``cmd_write`` and ``cmd_word``
   * - ``irq_o``
     - output
     - registered ``|(IRQ_STATUS & IRQ_ENABLE)``

Access pipeline
---------------

A transfer steps through three active cycles of its access phase:

* decode, where the address, PWRITE, PSTRB and PPROT are turned into a register index and
  an error flag;
* read, where the read multiplexer is sampled into the PRDATA register (zero for an
  error);
* respond, where PREADY is high and a write without error is applied.

The stage counter returns to decode whenever PSEL or PENABLE is low, the cluster is in
reset (``fstat.cluster_run`` low) or ``fstat.restart`` is high, so an access cut off by
the cluster reset never completes. PREADY is the AND of the respond stage,
``tbase.active``, ``fstat.cluster_run``, not ``fstat.restart`` and ``rst_ni``, so it is
low from the first cycle of a core reset. PSEL and PENABLE are left out of PREADY and
PSLVERR, so no input port reaches them except ``rst_ni``. An APB master keeps both high
until PREADY, and they held the stage counter through decode and read, so this changes
no cycle. The write itself still needs PSEL and PENABLE in the respond cycle. Two wait
states keep the address decode and the 94-word read multiplexer in separate register
stages at 480 MHz.

Configuration and commands
--------------------------

The configuration is held twice, as shadow and committed copy. A write updates the
shadow. In the active cycle of the last slot the committed copy is loaded from the
shadow as updated by that same cycle, so a write handshake in the last slot is committed
at once. Reads return the shadow. ``LINK_COMP`` is kept in its own pair of registers,
which only a core reset loads with the reset value, so a restart never moves a frame
edge. The rest (``settings_t`` and ``IRQ_SOURCE_ENABLE``) is loaded with the reset
values by a core reset or a restart (its slot-0 cycle).

The policy registers map onto ``settings_t`` as follows.

.. list-table::
   :header-rows: 1

   * - register
     - ``settings_t`` fields
     - agreed output
   * - ``SCRUB``
     - ``scrub_en``, ``scrub_period``
     - ``regcfg.scrub_en``, ``regcfg.scrub_period``
   * - ``REBUILD_RATE``
     - ``rebuild_rate``
     - ``regcfg.rebuild_rate`` (from ``next_q``)
   * - ``ACCUSE``
     - ``accuse_threshold``, ``accuse_window``
     - ``regcfg.accuse_threshold``, ``regcfg.accuse_window``, and
       ``regcfg.accuse_threshold_next`` (from ``next_q``)
   * - ``WATCHDOG``
     - ``cmd_watchdog``, ``start_watchdog``
     - ``regcfg.cmd_watchdog``, ``regcfg.start_watchdog``
   * - ``FRAME_BAND``
     - ``narrow_band``
     - ``regcfg.narrow_band``, to the frame clock through ``cfg.narrow_band``

The committed ``settings_t`` goes out on ``regcfg.own_settings`` and travels in record
words 8 and 9. At ``agree.valid`` the unit votes the four delivered settings words into
``next_q``. A channel votes when its delivered health word shows ``started`` and
``adopted`` with ``cluster_hold`` clear, and each bit takes the larger side, or the reset
value on a tie or with no voters. In the last slot ``next_q`` moves into ``agreed_q`` and
returns to the reset values, so a frame without a delivery votes as an empty set. Every
agreed output comes from ``agreed_q`` except ``regcfg.rebuild_rate`` and
``regcfg.accuse_threshold_next``, which come from ``next_q`` instead. The schedule reads
the next frame's rate ahead of the edge and loads it in the last slot itself, and the
fault unit compares its error counts with the next threshold in that slot. A restart loads the reset values into
both. The vote is a 4-input count per bit, taken from the registered agreed records, and
is registered once.

Reset values are those of the register table. We chose 6 for ``REBUILD_RATE``, 16 for the
accusation threshold, a window of 2^4 frames, 4 frames for both watchdogs and the wide
dead band, which holds the frame skew bound at every link phase.

A write to ``CMD`` stores the word with its reserved bits cleared and raises
``regcfg.cmd_write`` in the next active cycle. The pulse is gated with ``tbase.active``,
so after a write in the last slot it does not show in the slack cycles. If the active
cycle carries ``fstat.restart`` the pulse is suppressed, because the restart clears the
command state anyway. Without the gate, the fault policy took the word in a slack cycle
before the restart and kept it, and only in channels that had a slack cycle at that
edge.

Interrupts and agreed copies
----------------------------

``IRQ_STATUS`` takes the fault events in their own cycle and the agreed requests
(``sstat.irq_agreed``) in the active cycle after ``sstat.deliver``. We wait one slot
because the exchange may load ``irq_agreed`` in the delivery slot itself, and the value
holds until the next delivery either way. A set wins over a W1C clear in the same cycle.
The status is cleared by the restart and held at zero while ``fstat.cluster_run`` is low,
and ``irq_o`` is loaded from ``|(status & enable)`` in every active cycle.

At ``agree.valid`` the four health words are copied, and the four report words go to
slice ``tbase.frame mod 16`` of their channel. The copies hold 2,176 bits of flops.

The ``wb_lost`` nibble of each health word is gathered in frames ``n`` to ``n + 3``
(``n mod 4 = 0``) and ``WB_LOST[c]`` is loaded with the whole count at the delivery of
frame ``n + 3``. A count is taken only when the four deliveries of its group came in
order since the last reset or restart, so a channel that starts receiving within a
group shows the old value rather than a torn one. When any loaded count is higher than
the copy it replaces, ``IRQ_STATUS`` bit 12 is set at the next ``tbase.frame_edge``, the
slot-0 cycle of the other fault events. ``REBUILD_STATUS`` bit 2 is
``fstat.rebuild_wb_lost``.

Verification
------------

The testbench ``dv/regs/tb_regs.sv`` drives a time base with 0, 1 or 2 slack cycles per
frame across the frame-number wrap, random agreed records at the delivery slot, random
fault state at frame edges, random events in slot 0 and random agreed requests. Its APB
master moves only after active cycles and abandons a transfer when the cluster reset is
asserted. Its model of the map is written from the interface table. In every cycle it
predicts PREADY, PSLVERR and the read data, and compares every committed field, the
own settings and the agreed settings,
``cmd_write`` (which must be low in every slack cycle), ``cmd_word`` and ``irq_o``. The
random health words carry random ``wb_lost`` nibbles, and the model assembles the
``WB_LOST`` copies and the bit-12 events from the rule of the interface page. The run
fails unless at least four counts were loaded and two of them raised bit 12. The random
records share a settings value that changes now and then, with a third of the channels
differing in random bits, three quarters of them voters and a whole delivery held in a
restart hold one time in eight. The model votes by the rule of the specification, and
the run fails unless it saw a vote with four voters, one with a tie and one with no
voter.

The directed tests cover the reset values, read and write of every register, the
PSLVERR cases (unmapped, unaligned, read-only, partial strobe, unprivileged) followed by
a read of the whole map, commit of every configuration register written in the last
slot, in slot 0 and mid-frame, command pulses, W1C meeting a set, the agreed copies over
a full report rotation, two restarts (one cutting off an access in progress, one landing
on a command pulse, both checking that ``LINK_COMP`` keeps its written value), a cluster
reset with PSEL held high, and a core reset in mid-transfer followed by an access from
the first cycle after it. A random phase then mixes mapped
and unmapped accesses with random strobes and protection.

The ``FRAME_BAND`` test writes ``NARROW`` in frame ``n``, with the handshake in
mid-frame, in the last slot or in slot 0, and chooses the records delivered in frame
``n + 1``. It checks the read-back before the edge, ``own_settings.narrow_band`` from the
edge that ends frame ``n``, and ``regcfg.narrow_band`` unchanged through frame ``n + 1``
and equal to the vote from slot 0 of frame ``n + 2``. Ten cases cover four, three, two,
one and no voters, majorities both ways, ties of four and of two, ones sent only by
non-voters, and an own write that the delivered records do not carry. Their expected
values are written by hand from the vote rule, apart from the model.

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - result
   * - ``make lint-regs``
     - regenerates the header and the register table and compares them with
       ``sw/ldr_regs.h`` and the interface page, then Verilator ``-Wall`` and slang on
       the wrapper at 4,096 and 512 cycles
     - clean
   * - ``make test-regs``
     - the header check, then 512 cycles with seeds 1 to 3 and 4,096 cycles with seed 4,
       all with random initial state and the bound assertions on
     - pass
   * - ``make formal-regs``
     - bounded model check (smtbmc, yices) to depth 24 at 512 cycles on the harness
       ``ldr_regs_fv``, with every input free except an APB master that holds a selected
       transfer steady, keeps PENABLE high once raised and moves only after active
       cycles
     - pass, bounded

The checker ``rtl/chk/ldr_regs_chk.sv`` holds these properties, proved and simulated:

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - ``a_reset_quiet``
     - PREADY is low while ``rst_ni`` is low
   * - ``a_ready``
     - PREADY only in an active access-phase cycle of a selected transfer while the
       cluster runs
   * - ``a_wait``
     - PREADY exactly after two wait states of uninterrupted access phase
   * - ``a_error_data``
     - PSLVERR only with PREADY, and with zero read data
   * - ``a_written``
     - shadow configuration, ``CMD`` and ``IRQ_ENABLE`` change only after a write
       handshake without PSLVERR, or a restart
   * - ``a_cleared``
     - an ``IRQ_STATUS`` bit falls only after a write handshake without PSLVERR, a
       restart or a cycle with the cluster in reset
   * - ``a_commit``
     - the committed configuration and the agreed settings change only after the last
       slot or a restart
   * - ``a_vote``
     - the vote of the frame changes only after a delivery, the last slot or a restart
   * - ``a_link_kept``
     - ``LINK_COMP``, shadow and committed, does not change at a restart
   * - ``a_hold``
     - no register moves in a slack cycle
   * - ``a_cmd_pulse``
     - a command pulse only in an active cycle, and never in the restart cycle

Not covered: the unit was not run inside ``ldr_top`` with the real exchange and fault
policy, so the timing of ``sstat.irq_agreed`` and ``fstat.cluster_run`` around a restart
is taken from the specification only.
