Scrub and rebuild (ldr_scrub)
=============================

``ldr_scrub`` reads every word of the share array in the background and writes back
the share of every word that decodes without an uncorrectable codeword. It runs two
requesters on their own ``ldr_shreq_if`` ports: the block scrub in the 64 scrub slots of
a frame, and the rebuild pass in the rebuild slots while a pass runs. Both use the
exchange like a processor read, so a word whose local share is bad is rewritten from the
other three channels.

Every register of the unit advances only in active cycles (``tbase.active``) and holds
through slack cycles. The one exception is the loss count on ``ctl.wb_lost`` (see below).

.. list-table:: Module files
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/ldr_scrub.sv``
     - scrub address, rebuild pointer, pass status
   * - ``rtl/ldr_scrub_wb.sv``
     - reads in flight, result pairing, re-encoding and write-back queue of one requester
   * - ``rtl/chk/ldr_scrub_chk.sv``
     - bound checker

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``, ``rst_ni``, ``channel_id_i``
     -
     - core clock, synchronous reset, channel strap for the encoder
   * - ``tbase``
     - ``ldr_time_if.dst``
     - ``active``, ``started`` and ``frame``
   * - ``sched``
     - ``ldr_sched_if.dst``
     - ``ar_kind`` and ``req_slot``
   * - ``regcfg``
     - ``ldr_regcfg_if.dst``
     - ``scrub_en`` and ``scrub_period``
   * - ``res``
     - ``ldr_res_if.dst``
     - decoded words with their kind, transmit slot and status
   * - ``scrub``, ``rebuild``
     - ``ldr_shreq_if.requester``
     - share reads and write-backs
   * - ``ctl``
     - ``ldr_rebuild_if.scrub``
     - pass start, busy, done, error and progress

Parameters are ``FrameCycles`` (a power of two, at least 256) and ``WordsLog2`` (at most
``WordAddrW``).

Registered outputs
------------------

Every output of the unit is driven from a flop, so no path runs from another unit
through the scrubber to a third one. ``make lint-scrub`` checks this on
``dv/scrub/ldr_scrub_wrap.sv`` with ``dv/scrub/ldr_scrub_paths.ys`` and fails if any
input other than ``rst_ni`` reaches an output without passing a flop. ``rst_ni`` holds
``rd_valid`` and ``wr_valid`` low in reset, which ``a_reset_quiet`` needs from the first
reset cycle on.

.. list-table::
   :header-rows: 1

   * - output
     - driven by
   * - ``scrub.rd_valid``, ``scrub.rd_addr``
     - request flops loaded one active cycle ahead, ``rd_valid`` gated by ``rst_ni``
   * - ``rebuild.rd_valid``, ``rebuild.rd_addr``
     - request flop loaded one active cycle ahead (gated by ``rst_ni``), pass pointer
   * - ``wr_valid``, ``wr_addr``, ``wr_share``, ``wr_stamp``
     - head of the write-back queue, ``wr_valid`` gated by ``rst_ni``
   * - ``wr_writeback``, ``rd_group``
     - constants
   * - ``ctl.busy``, ``ctl.done``, ``ctl.error``, ``ctl.lost``, ``ctl.progress``
     - pass status flops and the pass pointer
   * - ``ctl.wb_lost``
     - loss count flop

Inside the unit, the result pairing of ``ldr_scrub_wb`` still passes ``res`` and
``wr_ready`` to its ``match``, ``match_uncorr`` and ``lost`` outputs in the same cycle.
These end at the pass status and loss count flops of ``ldr_scrub``, and ``match_uncorr``
is a plain wire of ``res_uncorr_i``.

Block scrub
-----------

In an active cycle whose ``sched.req_kind`` is ``SlotScrub``, the unit requests a read
when ``regcfg.scrub_en`` is set and the frame number ``n`` has its low ``p`` bits clear
(``p = regcfg.scrub_period``). With ``S = FrameCycles / 16``, transmit slot ``t`` of a
scrub block holds block ``b = (t + 8) / S - 1`` and slot ``i = (t + 8) mod S``, and the
read address is

.. code-block:: text

   ((n >> p) * 64 + 4b + i) mod 2**WordsLog2

The request is formed one active cycle ahead and registered. In the active cycle before
the request, ``sched.ar_kind`` gives the kind of the next request slot and the transmit
slot is ``sched.req_slot + 1``. The frame number, ``tbase.started`` and the scrub
settings are taken in that earlier cycle. Scrub blocks start at transmit slot ``S - 8``,
at least 8 slots into the frame, and end 5 slots before its end, so both the request
slot (``ReqToTx`` earlier) and the cycle before it lie in the frame of the transmit
slot. The settings change only at a frame edge, so they are those of the request slot
too. The read of the first scrub slot after ``tbase.started`` rises is not requested
when the two fall in the same active cycle. The address is a function of the frame
number alone, so a channel that rejoins scrubs the same words as the others and no
pointer needs to be agreed.

One scrub pass covers ``2**WordsLog2 / 64`` eligible frames. At full size with ``p = 0``
that is 8,192 frames of 4,096 cycles.

Rebuild pass
------------

``ctl.start`` is taken in an active cycle (slot 0 of a frame). It sets the pointer to 0,
raises ``ctl.busy`` from the next cycle and clears ``ctl.error``. In every active cycle
whose ``sched.req_kind`` is ``SlotRebuild`` the pass reads the word at the pointer and
moves the pointer on, until word ``2**WordsLog2 - 1`` has been requested. As for the
scrub, the read is registered from ``sched.ar_kind`` and the pointer's next value in the
active cycle before. The request slot of slot 0 is never a rebuild slot, so a ``start``
never meets a rebuild read, which ``a_rebuild_read`` checks. The pointer then stays at
that word. Rebuild slots that come while no words are left to request, or while no pass
runs, are not used.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``ctl.busy``
     - high from the cycle after ``start`` up to and including the ``done`` cycle
   * - ``ctl.done``
     - one active cycle, the cycle after the slot in which ``res`` carries the result of
       the last word. The flop holds over the slack cycles before it, so ``done`` must be
       taken only in an active cycle
   * - ``ctl.error``
     - set by an uncorrectable result of the pass or a lost rebuild write-back, cleared
       by ``start``, and already updated in the ``done`` cycle
   * - ``ctl.progress``
     - top 8 bits of the pointer (the pointer shifted up when ``WordsLog2 < 8``), so
       ``0xFF`` once every word is requested
   * - ``ctl.lost``
     - set by a lost rebuild write-back, cleared by ``start``, like ``ctl.error``
   * - ``ctl.wb_lost``
     - scrub and rebuild write-backs lost in the cycle before, 0 to 4

A ``start`` while a pass runs restarts the pass. Results of reads that the old pass
left in flight still get their write-backs, but they count neither for ``done`` nor for
``error``.

Results and write-backs
-----------------------

Each requester keeps its reads in flight in order, with the word address, the share
stamp (``rd_stamp``) and the transmit slot. A result on ``res`` belongs to the oldest
read when ``res.valid`` is set, ``res.kind`` is the requester's kind and
``res.tx_slot`` equals the recorded slot. Results come back in request order, 30 slots
after the request, so any other result of that kind (a filler) is skipped. A read with
no result for more than 30 slots is dropped from the list and counted as lost. This
happens only when the share array did not take the read, which is the case during its
zeroing pass.

A result with no ``CwUncorr`` codeword is registered, re-encoded with ``ldr_enc`` for
``channel_id_i`` in the next slot and placed in a write-back queue of eight entries. The
queue head drives ``wr_valid`` with ``wr_writeback = 1``, the read address and
``wr_stamp`` set to the stamp of the read. It holds until ``wr_ready`` takes it. An
uncorrectable word is never written back, so it stays flagged until software rewrites
it. Clean words are written back too, which costs a write-queue slot and repairs
nothing.

Reads never wait for write-backs. A write-back is lost when the queue is full at the
time its result arrives, or when it is pushed 64 or more slots after its read, where
the share array drops it. The first case needs ``wr_ready`` low for about 16 slots in a
row. A lost rebuild write-back sets ``ctl.error`` and ``ctl.lost``, because the target
share of that word stays stale. A lost scrub write-back only delays a repair to the next
pass, so the scrub bound can be missed.

Each requester reports its losses of a cycle as a count (``lost_o``, 0 to 2), because an
overdue read and a lost push are two different words and can meet in one cycle. The two
counts are added on ``ctl.wb_lost`` for the fault policy, which keeps the agreed
``WB_LOST`` count.

The sum is registered and shows on ``ctl.wb_lost`` for one cycle, the cycle after the
loss, which may be a slack cycle. The fault policy adds it in every cycle, so nothing is
missed, and a loss in the last slot of a frame counts for the next frame. Both age
compares use a copy of the share stamp that is registered one cycle ahead
(``rd_stamp + active``), which keeps ``rd_stamp`` off the loss logic. The copy equals
``rd_stamp`` only if the share array resets its stamp with this unit and advances it by
exactly one per active cycle, which ``a_stamp_step`` checks.

Stale write-backs are the share array's concern. It drops a write-back when a
processor write to the same word was pushed in any slot from the read's request slot
to the write-back's own push slot (see :doc:`share`).

Reset
-----

Every control register is reset: the pointer, busy, error and done, the read lists and
the write-back queues. The stored stamps are reset as well, because the synthesized age
compares pass an unknown stamp of an empty slot into ``lost`` in a gate-level simulation,
where the RTL masks it. The stored addresses and shares are not reset. ``rd_valid`` and
``wr_valid`` are low in reset.

Assertions
----------

``rtl/chk/ldr_scrub_chk.sv`` is bound into every ``ldr_scrub``. It keeps its own list
of reads and clean results per requester and its own pass pointer.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_scrub_read``
     - a scrub read only in an active scrub slot of an eligible frame, at the address of
       the formula above
   * - ``a_rebuild_read``
     - a rebuild read only in an active rebuild slot of a running pass, at the next
       address of the pass, so each address is read once per pass and in order
   * - ``a_scrub_writeback``, ``a_rebuild_writeback``
     - every push is a write-back whose address and stamp are those of the oldest clean
       result not yet pushed, so nothing is written for an uncorrectable word and
       nothing is reordered or duplicated
   * - ``a_status``
     - ``done``, ``error`` and ``progress`` as defined above, ``done`` only while busy
   * - ``a_result_age``
     - no read waits more than 30 slots for its result
   * - ``a_reset_quiet``
     - no read or write in reset
   * - ``a_lost_count``
     - the loss count of each requester equals its clean results that met a full queue
       plus its pushes 64 or more slots after their read
   * - ``a_stamp_step``
     - ``rd_stamp`` is 0 after reset and advances by one per active cycle on both ports
   * - ``a_flight_room``, ``a_wb_hold``, ``a_done_pulse``, ``a_start_clears`` (simulation)
     - room in the read lists, a write held while ``wr_ready`` is low, ``done`` one
       active cycle long, ``busy`` set and ``error`` clear after ``start``

Tests
-----

``make test-scrub`` runs ``dv/scrub/tb_scrub.sv`` with the real ``ldr_share`` and the
checkers of both units. The testbench holds a reference memory of the true word of
every address and the error patterns of the three remote shares. Its slot-level
exchange model takes the local share from the share array four slots after each read
and the remote shares from the reference memory at the request slot, and drives ``res``
30 slots after the request. A codeword with one bad symbol is corrected, one with two
is uncorrectable. Unused scrub and rebuild slots get filler results with junk data.

Faults are placed in two ways: processor writes of a corrupted local share through the
``proc`` port, and bit errors in one remote share. A word can collect two bad shares and
become uncorrectable. Random processor writes, many of them to the words of the current
scrub frame, meet write-backs in flight, and random processor reads load the banks.

The testbench checks, against its own model:

* a scrub read in exactly the expected slots and frames, at the expected address;
* one rebuild read per rebuild slot while words are left, in address order, and none
  outside a pass or in rebuild slots before it;
* each push against the clean results in order, with the re-encoded share, the read's
  stamp and ``wr_writeback`` set, and no push for an uncorrectable word;
* ``busy``, ``done`` (at its exact slot and once per pass), ``error`` and ``progress``
  in every active cycle;
* at the end, every word of the array against a model that applies processor writes and
  the share array's drop rule, so a correction that was lost or a stale write-back that
  was kept shows up as a wrong share;
* the lost write-backs: a clean result skipped by the pushes, or pushed 64 slots or more
  after its read, is lost in the model, and the sum of ``ctl.wb_lost``, taken in every
  cycle, must have reached the model's count at every push and equal it at the end. After each pass the
  testbench checks ``ctl.lost`` against the rebuild losses of that pass.

The run goes through a coverage measurement without traffic, scrubbing under traffic at
each ``scrub_period``, scrubbing switched off and on, and four rebuild passes at
different rates: one under traffic, one under a jam, one with six uncorrectable words
that must end with ``error`` set, and a clean one. The jam reads bank 0 in every
processor slot and writes bank 0 as fast as the share array takes it, so its write queue
stays full and both requesters lose write-backs. The jammed pass must end with
``error`` and ``lost`` set. It fails unless write-backs were kept, dropped by a
processor write, corrected local shares and uncorrectable words were all seen.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - result
   * - ``w10_f512``, seeds 1, 2, 3
     - ``WordsLog2 = 10``, 512-cycle frames, channels 1 to 3
     - pass
   * - ``w8_f1024``, seed 4
     - ``WordsLog2 = 8``, 1,024-cycle frames, channel 0
     - pass
   * - ``lint-scrub``
     - full size and ``WordsLog2 = 10``, Verilator ``-Wall`` and slang, port path check
     - clean, no input but ``rst_ni`` reaches an output
   * - ``formal-scrub``
     - ``WordsLog2 = 2``, bmc to a depth of 14 cycles
     - pass (bounded)

Scrub coverage
~~~~~~~~~~~~~~

The coverage run counts the cycles from the first scrub read until every word has been
read once, at ``p = 0`` and with 0 to 2 slack cycles per frame. It scales the count by
``2**19 / 2**WordsLog2`` words and ``4,096 / FrameCycles`` cycles per frame and prints
both figures as ``METRIC`` lines. The target is 34,000,000 cycles.

.. list-table::
   :header-rows: 1

   * - run
     - ``scrub_cover_cycles_reduced``
     - ``scrub_cover_cycles_full``
   * - ``w10_f512``
     - 8,162 to 8,167
     - 33,431,552 to 33,452,032
   * - ``w8_f1024``
     - 4,037
     - 33,071,104

The scaled figure is a little below 8,192 whole frames because the last word of a pass
is read in the last scrub block, 7 slots before the end of its frame.

Proof
~~~~~

``make formal-scrub`` runs ``dv/scrub/ldr_scrub.sby`` on the harness
``dv/scrub/ldr_scrub_fv.sv`` with ``WordsLog2 = 2`` and ``FrameCycles = 512``. The slot
kinds, active cycles, ``start``, the frame number, the scrub settings, the result data
and status and ``wr_ready`` on both ports are free. Transmit slots count up by one per
active cycle, scrub kinds come only on scrub block positions, and every share slot
returns a result of its own kind and slot three active cycles later. As in the schedule,
``ar_kind`` is the next active cycle's ``req_kind``, a ``start`` never comes in a
rebuild slot, and the frame number and the scrub settings of a scrub slot are those of
the active cycle before. The properties are the single-expression forms above.

The bound is 14 cycles from reset (abc bmc3, 3 minutes 39 seconds of CPU time and 9
minutes 48 seconds of wall time on a loaded machine). It holds a start, a whole pass of
four reads, their results, the ``done`` cycle and a second ``start``, and up to four reads
in flight per requester. Step 12 alone took 107 seconds of wall time and each further
step about three times the one before, so we did not go deeper. The proof
found the restart of a running pass, where results of the old pass ended the new one
early, and the design now ignores them.

Timing
~~~~~~

The unit is synthesized through ``dv/scrub/ldr_scrub_wrap.sv`` with ``WordsLog2 = 13``
and the port budgets of ``syn/constraint.sdc``, so a path from an input to
``wb_lost_o`` has 417 ps. The worst core-clock setup slack at the slow corner before
placement is:

.. list-table::
   :header-rows: 1

   * - design
     - slack
     - path
   * - ages from ``rd_stamp`` directly
     - -142.1 ps
     - ``rd_stamp_i[3]`` to ``wb_lost_o[0]``
   * - registered stamp copy, inputs last
     - +25.4 ps
     - ``res_valid_i`` to ``wb_lost_o[1]``

The remaining input paths to ``wb_lost_o`` ran through the transmit-slot compare of
``match_o`` and had 25 to 33 ps of slack. In the layout of that version
(``make pnr UNIT=scrub``) one input-to-output path missed setup at the slow corner by
39.2 ps. The unit now registers every output (see `Registered outputs`_), so the inputs
end at flops and ``wb_lost_o`` starts at one. The wrapper also carries ``ar_kind_i`` and
``rd_addr_o`` now, so the layout sees the scrub address logic. Neither synthesis nor the
layout of this version has been run yet.

With the registered outputs, the top-level tests of the 512-cycle build that exercise
scrub and rebuild (``top_reint_scrub``, ``top_scrub_repair``, ``top_uncorr_scrub``,
``top_uncorr_rebuild``, ``top_scrub_cover``, ``top_wb_lost_scrub`` and
``top_wb_lost_rebuild``) pass. ``top_groups_pairs_scrub`` was not run on this version.
Not yet run: an unbounded proof. The scrub
address uses a variable shift of the frame number by ``scrub_period``, which is small.
