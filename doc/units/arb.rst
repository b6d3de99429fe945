Group arbiter (ldr_arb)
=======================

``ldr_arb`` sits between the AXI front ends of the processing groups and the processor
port of the share array. It decides which group may use each processor slot and which
group's push enters the write queue, and it holds back the writes and RMW reads of one
group that would break the order of another group's writes to the same word. With one
group it passes every signal through unchanged, so the channel is release 1.0.

The arbiter never touches a request. It works by showing each group its own copy of the
slot schedule (``group_sched``), in which a slot that the group may not use is shown as
a marker slot, and by refusing pushes through ``wr_ready``. The AXI front end of a group
then behaves exactly as it does alone.

.. list-table:: Module files
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/ldr_arb.sv``
     - turn owner, AR and slot gates, read mux, push rotation, hazards
   * - ``rtl/ldr_slot_if.sv``
     - one group's slot claims and write table, towards the arbiter
   * - ``rtl/chk/ldr_arb_chk.sv``
     - bound checker
   * - ``dv/arb/ldr_arb_wrap.sv``
     - flat-port wrapper for lint and layout

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``tbase``
     - ``ldr_time_if.dst``
     - active cycles
   * - ``sched``
     - ``ldr_sched_if.dst``
     - slot kinds of the channel
   * - ``group_sched[Groups]``
     - ``ldr_sched_if.src``
     - slot kinds as each group sees them
   * - ``slot[Groups]``
     - ``ldr_slot_if.arb``
     - AR requests, open burst, RMW reads and write table of each group
   * - ``group_req[Groups]``
     - ``ldr_shreq_if.share``
     - share reads and pushes of each group
   * - ``proc``
     - ``ldr_shreq_if.requester``
     - processor port of the share array, with ``rd_group``

``ldr_slot_if`` carries, from the group: ``ar_wait`` (ARVALID high and not taken, with
room for a burst in the next cycle), ``ar_fire``, ``open``, ``open_next`` and
``last_next`` of the burst being issued, ``rmw_next``, the word of the oldest waiting
RMW read (``rmw_addr``) and the word of the RMW read behind it (``rmw_addr_next``), and
the words of the write table with ``word_flight`` for the RMWs whose read is issued.
Where no such RMW read waits, ``rmw_addr`` and ``rmw_addr_next`` show the word in the
group's merge stage. A free table entry shows that word as well, which is the word it
holds from the next cycle if it is allocated now. It carries back ``push_blocked``, one
bit per table entry, and ``rmw_hold`` for the oldest RMW read.

Registers
---------

.. list-table::
   :header-rows: 1

   * - register
     - reset and restart value
     - meaning
   * - ``owner_q``
     - 0
     - group that owns the turn
   * - ``turn_done_q``
     - 0
     - the owner has had a burst accepted in this turn
   * - ``others_clear_q[g]``
     - 1
     - no group other than ``g`` has a burst open in this slot
   * - ``others_last_q[g]``
     - 1
     - every other group's open burst issues its last beat in this slot
   * - ``rmw_clear_q[g]``
     - 1
     - group ``g`` has no RMW read waiting in this slot
   * - ``push_last_q``
     - 0
     - group that pushed last
   * - ``push_hold_q``, ``push_group_q``
     - 0, 0
     - the presented push was refused, and its group
   * - ``push_blocked_q[g]``
     - 0, loaded every cycle
     - another group's RMW is in flight on the word of each table entry of ``g``
   * - ``rmw_flight_q[g]``
     - 0, loaded every cycle
     - another group's RMW is in flight on the word of the oldest RMW read of ``g``

The three lookahead flops are loaded in every cycle from the next state of the groups,
like the AR gate flops inside each group. The owner and the push rotation change only in
active cycles, and a restart returns them to their reset values so that a rejoining
channel is in step with its peers.

Slot gates
----------

A group sees a processor slot as its own (``req_kind``) when its burst is open, or when
no burst is open and it owns the turn. Its oldest RMW read is then issued unless
``rmw_hold`` holds it back, and the slot stays free. It sees the AR slot as free (``ar_kind``) when it owns the turn and either ``others_clear_q`` is set,
or this slot is a processor slot, ``others_last_q`` is set and the group has no RMW read
waiting. The gate is an AND of flops with the group's own gate, so no AXI input reaches
any ARREADY. The owner rule itself is in the specification.

The RMW part of a group's ask is for the read that waits in the next slot. That is the
oldest read (``rmw_addr``), unless it starts in this slot, and then the one behind it
(``rmw_addr_next``). Whether it starts depends on ``rmw_hold``, and so on the pushes that
other groups present in this cycle. The arbiter therefore checks the ask against both
words and selects one with the RMW read it sees start on the group's read port. A single
word of the next cycle from the group put the group's queue head and a second address
compare behind ``rmw_hold``, and the path from one group's push through another group's
queue to ``owner_q`` missed the core clock at three groups.

The head of an empty RMW queue points at an entry that is stale or was never written.
An ask checked against it gave different turns in different channels, with random
initial values, and the channels then issued different reads in the same slot. The
group shows its merge stage in that case, which holds the word of any RMW read queued in
this cycle, and ``rmw_next`` masks the ask otherwise.

We kept the AR gate of ``ldr_axi_rd`` unchanged and masked its schedule instead, so the
latency proof and the AR reference of the AXI checker hold for every group as they are.

Hazards
-------

The hazard logic compares, for every pair of groups, each table word of one with each
word in flight of the other (``push_blocked``), and the oldest RMW read of one with the
presented push and the words in flight of the other (``rmw_hold``). At three groups that
is 432 word comparators for the table entries, 24 for the pushes taken and 162 for the
RMW reads and the two words of each ask. A group picks the lowest
table entry that is ready and not blocked, and keeps a refused push selected, so a
presented push is never blocked afterwards.

The RMW part of both waits is registered. In every cycle the arbiter builds the set of
RMWs that will be in flight in the next cycle: those in flight now, less the one whose
group has its push on that word taken now, plus the one whose read starts now (its word
taken from the group's read port). It compares that set with the words the groups will
hold in the next cycle, which are the table words and the head of each RMW queue
(``rmw_addr``, or ``rmw_addr_next`` when the oldest read starts), and loads
``push_blocked_q`` and ``rmw_flight_q``. Only ``push_blocked_q`` and the push rotation
then lie between a group's table and the write queue. ``rmw_hold`` still compares the
oldest RMW read with the pushes presented in the same cycle, since a push can be
presented for the first time in any cycle.

The registered wait is never late. An RMW whose read starts in cycle ``t`` is in the
registers from ``t + 1``, its first cycle in flight, so a push first presented in any
cycle, even from an entry filled in the cycle before, meets every RMW in flight then,
and an RMW whose merged word is queued in ``t`` leaves them in ``t + 1``, the first cycle
in which another group may push to its word. Only an RMW that retires as uncorrectable,
which the arbiter does not see, keeps its word blocked one cycle longer.

Exclusion by the pushed word needs a group to hold a word in one table entry at most,
which ``ldr_axi_wr`` keeps because the word in its merge stage waits while any table
entry holds that word.

We stop a held RMW read with ``rmw_hold`` inside the group rather than in its
``req_kind``, which keeps the comparators off the ARREADY path. The owner can then have
a burst accepted in the slot in which its held RMW read was counted, and the read waits
behind the burst.

Verification
------------

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - result
   * - ``make test-arb``
     - ``dv/arb/ldr_arb_tb.sv`` at 2 and 3 groups, tests ``arb_random``, ``arb_stream``,
       ``arb_hazard`` and ``arb_full_queue``, 2 seeds, 200,000 cycles each
     - pass
   * - ``make formal-arb``
     - ``dv/arb/ldr_arb.sby`` at 2 groups, unbounded (abc pdr)
     - pass, about 11 s of process time
   * - ``make lint-arb``
     - Verilator and slang on the wrapper at 1 and 3 groups, and a yosys check on
       ``ldr_top`` at 3 groups that no AXI input reaches an ARREADY, AWREADY or WREADY
       without a flop
     - pass

The testbench drives each group through ``dv/arb/ldr_arb_group.sv``, a model of the slot
and push behaviour of ``ldr_axi`` from free inputs: a burst open with its remaining
beats, the AR gate of release 1.0, RMW reads on chosen table entries, the oldest of which
stays until its read starts, and pushes of chosen entries. Every group's table starts
with the same eight words in its own order, so the groups meet on every word, and a free
entry that is not chosen for a push takes a word from a pool of twelve in 5% of the
active cycles, shown a cycle ahead as ``ldr_axi_wr`` shows it. Restarts come every 3,000
cycles on average. In every cycle the testbench compares the design with the rules of the
specification, computed from what the groups show: the turn owner and the AR gate of each
group, the slot kind each group sees, the push group and ``wr_ready`` of each group, the
blocked table entries, ``rmw_hold`` while an RMW read waits, and ``rd_group``. The
reference counts an RMW that retired uncorrectable in the cycle before as still in flight
for the blocked entries and ``rmw_hold``. It fails when a group asks for 4,000 cycles
without owning the turn or a presented push waits that long, and when a test meets no
hazard or, in ``arb_stream``, leaves more than 3% of the processor slots free while every
group asks.

The proof uses the same group model with every stimulus free, two table entries per
group on four words and ARVALID held until its handshake. An entry may take a new word
in an active cycle in which it is free, as in the testbench, and the two entries of a
group always hold different words. It proves the checker's properties:

* ``a_one_slot``, ``a_slot``, ``a_read_valid``: at most one group issues in a slot,
  only in a processor slot it may use, and ``rd_group`` names it;
* ``a_owner``, ``a_grant``: the turn passes only to a group that asked, or to group 0
  at a restart, and only the owner has its AR gate open;
* ``a_wait``: while a group asks without owning the turn, the other groups start at
  most ``Groups - 1`` bursts;
* ``a_push_hazard``, ``a_rmw_hazard``, ``a_flight_unique``: a taken push meets no RMW
  of another group in flight on its word, a starting RMW read meets no presented push
  and no RMW in flight of another group on its word, and no two groups have an RMW in
  flight on one word;
* ``a_push_presented``: a presented push meets no RMW of another group in flight on
  its word;
* ``a_hazard_early``, ``a_hazard_cause``: against the words a group showed in the cycle
  before, every RMW of another group in flight now is in ``push_blocked`` and
  ``rmw_hold``, and a blocked entry or held RMW read has a cause, which is a presented
  push, an RMW in flight now or one in flight in the cycle before that its group did
  not end with a push;
* ``a_push_hold``: a refused push stays presented, from the same group, until it is
  taken or a restart withdraws it.

The same properties run as concurrent assertions in the testbench and in every
top-level test. The four mutant rows of the unit (``make mutants``) are all killed by
``make test-arb``. A coverage build of ``make test-arb`` alone (``COVERAGE=1``, report
by ``dv/cover/coverage.py``) covers 71 of 71 lines and 44 of 44 branches of ``ldr_arb``.

With one group there is no other group to compare with, so the hazard registers stay at
zero and the unit is the pass-through of release 1.0.

Limitations
-----------

* The wait bound is proved in bursts, not in cycles. The time a turn takes depends on the
  group's bursts, its RMW reads and the schedule.
* The proof and the testbench use a model of the group, not ``ldr_axi`` itself. The
  top-level tests at 2 and 3 groups cover the pair.
* The arbiter was timed in the flow's synthesis, not in layout. Synthesis of ``ldr_top``
  at 3 groups with a share array of 2^10 words, and static timing at the slow corner with
  ideal clocks, gives +224.6 ps of core-clock setup slack. The worst path runs from a
  group's write table into the share write queue, and ``owner_q`` meets with +284.4 ps.
  With a single word of the next cycle from each group, ``owner_q`` missed by 94.6 ps in
  the same setup.
* An RMW that retires as uncorrectable blocks other groups' pushes and RMW reads on its
  word one cycle longer than needed.
