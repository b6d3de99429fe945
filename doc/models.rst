Protocol models
===============

We model-checked two parts of the design with Murphi before their RTL was written: the
share write path, whose pipeline reads the state of the write queue and writes it later,
and the membership protocol of exclusion, restart and reintegration. The write path has
a second model with two processing groups, and a third model covers the ordering of the
second tier in LPDDR5. All are run with rumur by ``make model``,
which is not part of CI. Each verifier is compiled with ``cc -O2 -mcx16`` and must
finish within five minutes with no error, no violated invariant, assertion or liveness
property and no deadlock. Outputs go to ``build/model``.

Each rule under test is a constant in its model. ``make model-rules``, which ``make
model`` includes, builds every model once with each of these constants set to false
and requires that run to fail with the expected message. This shows that each of these
rules is needed and that the checks which catch its absence can fail. The other checks
have no such run. Without the RMW address check the write path fails on either of two
assertions, lost write or AXI order, as the thread that finds its case first decides,
so that run accepts both.

Every decision listed below is a rule that the specification must state, and every
counterexample below is a directed test for the top-level test plan.

Results
-------

The runs below were made with ``make NPROC=2 model`` on an eight-core machine that
other jobs were loading at the same time (load average about 30), so the times are only
a guide. The whole target took 7 minutes 28 seconds with the verifiers of the passing
runs already built. Of that, ``make model-rules`` (thirteen failing runs, each built
afresh) took 3 minutes 20 seconds.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - states
     - rules fired
     - time
   * - ``write_path``
     - no error
     - 4,061,148
     - 26,478,543
     - 113 s
   * - ``write_path_progress``
     - no error, liveness proved
     - 335,088
     - 2,123,598
     - 20 s
   * - ``membership``
     - no error
     - 376
     - 1,353,976
     - 52 s
   * - ``write_path_groups``
     - no error, liveness proved
     - 99,810
     - 4,790,880
     - 38 s
   * - ``write_path_groups_restart``
     - no error, liveness proved
     - 59,638
     - 2,875,646
     - 24 s

The failing runs of the group model, each with one rule set to false, took these
figures in the same run. A run that ends on a hang must first explore the whole state
space. The state count of a run that ends on an assertion depends on the thread that
finds the case first.

.. list-table::
   :header-rows: 1

   * - rule set to false
     - failure
     - states
     - time
   * - ``InFlightFromQueue``
     - merged RMW result lands on a later write
     - 9,587
     - 0 s
   * - ``PushWaitsForRmw``
     - merged RMW result lands on a later write
     - 10,721
     - 1 s
   * - ``RmwWaitsForPush``
     - liveness violated (hang)
     - 116,348
     - 43 s
   * - ``RmwWaitsForRmw``
     - liveness violated (hang)
     - 117,942
     - 46 s
   * - ``CheckBeforePort``
     - liveness violated (hang)
     - 110,242
     - 39 s
   * - ``DropFromLookup``
     - write-back would overwrite newer data
     - 4,860
     - 1 s

The tier-2 ordering model was added later. Its passing runs were made with ``make NPROC=2
model-t2-ordering model-t2-ordering-groups model-t2-ordering-restart``, which took 3
minutes 11 seconds with every verifier built afresh, under the same kind of load. These
verifiers run on ``NPROC`` threads.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - states
     - rules fired
     - time
   * - ``t2_ordering``
     - no error
     - 283,544
     - 6,898,370
     - 95 s
   * - ``t2_ordering_groups``
     - no error
     - 61,374
     - 1,842,790
     - 20 s
   * - ``t2_ordering_restart``
     - no error
     - 134,852
     - 3,528,287
     - 41 s

Its failing runs took these figures in one run of ``make NPROC=2 model-rules``. With
the thirteen failing runs of the other models and these eleven, that target took 12
minutes 10 seconds, while the two variants described under Tier-2 ordering ran beside
it. A hang of this model is caught by an assertion, so none of these runs has to explore
the whole state space.

.. list-table::
   :header-rows: 1

   * - rule set to false
     - failure
     - states
     - time
   * - ``LookupBeforeIssue``
     - read share depends on DRAM service order
     - 22,269
     - 4 s
   * - ``SnoopUntilLaunch``
     - read share depends on DRAM service order
     - 2,489
     - 1 s
   * - ``LeaveAfterB``
     - read share depends on DRAM service order
     - 25,439
     - 4 s
   * - ``OneWriteId``
     - writes to one word reach DRAM out of push order
     - 5,232
     - 0 s
   * - ``DropUntilPush``
     - write-back would overwrite newer data
     - 7,403
     - 1 s
   * - ``PushWaitsForRmw``
     - merged RMW result lands on a later write
     - 11,832
     - 2 s
   * - ``RmwWaitsForRmw``
     - writes stop with every request offered (hang)
     - 44,767
     - 8 s
   * - ``RmwWaitsForPush``
     - writes stop with every request offered (hang), group run
     - 28,927
     - 8 s
   * - ``CheckBeforePort``
     - writes stop with every request offered (hang), group run
     - 27,109
     - 8 s
   * - ``KeepBuffer``
     - read share depends on DRAM service order, restart run
     - 5,540
     - 1 s
   * - ``RestartTag``
     - read share depends on DRAM service order, restart run
     - 17,581
     - 5 s

Write path
----------

``dv/model/write_path.m`` follows one channel slot by slot. Every fault-free channel
applies the same operations on the same slots, so one channel stands for all four.

The model holds the share array, one write queue per bank with forwarding to every
read, the AXI write front end with its table of RMWs in flight, the B order, and the
scrub and rebuild requesters with their write-backs. A frame has five slots, in this
order: command (no share read), processor, scrub, processor and rebuild. In each
processor slot the model may place an AXI read of either word, and otherwise the front
end may issue an RMW read. Every exchange read (AXI, RMW, scrub or rebuild) may decode
as uncorrectable, which is a free choice of the checker.

Sizes:

* two words, each in its own bank, with two byte lanes each;
* three write bursts per run, each of one word or of two consecutive words, every word
  with a full strobe or one byte lane;
* AXI reads in any number and at any time;
* three entries per bank queue and three queue ports (AXI, scrub, rebuild);
* two RMWs in flight;
* an exchange latency of 3 slots from read request to decoded word, where the design
  has 30.

Every byte holds the sequence number of the burst that last wrote it, and a reference
copy of each word applies the bursts in AXI order as they are pushed. The model checks:

* in every state, the newest queued entry of each word, or the array when none is
  queued, equals the reference copy;
* a correctable AXI read returns the reference copy as it stood at the start of its
  slot, and it sees every write whose B was sent in an earlier slot;
* an RMW merge equals the reference copy with the new bytes applied, so no write is
  lost and no full write is overwritten by an older RMW;
* writes to one word enter the queue in AXI order;
* a scrub or rebuild write-back that is not dropped carries the current value;
* no queue overflows;
* no deadlock, and, in the progress run at two bursts, that from every reachable
  state a state in which every accepted burst has its B can still be reached.

Decisions
~~~~~~~~~

* The front end hands at most one word a slot to the write path: one RMW read or one
  push.
* Every written word, full or partial, is compared with the RMW table as it stands at
  the start of the slot. A word that matches an RMW goes no earlier than the slot after
  that RMW's merge is pushed or after it retires as uncorrectable. A partial word that
  went in the slot of the push would read the word without the merge.
* The AXI queue port serves the oldest RMW merge before the next front-end word. A merge
  that finds no space keeps the port.
* An uncorrectable RMW retires without a push. The word keeps its value, the burst's B
  is SLVERR, and the next write to the word may go in the following slot.
* B leaves in AW order once every word of the burst has been pushed or retired.
* A read in slot ``t`` sees the newest entry pushed before ``t`` and never one pushed
  in ``t``. A bank drains only in a slot in which it is not read, after that slot's
  lookup.
* A scrub or rebuild write-back is dropped if a processor write (full word or RMW merge)
  to the same word is pushed in any slot from the read slot to the write-back's own
  push slot, both included. A write pushed in the read slot is not seen by the read, so
  that slot must count.
* A scrub or rebuild read that decodes as uncorrectable writes nothing back, because
  the decoder returns zero data.
* AXI pushes only while every bank queue has room for one push per port (at most
  ``depth - 3`` entries at the start of the slot), because write-backs never wait.
* Scrub and rebuild read consecutive words, which sit in different banks. With free
  addresses the queue of a bank read in every other slot overflowed, so the queue depth
  must be checked against the write-backs that can reach one bank between the slots in
  which it is free.
* Which of an AXI read and an RMW read gets a processor slot is left open. The model
  allows both, and the front end must not let reads starve an RMW forever.

Left out
~~~~~~~~

* The exchange latency is 3 slots instead of 30, so at most two RMWs and one write-back
  of each kind overlap.
* One word per bank, so the order of different words within one bank queue is not
  exercised.
* The merge of beats of one burst that fall in the same word, AXI handshakes and
  backpressure, the R path and schedule changes.
* Stamps are modelled as flags, so their wrap is not checked.
* Resets.
* Progress is checked at two bursts, as reachability (from every state the B of every
  accepted burst can still be reached), so a read stream that starves RMWs is not
  caught.

Write path of two processing groups
-----------------------------------

``dv/model/write_path_groups.m`` adds a second processing group to the write path, to
check the arbitration of ldr_arb before its RTL exists. It follows one channel slot by
slot, as the single-group model does. Each group has its own front end, its own RMW and
its own port to the share write queue, and the queue takes one processor push a slot,
round robin over the groups with a push presented. Processor slots go to RMW reads
round robin over the groups that can start one.

In every slot the checker chooses freely:

* for each group, whether the data of its next write is there, so the front end may
  hand on a full word or start an RMW read;
* whether the slot is a processor slot or the read slot of a scrub or rebuild
  write-back, and which word that write-back reads;
* whether the write queue refuses the processor push of the slot, which stands for any
  fill level and any write storm;
* whether an RMW read that looks up the queue in this slot decodes as uncorrectable.

An RMW is granted its processor slot at age 0, looks up the write queue at age 1,
takes its exchange slot at age 2 and has its merged word at age 3. A write-back
follows the same steps and pushes at age 3. A lookup sees every push of an earlier
slot and none of its own slot. The restart run adds one restart at any point, which
clears every group's front end, port and RMW at once and withdraws a refused push.
The clusters then issue the same writes again.

The six rules under test are the four cross-group hazard rules of ldr_arb, the place of
the hazard check of a full word, and the start of the write-back drop window. Each is
listed with its failing run under Results.

Sizes:

* two groups and two words, two byte lanes a word;
* two writes per group, one full and one partial, each to either word and in either
  order, so 64 start states (group 0 writes lane 0 in its partial write, group 1
  lane 1);
* one write-back per run in the main run, none in the restart run;
* at most one restart, in the restart run only.

Every byte holds the number of the write that last wrote it, and the model keeps the
value each word has after every push in queue order, which is the reference order. It
checks:

* an RMW merge equals its word as it stands when the merge is queued with the new bytes
  applied, so no merged result lands on a later write of another group;
* the writes of one group to one word enter the queue in AW order;
* a write-back that is not dropped carries the value the word holds when it is pushed;
* from every reachable state, a state in which every write has been queued or retired
  can still be reached. This catches a hang. The finished state repeats itself under
  every choice, which the stuttering deadlock check would report, so the group model is
  built without that check.

Decisions
~~~~~~~~~

* A full word that matches another group's RMW in flight stays in its group's front
  end, and does not take the group's queue port until that RMW's merge is queued. This
  is the release 1.0 rule for a group's own RMWs, applied to every group. A word in
  the port is then only ever refused, and the group's own older merge can always
  reach the port. When the check was made at the port instead, two groups that each
  write one word in full and the other in part hung with no refusal at all.
* An RMW read start waits while a push of another group to its word is presented to the
  queue, in every slot up to and including the slot in which that push is queued. It
  also waits while its own group presents a push to its word.
* An RMW read start waits for every RMW in flight on its word, of any group. Without
  this, each of two merges on one word waited for the other RMW.
* A push and an RMW read start use the RMW table as it stands at the start of the slot.
  An RMW granted in a slot is not seen by a push of the same slot, but it cannot be
  granted while that push is presented.
* One RMW read start a slot, chosen by the rotation, so two starts on one word are
  always a slot apart.
* A front end hands on at most one word a slot: one full word to its port or one RMW
  read start. A merge takes its group's port ahead of the next full word.
* An uncorrectable RMW retires when its merge would be ready, without using the port.

Left out
~~~~~~~~

* AXI reads. They take processor slots, which only delays RMW starts (covered by the
  free data arrival), and they return what the queue and the array hold at their
  lookup, as an RMW read does.
* Bursts of more than one word, the merge of beats, B responses and their order, and
  the uncorrectable write-back read, all of which the single-group model covers.
* The queue depth and the bank drain. Refusal is a free choice in every slot.
* The exchange latency is 3 slots instead of about 30, and three groups are not run.
* The write-back in the restart run, and a second restart.
* A hang is checked as reachability, so a queue that refuses forever, or a rotation
  that starves a group, is not caught.

Tier-2 ordering
---------------

``dv/model/t2_ordering.m`` checks the ordering of the second tier in LPDDR5 before its
RTL exists. It follows one channel slot by slot, as the group model does, with the
pending-write buffer, the tier-2 read path from acceptance to flit launch, the two
groups' front ends with their cross-group hazards, one scrub or rebuild write-back and a
DRAM behind the manager port. Every fault-free channel runs the same slots, and only its
controller's timing differs, so one channel whose DRAM may take every allowed order
stands for all four.

A tier-2 read (processor, RMW or write-back) is accepted at age 0, looks up the buffer at
age 1 and is launched at age 3. Its DRAM read is sent after the lookup of age 1. From the
lookup to the slot before its launch it snoops every push to its word, and at launch it
takes the newest share that the lookup or the snoop found, else its DRAM data. An RMW's
merged word is presented at age 4, and a write-back is pushed at age 4. Every push enters
the buffer, its DRAM write is sent at once, and the entry leaves three slots after the
push. The buffer takes one processor push and one write-back a slot, and processor
pushes leave one place for the write-back.

The DRAM acts between slots. In any order it answers a write, which then holds in DRAM,
or samples the word of a read. Writes are answered in push order. A slot cannot start
while a read due for launch in it has no data, or while a write whose entry leaves in it
has no B, so the controller always meets its deadlines.

In every slot the checker chooses freely:

* for each group, whether the data of its next write is there;
* whether the slot carries an RMW read, a processor read of either word or the read of the
  write-back of either word;
* whether the buffer refuses the processor push, which stands for a buffer filled by
  other words;
* the DRAM's order between this slot and the next.

The restart run adds one restart at any point. It flushes both front ends, their RMWs and
the processor read, and it keeps the buffer with its leave times. A DRAM read already sent
for a flushed read still completes, and its data is dropped. The clusters then issue the
same writes again.

Sizes:

* two groups and two words, two byte lanes a word;
* two writes per group, one full and one partial, in either order. In the main and restart
  runs every write goes to word 0, so 4 start states. The group run writes both words as
  in the group model, 64 start states, with no reads and no write-back;
* one processor read per run, and one write-back in the main run;
* a lookup 1 slot and a launch 3 slots after acceptance (``T2FetchSlots`` in the design),
  a leave time of 3 slots and a buffer of three entries;
* at most one restart, in the restart run only.

Every byte holds the number of the write that last wrote it, and the model keeps the value
each word has after every push, which is what every channel must see. It checks:

* a read takes at launch the value of the newest push to its word before that slot,
  whatever order the DRAM served it in. This is a function of the pushes alone, which
  every fault-free channel makes on the same slots;
* DRAM writes to one word are answered in push order, and a word whose writes are all
  answered holds the newest push in DRAM;
* an RMW merge equals its word with the new bytes applied, as it stands when the merge
  is pushed, and the writes of one group to one word are pushed in AW order;
* a write-back that is not dropped carries the value the word holds when it is pushed;
* no hang: a slot in which every group has its data, the slot carries an RMW read and
  nothing is refused must move a write, an RMW or the buffer on, unless every write is
  done. Nothing else that slot could find changes the front ends, so the same slot
  would find the same state again;
* no deadlock, which would be a state with no rule enabled.

The eleven rules under test are listed below. Each is named by its constant, and each,
set to false, fails with the case given.

.. list-table::
   :header-rows: 1

   * - rule
     - meaning
     - failing case without it
   * - ``LookupBeforeIssue``
     - a DRAM read is sent no earlier than its lookup
     - the case of the design review's first tier-2 finding: group 0's full write to word
       0 is pushed in slot 0 and leaves in slot 3. A read of word 0 is accepted in slot 2
       and its DRAM read is served at once, before the write. Its lookup in slot 3 misses
       the entry, and it launches the old word.
   * - ``SnoopUntilLaunch``
     - a read takes every push to its word from its lookup to its launch
     - a read of word 0 looks up the buffer in slot 1 and misses. Group 0's full write to
       word 0 is pushed in slot 2. The DRAM serves the read before the write, and the read
       launches the old word in slot 3.
   * - ``LeaveAfterB``
     - the leave time covers the controller's worst-case write service
     - with the B allowed one slot after the leave, group 0's full write pushed in slot 0
       leaves in slot 3 unanswered. A read accepted in slot 2 looks up in slot 3, misses
       it, and the DRAM serves the read before the write.
   * - ``OneWriteId``
     - DRAM writes go out on one ID, so the controller answers them in push order
     - both groups write word 0 in full in slots 0 and 1, and the DRAM answers the second
       write first.
   * - ``DropUntilPush``
     - the write-back drop window runs from the lookup to the write-back's own push
     - with the window closed at launch, a write-back of word 0 launches in slot 3, and
       group 0's full write to word 0 is pushed in slot 4, the write-back's push slot. The
       write-back is not dropped and restores the old word.
   * - ``PushWaitsForRmw``
     - a push waits for another group's RMW in flight on its word
     - group 1's RMW on word 0 is granted in slot 0 and launched in slot 3. Group 0's full
       write to word 0 is pushed in slot 3, after the launch, and the merge lands on it in
       slot 4.
   * - ``RmwWaitsForRmw``
     - an RMW read start waits for another group's RMW in flight on its word
     - both groups write word 0 in part, and their RMW reads start in slots 0 and 1. Each
       merge waits for the other group's RMW, and nothing moves again.
   * - ``RmwWaitsForPush``
     - an RMW read start waits for another group's ready push to its word (group run)
     - group 0 writes word 0 in full, then word 1 in part. Group 1 writes word 0 in part,
       then word 1 in full. With both pushes refused, group 1's RMW read on word 0 starts
       while group 0's full write is presented, and in the next slot group 0's RMW read on
       word 1 starts in the slot in which group 1's full write takes its port. Each full
       write waits for the other group's RMW, whose merge waits behind it.
   * - ``CheckBeforePort``
     - a full word that waits for an RMW waits before its group's port (group run)
     - group 0 writes word 0 in part, then word 1 in full. Group 1 writes word 1 in part,
       then word 0 in full. Both RMW reads start, then each full write takes its port and
       waits for the other group's RMW, with no refusal.
   * - ``KeepBuffer``
     - a restart keeps the buffer and its leave times (restart run)
     - group 0's full write to word 0 is pushed in slot 0, and a restart drops the entry
       from lookups. Group 1's RMW on word 0 starts in slot 1, misses the entry at its
       lookup, and the DRAM serves its read before the write, which was already sent.
   * - ``RestartTag``
     - the tag of a DRAM read tells a flushed read from the next owner of its landing
       entry (restart run)
     - group 1's RMW on word 0 sends its DRAM read, and a restart flushes it before the
       data arrives. Group 0's full write to word 0 is pushed, and group 1's RMW starts
       again in the same landing entry. The old DRAM data, read before the write, lands
       in the new entry and the RMW launches the old word.

We also ran two variants by hand, each a copy of the model with one line changed:

* With the write-back drop window starting at the launch instead of the lookup, the main
  run passed (289,560 states). A push between the lookup and the launch is snooped, so
  the write-back carries it. We keep the lookup, which only drops more write-backs.
* With an RMW counted as in flight only from its launch instead of its grant, both the
  main and the group run stopped on a hang. Both groups write word 0 in part. Group 1's
  RMW read starts in slot 1, because group 0's, granted in slot 0, is not yet in flight,
  and each merge then waits for the other. The snoop alone would keep the data right, but
  the start rule needs the RMW in the table from its grant.

Decisions
~~~~~~~~~

* A tier-2 read looks up the buffer as it stands after every push of an earlier slot, and
  it snoops the pushes of its lookup slot and of every later slot before its launch. It
  launches the newest share found, so it returns the word as the pushes before its launch
  slot left it.
* A read's DRAM read is sent no earlier than its lookup, and the DRAM data is ignored
  whenever the lookup or the snoop found a share.
* An entry leaves a fixed time after its push, and that time must cover the controller's
  stated worst-case write service. A B after the leave time is a fault of the channel.
* Every DRAM write goes out in push order on one write ID, so the controller completes the
  writes of one word in order.
* A write-back is dropped if a push to its word enters the buffer in any slot from its
  lookup to its own push slot, both included. A processor push and a write-back in one
  slot go in that order.
* The tier-1 hazard rules hold on tier-2 words: an RMW is in flight from its grant until
  its merged word is pushed, a push waits for another group's RMW in flight on its word, an
  RMW read start waits for another group's ready push and for any RMW in flight on its
  word, and a full word that waits for an RMW waits before its group's port.
* A restart keeps the buffer's entries in lookups and snoops until their leave times,
  because their DRAM writes are already out.
* A DRAM read of a flushed reader must never be taken by the reader that gets its landing
  entry next. Either its tag carries the restart, or the entry is not given out again
  until the old data has come back.

Counterexamples that become top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each failing case above is a top-level test, run with every channel's controller model
serving the word in a different order:

* t2_read_around_leave: a full write to a word, then a read of it accepted in every slot
  from before the write's leave time to after it (``LookupBeforeIssue``, ``LeaveAfterB``).
* t2_push_between_lookup_and_launch: a read, and another group's full write to its word
  pushed in every slot from before the read's lookup to after its launch
  (``SnoopUntilLaunch``).
* t2_same_word_writes_order: full writes of both groups to one word in consecutive slots,
  then reads of it (``OneWriteId``).
* t2_writeback_push_window: a tier-2 scrub of a word and a full write to it pushed in every
  slot from before the scrub's lookup to after its write-back push (``DropUntilPush``).
* t2_groups_full_write_around_rmw: group 1 stores one byte, group 0 stores the whole word
  with its W beat moved a slot a run across the whole RMW (``PushWaitsForRmw``).
* t2_groups_two_rmw_one_word, t2_groups_crossed_writes_in_storm and
  t2_groups_crossed_writes: the tier-1 group tests on tier-2 words (``RmwWaitsForRmw``,
  ``RmwWaitsForPush``, ``CheckBeforePort``).
* t2_restart_after_push: a full write, a restart in the next slot, and a tier-2 scrub of
  the word whose lookup falls in the hold before the write's leave time, with one
  channel's controller serving the scrub read first (``KeepBuffer``).
* t2_restart_with_dram_read_out: a restart while an RMW's or a read's DRAM read is out, one
  channel's controller answering it past its deadline, after a new read has taken the
  same landing entry. The late data is dropped, and every channel returns the
  same value (``RestartTag``).

Left out
~~~~~~~~

* The timing is cut down to a lookup 1 slot and a launch 3 slots after acceptance and a
  leave time of 3 slots, where the design has hundreds of slots. The order of events
  around each deadline is the same.
* Bursts, landing entries other than one per reader, the issue queue, the slot map,
  request merging in the buffer and B responses. Every request is one word.
* Uncorrectable reads, void flits, late or failed responses and other controller faults.
  The controller of the model always meets its deadlines.
* The processor read and the write-back in the group run, cross-word scripts in the main
  and restart runs, and the write-back in the restart run.
* One processor read per run. Its slot is free, so it covers every offset from a push.
* The zero fill, the opening of tier 2 and the tier-2 rebuild pass.
* The restart hold. The model takes new requests in the slot after the restart. In the
  design the clusters stay in reset for longer than the leave time and ``T2FetchSlots``,
  so the ``KeepBuffer`` case applies to the scrub and rebuild reads that run through the
  hold, and the ``RestartTag`` case to a DRAM read answered past its deadline.
* A queue that refuses forever is not a hang here, as in the group model.

Membership
----------

``dv/model/membership.m`` advances one frame per step. Channel 3 is faulty, channel 0 is
the channel that resets and is reintegrated, and channels 1 and 2 stay fault-free. At
every frame each channel that is out of reset sends its record: phase, exclusion mask,
decoder mode, rebuild state (running, frames left, uncorrectable seen), command and
accusations, with a rotating report. The two-round exchange is modelled by its
guarantees: every fault-free channel gets the same copy of every record, a fault-free
source's copy is its true record, and the faulty source's record is chosen freely, the
same for every receiver. A channel in reset sends the default record.

The software command of a frame is the same in every running cluster: none, exclude
channel 0, exclude channel 3, restart or reintegrate channel 0. The faulty record may
copy channel 1's state or claim an empty mask, may carry any command, may accuse channel
0 or channel 1, and may report an uncorrectable word and any report value. Fault-free
channels 1 and 2 may accuse the faulty one and may report an uncorrectable word during a
pass, and every running fault-free channel accuses a running channel whose mask differs
from its own. Channel 0 may enter a core reset in any state, and leave it in any later state. Each
command in each state has an explicit outcome in the model, and any other combination
is an error.

Sizes: four channels, one faulty, a rebuild pass of two frames and a report rotation of
two frames.

The model checks:

* running fault-free channels agree on mask, decoder mode and rebuild state after every
  frame edge;
* clusters of running fault-free channels leave reset on the same edge;
* every running cluster sees the same report copies, and none of them empty;
* channels 1 and 2 are never excluded;
* a reintegrate command issued while channel 0 is running and excluded starts a pass
  on that edge in every running channel, and the pass ends within its two frames.

Decisions
~~~~~~~~~

* A channel leaving reset sends records but casts no vote until it has adopted. It
  adopts the mask, mode and whole rebuild state (frames left and the uncorrectable
  flag included) that two other running channels' agreed records carry, and then
  applies the policy of the same edge to the same records.
* A command executes on a strict majority of the channels enabled in the executing
  channel's own mask, as in the command exchange of *A Fault-Tolerant Shared Memory
  System Architecture for a Byzantine Resilient Computer* (B. P. Butler, MIT, 1989),
  section 4.1.4. The model executes on that majority at once, which covers the later
  execution after the watchdog.
* At an edge the policy runs in this order: command, exclusion by accusation, rebuild
  progress, cluster reset release.
* A channel is excluded when two other channels accuse it. A running channel accuses
  any running channel whose agreed mask differs from its own, and never a channel that
  has not adopted yet.
* Reintegrate is ignored when the target is not excluded, when a pass is already
  running, or when the target's agreed health does not show it running.
* Excluding the target, or the target's agreed health leaving the running state, ends
  the pass with the target still excluded.
* The pass ends on the same edge in every channel. The target is included only if no
  agreed record (the faulty source's included) reported an uncorrectable word during the
  pass. Otherwise it stays excluded and the address is reported. A faulty channel can
  therefore keep the target out, which is detected but outside the single-fault
  hypothesis.
* The decoder mode returns to random when the mask becomes empty.
* Report copies are stored at delivery by every channel out of reset, joining ones
  included. The restart edge clears them in every channel, and the cluster reset is
  held until a whole rotation has been delivered, then released on one edge.

Left out
~~~~~~~~

* Only channel 0 resets and is reintegrated, and only one faulty channel (3) is
  modelled.
* The exchange itself, frame synchronization and late join timing.
* The command watchdog and unanimity, the include command and schedule settings.
* Counters and reports are reduced to the faulty source's rotating report, and
  fault-free reports are constant.
* Channel 0 never accuses the faulty channel on its error counts.
* A channel's own share contents, so exclusion of channel 0 after its reset is left to
  the command.

Counterexamples
---------------

The failing runs of ``make model`` give these cases. Each assertion failure was found
within seconds, and each hang of the group model after its whole state space.

.. list-table::
   :header-rows: 1

   * - rule removed
     - failing case
     - directed test
   * - RMW address check (write path)
     - A byte write to a word issues its RMW read. A full write to the same word is
       pushed while the RMW is in flight, and the RMW merge is pushed after it, so the
       full write is lost.
     - top: partial_then_full_same_word. A byte store then a full store to one word,
       back to back. A read after both B responses returns the full store's data.
   * - write-back dropped for a push in its read slot (write path)
     - A full write to word 0 is pushed in the slot in which the scrub reads word 0. The
       write-back is not dropped and restores the old value.
     - top: full_write_in_scrub_read_slot. A full store pushed in the scrub read slot of
       its word. A later read returns the stored data.
   * - no write-back of an uncorrectable word (write path)
     - The scrub read of word 0 decodes as uncorrectable, and the zero data is written
       back over the word.
     - top: scrub_uncorrectable_no_writeback. Two corrupted shares of one word (or one
       while a channel is excluded), then a scrub pass. Reads keep returning SLVERR, no
       share changes, and the address is reported.
   * - scrub and rebuild on consecutive words (write path)
     - Scrub and rebuild write back into the bank that the processor reads in every
       processor slot, faster than the bank drains, and the queue overflows.
     - top: writebacks_into_read_bank. Reads of one bank in every processor slot while
       scrub and rebuild run. No queue overflow assertion fires, and the data is intact.
   * - command on a majority of enabled channels (membership)
     - With unanimity only, the faulty channel sends a different command word and a
       reintegrate of the running, excluded channel 0 never executes.
     - top: reintegrate_with_dissenting_channel. Channel 3 sends a different command
       word. The pass starts once the watchdog expires, and channel 0 is included when
       it ends.
   * - adopt, then apply the edge (membership)
     - Channel 3 is excluded, channel 0 resets and rejoins. On the edge where it adopts,
       a command excluding channel 0 executes in channels 1 and 2. Channel 0 adopts the
       mask from before the edge and keeps itself included.
     - top: rejoin_adopt_on_command_edge. Exclude channel 3, reset channel 0 and issue a
       command that executes on its adoption edge. At the next edge the health words of
       channels 0, 1 and 2 show the same mask.
   * - hold the cluster reset for a rotation (membership)
     - A restart releases the clusters on the next edge, before the copies are filled
       again, so a cluster reads an empty report copy.
     - top: restart_status_identical. Restart after channel 0 has rejoined. In the first
       slot after the cluster reset is released, every status register and report copy
       reads the same in all fault-free channels and none holds the cleared value.
   * - RMW in flight from its slot grant (groups)
     - Group 1's RMW on word 0 is granted its slot. In the next slot it looks up the
       queue, and in that same slot group 0's full write to word 0 is queued, because
       the RMW counts as in flight only from its exchange slot. The merge is pushed on
       top and group 0's write is lost.
     - top: groups_full_write_around_rmw_lookup. Group 1 stores one byte to a word,
       group 0 stores the whole word with its W beat moved by one cycle per run across
       the whole RMW, from before its slot grant to after its merge. After both B
       responses every byte outside group 1's lane holds group 0's data.
   * - push waits for another group's RMW (groups)
     - Group 1's RMW on word 0 is in flight when group 0's full write to word 0 is
       queued. The merge is pushed after it and group 0's write is lost.
     - top: groups_full_write_around_rmw_lookup (same test).
   * - RMW start waits for another group's ready push (groups)
     - Group 0 writes word 1 in full, then word 0 in part. Group 1 writes word 0 in
       full, then word 1 in part. Both full writes are refused, then both RMW reads
       start. Each full write waits for the other group's RMW, whose merge waits behind
       its own group's full write. Nothing is ever queued again.
     - top: groups_crossed_writes_in_storm. The same sequence right after a storm of
       full stores from both groups to other words has filled the write queue. All four
       B responses arrive, and reads of both words afterwards return the full store's
       data, with or without the other group's byte.
   * - full word checked before the queue port (groups)
     - Group 0 writes word 0 in part, then word 1 in full. Group 1 writes word 1 in
       part, then word 0 in full. Both RMW reads start, then each full write takes its
       group's port and waits for the other group's RMW. Both merges wait behind them.
       No refusal is needed.
     - top: groups_crossed_writes. The same two pairs of stores, the full store of each
       group issued two cycles after its byte store, with an idle queue. All four B
       responses arrive.
   * - RMW start waits for any RMW on its word (groups)
     - Group 0's RMW on word 0 is in flight when group 1's RMW on word 0 starts. Group
       0's merge waits at its port for group 1's RMW, and group 1's merge waits for
       group 0's. Without the push check as well, the second merge would be pushed over
       the first from a stale read.
     - top: groups_two_rmw_one_word. Both groups store a different byte of one word,
       with a skew of 0 to 35 cycles. Both B responses arrive and a read returns both
       bytes.
   * - write-back dropped from its lookup (groups)
     - A write-back of word 0 looks up the queue in the slot in which group 0's full
       write to word 0 is queued. Its drop window starts one slot later, so it writes the
       old value back.
     - top: full_write_in_scrub_read_slot, repeated for each group.

Clearing the copies at the restart edge without the hold fails the same check. A run by
hand that kept the hold and left out the clear passed (544 states), because every copy is
overwritten within the rotation. We keep both rules, since the real counters are not
overwritten by a rotation.
