Synthesis and layout
====================

The reference implementation uses the OpenROAD flow on the ASAP7 PDK with a 480 MHz core
clock (2,083 ps) and 480 MHz receive clocks. One flow configuration (``syn/config.mk``)
and one constraint file (``syn/constraint.sdc``) serve the whole block and every unit
laid out on its own. The unit is chosen with ``UNIT`` (``make pnr UNIT=axi``). A unit is
laid out through the flat-port wrapper that its lint and tests already use
(``ldr_link_lint``, ``ldr_axi_wrap``, ``ldr_share_wrap`` in ``dv/``), because the flow
cannot take interface ports at its top. The block
itself is mapped unit by unit (hierarchical synthesis), since one flat mapping of the
whole block ran for over 45 minutes without finishing.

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

``syn/check_reports.py`` reads the flow's reports for ``synth`` and ``pnr``. It fails on
a missing report or section, a line it cannot parse or any violation, and it prints the
figures in the table below. Layouts run with four threads (``FLOW_CORES``).

Results
-------

Full-size synthesis (``make synth``, 2^19 words) gives the block below. Slack is at the
slow corner before placement, with ideal clocks and no wires.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells (256 macros included)
     - 246,360
   * - area
     - 890,817 µm²
   * - worst setup slack, core clock
     - +57.5 ps (scrub write-back queue into the share write queue)
   * - worst setup slack, receive clocks
     - +304.0 ps (``rx_data_i`` to the delineation counter)
   * - worst setup slack, crossings
     - +232.9 ps (held marker fields into ``rd_ok``)
   * - combinational port-to-port paths
     - from ``rst_ni`` only, 185 ps at most (:doc:`../interface`, Timing)
   * - run time
     - 27 minutes

Layout runs (``make pnr``), each at 480 MHz with the corners WC and BC:

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells after synthesis
     - stage reached
     - figures
   * - ``link``
     - full (one link, 4,096-cycle frames)
     - 23,010
     - routed, 0 DRC violations, 0 unrouted nets
     - 23,578 cells and 3,280 µm² after layout. Setup +115.4 ps (WC, a crossing into
       the core clock) and +716.0 ps (BC), hold +46.0 ps (WC) and +33.3 ps (BC). About
       128 minutes in all and 8.0 GB at the peak (detailed routing).
   * - ``axi``
     - full (the unit has no memory)
     - 30,874
     - floorplan
     - worst setup slack +5.2 ps with ideal clocks
   * - ``share``
     - 2^13 words, one macro per bank
     - not run
     -
     -

The smaller units and the exchange were not laid out. A layout of the whole block is
beyond the memory of the shared machine (about 18 GB for 60,000 cells).

Gate-level simulation
---------------------

``make gls`` synthesizes the block at 2^12 words and 512-cycle frames (229,566 cells,
four macros) and runs two tests on that netlist in Icarus:

* ``ldr_gls_top`` (``dv/gls``) wires four copies of the netlist through the PHY models,
  with core clocks up to 100 ppm apart. After the clusters are released each channel
  writes six four-beat bursts, waits for every B response and reads them back to back.
  It checks every beat against the written pattern, OKAY responses, IDs and RLAST, and
  a first beat exactly ``ReadLatency`` (31) cluster cycles after its AR handshake, the
  same in every channel. The same testbench passes on the RTL.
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

Both tests passed (33.9 and 6.2 minutes) on a netlist synthesized from the RTL as it was
before the latest changes to the fault policy, registers, scrubber and AXI front end.
They have not been run on the current RTL.
