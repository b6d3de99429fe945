Design review
=============

The plan was reviewed against the requirements before design work started, and it was
reviewed a second time after the first fixes. Every case below was worked through the
plan step by step and held. The plan was then fixed as shown. Cases 17 to 27 and 29
were found later, in the landed RTL and at integration, and were fixed the same way.
Cases 28 and 30 to 32 come from a review of the plans for processing groups, the frame
clock at every link phase and a late joiner's configuration, made before that work
started. Case 33 comes from a review of the half-cycle frame clock and its skew model, and
case 34 from a seed sweep of the frame clock's start.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 1
     - A faulty channel sends a bad share to one neighbour only. Only that neighbour's
       error counter and syndrome capture change, its cluster reads them over APB and
       branches differently. A single link CRC error does the same through link status.
     - critical
     - The cluster can read or be interrupted only by agreed or lockstep-identical
       state. Local counters and captures travel in the rotating health record, the
       registers show the four agreed copies, and ``irq_o`` comes only from agreed
       events.
     - test-top ``top_fault_two_faced_share`` and ``top_fault_crc`` compare every AXI
       response across channels; ``top_regs_lockstep`` compares every register under a
       two-faced health word, a lost relay and link CRC errors; every top-level test
       compares ``irq_o`` and ``irq_agreed_o`` cycle for cycle
   * - 2
     - A byte store to a word starts an RMW. A full store to the same word that follows
       is queued at once, and the older RMW merge lands after it and overwrites it in
       every channel.
     - critical
     - Every written word, full or partial, waits for an RMW in flight to the same
       word, so one word's writes enter the queue in AXI order. B leaves in AW order.
     - model write_path; test-axi ``axi_order``; test-top ``top_order``
   * - 3
     - An INCR read of 64 beats needs more credits than the R buffer holds, so ARREADY
       never rises and all four channels hang.
     - major
     - An error burst takes one credit. Its first beat runs through the pipeline and the
       R stage generates the rest, with ARREADY low until they have left.
     - test-axi ``axi_long``; test-top ``top_illegal_bursts``
   * - 4
     - The restart edge resets only the clusters. The running channels still hold read
       beats, half-received write bursts, stream words and register settings that the
       rejoining channel lacks, and the clusters split on their first access.
     - major
     - At the restart edge every cluster-facing front end is flushed identically in all
       channels, and ``cluster_rst_o`` is released on a later edge after the pipelines
       drain.
     - test-axi ``axi_flush``; test-top ``top_restart_read`` and ``top_restart_write``
   * - 5
     - A read accepted near the end of a frame is promised a slot of the next frame,
       which a schedule setting committed at that frame edge turns into a command slot.
     - minor
     - Schedule settings take effect at the second frame edge after the write.
     - test-xsched (rebuild rate written in the last slots of a frame); test-top
       ``top_regs_commit`` with the latency check of every read
   * - 6
     - The elastic buffer read relies on timing. A link reset, or a faulty sender timing
       its writes onto the reading edge, makes a fault-free channel sample a metastable
       entry and decode differently from its peers.
     - critical
     - An entry is released only when a Gray-coded written count, through the
       synchronizer wrapper, shows it written. Writes near the synchronized release slot
       are refused, and a link reset never touches an entry in use.
     - test-link (receive resets at random phases, release at both skew extremes, the
       written-count assertion); test-top ``top_rx_reset``
   * - 7
     - With one channel excluded, a second channel resets and comes back with an empty
       exclusion mask. It counts the excluded channel's bad share, returns errors where
       its peers return data, and its rebuild writes nothing.
     - major
     - The health word carries mask, mode and rebuild state. A channel leaving reset
       adopts what two others agree on before it votes, and a channel whose mask
       disagrees is accused.
     - model membership; test-fault (late join and adoption); test-top
       ``top_rejoin_excluded`` and ``top_rejoin_cycle``
   * - 8
     - Three channels slow and one fast by 100 ppm, with a stretch rule of ±1 and no
       dead band: the median the group follows drifts and the spread passes 3 cycles
       with no fault at all.
     - critical
     - The measurement is ceil(t) and the rule has a two-code dead band (stretch at +2
       or more, shrink at -1 or less).
     - formal-frame; test-frame ppm sweeps; test-top ``top_skew_two_faced`` and
       ``top_skew_early_late``
   * - 9
     - The latency budget counted one slot twice and left out drift within a frame, so
       a late channel's share was erased on every beat. With a second bad share, some
       channels return SLVERR and others data.
     - critical
     - D = 22, ``ReadLatency`` = 31, an R buffer of at least 47 beats and one slot of
       margin. No stage may be added to the read path.
     - formal-axi latency proof; test-top ``top_fault_skew_share`` and the latency
       check in every top-level test
   * - 10
     - At power-up a two-faced channel shows two fault-free channels edges half a frame
       apart. One midpoint step a frame takes 11 frames or more, and unlocked channels
       sent no markers to step on.
     - major
     - Unlocked channels send beacons every 256 cycles with the sub-frame index, the
       midpoint step runs on every beacon round, and coarse mode ends on a trimmed test
       the faulty channel cannot hold open.
     - test-frame; test-top ``top_sync_clean``, ``top_sync_silent`` and
       ``top_sync_two_faced``
   * - 11
     - At power-up each fault-free channel first takes the edge a two-faced channel
       shows it, then that channel shows each one its own edge. The midpoint rule
       leaves the fault-free channels a third of a frame apart for good.
     - critical
     - Threshold start with announcements, then coarse rounds on offsets that include
       the frame number (:doc:`units/frame`).
     - test-frame (the exact case); test-top ``top_sync_two_faced``
   * - 12
     - A scrub or rebuild read decodes a word as uncorrectable, gets zero data and
       writes it back, so a flagged word becomes silently wrong data.
     - critical
     - An uncorrectable word is never written back. A rebuild target is included only
       if the agreed reports show no such word in the pass, otherwise it stays erased
       and the address is reported.
     - model write_path; model membership; test-scrub; formal-scrub
       (``a_scrub_writeback``); test-top ``top_uncorr_scrub`` and
       ``top_uncorr_rebuild``
   * - 13
     - After a restart the rejoined channel's status registers, counters and report
       copies differ from those of the others, so the clusters read different values.
     - critical
     - At the restart edge all cluster-readable status, counters and agreed report
       copies are cleared in all four channels, and the cluster reset is held until a
       whole report rotation has arrived.
     - model membership; test-fault; test-regs; test-top ``top_rejoin_cycle`` and
       ``top_regs_reset``
   * - 14
     - After power-up the memory holds no valid codewords, so a partial write to a word
       never written lets one faulty channel split the others.
     - critical
     - Every core reset writes zero shares into every word before the cluster leaves
       reset (in ``ldr_share``).
     - test-share (every word reads zero after reset); test-top
       ``top_fresh_byte_write`` (no faulty channel) and ``top_fresh_partial_faulty``
   * - 15
     - With one channel dead at power-up, each channel counts its start watchdog from
       its own reset, so the clusters are released on different frames.
     - critical
     - Every channel starts the count on the frame edge after the agreed health words
       first show a majority locked, and clears it when they stop showing one.
     - test-fault; test-top ``top_start_dead``
   * - 16
     - An excluded faulty channel keeps interrupting every cluster, because agreed
       single-source interrupt requests are ORed over sources and exclusion changes
       only the decoders.
     - major
     - From the exclusion edge, every channel ignores the excluded channel's interrupt
       requests and stream words, and each source and request gets an interrupt enable.
     - test-scx; test-top ``top_irq_excluded``

   * - 17
     - A register that returns the channel number, or a local error counter, answers
       differently in each channel, so the clusters branch apart.
     - critical
     - No register exposes ``channel_id_i`` or any local state. Counters and captures
       are read only as the agreed report copies.
     - test-regs; test-top ``top_regs_lockstep``
   * - 18
     - Memory is zero after reset, so long runs of regular payloads let a relocking
       link lock on a wrong bit boundary and hold it.
     - major
     - Data payloads are scrambled with a key that depends on the slot, so no boundary
       but the true one keeps passing the CRC.
     - test-link ``payloads``
   * - 19
     - A corrupted marker makes the receiver forget its slot count, so the link's shares
       are erased for the rest of the frame.
     - major
     - The receiver keeps counting slots through a single lost control flit.
     - test-link ``control_loss``; test-top ``top_ctrl_crc``
   * - 20
     - A core reset of one to three cycles sends too few zero flits for the neighbours
       to drop alignment, so they keep the reset channel's stale frame state.
     - major
     - The transmitter sends four more zero flits after every core reset.
     - test-link ``short_reset``; test-top ``top_core_reset_short``
   * - 21
     - Scrub reads issued while the share array is zeroed after a core reset never
       return, so their write-backs pair with the wrong results.
     - major
     - The scrubber issues no read before the cluster has started.
     - ``a_result_age`` in every top-level test; test-top ``top_sync_clean``
   * - 22
     - ARREADY depends on the AR payload through the burst-error rule and a select of
       the credit check by ARLEN. At the slow corner that input-to-output path takes
       most of the 417 ps that the port budgets leave, and placement would make it fail.
     - major
     - ARREADY comes from registers only: the slot, credit and queue checks are
       registered a cycle ahead, and acceptance asks for room for 16 beats whatever the
       burst. Only the core reset still reaches it, so that no transfer is accepted in
       the first reset cycle.
     - ``lint-axi`` path check of every AXI ready; test-top ``top_throughput_full`` and
       the latency figure of every top-level test
   * - 23
     - A late joiner adopts the exclusion mask but not the command watchdog count, so a
       majority command that is counting executes in the joiner later than in its
       peers. Its mask then differs and it is accused and excluded.
     - major
     - Every channel sends its count and the tag of the counted word in its record,
       and a joiner takes them together with the mask from two agreeing peers. A first
       fix that restarted every channel's count at a join let a faulty channel that
       shows itself joining in every frame block majority commands, and was replaced.
     - test-fault joins with a counting command and with a faulty channel showing a
       join in every frame and in every other frame; test-top ``top_cmd_join_watchdog``
   * - 24
     - A scrub or rebuild write-back that finds its queue full is lost with no sign, so
       the scrub bound can be missed unseen.
     - minor
     - Lost write-backs are counted, sent a nibble a frame in the health word and shown
       as the agreed ``WB_LOST`` copies with an interrupt. A lost rebuild write-back
       fails the pass and says so in ``REBUILD_STATUS``.
     - test-scrub, test-regs, test-fault; test-top ``top_wb_lost_scrub`` and
       ``top_wb_lost_rebuild``
   * - 25
     - A ``CMD`` write in the last slot of a frame whose edge executes a restart reaches
       the command phase in a slack cycle in a channel that has one, and is dropped in a
       channel that has none, so the channels split.
     - major
     - The command pulse is taken in active cycles only, so the write is dropped in
       every channel alike, as ``doc/interface.rst`` states.
     - test-regs slack-cycle case; test-top ``top_cmd_restart_last_slot``
   * - 26
     - The write front end picks the lowest ready word in every cycle, so a word that
       turns ready in a lower entry replaces a push that the write queue has refused.
       The share array's rule that a refused write is presented again unchanged breaks
       under a write storm on one bank.
     - major
     - The selection is frozen while a push is refused, and the request holds through
       slack cycles.
     - test-axi ``axi_wr_backpressure``; test-top ``top_wb_lost_scrub`` and
       ``top_wb_lost_rebuild``
   * - 27
     - A PHY sends one flit twice or skips one, with a good CRC. The receiver counts
       every later flit of the frame one slot off, so that link delivers shifted shares
       until the next marker. The decoders correct them, but a frame of them is enough
       for the peers to accuse and exclude the sender.
     - major
     - A data flit's CRC coset follows its transmit slot modulo 4, and a framed receiver
       takes data only with the coset of the slot it counts. Slipped flits become
       erasures and CRC errors, and the next marker realigns the link. The flit format,
       delineation, control flits and read latency are unchanged.
     - test-link ``slip``, which fails without the check
   * - 28
     - With whole-cycle arrival codes the edge spread is about 2.82 cycles plus the
       difference of two link phases, which nothing bounds. A silent fourth channel and
       phases 0 and 0.95 give 3.77 cycles, past the 3-cycle target and past the skew
       that ``D`` = 22 allows, so a share misses release at one channel.
     - critical
     - Arrival codes in half cycles from a second synchronizer on the falling edge,
       ``LINK_COMP`` in half cycles, and a dead band of half a cycle each side when a
       link is missing and a whole cycle each side when all three are measured. A
       narrower band with a two-faced channel lets two close channels overtake each
       other in turn. Not met with a two-faced channel on links whose phase is more
       than 6/64 cycle past a half-cycle step (3.05 cycles at 10/64, unbounded near 1/2).
     - formal-frame ``silent`` over every phase and ``twofaced`` up to 6/64, with
       ``twofaced_limit`` finding the miss at 7/64; test-frame phase runs at every rate
       sign combination
   * - 29
     - A restart during a write storm on one bank withdraws the processor write that the
       write queue has refused, because the flush drops the words of a partly received
       burst. The share array's rule that a refused write is presented again unchanged
       has no exception for this, so its checker fires in a correct design.
     - minor
     - The rule gets a restart exception: in the restart slot the processor port, and no
       other, may withdraw a refused write, which is never written. The share array
       takes the restart event for its checker, which allows exactly this.
     - test-share restart case
   * - 30
     - A joiner is adopted before the restart, so its configuration registers hold
       their reset values while its peers' software has written other settings. With a
       command watchdog of 3 in the peers and 4 in the joiner, the peers execute a
       majority command one edge before the joiner, its mask differs, and it is accused
       and excluded. A copy of the settings at adoption is not enough. If the peers
       change a setting after the join and a faulty channel forces a majority restart,
       the joiner restarts four frames before its peers and never rejoins lockstep.
     - major
     - Every policy setting is agreed data. Each channel sends its committed settings
       in record words 8 and 9, and every channel uses the bitwise majority of the
       channels whose agreed health word shows them started, adopted and out of the
       cluster hold, with the reset value on a tie. A joiner's own settings are left out
       until the restart, and a change takes effect at the second edge after the write
       in every channel. The record grows to 10 words and the command phase to 30
       slots, and ``LINK_COMP``, which is the channel's own, survives a restart.
     - test-regs (voters, ties, empty set and timing against a model); test-top
       ``top_cmd_join_watchdog``, ``top_throughput_full``
   * - 31
     - Group A writes word w in full and then v in part, and group B writes v in full
       and then w in part. The write queue is full, so both full writes are refused and
       held, while both RMW reads start. When the queue drains, each full write waits for
       the other group's RMW, whose merged push waits behind that group's held full
       write. All four channels hang, and no restart clears it.
     - critical
     - An RMW read waits while another group presents a push to its word that has not
       been taken, or has an RMW in flight on it. A push waits only for RMWs whose read
       is already issued, so a presented push is never held back and no wait closes a
       cycle.
     - formal-arb ``a_push_hazard``, ``a_rmw_hazard`` and ``a_flight_unique``; test-arb
       ``arb_hazard`` and ``arb_full_queue``, which fail on a push or turn that waits
       4,000 cycles; the top-level groups tests
   * - 32
     - A's RMW on w looks up the write queue three slots before its exchange slot. B's
       full write to w enters the queue between the two, is not forwarded to A and is
       not held, because A is not yet in flight. A's merge of the old word lands on top
       of B's write after B has its response.
     - critical
     - An RMW is in flight from the slot its read is requested, whose write-queue lookup
       is in the next slot, until its merged word is pushed. No push of another group
       to its word is taken in that time. The drop rule of scrub and rebuild write-backs
       cuts at the lookup, through the share stamp.
     - formal-arb ``a_push_hazard``; test-arb, which checks every blocked table entry;
       the top-level groups tests
   * - 33
     - Every link phase near half a cycle past a step of ``LINK_COMP``, one two-faced
       channel. Channels a and b are close and c is behind. The faulty channel shows the
       lower of a and b a code of +3, which that channel reads as a neighbour more than a
       cycle ahead although it is half a cycle ahead, so it steps past it. The two
       overtake each other in turn and c falls behind. The skew model passes 6.4 cycles
       after 56 frames, past the skew that the release point covers, so shares are erased
       on two links and reads fail.
     - critical
     - The dead band becomes an agreed setting. The wide band, the reset value, steps
       ahead only at +4 and back at -2, so a channel never passes the channel it read at
       any phase, and the spread is proved within 4 cycles at every phase, or 5 cycles
       after a lost marker. The narrow band keeps +3 and -2 and is proved within 3 cycles
       on links within 6/64 cycle of a step. The release point moves to D = 23 and the
       read latency to 32, which covers 5 cycles plus a frame of drift.
     - formal-frame ``wide_*`` and ``narrow_*`` tasks, with ``narrow_twofaced_limit``
       finding the fault; test-frame overtaking runs of both bands near half a cycle,
       with lost markers; ``frame-overtake-old`` (outside CI) reaching 8.80 cycles on the
       old rule; test-link release margin at 5.82 cycles; test-top
       ``top_review_skew_overtake``
   * - 34
     - Start with one two-faced channel at 512 cycles a frame. The faulty channel gives
       channel a the second remote offset within 2 cycles, so a leaves coarse mode and
       locks while b and c are still a few cycles away. It then denies b and c their
       second close offset, so they stay in coarse mode next to each other, and the gap
       closes only at the locked rule's one cycle a frame. The start took up to 8.70
       frames after the last reset release, against 8.
     - major
     - A channel locks only after three settled rounds in a row, which gives a far third
       channel time to halve its distance. A running sender's offset is kept for a frame
       in the coarse rounds. A locked channel whose cluster is not running and which reads
       two codes beyond 6 cycles leaves locked mode for the rest of the frame and moves
       its edge by 5 cycles, which the locked bounds never allow after the start.
     - ``frame-start-sweep`` (outside CI): 20 of 24,000 runs still over 8 frames, worst
       9.69 (seed 1636), listed as a known issue; test-frame start cases, the former known
       failures included, and the sweep's misses as known failures; formal-frame locked
       proofs unchanged

During a rebuild one channel is erased, so a further arbitrary fault is detected but
cannot always be masked. This is outside the single-fault hypothesis, and the design
makes no claim for it.
