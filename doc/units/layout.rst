Synthesis and layout
====================

The reference implementation uses the OpenROAD flow on the ASAP7 PDK with a 480 MHz core
clock (2,083 ps) and 480 MHz receive clocks. One flow configuration (``syn/config.mk``)
and one constraint file (``syn/constraint.sdc``) serve the whole block and every unit
laid out on its own. The unit is chosen with ``UNIT`` (``make pnr UNIT=axi``). A unit is
laid out through the flat-port wrapper that its lint and tests already use (for example
``ldr_link_lint``, ``ldr_axi_wrap`` and ``ldr_arb_wrap`` in ``dv/``, listed in
``syn/config.mk``), because the flow cannot take interface ports at its top. Every unit
has a run of its own, the small ones included. The block itself is mapped unit by unit (hierarchical synthesis), since one flat mapping of
the whole block ran for over 45 minutes without finishing. Full-size synthesis uses
``Groups`` = 3 (``LDR_GROUPS``), the gate-level run one group.

Constraints
-----------

The port budgets are given in :doc:`../interface` (Timing). Beyond them the constraints
hold these exceptions, each with its reason in the constraint file:

* Every path between a receive clock and the core clock, in both directions, is bounded
  to 1,500 ps of data path with clock latency ignored, and its hold check is removed.
  The Gray-coded counts need every bit at its first synchronizer flop within one
  destination period of the others, and the other crossings (buffer entries and the
  held marker fields) are sampled at least two core periods after they change.
* ``channel_id_i`` is a strap and no path from it is timed.

The crossing bound is set between clocks rather than on named flops, because flat
synthesis renames a flop after the net it drives (``rx.rd_ok`` for ``rd_ok_q``), and a
constraint on a name that has gone away is dropped with only a warning.

Before placement the reset nets are not buffered, so the synthesis report leaves out
paths from ``rst_ni`` and ``rx_rst_ni``. They are timed in the layout runs.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - pass condition
   * - ``synth``
     - synthesis at full size (``WordsLog2`` 19, 256 macros), then setup slack per
       clock pair at the slow corner on the netlist, and the list of combinational
       paths from input to output ports (``syn/port_paths.tcl``)
     - every clock and every crossing has a path and no negative slack
   * - ``pnr``
     - the whole flow for ``UNIT`` at ``UNIT_WORDS_LOG2`` (13 by default), then setup
       and hold per corner and clock pair on the final layout with extracted parasitics
     - every net routed, no router DRC violation, no negative setup or hold slack at
       WC or BC, no slew, capacitance or fanout violation, a minimum and a maximum
       delay on every port, no unconstrained endpoint
   * - ``timing``
     - the block up to the floorplan at 2^13 words, with ideal clocks
     - the flow completes
   * - ``gls``
     - synthesis at 2^12 words and 512-cycle frames, then the two gate-level tests
       below
     - both tests print ``PASS``
   * - ``gls-rtl``
     - the four-copy gate-level test below on the RTL, in Verilator
     - the test prints ``PASS``

``syn/check_reports.py`` reads the flow's reports for ``synth`` and ``pnr``. It fails on
a missing report or section, a line it cannot parse or any violation, and it prints the
figures in the table below. Layouts run with ``FLOW_CORES`` threads (four by default).

Results
-------

Full-size synthesis (``make synth``, 2^19 words) gives the block below at the reference
``Groups`` = 3 and, with ``LDR_GROUPS=1``, at one group, both on the final RTL. Slack is at
the slow corner before placement, with ideal clocks and no wires.

.. list-table::
   :header-rows: 1

   * - figure
     - ``Groups`` = 3
     - ``Groups`` = 1
   * - cells (256 macros included)
     - 334,508
     - 260,141
   * - area
     - 902,684 µm²
     - 892,546 µm²
   * - worst setup slack, core clock
     - +144.3 ps (scrub write-back queue into the share write queue)
     - +125.7 ps (the same path)
   * - worst setup slack, receive clocks
     - +336.7 ps (``rx_data_i`` to the delineation counter)
     - +257.0 ps (``rx_data_i`` to the delineation offset)
   * - worst setup slack, crossings
     - +254.6 ps (held marker fields into ``rd_ok``)
     - +287.3 ps
   * - combinational port-to-port paths
     - from ``rst_ni`` only, 244 ps at most (:doc:`../interface`, Timing)
     - from ``rst_ni`` only, 181 ps at most
   * - yosys run time
     - 10 minutes
     - 7 minutes

Two earlier runs at ``Groups`` = 3 missed the core clock, by 152.9 ps through the
arbiter's push hazard comparators and then by 94.6 ps through its turn ask, which chained
two groups' presented-push compares through one group's RMW queue. The push hazard is now
registered from the next cycle's tables, and the ask is checked against both possible
next RMW heads of a group.

The falling-edge stage of the marker synchronizer is timed by default as a half-period
path into the rising-edge retiming flop. It is not the worst path of either run.

Layout runs (``make pnr``), each at 480 MHz with the corners WC and BC and two to four
threads (``FLOW_CORES``), up to four side by side on a machine shared with simulation
runs. Run time is the flow's own sum of its steps, and memory its peak. A run stopped in
the detailed router was resumed from the global route, so its time counts the last
router run only. Every unit was laid out on its final RTL except those noted below. The
runs of link, arb, scrub and frame give the commit they ran on. The earlier runs did not record
theirs, so their rows give the last commit that changed the unit's own RTL files. Hold
repair aims 20 ps past zero (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``) since the
arbiter's fast-corner miss. The link, arb, scrub and frame runs used that margin and
the earlier runs did not.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells, area
     - setup WC / BC
     - hold WC / BC
     - result
   * - ``link``
     - one link, 4,096-cycle frames
     - 23,916, 3,312 µm²
     - +67.3 / +700.2 ps
     - +63.7 / +35.8 ps
     - passes on commit 0e29926 (link RTL of 49749c3, the final one): every net routed, 0
       DRC violations, 180 minutes, 7.8 GB, beside a second layout and simulation runs
   * - ``codec``
     - encoder and decoder
     - 4,272, 545 µm²
     - +45.2 / +245.3 ps
     - +9.5 / +19.5 ps
     - passes: 0 DRC violations, 12 minutes, 2.3 GB, on the codec's final RTL (10b0704) before the
       package changes of the release point and the band setting, whose names the codec
       does not use
   * - ``share``
     - 2^13 words, one macro per bank
     - 28,150, 16,840 µm²
     - +3.8 / +238.6 ps
     - +73.5 / +12.5 ps
     - passes: 0 DRC violations, 69 minutes, 14.2 GB, run beside small layouts only, RTL
       last changed in 328dd59
   * - ``xsched``
     - 4,096-cycle frames
     - 5,313, 731 µm²
     - +127.6 / +272.1 ps
     - +21.8 / +16.3 ps
     - passes: 0 DRC violations, 13 minutes, 2.2 GB, RTL last changed in 7433a2c
   * - ``frame``
     - 4,096-cycle frames
     - 8,435, 1,012 µm²
     - +89.5 / +364.3 ps
     - +46.3 / +18.4 ps
     - passes on commit ea6f22a (frame clock RTL of 03d6967, with the settled-round lock
       and the catch-up step): 0 DRC violations, 18 minutes, 3.2 GB. The run before it,
       on the RTL before the start change, passed with +146.2 / +366.1 ps setup
   * - ``regs``
     - 4,096-cycle frames
     - 19,327, 2,443 µm²
     - +164.7 / +298.1 ps
     - +28.5 / +40.6 ps
     - passes on the final RTL (1a3b03e): 0 DRC violations, 57 minutes, 6.0 GB. The detailed router
       was stopped once for memory and resumed from the global route
   * - ``arb``
     - 3 groups
     - 14,000, 1,839 µm²
     - +4.0 / +206.5 ps
     - +40.0 / +10.7 ps
     - passes on commit 0e29926 (arbiter RTL of 022ef0b, the final one) with the 20 ps
       hold repair margin: 0 DRC violations, 157 minutes, 5.7 GB, beside a second layout
       and simulation runs. The run before it, with no margin, failed hold at BC by 3.7 ps
       from ``push_blocked_q`` to its output port, and the first run failed setup by
       66.9 ps before the hazard and turn ask were registered
   * - ``scrub``
     - 4,096-cycle frames, 2^13 words
     - 5,144, 667 µm²
     - +272.7 / +350.7 ps
     - +36.4 / +16.9 ps
     - passes on commit 5cb838e (scrubber RTL of 4d2a446, the final one): 0 DRC
       violations, 19 minutes, 2.5 GB. The scrubber's outputs now come from flops, and
       only ``rst_ni`` reaches an output port. The two runs before it failed setup at WC,
       by 149.0 ps and then by 39.2 ps from ``res_tx_slot_i`` to ``wb_lost_o``, an
       input-to-output path that paid both port budgets
   * - ``fault``
     - 4,096-cycle frames
     - 12,361, 1,655 µm²
     - +203.5 / +333.5 ps
     - +24.4 / +44.1 ps
     - passes on the final RTL (54fc47f): 0 DRC violations, 45 minutes, 4.3 GB. The first run, on
       the RTL before the health word was registered, failed setup at WC by 350.6 ps from
       ``accuse_threshold_i`` to the health word output
   * - ``scx``
     - 4,096-cycle frames
     - 60,594, 7,293 µm²
     - +17.4 / +205.7 ps
     - +102.6 / +50.6 ps
     - passes, RTL last changed in 1a3b03e: 0 DRC violations after six router passes (21,799 after the first),
       140 minutes, 17.8 GB, run beside small layouts only. Two earlier runs were killed
       for memory beside other runs
   * - ``axi``
     - one group, no memory
     - 32,723, 4,370 µm²
     - +29.2 / +241.4 ps
     - +42.5 / +49.0 ps
     - passes, RTL last changed in 022ef0b: 0 DRC violations, 67 minutes, 10.1 GB. The detailed router was stopped
       once for memory beside the exchange's run and resumed from the global route. An
       earlier run stopped when the disk filled up

A layout of the whole block is beyond the memory of the shared machine (the exchange's
60,594 cells took 17.8 GB).

Gate-level simulation
---------------------

``make gls`` synthesizes the block at 2^12 words, 512-cycle frames and one group
(242,667 cells with four macros on the final RTL) and runs two tests on that netlist in Icarus:

* ``ldr_gls_top`` (``dv/gls``) wires four copies of the netlist through the PHY models,
  with core clocks up to 100 ppm apart. After the clusters are released each channel
  writes six four-beat bursts, waits for every B response and reads them back to back.
  It checks every beat against the written pattern, OKAY responses, IDs and RLAST, and
  a first beat exactly ``ReadLatency`` (32) cluster cycles after its AR handshake, the
  same in every channel. It prints when each channel leaves cluster reset, and in a
  netlist run it fails at once on a cluster reset that is neither high nor low, which
  would otherwise hold the run until its time-out of 300 frames. The same testbench
  passes on the RTL in Verilator (``make gls-rtl``).
* ``ldr_gls_reset`` starts one copy from unknown state (every flop and macro output X)
  with all inputs driven and holds reset for 20 cycles. Every ready, valid, reset,
  interrupt and APB response output and the link lines must be known from the second
  reset cycle on, for 1,200 cycles. A payload (LAST flags included) must be known
  whenever its valid is high, and is only counted otherwise.

The netlist is simulated with the PDK's cell models as they lie in the flow's platform
folder (``platforms/asap7/verilog/stdcell``, the AO, INVBUF, OA, SEQ and SIMPLE files of
the RVT library, typical corner). They are behavioural models with primitive tables for
the flops and carry zero delay. The macros use our own model
(``syn/fakeram7_2048x39.sv``): one port, no write mask, read data registered on a read
and held on a write, X until the first read.

Four copies are simulated in Icarus rather than Verilator, because Verilator had not
finished elaborating the four netlists after 30 minutes. Icarus runs at a few cycles per
second on four copies, so the test is kept to one short write and read sequence.

On a netlist of the final RTL both tests pass (``make gls``, 31 minutes on a machine
running layouts beside it). In ``ldr_gls_top`` every channel leaves cluster reset 2,066 or
2,067 cycles after its core reset, as in the RTL run, and the four-copy run takes 18
minutes. ``ldr_gls_reset`` finds every control output known from reset cycle 2 to cycle
1,219 and takes 3 minutes.

The first run on this RTL never released the clusters. The write-back stamps of empty
slots held X, and the synthesized gates of the age compares let it into the rebuild
write-back's loss count from the first locked cycle, where the RTL masks it. From there
it reached the health word and, through the record vote, the agreed health of every
channel, so the start edge left ``cluster_rst_o`` unknown. Real flops power up as 0 or 1,
so this was an artefact of the four-state simulation, but the stamps now have a reset so
that the netlist can be simulated. ``ldr_gls_reset`` could not show it, because its
single copy never locks.
