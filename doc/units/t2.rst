Second tier (ldr_t2)
====================

``ldr_t2`` connects one channel to its LPDDR5 controller. It holds the landing buffer,
where tier-2 reads collect their shares until launch, and the pending-write buffer,
where tier-2 pushes wait for their DRAM writes. It drives the AXI4 manager
``m_axi_*`` and runs the zero fill after every core reset. The read side is
``ldr_t2_rd`` and the write side ``ldr_t2_wr``. The slot pipeline, the buffers and
every count toward the cluster advance only in slots. The manager and the queues
behind it run on every cycle, and nothing toward the cluster reads a manager input.

A slot stamp (``T2StampW`` = 12 bits) counts active cycles from reset. It names lookup
slots, close slots and launch slots, and it is wider than any age the unit compares.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``flush_i``
     - in
     - restart, one active cycle in slot 0
   * - ``tbase.active``
     - in
     - slot enable, the other ``tbase`` fields are unused
   * - ``ctl.open``
     - in
     - a read accepted while low makes no DRAM read
   * - ``slot``
     - in/out
     - grants and processor beats from ``ldr_arb``, ``proc_room`` back
   * - ``fetch``
     - in/out
     - scrub and rebuild prefetch, ``stamp`` back (lookup slot of the read)
   * - ``proc_push``, ``wb_push``
     - in/out
     - processor pushes and write-backs, ``ready`` back
   * - ``land``
     - out
     - this channel's share of the transmit slot, or a void share
   * - ``stat``
     - out
     - fill state and one-cycle error events
   * - ``m_axi_*``
     - in/out
     - AXI4 manager, 32-bit data, as listed in the interface document

``slot.tx_beat`` is high in the request slot of a processor beat, ``ReqToTx`` slots
before its transmit slot. ``slot.proc_room`` tells whether an acceptance in the next
slot finds an entry, counting this slot's own acceptance.

Reads
-----

The landing buffer has 14 entries: 8 processor entries of up to 16 beats, 3 scrub
entries of 4 beats and 3 rebuild entries of one beat. Each class is allocated and freed
in order, and an entry is freed at the launch of its last beat. The read ID is the
entry with a 2-bit generation that counts its allocations.

#. Slot ``A``: the read takes its entry.
#. Slot ``A + 2``: the lookup. For each beat it finds the request of the pending-write
   buffer whose lane of that word is live, and keeps a pointer to it. The read enters the
   issue queue in the same slot and starts to snoop.
#. From ``A + 3``: the AR is presented in queue order, with at most 14 reads at the
   manager. AR, AW and W outputs are registered and held until their ready.
#. Every written push is compared with the waiting entries. A hit sets the beat's
   pointer in the next cycle, and the landing read of slot ``n - 2`` takes a push of
   ``n - 3`` straight from that stage.
#. R beats are written into the landing banks by ID and beat count. A beat that comes
   after its landing read, or for an entry since given to another read, is dropped and
   counted as late data. A cancelled read's beats are dropped without a count, and an ID
   that matches no outstanding read is stray.
#. Slot ``n - 2``: a beat with a pointer reads the pending-write buffer, a landed beat
   reads its landing bank, and any other beat is void. The share is presented on
   ``land`` in slot ``n``.

The landing buffer is 16 single-port banks, bank ``b`` holding beat ``b`` of every
entry that has one (14, 11 or 8 rows, 143 shares). The landing read has the bank first.
R beats wait in a 4-place queue when their bank is taken, and the landing read forwards
a beat that is still queued. Scrub and rebuild beats are launched by the unit itself at
``T2FetchSlots`` after their fetch. Processor beats follow ``slot.tx_beat``.

Writes
------

A push joins the open request of its source when its word follows the last one in the
same aligned block (in the same 4-word block for a scrub write-back). Otherwise it opens
a request. A request closes with its last push and leaves exactly ``PwbLeaveSlots``
after it. Processor requests are limited to 6, scrub and rebuild requests to 3 each. A
processor push that would open a seventh request is refused. A write-back with no room,
or pushed ``PwbLeaveSlots`` or more after its lookup, is lost and counted.

Each source takes its physical places in turn from twice its limit (24 places, two data
sets of 16 banks by word offset). A place is therefore reused at least ``PwbLeaveSlots``
after it left, and a landing pointer taken at the lookup stays valid until launch. This
is why ``T2FetchSlots + 32`` may not exceed ``PwbLeaveSlots``, and elaboration checks it.

Only the newest push to a word has its lane live, so the lookup and the write-back drop
check each find at most one request. A write-back is dropped when that request's push
of the word came in the read's lookup slot or later, or when a processor push to the
word comes in the same slot. A scrub word that is dropped, lost or marked ``skip`` keeps
its place in the block's request with strobes low.

Closed requests go to the manager in close order on ID 0. One job at a time sends its AW
and reads its W beats from the data banks, which a landing read and the push queues have
first. A B that comes after its request left is a late B. The fill sends one 16-beat
zero write at most every 64 cycles, while the send queue and the issue queue are empty
and fewer than 26 requests are outstanding. ``stat.filled`` rises once every fill write
has its B.

Special cases
-------------

* A restart cancels every processor entry with no beat announced on ``slot.tx_beat``.
  Scrub and rebuild entries, the pending-write buffer and its leave times are kept. An
  AR already sent completes at the manager and its data is dropped by generation.
* A core reset clears every count, pointer and flag. The data banks are not cleared,
  since no flag points into them.
* A processor push clears its word's strobe in an open scrub request. That request is
  sent after the push's own request, and its older share would otherwise overwrite the
  newer one in the DRAM.
* A beat announced on ``slot.tx_beat`` when no processor entry is waiting is ignored.

Checks
------

``rtl/chk/ldr_t2_chk.sv`` is bound into ``ldr_t2``. It holds AW, W and AR valid and
payload until ready, bounds the reads and writes at the manager, allows B and R with
nothing outstanding only as a counted stray, limits the request counts, checks that a
closed request leaves exactly at its time and never later, that no landing pointer meets
a reused place, that the queues never drop, that a processor first beat is requested
exactly at ``T2FetchSlots - ReqToTx`` after its acceptance, and that no R beat lands
after its landing read.

The unit is checked by ``make lint-t2`` (Verilator and slang at full and test sizes,
and the macro build) and by ``make test-t2``. No formal proof of the unit has been run.
