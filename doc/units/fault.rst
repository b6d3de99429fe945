Fault policy (ldr_fault)
========================

``ldr_fault`` holds the agreed fault state of the channel: the exclusion mask, whether the
channel is adopted and its cluster runs, the rebuild pass and the restart hold. It
decides at every frame edge from the four agreed records of the frame, which every
fault-free channel receives identically, so every fault-free channel makes the same
decision at the same edge. Beside it sits a local part, ``ldr_fault_cap``, which counts
and captures this channel's own errors, builds the report slices and decides whom this
channel accuses. The local part feeds only the own record. Nothing that the cluster sees
depends on it.

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``, ``rst_ni``, ``channel_id_i``
     -
     - core clock, synchronous reset, channel strap
   * - ``init_busy_i``
     -
     - the share array is being zeroed
   * - ``tbase``
     - ``ldr_time_if.dst``
     - ``active``, ``slot``, ``frame``, ``frame_edge``, ``running``
   * - ``res``
     - ``ldr_res_if.dst``
     - ``valid``, ``status``, ``bad_chan``, ``syndrome`` of every decoded word
   * - ``proc_mon``, ``scrub_mon``, ``rebuild_mon``
     - ``ldr_shreq_if.mon``
     - share read requests, for the address, requester and processing group
       (``rd_group``) of a decoded word
   * - ``link_stat0/1/2``
     - ``ldr_linkstat_if.dst``
     - ``crc_error`` and ``missing`` pulses per link
   * - ``agree``
     - ``ldr_agree_if.dst``
     - the four agreed records and the ``lost`` pulses
   * - ``regcfg``
     - ``ldr_regcfg_if.dst``
     - agreed watchdogs, accusation threshold and window and scrub setting, command
       writes
   * - ``own``
     - ``ldr_local_if.fault``
     - health word, report slice and command word of the own record
   * - ``fstat``
     - ``ldr_fstat_if.fault``
     - agreed state and events
   * - ``rebuild``
     - ``ldr_rebuild_if.fault``
     - pass start and target out, ``done``, ``error``, ``lost``, ``progress`` and the
       lost write-back count ``wb_lost`` in

Frame edges
-----------

The edge is the active cycle of the last slot. We keep the decision logic off the edge.
The agreed records are loaded at the
delivery slot (``agree.valid``) into a frame register and cleared at every edge, so a
frame without a delivery decides on default records. A digest of the records (who is
locked, adopted, started, who accuses whom, which command words are equal, whether a late
join is possible) is registered every cycle, and the whole next state is computed from
the digest and the present state and registered again every cycle. The edge copies that
register. Both inputs are steady from a few slots after the delivery (slot 79) to the
last slot, so the decision logic has hundreds of cycles and the edge itself is one
register load.

Three things can change within those last cycles and are handled at the edge directly:
a command register write, a ``rebuild.done`` pulse and the frame clock stopping.

Events are held for the frame after their edge and gated with ``tbase.frame_edge``, so
``fstat.restart``, the ``ev_*`` outputs and ``rebuild.start`` are one active cycle in
slot 0.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ``exclude``
     - exclusion mask, also ``cfg.exclude`` of the decoder
   * - ``adopted``
     - the channel holds the agreed state and votes
   * - ``started``
     - the cluster was released since the channel last became locked
   * - ``cluster_run``
     - cluster out of reset, drives ``cluster_rst_o`` through the top
   * - ``hold``, ``hold_left``
     - cluster held by a late join or a restart, edges left in the restart hold
   * - ``start_state``
     - 0 waiting, 1 running (released at power-up or by a restart), 2 late join held
   * - start watchdog
     - edges with at least three channels shown locked, 8 bits, saturating
   * - command watchdog
     - the majority word and the number of consecutive frames it had a majority, sent in
       the own record
   * - rebuild
     - pass active, target, done and awaiting its decision, last pass failed

Every edge applies the rules in this order: adoption or power-up start, command,
exclusion by accusation, rebuild decision, cluster reset release.

Start and late join
~~~~~~~~~~~~~~~~~~~

A channel that is not adopted and whose own agreed health word shows ``locked`` looks
for two other channels that show ``started`` and ``adopted``, show the same mask and
command watchdog and run no pass. If there are two, it takes their mask and watchdog at
this edge, becomes adopted, sets
``start_state`` to 2 and holds its cluster. The same edge then applies the command and
the other rules with the adopted mask, so a joiner that adopts at the edge of a restart
or a reintegrate command takes part in it.

If no record shows ``started``, the power-up start applies. The start watchdog counts
edges whose records show at least three channels locked and clears at an edge that shows
fewer. At an edge whose records show four locked, or three while the watchdog already
holds at least ``start_watchdog``, a channel that is shown locked releases its cluster,
sets ``started``, ``adopted`` and ``start_state`` 1, and excludes the channels not shown
locked. With ``start_watchdog`` = 3 and three channels first shown locked in frame ``n``,
the release is at the edge that ends frame ``n + 3``.

``locked`` in the health word is ``tbase.running`` and not ``init_busy_i``. While a
channel is not locked its agreed state is held at reset values (its command word is
kept), so it drops ``adopted`` and ``cluster_run`` one cycle after the frame clock stops
and later comes back as a late joiner.

Commands
~~~~~~~~

``regcfg.cmd_write`` loads the local command word, sets ``cmd_busy`` and clears its age.
The word is sent in ``own.command`` while it is busy. ``E`` is the set of channels not in
the mask (the adopted mask at a joining edge) whose agreed health word shows ``adopted``.
A word sent by more than half of ``E``, with an operation other than none, executes at
once if every channel of ``E`` sent it. Otherwise the command watchdog counts the
consecutive frames in which that same word had the majority, and the word executes at the
edge where the count reaches ``cmd_watchdog``. Only a channel that is adopted, or adopts
at this edge, executes.

Every channel sends its command watchdog in the reserved bits of ``own.command``, as a
``cmd_wait_t``: the count and the ``seq`` of the counted word, both zero when nothing is
counted. A joiner takes them from the same two channels whose mask it adopts, and the two
must show the same count and tag as well as the same mask. If the tag equals the ``seq``
of this frame's majority word and the count is not zero, the joiner counts on from it,
otherwise it counts 1. From then on it counts in step with its peers and executes at the
same edge. An adopted channel never takes a count from a record, so a faulty channel that
shows ``locked`` and not ``adopted`` in its records changes no count.

All command word comparisons ignore the reserved bits. They are cleared when the agreed
words are loaded and when the local word is written.

.. list-table::
   :header-rows: 1

   * - operation
     - condition
     - effect
   * - exclude
     - mask is zero
     - target excluded, ``ev_exclude``
   * - include
     - target excluded, no pass
     - target included, ``ev_include``
   * - restart
     - none
     - ``fstat.restart``, cluster held for ``RestartHoldFrames`` edges, ``rebuild_failed``
       cleared, local counters cleared
   * - reintegrate
     - target excluded, no pass
     - pass started, ``rebuild.start`` in slot 0
   * - clear
     - none
     - local counters and captures cleared

When the executing word equals the local word, the local word is cleared and its
``seq`` goes to ``cmd_seq`` with ``cmd_failed`` set if the condition did not hold. A local
word that has not executed at its ``cmd_watchdog + 2``-th edge after the write expires with
``cmd_failed`` set. Either way ``ev_cmd_done`` follows in slot 0. A write in the last
slot of a frame counts as written in the next frame.

Exclusion
~~~~~~~~~

When the mask is zero after the command, the lowest channel ``d`` that at least two
channels of ``E`` other than ``d`` accuse is excluded, with ``ev_exclude``. An adopted
channel accuses, in its next record, every adopted channel whose agreed mask differed
from its own in this frame.

Rebuild
~~~~~~~

A reintegrate command starts a pass. ``rebuild_active`` holds from that edge to the
decision, and ``rebuild.start`` pulses in slot 0 with ``rebuild.target``. A
``rebuild.done`` pulse marks the pass done, and the decision is taken at the edge after
the following frame. The target is included when no channel of ``E`` shows
``rebuild_error`` in that frame's records, and ``rebuild_failed`` is set otherwise. A
failed decision also sets ``rebuild_wb_lost`` when a channel of ``E`` shows
``rebuild_lost``. Both bits are cleared by a successful decision and by a restart. Both
outcomes raise ``ev_rebuild_done``. A decision edge without a delivery is deferred.
``rebuild_progress`` is ``rebuild.progress`` loaded at every edge.

Restart
~~~~~~~

A restart executed at edge ``R`` raises ``fstat.restart`` in slot 0 of the next frame and
clears ``cluster_run`` at ``R``. The cluster is released at edge ``R + RestartHoldFrames``
by every adopted channel, late joiners included, which then set ``started`` and
``start_state`` 1. A restart inside a hold restarts the count. Exclusions and a running
pass are kept.

Health word and command
-----------------------

``own.health`` carries ``exclude``, ``erasure`` (any channel excluded), ``accuse``,
``locked``, ``started``, ``adopted``, ``rebuild_active``, ``rebuild_target``,
``rebuild_error`` (``rebuild.error``), ``rebuild_lost`` (``rebuild.lost``),
``cluster_hold``, ``rebuild_progress`` and the ``wb_lost`` nibble. Bits 6..5 are zero.
Every field comes from a register, because the record is built in slot 0, which can
follow the edge directly, and no input may reach it through logic in that cycle (the unit
layout gives each port 40% of the period). ``rebuild_error``, ``rebuild_lost`` and the
nibble are loaded at the edge for the next frame. The rebuild flags are those of the last
slot, so a change that the scrubber makes in the last slot shows one frame later. The
scrubber does not expose its next state, so this lag stays. ``accuse`` and ``own.report``
are loaded at the edge and in every slack cycle after it from the next state, so slot 0
shows exactly what a direct read of the counters would.
``own.command`` is the local word while it is busy and zero otherwise, with the
command watchdog in its reserved bits.

The lost write-back counter adds ``rebuild.wb_lost`` (0 to 4 a cycle) and saturates at
16 bits. It is sampled at the edge before every frame ``n`` with ``n mod 4 = 0``, and
nibble ``n mod 4`` of the sample, selected at the edge before ``n``, goes into the health
word of frame ``n``. The sample takes the count of the edge cycle itself, so no loss falls
between two samples. A clear or restart edge clears the counter and the sample, and a
sample at such an edge is zero.

Local counters and report
-------------------------

A decoded word appears ``ReqToTx + ReleaseDelay + DecodeStages`` = 30 active cycles after
its share request slot. A delay line of that depth, advanced on active cycles, carries
the valid bit, requester, group and address of every request made while ``init_busy_i``
is low. The group is taken from ``proc_mon.rd_group`` for a processor read and is zero
for scrub and rebuild reads, whatever their ``rd_group`` shows. A capture's address slice
carries it in bits 26..25.
The checker asserts that ``res.valid`` equals its output.

Counters are 16 bits and saturate. Symbol errors count once per word for each channel
named by a corrected codeword. Link counts take every ``crc_error``, ``missing`` and
``agree.lost`` pulse, in any cycle. A word with an uncorrectable codeword counts as
uncorrectable and is captured as such. A word with corrected codewords and none
uncorrectable is captured as corrected. The clear command and the restart clear all
counters and captures at their edge.

``own.report`` is slice ``n mod 16`` in frame ``n`` with the counts up to the cycle before
its slot 0. Slice 15 holds the uncorrectable words read by the rebuild requester since the
last pass start, and the completed scrub passes.
A scrub pass completes at the edge of a frame ``n`` read by the scrubber (``scrub_en``
and ``n mod 2**p = 0``) when the low ``WordsLog2 - 6`` bits of ``n >> p`` are all ones,
since that frame reads the top 64 words.

The accusation count for channel ``d`` adds the symbol errors named for ``d`` and the CRC,
missing and lost pulses of the link to ``d``. Windows end at the edge before a frame
number that is a multiple of ``2**accuse_window``. A channel accuses ``d`` while the count
of the current or the previous window reached ``accuse_threshold``. A threshold of zero
accuses nobody. A channel never accuses itself by count.

Both window counts are kept, not a flag of the previous one, and ``accuse`` is a compare of
the counts with the agreed threshold of the next frame. A threshold that changes at an edge
therefore applies at once to the window that has just ended, and the record sampled at
slot 0 already shows it. The count of the edge cycle itself goes into the window that ends
there. In the last slot the agreed threshold is still the old one, so the compare there
takes ``regcfg.accuse_threshold_next``, the value voted into the registers for the next
frame. In slack cycles it takes ``regcfg.accuse_threshold``, which has changed by then.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_events``
     - every event and ``rebuild.start`` only with ``tbase.frame_edge``
   * - ``a_edge``
     - the agreed state, ``rebuild_wb_lost`` included, changes only after an edge load, a
       reset or a cycle not locked
   * - ``a_run``
     - ``cluster_run`` only when adopted, not held and locked in the previous cycle
   * - ``a_joined``
     - ``start_state`` 2 only while held and stopped
   * - ``a_start``
     - ``rebuild.start`` only with a pass active on an excluded target
   * - ``a_count``
     - while adopted, the command watchdog count only holds, goes up by one or falls to 0
       or 1, so it is never taken from a record
   * - ``a_res_latency``
     - ``res.valid`` equals the request seen 30 active cycles earlier (simulation only)
   * - ``a_same_status``
     - in the two-copy harness, every ``fstat`` output and ``rebuild.start/target`` equal

Verification
------------

The testbench ``dv/fault/tb_fault.sv`` runs four channels on one time base with 0 to 2
slack cycles per frame, starting just before the 16-bit frame number wraps. The own
records are sampled at slot 0 and delivered to all four at slot 79, and one channel's
record can be replaced by a lying record or lost. Decoded words, link and exchange
errors are random per channel. A reference model written from the specification predicts
every ``fstat`` output in every cycle, the events in slot 0, the health word, the command
word and the report slice of every frame, and the scenario checks the expected edges by
hand. It covers the power-up start with four locked, a unanimous exclude, a failed
exclude, a majority include after the command watchdog, a majority clear, an expired
command, exclusion of a liar whose mask differs, a liar's command that does not count
once excluded, a liar shown unadopted that is left out of ``E``, a rebuild that reads an
uncorrectable word and one that includes, counts gathered under threshold 0 that accuse
after a threshold raised at a window end, one accuser and then two, a late join after a
core reset with the restart that releases it, a channel whose frame clock stops, a channel
that stops during a majority exclude, adopts two frames later with the peers' count and
executes the exclude at the same edge as they do, a liar that shows ``locked`` and not
``adopted`` in every other frame, and then in every frame with a large count in its
command word, while a command of two of the three others counts and must execute at its
watchdog edge, and the start of three
with the start watchdog cleared by a lost record. A rebuild whose channel 0 loses a
write-back must fail with ``rebuild_wb_lost`` set. Random lost write-backs feed every
channel's counter, and the model checks the nibble of every health word. Every read
request carries a random processing group on all three requesters, and the model keeps
it only for processor reads, so the captures show whether scrub and rebuild groups are
dropped. Every cycle,
every two adopted channels must hold the same mask. The fourth channel then
locks while two records are lost, must not join on the one started channel it sees, and
joins in the next frame.

``dv/fault/tb_fault_pair.sv`` drives the two-copy harness ``ldr_fault_fv`` with random
records, commands, rebuild status and stops of the frame clock shared by both copies and
with independent random decoded words, requests and link errors, and checks
``a_same_status`` as a concurrent assertion.

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - result
   * - ``make lint-fault``
     - Verilator ``-Wall`` and slang on the wrapper at full size and at 512 cycles with
       256 words
     - clean
   * - ``make test-fault``
     - four channels at 512 cycles and 256 words (seeds 1 to 3) and at 1,024 cycles and
       1,024 words (seed 4), then the two-copy harness for 600 frames (seeds 1 and 2)
     - pass
   * - ``make formal-fault``
     - ``abc pdr`` on ``ldr_fault_fv`` at 512 cycles and 256 words. Task ``same`` proves
       ``a_same_status``, task ``checks`` proves ``a_events``, ``a_edge``, ``a_run``,
       ``a_joined``, ``a_start`` and ``a_count``, each with every other input free
     - pass, unbounded

Not covered: the unit has not run inside ``ldr_top`` with the real exchange, scrubber and
registers, and the report slices are checked against the model but not read back through
the exchange.
