Share array (ldr_share)
=======================

``ldr_share`` holds this channel's 32-bit share of every word. The array is
``2^WordsLog2`` words (2^19 at full size) split into four banks on the two low word
address bits, so word ``w`` lives in bank ``w[1:0]`` at row ``w[WordsLog2-1:2]``. Each
bank is one single-port ``ldr_sram``. Three requesters share the array: the processor
path (``ldr_axi``), the scrubber and the rebuild pass. Reads go straight to the banks
in fixed slots. Writes go through a write queue that drains into whichever banks are
not being read, and every read forwards the newest queued share of its word.

Every register of the unit advances only in slots (``tbase.active`` high), so a slack
cycle anywhere in the pipeline changes no count. The reset zeroing pass is the one
exception and runs on every cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``flush_i``
     - in
     - restart event, high in one active cycle in slot 0 (``fstat.restart``), read by the
       checker only
   * - ``tbase.active``
     - in
     - slot enable, every other ``tbase`` field is unused
   * - ``sched.req_kind``
     - in
     - kind of the slot whose read is requested now
   * - ``proc``, ``scrub``, ``rebuild``
     - in/out
     - ``ldr_shreq_if`` requesters, one modport each
   * - ``*.rd_stamp``
     - out
     - share stamp, the same on every port
   * - ``*.wr_ready``
     - out
     - the same on every port
   * - ``rd.valid``, ``rd.data``
     - out
     - share of the read requested four slots earlier, from a register
   * - ``init_busy_o``
     - out
     - high from reset until the zeroing pass ends

Address bits above ``WordsLog2`` are ignored on every port.

Reads
-----

In each slot exactly one requester may read, chosen by ``sched.req_kind``: ``proc`` in
``SlotProc``, ``scrub`` in ``SlotScrub`` and ``rebuild`` in ``SlotRebuild``. A
``rd_valid`` from any other requester is a protocol error. The checker flags it and
the logic ignores it. No read is taken in marker or command-phase slots, while
``init_busy_o`` is high or in reset.

A read requested in slot ``t`` is presented in slot ``t+4``.

.. list-table::
   :header-rows: 1

   * - slot
     - step
   * - t
     - request, bank and row registered
   * - t+1
     - bank decode, macro address and enable, write-queue lookup
   * - t+2
     - macro data through the row-group mux into the bank output register
   * - t+3
     - bank mux, then the forwarded share if the lookup hit
   * - t+4
     - ``rd.valid`` and ``rd.data`` from the output register

``rd.valid`` in slot ``t+4`` is high exactly when a read was taken in slot ``t``.
``rd.data`` is loaded only with a valid read and holds otherwise.

Visibility
~~~~~~~~~~

A read taken in slot ``t`` returns the newest share of its word written by a push in
a slot before ``t``. A push in slot ``t`` itself is not seen. This holds for any bank,
queue occupancy and drain timing, for these reasons:

* The read owns its bank in slot ``t+1``, so no drain reaches that bank while it is
  read. A drain in slot ``t`` or earlier can only carry a push from before ``t``.
* The lookup in ``t+1`` sees every entry still queued. Entries pushed in slot ``t`` are
  marked fresh for exactly one slot and are skipped. Of the rest, the newest match
  wins.

Writes
------

Write queue
~~~~~~~~~~~

Each bank has its own queue of eight entries (``QueueDepth``). A push is taken on an
active cycle with ``wr_valid`` and ``wr_ready`` both high. Pushes of one slot enter
in port order: ``proc`` first, then ``scrub``, then ``rebuild``. Each lands behind the
older pushes of the slot to the same bank, so several pushes to one word in one slot
leave the last port's share.

``wr_ready`` is high when every bank queue has room for three pushes, that is when no
bank holds more than five entries. It is a function of registers and ``rst_ni`` only,
so it never depends on ``wr_valid``. It is low in reset and while ``init_busy_o`` is
high. A requester that sees it low must hold its write unchanged until it is taken.

The restart is the one exception to this rule. In the restart slot (``flush_i`` high)
the processor port may withdraw a write that was refused, and that write is never
written. The AXI front end does this to drop the words of a partly received burst. The
scrub and rebuild ports have no such exception, and no port may replace a refused write
by another in that slot. From the next slot on the processor port presents its writes
afresh, so a withdrawn word can come back as a new push.

In each slot every bank that is not being read writes the head of its queue into the
array. Entries of one bank leave oldest first, so writes to one word reach the array
in push order. One processor push per slot is sustained while a read runs in every
slot, because a read blocks one bank in a slot and the other three drain. A queue
fills only when reads and writes keep meeting on one bank, and then ``wr_ready`` drops
until the reads move on.

Write-backs
~~~~~~~~~~~

A push with ``wr_writeback`` high on the ``scrub`` or ``rebuild`` port carries in
``wr_stamp`` the ``rd_stamp`` of the read that produced it. The stamp is an 8-bit count
of slots, cleared by reset. The age of a write-back is ``rd_stamp - wr_stamp`` modulo
256, taken in the slot of the push.

The write-back is accepted and dropped, never written, when any of these holds:

* its age is 64 or more (``Window``);
* a processor write to the same word was pushed in any slot from the slot of the read
  up to and including the slot of the write-back.

A processor write pushed in the read slot itself also drops the write-back, because
that read did not see it. Dropping is always safe, since a write-back only repeats a
correction. The processor port has no write-backs and its ``wr_writeback`` is ignored.
A push with ``wr_writeback`` low on the scrub or rebuild port is an ordinary write and
is always kept.

The rule is checked against a history of the last 64 slots. Entry ``stamp mod 64``
records whether the processor pushed in that slot and to which word. A requester must
push a write-back less than 256 slots after its read, otherwise the stamp wraps and
the age reads short. Scrub and rebuild push theirs about 30 slots after the read.

Reset zeroing
-------------

After every core reset the unit writes zero shares, the zero word being a codeword.
All macros are written in parallel, one row per cycle, so the pass takes
``min(2^(WordsLog2-2), 2048)`` cycles after ``rst_ni`` rises (2,048 at full size, 256
at ``WordsLog2 = 10``). ``init_busy_o`` is high from the first reset cycle until the
pass ends, and the write queue and read pipeline are empty when it falls. A read or
write in the first cycle after the pass is served normally. Nothing is lost, because
the cluster stays in reset until the pass ends.

SRAM wrapper (ldr_sram)
-----------------------

``ldr_sram`` is a single-port RAM with no write mask and one-cycle read latency. Read
data holds until the next read.

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``en_i``, ``we_i``
     - access and write enable
   * - ``clear_i``
     - write zero to row ``addr_i mod MacroRows`` of every macro, overriding ``en_i``
   * - ``addr_i``, ``wdata_i``
     - row address and write data
   * - ``rdata_o``
     - read data, one cycle after the access

The default build holds a behavioral model. With ``LDR_ASAP7`` defined the wrapper
instantiates ``Depth / 2048`` fakeram7_2048x39 macros instead, 64 per bank and 256 in
all at full size. The upper row bits select the macro, the spare seven bits of each
macro are written as zero, and a registered one-hot group select drives the output
mux. The macro model in ``syn/fakeram7_2048x39.sv`` uses the pin names of the
platform's Liberty view and is written for simulation and lint only.

Backdoor
~~~~~~~~

The top-level testbench reaches the stored share of word ``w`` in the behavioral model
at ``u_share.gen_bank[w[1:0]].u_sram.mem[w[WordsLog2-1:2]]``. The bank index must be
a constant in the hierarchical name, so the caller selects it with a case statement.
A queued write to the word is not yet in ``mem``. A backdoor access is safe once
``u_share.u_wq.count_q[b]`` is zero for its bank, which takes a few slots without
processor writes.

Assertions
----------

``rtl/chk/ldr_share_chk.sv`` is bound into every ``ldr_share`` and checks:

* each ``rd_valid`` only in a slot of its own kind;
* ``rd.valid`` exactly four slots after every read taken, and at no other time;
* ``wr_ready`` and ``rd.valid`` low in reset and during the zeroing pass, and
  ``wr_ready`` equal on all ports;
* a write held unchanged while ``wr_ready`` is low, or withdrawn by the processor port
  in the restart slot;
* no queue overflow, no drain from an empty queue, no drain into a bank being read;
* entries held in the queues equal to pushes taken minus drains, since reset;
* every entry held, moved one place toward the head on a drain, or written by its own
  push at the position given by the port order, so order per word is kept.

Tests
-----

``make test-share`` builds ``dv/share/tb_share.sv`` with the checker, assertions on
and random initial state, and runs it on fixed seeds. The testbench model is a word
array updated slot by slot with the visibility and drop rules above. It knows nothing
of banks or queues. The test drives random reads in every slot kind, random writes and
write-backs with random stamps on all three ports, about 10% slack cycles, burst-like
traffic that must never stall, one-bank traffic that fills a queue, resets in
mid-traffic with requests arriving during the zeroing pass, and a read and write in
the first cycle after each pass. A sweep after reset reads every word as zero, and a
final sweep compares every word with the model. The run fails unless it has seen
same-slot and next-slot hits on one word, forwarding from the queue, stalls, and
write-backs kept and dropped by each rule.

Twenty restarts are made while a processor write is refused, about half of them with a
scrub or rebuild write waiting as well. The processor write is withdrawn in the restart
slot and the model never applies it, while the other ports keep their writes. A sweep
after the restarts compares every word with the model, so a withdrawn write that reached
the array, or any other change, fails the run. The run also fails unless every restart
found a refused processor write and at least five found another port waiting. With the
checker's hold rule lacking the exception, the first restart fails the run, and a copy
of the test that also withdrew a refused scrub write in the restart slot was flagged by
the checker.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - result
   * - ``w10``, seeds 1, 2, 3
     - ``WordsLog2 = 10``, behavioral SRAM
     - pass
   * - ``w14``, seed 4
     - ``WordsLog2 = 14``, two row groups per bank
     - pass
   * - ``asap7_w14``, seed 5
     - ``WordsLog2 = 14`` with ``LDR_ASAP7``, two macros per bank
     - pass
   * - ``lint-share``
     - full size and ``WordsLog2 = 10``, both SRAM builds, Verilator ``-Wall`` and
       slang
     - clean
   * - ``formal-share``
     - ``WordsLog2 = 4``, two-bit shares, abc bmc3 to a depth of 12 cycles
     - pass (bounded)

A run of hand-made faults (the fresh-entry skip removed, lookup priority reversed, a
drain allowed into the bank being read, the same-slot drop removed, each of the two
window bounds moved by one, the pass one row short, the upper row group not cleared,
and the ASAP7 row-group select or clear enable broken) was caught by the test or the
checker in every case.

``make formal-share`` runs ``dv/share/ldr_share.sby`` on a harness that ties the
upper 30 share bits and the upper address bits to zero, since the queue and array move
every share bit alike. The proof forms in the checker fold each implication into one
expression. They check the read of one free but fixed word against a shadow copy of
that word, the read latency, the entry count, quiet ports in reset and during the
zeroing pass, and the bank and overflow rules. The depth of 12 cycles holds a reset
cycle, the four-cycle zeroing pass and seven slots of traffic, enough for a full bank
queue, forwarding and a read next to a write on one word. Deeper runs grow quickly
(step 12 alone takes about a minute), so the proof is bounded. The entry-order
assertions run in simulation only. The same hand-made faults on the queue were caught
by the proof as well.

Not yet run: an unbounded proof, the unit inside the top-level testbench, and
synthesis or timing of the full-size array. The write-back drop check compares the
pushed address with all 64 history entries in the push cycle, which is the longest
path of the unit and has not been timed.
