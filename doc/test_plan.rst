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
     - RVALID of a burst's first beat is high exactly 31 cluster cycles after its AR
       handshake, or in the cycle after the previous beat's handshake when RREADY
       held that beat
   * - beat plan
     - in tests that ask for it, beat ``i`` appears 26 cluster cycles after the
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
   * - quiet ports
     - the stream and interrupt outputs of units not built yet stay low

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
     - one channel's links delayed by 3 cycles (the allowed skew), with a corrupted
       share in another channel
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

Planned cases
-------------

These cases need units that are not built yet (command phase, fault policy,
registers, scrub and rebuild control). They are not runnable and are listed so that
the tests can be written as the units land.

.. list-table::
   :header-rows: 1

   * - case
     - check
   * - scrub or rebuild while a channel is excluded, with a word flagged uncorrectable
     - the word is never turned into wrong data, a later read still answers SLVERR
   * - restart after a reintegration
     - every cluster-readable status counter and agreed report is identical in all
       four channels
   * - one channel dead at power-up, resets released frames apart
     - all running clusters leave reset on the same frame edge
   * - an excluded channel requests interrupts and sends stream words
     - they are ignored from the exclusion frame edge on, in every channel
   * - two-faced share corruption and single CRC errors with APB reads
     - every APB read and ``irq_o`` identical across fault-free channels
   * - restart during a read burst and a half-sent write burst
     - an access in the first cycle after release, all four channels identical
   * - scrub and rebuild rates rewritten near the end of a frame with reads in flight
     - constant latency
   * - exclusion of one channel and reset of a second, with rejoin
     - reads and rebuild correct in all channels
   * - partial write while one channel is excluded
     - merged value in every channel
   * - reintegration while the scrubber is mid-pass and the cores read the same lines
     - reads correct, the rebuilt share matches the model's share
   * - a sender whose slot timing is shifted to the release edge
     - no entry is read before its written count is seen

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

Results
-------

Run of all 19 tests on their fixed seeds, with the bound checkers, by ``make test-top``.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - first-beat latency
     - 31 cluster cycles in every one of 24,713 reads, variance 0
     - one constant of at most 32, variance 0
   * - R beats per active cycle, frame 4096
     - 97.83% over 3 whole frames, equal to the schedule's processor slots
     - at least 97%
   * - R beats per active cycle, frame 512
     - 82.58%, equal to the schedule's processor slots
     - none at this length
   * - largest edge spread of fault-free channels
     - 1.93 cycles
     - 3 cycles
   * - frames from the last reset release to lock
     - 2.09 fault-free, 3.93 with a silent channel, 1.93 with a two-faced one
     - 8 frames

Every test passed, and the known-failure list is empty.
