Source-congruent exchange (ldr_scx)
===================================

``ldr_scx`` builds this channel's record in slot 0 of every frame, sends it in round 1 of
the command phase, relays the other sources' records in round 2 and votes the three
copies of each remote word. The four agreed records are delivered on ``agree``, the
stream words in them are pushed into the output FIFO, and the agreed interrupt requests
drive ``irq_agreed_o``. The relay selection and the vote are a separate module,
``ldr_scx_vote``, parameterized by word width and word count. The input buffer, the
output FIFO and the drop counters are in ``ldr_scx_stream``.

Every register of the exchange advances only on active cycles. The stream handshakes
are gated with ``tbase.active``, so nothing moves in a slack cycle.

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``, ``rst_ni``, ``channel_id_i``
     -
     - core clock, synchronous reset, channel strap
   * - ``tbase``
     - ``ldr_time_if.dst``
     - ``active``, ``slot``, ``frame_edge``
   * - ``cmd``
     - ``ldr_cmd_if.scx``
     - command-phase words to and from the schedule
   * - ``own``
     - ``ldr_local_if.scx``
     - health word, report slice and command word, sampled in slot 0
   * - ``fstat``
     - ``ldr_fstat_if.dst``
     - ``exclude``, ``cluster_run``, ``restart``
   * - ``regcfg``
     - ``ldr_regcfg_if.dst``
     - ``irq_enable``, and ``own_settings`` sampled in slot 0
   * - ``agree``
     - ``ldr_agree_if.scx``
     - agreed records and lost-copy pulses
   * - ``sstat``
     - ``ldr_sstat_if.scx``
     - drop counts, agreed interrupts, delivery pulse
   * - ``s_axis``, ``m_axis``
     - ``ldr_axis_if.dst``, ``ldr_axis_if.src``
     - input and output streams
   * - ``irq_req_i``, ``irq_agreed_o``
     -
     - interrupt requests of the cluster, agreed requests

Record and exchange timing
--------------------------

In the active cycle of slot 0 the record is assembled from the stream words taken from
the input buffer, ``irq_req_i``, the three ``own`` fields and the committed settings
(``regcfg.own_settings``, words 8 and 9), and is held until the next slot 0. Words
that are not valid carry zero data, keep and last. The payload of the next transmit slot
is registered one active cycle ahead, so ``cmd.tx_word`` comes from flops. Round-1 word 0 is the one exception, taken from the record being assembled.

``ldr_xsched`` presents transmit slot ``n`` on ``cmd.rx_*`` in the active cycle of local
slot ``n + ReleaseDelay + 1``, that is ``n + 24``. ``cmd.rx_valid`` holds through slack
cycles, so the exchange samples it only with ``tbase.active``.

.. list-table::
   :header-rows: 1

   * - local slot
     - action
   * - 0
     - record assembled, stream words taken, received copies cleared
   * - 1 to 10
     - round 1, record word ``n - 1`` on all three links
   * - 25 to 34
     - round-1 words received, stored per link (zero if ``rx_ok`` is low)
   * - 34 to 53
     - round 2, slot ``34 + 10i + w`` carries word ``w`` of relayed source ``i``
   * - 58 to 77
     - round-2 words received, stored per link and position
   * - 78
     - vote and agreed interrupt word registered
   * - 79
     - ``agree.valid``, ``sstat.deliver``, stream words pushed

``agree.lost[l]`` pulses in the active cycle after each command-phase word received on
link ``l`` with ``rx_ok`` low, 30 per link and frame at most. Copies are cleared in slot
0, so a slot that is never released in the frame votes as lost. Nothing is delivered
until a slot 0 has been seen after reset.

Relay and vote
--------------

On link ``l`` the two relayed sources are the channels on the other two links, lower
channel number first. For the source on link ``s`` the channel holds the direct copy and
one relay from the channel on each of the other links. That channel relays the source in
position 1 when the source's number is above the third remote channel, and in position
0 otherwise. The agreed word is the bitwise majority of the three copies, and the
channel's own entry is its own record.

The record words are mapped to ``record_t`` field by field. The health word travels as
its low 32 bits, and the agreed record carries zero above them. The record is 10 words,
so a round-2 slot offset ``k`` splits into position ``k >= 10`` and word ``k mod 10`` by
a compare and a subtraction.

Streams
-------

The input buffer holds two words. ``s_axis.tready`` is
``tbase.active & fstat.cluster_run`` and fewer than two words buffered. In slot 0 the
words buffered at the start of the cycle move into the record when the cluster runs,
no restart is signalled and the output FIFO holds at most 8 words. A word accepted in
slot 0 stays for the next frame.

At delivery the candidates are taken in the order source 0 to 3, word 0 before word 1.
A candidate is pushed when its agreed valid bit is set, its source is not excluded and
the cluster runs. With ``F`` free entries counted before the pop of the same cycle, the
first ``F`` candidates are written and the others are dropped and counted in
``sstat.drop_count`` of their source (16 bits, saturating). Pushed words appear on
``m_axis`` from the next active cycle. ``m_axis.tvalid`` is
``tbase.active & fstat.cluster_run`` and a non-empty FIFO, with the source on
``m_axis.tid``.

Interrupts
----------

``irq_agreed_o`` is the OR over the sources not excluded of the agreed ``irq`` ANDed with
``regcfg.irq_enable`` of that source. It is registered with the vote, so the new value is
visible from the active cycle of slot 79, together with ``agree.rec``. It holds until the
next delivery. ``sstat.irq_agreed`` mirrors it.

Restart and cluster hold
------------------------

``fstat.restart`` clears the input buffer (including a word accepted in the same cycle),
the output FIFO, the drop counts and the agreed interrupts, and no stream words are taken
into that frame's record. While ``fstat.cluster_run`` is low nothing is accepted, taken or
pushed, ``m_axis.tvalid`` is low and ``irq_agreed_o`` is held at zero. Words in the FIFO
stay there until the cluster runs again or a restart clears them.

Reset
~~~~~

The record, the agreed records, the transmit words, the lost pulses, the buffer and FIFO
counts and pointers, the drop counts and the interrupt word are reset. The received
copies, the buffer words and the FIFO entries are data and are not reset.

Assertions
----------

The bound checker ``ldr_scx_chk`` holds these concurrent assertions.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_rx_kind``, ``a_rx_align``
     - a command receive names a round-1 or round-2 slot ``n`` of the right kind and
       arrives in local slot ``n + 24``
   * - ``a_tx_round1``
     - a round-1 word is the same on all three links
   * - ``a_lost_active``
     - ``agree.lost`` pulses only in active cycles
   * - ``a_deliver_slot``, ``a_deliver_due``
     - ``agree.valid`` exactly in the active cycle of slot 79 of a frame seen from slot 0
   * - ``a_rec_hold``
     - ``agree.rec`` changes only after the vote slot
   * - ``a_irq_run``, ``a_irq_hold``
     - ``irq_agreed_o`` is zero while the cluster is held, and otherwise changes only after
       the vote slot or a restart
   * - ``a_s_tready``
     - ``s_axis.tready`` follows the rule above and nothing else
   * - ``a_take_room``
     - stream words enter a record only in slot 0 with room for a whole delivery
   * - ``a_m_tvalid``, ``a_m_hold``
     - ``m_axis.tvalid`` follows the FIFO level, and a refused word is offered unchanged
       in the next active cycle
   * - ``a_level``
     - the FIFO level never exceeds 16
   * - ``a_drop``
     - drop counts never fall except at a restart and change only after a delivery

The testbench checker ``ldr_scx_agree_chk`` watches the four instances. Among the
channels that are not faulty it asserts that they deliver in the same cycle
(``a_deliver_together``), deliver the same four records (``a_agreement``) and deliver the
record of every such source as that source holds it (``a_validity``).

Verification
------------

The testbench ``dv/scx/tb_scx.sv`` connects four instances through a slot-level model of
the schedule and links. The word sent in transmit slot ``n`` on a link reaches the
neighbour's ``cmd.rx`` in the active cycle of slot ``n + 24``, with ``rx_ok``. The time
base has 0, 1 or 2 slack cycles per frame and starts in mid-frame after reset. An
independent model, written from the specification, builds each fault-free record, checks
every transmitted word, votes by channel number and predicts the records, the stream
words on ``m_axis``, the drop counts, the lost pulses and ``irq_agreed_o``. The frames run
through these phases:

* the cluster held, then fault-free frames with random input gaps and random
  backpressure, identical in every channel
* one channel two-faced, with different random words to each neighbour in both rounds,
  and a quarter of the words it sends or receives lost
* backpressure stopped, then a restart with a full output FIFO
* one channel sending valid stream words in every record regardless of room, with
  backpressure at 1 %, which fills the FIFO and makes drops
* the same channel excluded, two-faced in every other frame
* a second restart and fault-free frames

A separate stream block in the same testbench is held full and given a whole delivery in
every cycle, with source 3 excluded, against a model of the push and drop rule. The drop
counts must reach 65,535 and stay there, source 3 must stay at zero, and a restart must
clear the counts and the FIFO.

Interrupt requests, enables and the committed settings are random. The outputs of the faulty channel are not
checked until the restart after its phase. ``m_axis`` of the other channels is also
compared across channels in every cycle.

The proof harness ``dv/scx/ldr_scx_fv.sv`` instantiates ``ldr_scx_vote`` four times at
4-bit words. A free input names the faulty channel, and its round-1 and round-2 words to
each receiver are free inputs in every step, which also covers lost words from it.

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - result
   * - ``make lint-scx``
     - Verilator ``-Wall`` and slang on the wrapper at 4,096 and 512 cycles, and the vote
       at 4-bit words
     - clean
   * - ``make test-scx``
     - 512 cycles, 64 frames, seeds 1 to 3, and 4,096 cycles, 60 frames, seed 4, all
       with random initial state
     - pass
   * - ``make formal-scx``
     - k-induction (smtbmc, yices) of ``a_agreement`` and ``a_validity`` on the four-vote
       harness
     - pass, unbounded (the harness has no state)

Not covered: the unit was not run with the real schedule, links and frame skew. The
proof covers the relay selection and the vote, while the storage and timing around them
are checked in simulation only.
