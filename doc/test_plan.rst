Test plan
=========

The top-level testbench in ``dv/top`` wires four ``ldr_top`` instances (``channel_id_i``
0 to 3) through twelve PHY models by the link mapping of :doc:`specification`. Each
channel has its own core clock at 480 MHz with a programmable offset of up to
±100 ppm and a random start phase. Each PHY adds 12 cycles, a random bit rotation and
a random recovered-clock phase. Tests run at ``WordsLog2`` = 12 and ``FrameCycles`` =
512 unless stated, with assertions on and from random initial state.

We check the design against one transaction-level model written from
:doc:`interface`, never against the design itself. ``make test-top`` builds the
testbench, runs every test on its fixed seed and prints the measured figures.

Stimulus
--------

One request stream is replayed into all four channels by cluster cycle. A cluster
cycle is a cycle with ``cluster_ce_o`` high after ``cluster_rst_o`` has fallen, and
every channel counts its own. Each request carries the cluster cycle from which it is
offered. The bus-functional model samples handshakes only in cluster cycles and
changes its outputs only after one, so every fault-free channel sees identical
requests on identical cluster cycles. RREADY, BREADY and gaps in WVALID follow a hash
of the cluster cycle and are therefore also identical in every channel.

Reference model
---------------

The model is a memory of 64-bit words that starts at zero, because every core reset
zeroes the shares before the cluster is released. Every accepted W beat of a legal
burst makes a new version of its word in AXI order, merged under its strobe with the
previous version. A read beat must return one version of its word within this window:

* at least the newest version whose B response was presented before the AR handshake,
* at most the newest version whose W beat was accepted before the beat appeared.

A beat of a narrow burst (AxSIZE below 3) addresses the word that holds its byte
address, as AXI numbers the beats of an INCR burst from the start aligned to the size.
Beats of one burst that fall in one word make a single version, whose W time is that of
the last of them, since the design merges them before the word is written.

Illegal bursts (not INCR, more than 16 beats, or crossing 4 KiB) write nothing and
answer every beat or their B with SLVERR and zero data. Every legal request answers
OKAY, since no test exceeds the single-fault hypothesis.

The encoder is the table ``dv/tests/cases/rs_enc_table.hex`` produced with galois.
It gives the expected share of a word in each channel, which the corruption tests
compare with the stored share before they change it. A search decoder over all
messages decides whether a pattern of shares and erasures is correctable.

Checks
------

These checks run in every test.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - data
     - every R beat is within the model's window, every legal response is OKAY
   * - lockstep
     - R beats, B responses and AR, AW and W handshakes are identical, cycle for cycle,
       in every compared channel
   * - first-beat latency
     - RVALID of a burst's first beat is high exactly 32 cluster cycles after its AR
       handshake, or in the cycle after the previous beat's handshake when RREADY
       held that beat
   * - beat plan
     - in tests that ask for it, beat ``i`` appears 27 cluster cycles after the
       ``i``-th free processor transmit slot from ``A + 5``, and the AR handshake only
       happens when ``A + 5`` is a free processor slot
   * - AXI protocol
     - RVALID and BVALID hold with a stable payload until the handshake, IDs and RLAST
       match, B follows the last W beat, no AR handshake while an error burst answers
   * - frame length
     - consecutive markers on link 0 lie ``FrameCycles - 1`` cluster cycles apart
   * - core reset
     - ``cluster_rst_o`` is high from the first cycle of a core reset in operation,
       every AXI ready and valid is low from the second, ``tx_data_o`` is zero from
       the second
   * - exchange outputs
     - ``m_axis`` words (data, keep, last, source), ``irq_agreed_o`` and ``irq_o`` are
       identical, cycle for cycle, in every compared channel
   * - registers
     - every APB access completes on the same cluster cycle with the same PRDATA and
       PSLVERR in every compared channel, with PREADY three cycles after setup

Frame edges are taken from the markers each channel launches on link 0. The edge
spread of one frame number is the largest difference of their times over the
fault-free channels, in nominal cycles of 2,083.3 ps. A set of channels is locked
from the first frame edge after which four frames in a row have markers of matching
numbers in every channel within 3 cycles.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the common ones
   * - ``top_rw_basic``
     - 8-beat writes, reads, two-beat partial writes and rereads, no backpressure
     - response counts
   * - ``top_fresh_byte_write``
     - byte writes (one strobe each) to never-written words from the first cluster
       cycle after power-up, then a read
     - every B is OKAY, the read returns the bytes over zero
   * - ``top_rw_random``
     - 400 reads and writes of 1 to 16 beats, 40% of strobes partial, over 192 words,
       RREADY and BREADY low 30% and WVALID gaps 20% of cycles, spread clocks
     - cover: R and B backpressure, a first beat held by backpressure
   * - ``top_order``
     - pairs of writes to one word in consecutive AW handshakes: partial then full,
       full then partial and partial then partial, with the same and with different
       IDs, a read in flight and a read after both B; a partial burst, an overlapping
       full burst and a partial tail
     - cover: reads whose window holds one value only
   * - ``top_illegal_bursts``
     - reads with ARLEN 63 and 255, WRAP, FIXED and a 4 KiB crossing, each followed
       by a normal read; the same kinds of write, then rereads of their words
     - SLVERR with zero data on every beat, nothing written, constant latency of
       the following read
   * - ``top_burst_split``
     - 16-beat reads placed so that their beats meet the frame edge, command round
       1, command round 2 and the first four scrub blocks
     - beat plan
   * - ``top_fault_crc``
     - single-bit and random multi-bit flit errors on random links every 3 to 20
       cycles during reads and writes
     - data, lockstep and latency in all four channels
   * - ``top_fault_two_faced_share``
     - one channel's data flits to one neighbour at a time carry a wrong payload
       with a valid CRC
     - all four channels, including the faulty sender, agree
   * - ``top_fault_share``
     - shares of written words corrupted through the SRAM backdoor in each channel in
       turn, then read
     - stored share equals the model's share before corruption, reads correct in
       every channel, so three channels see a bad remote share and one a bad local
       share; cover: corruption still present after the read
   * - ``top_fault_skew_share``
     - one channel's links delayed by 3 cycles (the allowed skew) from power-up, with
       a corrupted share in another channel
     - as above
   * - ``top_rx_reset``
     - receive resets of random links at random phases, 16 to 40 receive cycles long,
       in dense traffic
     - all four channels keep value, timing and lockstep
   * - ``top_core_reset``
     - core reset of one channel in dense traffic, then six frames more
     - the other three keep answering correctly, the reset channel's cluster stays
       in reset
   * - ``top_sync_clean``
     - resets released at random times over two frames, spread clocks
     - lock within 8 frames of the last release, spread after lock
   * - ``top_sync_silent``
     - as above, with one channel's transmit links dropped
     - the other three lock within 8 frames
   * - ``top_sync_two_faced``
     - as above, with one channel's links delayed by 0, 20 and 40 cycles, so each
       neighbour sees its own edge of that channel
     - the other three lock within 8 frames
   * - ``top_skew_two_faced``
     - clocks at +100, -100, +37 and -64 ppm, one channel's links delayed by 3, 0
       and 6 cycles, 40 frames
     - spread of the three fault-free channels at most 3 cycles
   * - ``top_skew_early_late``
     - as above, with delays of 0, 5 and 2 cycles, so the channel is early at one
       neighbour and late at another
     - as above
   * - ``top_throughput``
     - back-to-back 8-beat reads with RREADY high
     - beat plan, R beats per active cycle over whole frames equal to the schedule's
       processor slots
   * - ``top_throughput_full``
     - ``top_throughput`` at ``FrameCycles`` = 4096
     - at least 97% of active cycles

Exchange, fault and register tests
----------------------------------

The APB model drives the same access into every compared channel on the same cluster
cycle. The stream models offer words with random gaps per channel and stall
``m_axis`` on a hash of the cluster cycle, so the stall pattern is identical
everywhere. The model of the exchange predicts every agreed record from what each
channel sent and from the flits the test corrupts. The fault and register model keeps
the register map with its reset values, the per-channel counters and captures packed
into report slices, the command and accusation rules and the scrub pointer.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the common ones
   * - ``top_stream_all``
     - stream words from every source, random ``s_axis`` gaps and ``m_axis`` stalls,
       a phase with the output FIFO full
     - order, source, keep and last against the model, nothing lost or duplicated,
       the room rule and ``s_axis_tready_o``
   * - ``top_scx_two_faced``
     - one channel sends different stream words, interrupt requests and commands to
       each neighbour, then corrupts its relays
     - the fault-free channels agree, and on the true record of every fault-free
       source
   * - ``top_scx_crc``
     - CRC errors on round-1 and round-2 flits, one link at a time, then one source
       losing words on two links
     - agreement and validity, lost words voted as the default record
   * - ``top_irq_excluded``
     - one channel raises all eight requests every frame, enables per source and
       request are changed, then the channel is excluded by command
     - ``irq_agreed_o`` and ``irq_o`` against the model, no interrupt from the
       channel after the exclusion edge
   * - ``top_start_dead``
     - one channel dead, the other resets released two frames apart
     - the three live clusters leave reset on one frame, the dead channel is
       excluded in the agreed health words
   * - ``top_burst_split_stream``
     - ``top_burst_split`` with stream traffic running
     - beat plan, latency 32
   * - ``top_ctrl_crc``
     - one CRC error on a marker, a slack flit and a beacon, under reads with a
       corrupted share in a third channel
     - no following share of that link is erased, so every read stays correct
   * - ``top_core_reset_short``
     - core resets of 1, 2 and 3 cycles of one channel in traffic, with port
       accesses in the first cycle after each
     - no transfer accepted in reset, the channel rejoins held, the others agree
   * - ``top_skew_two_faced_4096``, ``top_skew_early_late_4096``
     - the skew tests at ``FrameCycles`` = 4096
     - spread of the fault-free channels at most 3 cycles
   * - ``top_self_distrust``
     - a channel's own shares corrupted in four words, then read
     - every channel names it, the agreed reports show the symbol errors and
       captures, exclusion by accusation follows
   * - ``top_partial_excluded``
     - partial writes and reads with one channel excluded by command
     - merged values in every channel, the excluded channel's shares by backdoor
   * - ``top_reint_scrub``
     - reintegration of a channel with stale shares while the scrubber passes the
       same region and the cores read and write those words
     - inclusion at the end of the pass, every share matches the model
   * - ``top_erasure_second``
     - a second bad share with one channel excluded
     - SLVERR with zero data on the same cycle everywhere, counted and captured
   * - ``top_scrub_repair``
     - seeded single-share errors in every channel
     - repaired shares by backdoor after a pass, agreed counters and captures
   * - ``top_uncorr_scrub``, ``top_uncorr_rebuild``
     - a word with two bad shares under scrub and under a rebuild pass
     - never written back, still SLVERR, reported; the target stays excluded, and
       after a rewrite a second pass includes it
   * - ``top_rejoin_cycle``
     - core reset of one channel, late join, restart and rebuild
     - the joiner is held and adopted, all four clusters then run in lockstep and
       read identical status
   * - ``top_restart_read``, ``top_restart_write``
     - restart during a read burst and during a half-sent write burst
     - an access in the first cluster cycle after release, all channels identical
   * - ``top_rejoin_excluded``
     - rejoin while another channel is excluded
     - the joiner adopts the mask, words untouched since its reset read correctly,
       words written while it was held read as SLVERR (two erased shares and no check
       left, outside the single-fault hypothesis)
   * - ``top_fresh_partial_faulty``
     - a partial write to a never-written word with a faulty share
     - the merged value in every channel
   * - ``top_scrub_cover``
     - errors seeded in every word with the scrubber off and accusation off, then
       scrubbing enabled at a frame edge
     - the first word of every 64-word group sampled each frame, every word repaired,
       cycles to cover scaled to full size
   * - ``top_regs_lockstep``
     - every register read after power-up, under a two-faced health word, a lost
       relay and link CRC errors
     - identical in all four channels, equal to the model
   * - ``top_regs_commit``
     - configuration writes near frame ends
     - effect at the next edge, ``REBUILD_RATE`` at the second
   * - ``top_regs_slverr``
     - unmapped, misaligned, read-only, partial-strobe and unprivileged accesses
     - PSLVERR with zero data, nothing changed
   * - ``top_regs_reset``
     - first access at the release, a core reset in mid-access, then a restart
     - no transfer in reset, an access in the first cycle after each reset

Narrow transfers, command timing and lost write-backs
-----------------------------------------------------

These tests start like the fault and register tests. The command tests write the
command register in a chosen set of channels with a setup phase on a planned cluster
cycle, and they check that every channel completes the write on that cycle. The records
each channel launches are the reference for the fault state of every frame, and the
lost write-back counts are rebuilt from the nibbles that every channel sends in its
health words.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the common ones
   * - ``top_narrow``
     - 1-, 2- and 4-byte writes and reads from every start offset in a word, single
       and in INCR bursts of 2 to 16 beats, with strobes that cover all, some or none
       of the beat's lanes, mixed with full writes over the same 24 words, five rounds
       with all four channels and five with one channel excluded by command
     - every beat against the model, a reread of every word after each round, the
       shares of every channel by backdoor, the excluded one included
   * - ``top_cmd_join_watchdog``
     - a core reset of one channel measures the frames to its adoption edge, then a
       second reset at the same point of a frame meets an exclude command (command
       watchdog 3) written in two channels two frames before that edge, and in the
       third running channel in the frame of the edge
     - the executing edge follows the command rule with the count going on across the
       join, every channel's health word, the joiner's included, changes its mask after
       that edge, nobody is accused and the joiner stays adopted
   * - ``top_wb_lost_scrub``
     - 8-beat narrow reads of one word in every processor slot and single writes to
       other words of its bank for four frames, with the scrubber on, then quiet
       traffic and a clear command
     - ``WB_LOST`` equal to the health nibbles and nonzero, the same for every channel,
       ``IRQ_STATUS`` bit 12 and ``irq_o`` one or two cycles after slot 0 of the frame
       after the raising delivery, no further count without a storm, zero after the clear
   * - ``top_wb_lost_rebuild``
     - the same storm during a rebuild pass at rate 7, then a second pass without it
     - ``REBUILD_STATUS`` ``FAILED`` and ``WB_LOST`` as the deciding frame's health
       words give them, the target stays excluded, ``rebuild_error`` and
       ``rebuild_lost`` in every health word, the counts as above, then inclusion with
       both bits clear and no new count
   * - ``top_cmd_restart_last_slot``
     - a restart command, and an exclude command with its PREADY cycle in the last slot
       of the frame whose edge executes the restart, then the same with the second
       write at a random slot of that frame
     - both writes complete on the planned cycle with OKAY, the restart edge is the
       planned one, no record after it carries a command, ``CMD`` and ``CMD_STATUS``
       read zero after the release, nothing is excluded and ``CMD_DONE`` stays clear

Agreed settings, link compensation, restarts and link slips
------------------------------------------------------------

These tests start like the fault and register tests, except the skew tests, which power
up on their own. As in the command tests, the records that each channel launches are the
reference for its decisions, and the marker times of the frame monitor give the edges.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the common ones
   * - ``top_review_join_policy``
     - every policy setting at a value other than its reset value (accusation threshold
       0, ``FRAME_BAND`` 1), then a late join. Six frames after the adoption the three peers lower the
       threshold to 3 and change the other settings, while round-1 words of a faulty
       channel fail their CRC towards the joiner and one peer for three frames. A restart
       is written by the two fault-free peers and another command word by the faulty
       channel. After the release all four change the command watchdog to 2 and write a
       clear command, except the faulty channel, which writes another word
     - no accusation before the second frame after the threshold write, then the joiner
       and the peer accuse the faulty channel in exactly that frame and every fault-free
       channel, the joiner included, excludes it at the following edge. The restart and
       the clear execute at the edge that the command rule gives from the agreed records
       (watchdog 3, then 2), the cluster reset of every channel rises and falls on the
       same edges, and the fault-free channels drop the clear from their records at the
       same edge. The monitor names the frame that ends at the frame edge nearest to the
       change of the cluster reset, from the testbench's own count of each channel's
       active cycles, so a change seen before the next marker reaches the line still
       counts for the restart edge (and the release edge). Every peer's records show the
       narrow band from the adoption to five frames after the threshold write
   * - ``top_review_restart_linkcomp``
     - the three PHYs into one channel two cycles slower, its ``LINK_COMP`` raised by
       two cycles to match, 300 reads and writes, a restart and 300 more
     - edge spread of all four channels at most 3 cycles before, through and after the
       restart. Each channel's mean edge offset from a reference channel over 16 frames
       moves by at most 0.5 cycle across the restart, and ``LINK_COMP`` reads back
       unchanged after it
   * - ``top_review_restart_storm``
     - eight rounds that storm each bank twice from a random first bank. 8-beat narrow
       reads of one word of the bank are issued for exact transmit slots, so that they take
       every processor slot, and single full-word writes go to 44 other words of the bank
       below offset 48 of their 64-word scrub windows, one every four cycles, taking the
       words in the same order in every frame. A gap, a burst of reads of
       the opposite bank's word, starts three slots before scrub block 14. After a warm-up
       frame each frame tries one gap length, first a guess per bank, until the last slot of
       a frame shows a refused processor write. The storm keeps that length, sends the
       restart after the round-1 slots of the next frame, and after the cluster reset reads
       the written words with single and 2-beat reads
     - every read against the model (the old value or a later write), identical in all
       four channels, the cluster reset on the same edges everywhere, no assertion and
       nothing excluded. In every round the share probe of channel 0
       (``dv/top/ldr_tb_share_probe.svh``) must show a processor write refused in the slot
       before the restart slot, with the stormed bank's queue at 6 entries or more, and
       withdrawn in the restart slot. A round that finds no working gap after
       trying every length from 0 to 16 fails at its restart edge
   * - ``top_review_phy_repeat``, ``top_review_phy_drop``
     - 700 reads of 1 to 8 beats, and in mid-frame one PHY repeats one flit (its delay
       grows by one cycle) or drops one (a delay of one cycle set earlier is taken back)
     - every read at latency 32 in every channel, nothing excluded. After a full report
       rotation the receiving channel reports on that link at least one and at most a
       frame of CRC errors, and no missing flit after a repeat or exactly one after a
       drop. No channel reports a symbol error or any other link error
   * - ``top_review_skew_silent``, ``top_review_skew_two_faced``
     - channel 3 silent or two-faced (its three links delayed by 3, 0 and 6 cycles),
       every pair of recovered-clock phases 0, 0.5 and 0.95 of a cycle on the two
       directions between channels 0 and 1, and for each pair each of the eight sign
       combinations of ±100 ppm on channels 0 to 2
     - edge spread of channels 0 to 2 at most 3 cycles over six frames of every
       combination, after two frames to settle
   * - ``top_review_skew_silent_4096``
     - the silent case at ``FrameCycles`` = 4096 with phases 0 and 0.95 only
     - as above over four frames of every sign combination
   * - ``top_review_skew_overtake``
     - ``FrameCycles`` = 4096, every recovered clock 0.95 to 0.99 cycle behind its
       sender with ``LINK_COMP`` at its reset value. Every link then lies 0.95 to 0.99
       cycle past ``LINK_COMP``, which is one half-cycle step below the step at or below
       the delay. Channels 0 and 1 at -100 ppm and half a cycle apart, channels 2 and 3 at
       +100 ppm. After four honest frames, channel 3 times its marker for each of 20
       frames from the edges seen, so that channels 0 and 1 read it 8 codes late and
       channel 2 reads it 8 codes early. Its links carry 6 cycles of delay, which
       ``LINK_COMP`` takes out at every receiver, so its marker can be moved both ways.
       150 reads and writes a frame in all four channels
     - edge spread of channels 0 to 2 at most 4 cycles in every frame, printed frame by
       frame with the order of channels 0 and 1, and every read of channels 0 to 2
       against the model at latency 32 and in lockstep
   * - ``top_review_skew_overtake_step``
     - as above with the recovered clocks 0.45 to 0.49 cycle behind
     - as above
   * - ``top_review_skew_overtake_honest``
     - as above with no faulty channel, channel 3 at -100 ppm a quarter of a cycle from
       channels 0 and 1, and every marker on time
     - as above over all four channels

We ran these tests with ``dv/scripts/ldr_top_tests.py --only``, the runner of ``make
test-top``, on release 1.0 and on a merge of the four fixes.

* Release 1.0 fails every test except the skew tests, as expected without the fixes. In
  the storm test the share checker flags the withdrawn write (``a_write_held``).
* On the merge every test passes except ``top_review_join_policy``, which is in the
  known-failure list. The storm test then ran three rounds and reached a refusing queue
  (6 entries) at one of its three restarts. The slip tests counted 253 CRC errors after a repeat, and 140 CRC
  errors and one missing flit after a drop.
* With both accusation windows compared with the threshold in force and ``tbase.started``
  taken from the run flag of the same cycle, ``top_review_join_policy`` passes (seed 401,
  joiner channel 0, faulty channel 2). Channels 0 and 3 accuse channel 2 in frame 108, it
  is excluded from frame 109, and the restart executes at the edge ending frame 116. It
  is off the known-failure list. The ten other tests of the fault unit, the registers and
  the restart that we reran with it also pass.
* The largest edge spread on the merge was 1.30 cycles at frame 512
  (``top_review_skew_silent``) and 1.64 cycles at frame 4096
  (``top_review_skew_silent_4096``), against 2.81 cycles for release 1.0 at 4096.
* Every read of these tests had a first-beat latency of 31.

At a read latency of 32 the storm's rounds held the stormed queue at 4 or 5 entries at
almost every restart edge, and only rounds on bank 0 ever reached 6. A trace of the share
array in channel 0 explains both. The three slots before a frame edge (508 to 510 at
``FrameCycles`` = 512) carry no read, because a read requested there would serve the
marker and round-1 slots of the next frame. Every queue therefore drains by one in each of
them, while the processor adds at most one push a slot and none while any queue holds 6
entries. A queue at 6 entering slot 508 is at 5 in slot 510 whatever the processor does, so
processor writes alone never leave a queue refusing in the last slot. A refusal there needs
a scrub write-back to the stormed bank taken in slot 509 together with a processor write to
the same bank, at 5 entries. The scrub queue runs up to a block behind under the storm, so
the write-back at its head in slot 509 is most often the first word of block 14, which lies
in bank 0. In the round of seed 403 that reached 6, slot 509 took the write-back of word
``0xff8`` and the processor write of word ``0x468``, both in bank 0. In a bank-3 round of
the same seed slot 509 took the write-back of word ``0x2ba`` (bank 2) and the bank-3 word
came one slot late. No RTL rule is broken: the queues drain as the share array specifies.

The storm was rebuilt as the table above describes. We ran it by hand on the 512-cycle
build with seeds 403 to 406, eight rounds each. Each round is given as its bank, the gap
length it kept (1 after 12 tries without a refusal) and whether the restart edge showed a
refused and withdrawn processor write with 6 entries (R) or a taken write with 5 (M).

.. list-table::
   :header-rows: 1

   * - seed
     - rounds 0 to 7
     - refused
   * - 403
     - 3/8 R, 0/4 R, 1/1 M, 2/6 R, 3/8 R, 0/4 R, 1/6 R, 2/6 R
     - 7 of 8
   * - 404
     - 3/8 R, 0/4 M, 1/6 R, 2/6 R, 3/8 R, 0/4 M, 1/6 R, 2/5 M
     - 5 of 8
   * - 405
     - 2/5 M, 3/8 R, 0/4 R, 1/1 M, 2/6 R, 3/8 R, 0/4 R, 1/1 M
     - 5 of 8
   * - 406
     - 2/6 M, 3/8 R, 0/4 R, 1/6 R, 2/6 M, 3/8 R, 0/4 R, 1/1 M
     - 5 of 8

The first guesses came from a slot-level model of the queues and the scrub write-backs.
Bank 3 refused at the edge in all 8 rounds and bank 0 in 6. Bank 1 found no gap in 4 rounds,
and bank 2 found one in every round but missed at the edge in 4. A gap that ends one frame
on a refused write therefore does not always end the restart frame on one, because the
processor write supply differs from frame to frame. Every other check of the test held in
all 32 rounds: reads against the model, the four channels identical, the cluster reset on
the same edges and nobody excluded. The test fails on the missed rounds and is in the
known-failure list, where the runner (``dv/scripts/ldr_top_tests.py --only``) reports it
as a known failure with every read at latency 32. With the change we also reran
``top_review_join_policy``, ``top_review_restart_linkcomp``, ``top_review_phy_repeat`` and
``top_review_phy_drop``, which pass. The skew tests were not rerun.

The write supply was then made the same in every frame of a round. The writes take the 44
words in a fixed order, so a word comes back only 44 writes later and no write waits on an
earlier one to the same word, and every write is a full word, so none takes a
read-modify-write. A round may now try every gap length from 0 to 16. On the 512-cycle
build, run by hand with seeds 403 to 406, every round kept the first gap it tried (the
third for bank 2) and reached the refusal at its restart edge with 6 entries. The gaps
kept were 8 for bank 3, 4 for bank 0 and 6 for banks 1 and 2 in all 32 rounds, and every
other check of the test held. The test passes on all four seeds and has left the known-failure list. The other
review tests were not rerun with this change.

The PHY model used to lose half a cycle of any recovered-clock phase of half a cycle or
more in Verilator, which takes the right-hand side of a delayed nonblocking assignment
when the delay ends. A phase of 0.95 therefore ran as 0.45 in the figures above. The
model now schedules such an edge from the next transmit edge. With it every test of
``make test-top`` outside the known-failure list still passes, and the skew tests give
1.30 cycles (``top_review_skew_silent``), 1.10 cycles (``top_review_skew_two_faced``) and
2.09 cycles (``top_review_skew_silent_4096``).

The overtaking tests were first run on the former locked rule, which ignored the band
setting.

* ``top_review_skew_overtake`` failed. Channels 0 and 1 swapped their order in 19 of the
  20 frames, and channel 2 fell behind by about a third of a cycle a frame. The spread
  passed 4 cycles in the eleventh frame (4.14 cycles) and reached 7.00 cycles. From about
  6 cycles the shares of channels 0 and 1 missed their release in channel 2, whose reads
  then returned SLVERR or wrong data.
* ``top_review_skew_overtake_honest`` failed with no faulty channel. The three slow
  channels overtook each other in turn, and the spread passed 4 cycles after 16 frames
  and reached 5.29 cycles. Channel 2's reads returned SLVERR from about 4.8 cycles.
* ``top_review_skew_overtake_step`` passed at 1.83 cycles, with no overtaking.

With the wide band of the agreed rule all three pass, with spreads of 1.82, 1.54 and 2.28
cycles, and every one of their 28,287 reads had a first-beat latency of 32. Each takes
about a minute of simulation.

* At ``FrameCycles`` = 512 the same moves make channels 0 and 1 overtake each other 19
  times, but channel 2 keeps up (1.11 cycles). The pair gains half a cycle a frame by
  overtaking, and channel 2 falls behind only when the drift between them, 0.82 cycle a
  frame at 4096 and 0.10 at 512, exceeds the other half. The tests therefore run at
  4096 only.

Frame clock start with a two-faced channel
------------------------------------------

The frame testbench's ``latejoin_twofaced`` scenario starts three channels with staggered
resets and a two-faced fourth, then releases a late joiner. A start counts when every
fault-free channel is locked and their edges lie within 3 cycles, and it must come within 8
frames of the last release. The late-join check runs at whichever frame edge completes the
frame, so a joiner that leads its neighbours is seen too. By default the link model places
half-cycle edges at multiples of half the period rounded down to whole femtoseconds. The
``+exact`` plusarg takes the clock process's own edges instead, which moves a handful of
deliveries a run by a few picoseconds.

``make frame-start-sweep`` runs seeds 1 to 2,000 of the ``twofaced``, ``silent`` and
``latejoin_twofaced`` scenarios in each band with both kinds of edges, 24,000 runs at 512
cycles a frame, where a coarse round is half a frame. Odd seeds draw each rate from ±100
ppm and even seeds take the 16 sign combinations of ±100 ppm in turn (``+signs``). A run
goes on for 12 frames after the start, so that the spread and the cluster release are
checked as well. The target fails if any run fails or starts later than 8 frames after the
last release, and prints the worst start of each case with its seed. It is kept out of CI,
because a run takes about 0.18 s of CPU and the target needs some 36 minutes of 2 free
cores.

We ran the whole target once on this design (``make NPROC=2 frame-start-sweep``, 24,000
runs beside layouts and builds). It failed on 20 runs, all with a two-faced channel and all
three starts taking longer than 8 frames: seed 420 (8.40 frames, wide band only), 1882 (9.34)
and 1636 (9.69), each with both kinds of edges and in ``twofaced`` and
``latejoin_twofaced`` alike. The worst start of each case, in frames after the last
release, was as follows.

.. list-table::
   :header-rows: 1

   * - scenario
     - band
     - rounded edges
     - exact edges
   * - ``twofaced``
     - wide
     - 9.69 (seed 1636), 3 runs over 8
     - 9.69 (seed 1636), 3 runs over 8
   * - ``twofaced``
     - narrow
     - 9.69 (seed 1636), 2 runs over 8
     - 9.69 (seed 1636), 2 runs over 8
   * - ``silent``
     - wide
     - 5.04 (seed 31)
     - 5.04 (seed 31)
   * - ``silent``
     - narrow
     - 5.04 (seed 31)
     - 5.04 (seed 31)
   * - ``latejoin_twofaced``
     - wide
     - 9.69 (seed 1636), 3 runs over 8
     - 9.69 (seed 1636), 3 runs over 8
   * - ``latejoin_twofaced``
     - narrow
     - 9.69 (seed 1636), 2 runs over 8
     - 9.69 (seed 1636), 2 runs over 8

Seeds 1 to 300 of every case all start within 7.85 frames (seed 129, narrow band, rounded
edges). The three slow starts are the case the written bound leaves open: one channel
locks early with the faulty channel's help while the other two are still 2 to 6 cycles
away, below the catch-up threshold, and the gap closes at one cycle a frame.

The twofaced and ``latejoin_twofaced`` runs of a seed share their start, since the late
joiner is held in reset only after it. The late join took 1.50 frames in every run that
reached it, because the joiner is always released 1.5 frames after an edge.

Before the present handover, seeds 1 to 500 took up to 8.70 frames. One channel locked
early with the two-faced channel's help, the other two stayed in coarse mode a few cycles
away because the faulty channel denied them the second remote offset within 2 cycles, and
the gap closed at one cycle a frame. The misses were seeds 381, 410 and 413 with rounded
edges and the same seeds and 13 with exact edges. ``test-frame`` runs seeds 413 (wide band)
and 410 (narrow) of ``latejoin_twofaced`` and seed 13 of ``twofaced`` with exact edges as
``FRAME_START_CASES``. The worst seeds of the sweep, 179 (exact edges, 7.23 frames) and 129 (narrow band, rounded edges, 7.85) of
``twofaced`` and 31 of ``silent`` (5.04), are there as well, and seed 381 of ``twofaced``
(7.22 frames), in which one channel starts alone a frame ahead of the other two. The former
misses now start 4.70, 5.43 and 6.36 frames after the last release.
``FRAME_START_KNOWN`` holds the sweep's misses with exact edges, seed 420 in the wide band
and seeds 1636 and 1882 in both bands. An even seed there takes its sign combination as in
the sweep. A case listed there prints ``KNOWN FAIL`` when the start time is its only
failure, and a listed case that passes fails the target.

Frame clock under an overtaking attack
--------------------------------------

The frame unit testbench (``dv/frame/ldr_frame_tb.sv``, run by ``make test-frame``) can
make its fourth channel a two-faced sender that plays the overtaking moves of the skew
model. The testbench sees every link, so once the three fault-free channels are
synchronized the attack knows their frame edges and the codes that each receiver is about
to take from the other two. The two closest channels form the pair and the third is pushed
away from it. Each receiver gets the faulty marker on its own link, with its own frame number,
at the time that gives a code one step beyond all it reads (its own edge counting as 0). The
step is away from the third for a pair member and away from the pair for the third. The pair
member nearer the third therefore follows its partner and steps past it whenever it reads the
partner a code step away, while the third follows only the nearer pair member. A link phase near half a cycle past a half-cycle step of
``LINK_COMP`` makes a channel read a close neighbour up to a cycle late, and that is what
lets the pair overtake each other in turn.

.. list-table::
   :header-rows: 1

   * - plusarg
     - effect
   * - ``+narrow``
     - ``cfg.narrow_band`` of every channel, 0 (wide band, the reset value) or 1
   * - ``+bound``
     - spread bound of the band in use, in cycles
   * - ``+phase3``
     - largest link phase past ``LINK_COMP`` of the band's 3-cycle set, negative for none
   * - ``+compreset``
     - ``LINK_COMP`` stays at its reset value on every link instead of the half-cycle step
       at or below the link delay
   * - ``+steer``
     - the attack also sets every fault-free oscillator within ±100 ppm at each frame. The
       pair runs with the push and the third against it, and the member that will trail the
       pair is sped up just enough to read its partner a code step away.
   * - ``+stretch``, ``+shrink``
     - median codes at which the steering expects a stretch or a shrink, 4 and -2 by
       default in the wide band and 3 and -2 in the narrow band with three links counted
       (2 and -1 below). They steer the oscillators only and never change a check.
   * - ``+reach``
     - codes by which the faulty code lies beyond the receiver's readings, 1 by default
   * - ``+drop=N``
     - in every N-th frame the middle channel's marker to the third is lost on its link, as
       a CRC error loses it
   * - ``+exceed``
     - the run passes only if its spread exceeds ``+bound``

Each run prints the largest spread of the fault-free frame edges. It fails above ``+bound``,
and above 3 cycles when the band has a 3-cycle set, no marker is lost, and the fourth channel
is silent or every link phase between fault-free channels is at most ``+phase3``. An
overtaking run goes on past its limit to show how far the edges part, and stops at a spread
of 8 cycles, the measurement window, beyond which the channels no longer read each other.

The make variables of ``dv/frame/unit.mk`` hold the specification's figures. The wide band
is checked against 4 cycles and has no 3-cycle set, and the narrow band against 3 cycles
with a two-faced channel at phases up to 6/64 cycle. The lost-marker runs lose one marker
every 9 frames against 5 cycles in the wide band, and every 65 frames against 4 cycles in
the narrow band, over 144 frames so that two markers are lost. ``LINK_COMP`` is set to the
half-cycle step at or below each delay, so a phase of 0.95 reads as 0.45.

With fixed rates the gap between the two pair members changes only by their rate
difference, so the overtaking holds only where that gap happens to suit the phases of the
two link directions. The steered runs set the gap in every frame, as the drift of the skew
model does. The faulty channel's own oscillator does not enter its marker times, so the
fixed runs take the eight sign combinations of ±100 ppm on the three fault-free channels.
The phases are given as (towards higher, towards lower) channel number. The results below
are from the locked rule with the agreed band.

.. list-table::
   :header-rows: 1

   * - case (frame length, kind, band, phases)
     - runs
     - limit
     - largest spread
   * - 4,096, fixed, wide, (0, 0), (0.45, 0.45) and (0.49, 0.49)
     - 8 sign combinations, 48 frames
     - 4
     - 2.98, 2.83 and 2.92
   * - 4,096, fixed, wide, (0.95, 0.95), (0, 0.95) and (0.95, 0)
     - 8, 48 frames
     - 4
     - 2.83, 3.18 and 3.36
   * - 4,096, steered, wide, (0, 0), (0.09, 0.09), (0.45, 0.45) and (0.49, 0.49)
     - 2 seeds each, 64 frames
     - 4
     - 2.87, 3.13, 2.89 and 2.84
   * - 4,096, lost markers, wide, (0, 0) and (0.49, 0.49)
     - 8, 48 frames, 5 markers lost in each
     - 5
     - 3.70 and 3.64
   * - 4,096, fixed and steered, narrow, (0, 0)
     - as above
     - 3
     - 2.52 and 2.75
   * - 4,096, steered, narrow, (0.09, 0.09)
     - 2, 64 frames
     - 3
     - 2.73
   * - 4,096, lost markers, narrow, (0, 0)
     - 8, 144 frames, 2 markers lost in each
     - 4
     - 3.22
   * - 512, steered, wide, (0.49, 0.49)
     - 2, 64 frames
     - 4
     - 2.10
   * - 512, fixed, wide, (0.95, 0.95)
     - 8, 48 frames
     - 4
     - 2.42

Every case passes, so ``FRAME_OVERTAKE_KNOWN`` of ``dv/frame/unit.mk`` is empty. A failing
run of a listed case prints ``KNOWN FAIL`` when its spread is its only failure, and a listed
case whose runs all pass fails ``test-frame`` with ``UNEXPECTED PASS``. The wide cases at
phase 0 and 0.09 checked 3 cycles under the former rule. Their 3-cycle measurement is now
taken by the narrow cases at the same phases, and the wide cases at 0.45 and above are
checked against 4 cycles only, since no 3-cycle bound holds there.

The attack found the fault of the former rule, which ignored ``narrow_band``. The steered run
at phase 0.49 on every link (``make frame-overtake-old``, the same run as the first seed of
that case, against a bound of 4 cycles) reached 4.15 cycles at frame 10, nine frames after
synchronization, and 8.80 cycles after 25 frames. That target passes only while the spread
exceeds 4 cycles, so it is not part of CI. On the agreed rule it fails as expected, at 2.84
cycles over 64 frames.

The overtaking runs take about 1.2 s each at 4,096 cycles a frame and 48 frames.
``test-frame`` with both bands took 3 min 14 s on a loaded machine, builds included.

Processing groups
-----------------

The group builds set ``Groups`` = 3 at ``FrameCycles`` = 512 and 4096, and ``Groups`` = 2
at 512. Every channel has
one bus-functional model per group on its own slice of the ``s_axi_*`` ports, and each
group replays its own request stream by cluster cycle. RREADY, BREADY and WVALID gaps
follow the cluster-cycle hash with a salt per group. All groups of a channel write into
one model of that channel.

With several groups the model keeps the bytes of every write, not only the word after
it. A write of group A precedes a write of group B to the same word when A's B response
came before B's last W beat into that word, and writes of one group keep AXI order. A
read beat may return the word after any set of writes that is closed under that order,
contains every write answered before the AR handshake and no write whose W beat came
after the beat, applied in an order that keeps the precedences. This is the visibility
rule of :doc:`specification`, section "Processing groups", and it rejects an RMW merge
that lands on a later write of another group. Once both writes of a pair are answered,
a read has one allowed value for each order the arbiter may choose.

Beyond the common checks, every group test compares the R beats, B responses and
request handshakes of every group across the compared channels, and checks the
first-beat latency of 32 cycles for each group separately.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the common ones
   * - ``top_groups_stream``
     - every group streams back-to-back 8-beat reads with RREADY high
     - beat plan over all groups (no transmit slot promised twice), R beats over all
       groups per frame equal to the schedule's processor slots, beats of each group within one burst of group 0, and no
       group starts two bursts while another group holds ARVALID
   * - ``top_groups_stream_full``
     - ``top_groups_stream`` at ``FrameCycles`` = 4096
     - at least 97% of active cycles
   * - ``top_groups_rready_low``
     - group 1 holds RREADY low for four frames while the others stream
     - group 1 starts no burst once its credits are spent, the other groups take the
       processor slots of a whole frame within one burst, latency 32 in every group
   * - ``top_groups_write_storm``
     - the last group sends back-to-back 16-beat writes, a third of them partial, while
       the others stream reads
     - latency 32 in the reading groups, every stormed word read back by every group
   * - ``top_groups_pairs``
     - for each ordered pair of groups, full and full, full and partial, partial and
       full, partial and partial, read and full, and read and partial on one word, the
       second request offset by -8 to +8 cycles, with a third group's read in flight
     - every read against the model, then every word read back
   * - ``top_groups_pairs_scrub``
     - the same pairs on the 64 words the scrubber reads in a frame, the first request
       issued from 24 cycles before to 7 cycles after the word's scrub slot, over four
       frames
     - no write-back lands on a later write, every word read back
   * - ``top_groups_row11``
     - group 0 writes w in full and v in part, group 1 writes v in full and w in part,
       while the last group keeps the write queue full with reads and writes of one
       bank (design review row 11), eight times over the four banks
     - every request is answered, both words read back
   * - ``top_groups_row12``
     - a partial write of one group, and a full write of the next group to the same word
       offset by -4 to +48 cycles, from before the RMW is queued to after its merged
       push (design review row 12)
     - every read against the model, then every word read back
   * - ``top_groups_restart``
     - a restart command in mid-traffic of every group, with a read of every group due
       in the first cycle after the release
     - group 0 takes the first AR after the release, every group's first AR within a
       few cycles of it
   * - ``top_groups_share``
     - corrupted shares in one channel, read by every group with some writes
     - every read against the model
   * - ``top_groups_excluded_partial``
     - one channel excluded by command, partial writes and reads of every group on 64
       words
     - every word read back by every group
   * - ``top_groups_crc``
     - single and burst bit errors on random links during reads and writes of every
       group
     - every read against the model
   * - ``top_groups_odd_requests``
     - one channel's copy of group 1 issues requests of its own while every group runs
       traffic
     - the three other channels answer every group identically and correctly
   * - ``top_groups2_stream``, ``top_groups2_pairs``, ``top_groups2_row11``
     - the tests above with ``Groups`` = 2
     - as above

``make test-top-groups``, which CI runs, builds ``groups3_frame512`` and
``groups2_frame512`` under ``build/top`` and runs the tests that
``dv/top/tests_groups.lst`` assigns to them. The list names the build folder of each
test. ``make test-top-groups-full`` builds ``groups3_frame4096`` and runs
``top_groups_stream_full`` on it, outside CI.

Runs and costs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - build
     - tests
     - result
   * - ``groups3_frame512``
     - the twelve ``Groups`` = 3 tests
     - all passed in the last CI run, latency 32 with zero variance in every group, R
       beats in every processor slot of the schedule (see `Results`_)
   * - ``groups2_frame512``
     - ``top_groups2_stream``, ``top_groups2_pairs``, ``top_groups2_row11``
     - as above
   * - ``groups3_frame4096``
     - ``top_groups_stream_full``
     - passed with R beats in 97.68% of active cycles over all groups, at the read
       latency of 31 while this build was still in CI. It has not been rerun at 32

A group build took 12 to 13 minutes on the shared machine, against about 7 minutes
for a ``Groups`` = 1 build on an idle one. The group tests take under 3 minutes of
simulation together, so the builds are most of the cost. With all three builds in CI we
estimated it at 25 to 30 minutes added to a run on two cores. The ``groups3_frame4096``
build serves only the throughput figure, so it was moved to ``test-top-groups-full``.

Running
-------

``make test-top`` builds the testbench twice, at ``FrameCycles`` = 512 and 4096,
under ``build/top``, runs every test in parallel and writes one log per test to
``build/top/logs``. A test listed in ``dv/top/known_failures.txt`` (one line per test,
its name and the reason) prints ``KNOWN FAIL`` and does not fail the target. A listed
test that passes fails the target, so the list stays current. The run ends with the
measured figures and a line of the form ``N passed, M failed, K known failures``.

The bound checkers of ``rtl/ldr_chk.f`` are part of this build, so every unit's
assertions run in every top-level test. The core and receive resets of the testbench
start asserted, so that no assertion samples the random state before the first reset.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench again, with
Verilator line and branch coverage and the cover points below, in its own build folder
(``build/cover``). Every simulation writes its own coverage file, and the files are merged
with ``verilator_coverage``. The test verdicts, the ``METRIC`` lines and the measured
figures print as in ``make test``, so the measured figures can be read from either run.
CI runs ``make ci``, which is ``lint``, ``elab``, ``coverage``, ``formal`` and ``mutants``. The plain ``make test`` is kept for development and is not part of CI.

A unit's figures count the RTL files that the mutant runner assigns to it. The top unit
holds ``ldr_top.sv`` with the packages, interfaces and synchronizers. The bound checkers
of ``rtl/chk`` and everything under ``dv`` never count. A line is hit when any coverage
point on it is hit in any instance and any build. A branch is each arm of an ``if``,
``case`` or conditional operator. Verilator places no line points on continuous
assignments, so those count only through their conditional operators. Toggle coverage
is not collected.

The target is 90% of the lines and 90% of the branches of every unit and of the whole
block. Rules:

* An exclusion is listed in ``dv/cover/exclusions.txt`` with its lines and the reason
  that they cannot be reached (by construction, or a parameter value that is not built).
  Logic that the tests merely do not reach is never excluded. An excluded line that a
  test reaches fails the target, and so does an entry that names no coverage point.
* A unit below target that is listed in ``dv/cover/known_misses.txt`` with its figure and
  reason prints ``KNOWN FAIL`` and does not fail the target. A listed miss that meets the
  target fails, so the list stays current. A cover point can be listed in the same way.
* The largest holes of every unit are written to ``build/cover/holes.txt``, and an
  annotated copy of every source file to ``build/cover/annotated``.

The cover points sit in modules under ``dv/cover`` that are bound to the top-level
testbench and to every share SRAM. Each must be hit in the coverage run, or the target
fails.

.. list-table::
   :header-rows: 1

   * - cover point
     - condition, in a cluster cycle of any channel
     - test that needs it
   * - ``r_backpressure``
     - RVALID high with RREADY low
     - ``top_rw_random``
   * - ``b_backpressure``
     - BVALID high with BREADY low
     - ``top_rw_random``
   * - ``first_beat_held``
     - RVALID of a burst's first beat high with RREADY low
     - ``top_rw_random``
   * - ``exact_read``
     - a read's first beat is accepted, its word was written before, no write was open
       at its AR handshake and no W beat was accepted since, so its window holds one
       value only
     - ``top_order``
   * - ``corruption_after_read``
     - a share SRAM row that differs from the last value the design wrote (a backdoor
       corruption) is read, and is not written for the 512 cycles after the read
     - ``top_fault_share``
   * - ``scrub_last_word``
     - a scrub read of the last word of the array, which ends a pass
     - ``top_scrub_cover``
   * - ``scrub_write_back``
     - a scrub write-back accepted by the share array
     - ``top_scrub_repair``

Continuous integration
----------------------

``.ci/run`` installs the Debian packages it uses (make, gcc, g++, python3 and ccache),
fails if a tool of the machine image is missing, and runs ``make -j$(nproc) ci``. It ends
with the line ``N passed, M failed``, counted over the verdict lines of the log. The job
counts follow the core count:

* ``make -j`` is the number of cores, and the top-level tests and mutants run that many
  at a time.
* Every Verilator build of a unit testbench uses a quarter of the cores, because Verilator
  runs its own make outside the jobserver. The top-level build uses half, since
  Verilator makes one compile unit per job and that build gates all top-level tests.
* Every build shares one compiler cache (``build/ccache``), so the Verilator runtime is
  compiled once per set of flags, and a mutant recompiles only the files its line
  changes.

The top-level tests start longest first, by the times of the last run in the same build
folder, or by the table in ``dv/scripts/ldr_top_tests.py`` on a fresh one. The mutant runner
builds each mutant on one core, runs the first seed of the unit's first build, and runs
the unit's whole target only when that seed does not kill it.

Results
-------

The figures of the last CI run and the line and branch coverage of every unit are given in
the README, section "Measured results", with its coverage table. At 512-cycle frames, which
the README does not cover, ``top_throughput`` and the group stream tests carry R beats in
81.41% of active cycles, the 416 processor slots of each 511-slot frame.
