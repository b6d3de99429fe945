Synthesis and layout
====================

The reference implementation uses the OpenROAD flow on the ASAP7 PDK with a 480 MHz core
clock (2,083 ps) and 480 MHz receive clocks. One flow configuration (``syn/config.mk``)
and one constraint file (``syn/constraint.sdc``) serve the whole block and every unit
laid out on its own. The unit is chosen with ``UNIT`` (``make pnr UNIT=axi``). A unit is
laid out through a flat-port top in ``syn/`` (``ldr_link_pnr``, ``ldr_axi_pnr``,
``ldr_share_pnr``), because the flow cannot take interface ports at its top. The block
itself is mapped unit by unit (hierarchical synthesis), since one flat mapping of the
whole block did not finish within an hour.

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
       clock pair at the slow corner on the netlist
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

Gate-level simulation
---------------------

The netlist is simulated with the PDK's cell models as they lie in the flow's platform
folder (``platforms/asap7/verilog/stdcell``, the AO, INVBUF, OA, SEQ and SIMPLE files of
the RVT library, typical corner). They are behavioural models with primitive tables
for the flops, which both Verilator and Icarus accept. The macros use our own model
(``syn/fakeram7_2048x39.sv``): one port, no write mask, read data registered on a read
and held on a write, X until the first read. The models carry zero delay.
