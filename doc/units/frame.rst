Frame clock (ldr_frame)
=======================

The frame clock counts the cycles of the local frame, chooses the slack at its end and
broadcasts the time base (``tbase``) to every other unit. In the locked state it follows
the median of the three remote frame edges with stretch adjustment, in the way of the
fault-tolerant clock of *A Fault-Tolerant Shared Memory System Architecture for a
Byzantine Resilient Computer* (B. P. Butler, MIT, 1989), sections 4.2.1 and 5.2. Initial
synchronization and late join are our own and replace the start-up of section 4.2.2.

The unit is split into five files:

* ``ldr_frame`` holds the frame counter, the mode, the join logic and the time-base
  registers;
* ``ldr_frame_rx`` (one per link) turns marker and beacon arrivals into a locked
  measurement, a coarse offset, an edge record and the sender state;
* ``ldr_frame_slack`` is the median and dead-band rule;
* ``ldr_frame_coarse`` computes the midpoint and the settle test of a coarse round;
* ``ldr_frame_pkg`` holds the state codes and constants.

Frame counter and time base
---------------------------

A frame has ``FrameCycles - 1`` active slots followed by 0, 1 or 2 slack cycles. The
position counter ``pos_q`` runs from 0 to ``FrameCycles - 2 + slack``. Every output
of ``tbase`` is a register, computed from the next state, and all of them hold their
inactive values in reset.

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``active``
     - running and position at most ``FrameCycles - 2``
   * - ``slot``
     - position on active cycles, held through slack
   * - ``frame``
     - frame number, incremented at each frame edge
   * - ``frame_edge``
     - active cycle of slot 0
   * - ``running``
     - locked mode, markers are sent and the schedule is in force
   * - ``started``
     - running and ``cluster_run_i``, see `Cluster release`_
   * - ``tx_ctrl``
     - marker in slot 0 and slack in slack cycles while running; beacon or idle while not
       running; none in the other active cycles
   * - ``tx_state``
     - sender state code (table below)
   * - ``tx_subframe``
     - sub-frame index ``pos / 256`` in coarse mode, 0 otherwise

.. list-table::
   :header-rows: 1

   * - code
     - state
     - sends
   * - 0
     - listen
     - idle flits
   * - 1
     - announce
     - a beacon at once, then every 256 cycles
   * - 2
     - coarse
     - a beacon at every sub-frame boundary, with sub-frame index and frame number
   * - 3
     - locked
     - a marker at slot 0
   * - 4
     - locked, cluster started
     - a marker at slot 0

Locked rule
-----------

The link samples its marker toggle on both clock edges (``ldr_sync_half``). The first of
the two synchronizer outputs to change gives the arrival, and ``marker.early`` is set
when the falling-edge one saw it, which means the toggle was sampled half a cycle before
the cycle that ``arrive`` shows. Each link measures the arrival of a remote edge (a marker,
or a beacon with sub-frame index 0, from a sender in state 2 to 4) against the local edge,
in half cycles:

``m = 2 phase - early - cfg.link_comp[l]``

The phase is the position in the first half of the frame and the distance to the next edge
(negative) in the second half, so an early marker is measured against the edge it belongs
to. With ``link_comp`` equal to the link delay in half cycles, a remote edge ``t`` cycles
after the local one reads as ``m = ceil(2 t)``.

An arrival counts only when ``m`` is within ±16 codes (±8 cycles) and its frame number is
the local one (one more for an arrival before the local edge). The window covers the
skew bounds below with margin, and because the phase is a full-width signed number a
faulty marker far away is simply outside it and never wraps in. A link without a counted
arrival reads 0.

At position 96, past the last arrival that any compensation up to 127 half cycles can
accept, the slack of the current frame is chosen from the median of the three codes and
the dead band of the agreed band setting (``cfg.narrow_band``, register ``FRAME_BAND``).
The setting is voted like the other policy settings and changes at the same frame edge in
every channel, so all fault-free channels decide each frame with the same band.

.. list-table::
   :header-rows: 1

   * - band
     - links counted
     - slack 2 (stretch)
     - slack 0 (shrink)
   * - wide (reset value)
     - any
     - median +4 or more
     - median -2 or less
   * - narrow
     - 3
     - median +3 or more
     - median -2 or less
   * - narrow
     - 0 to 2
     - median +2 or more
     - median -1 or less

``ldr_frame_slack`` does this as two majority votes, since the median of three is at least
a value exactly when two of the codes are. A missing link counts as 0 and votes neither
way, so with two links counted both codes must agree. The number of counted links is the
channel's support.

A fault-free code is only ever late. A neighbour read as ``c`` lies more than
``(c - 1) / 2 - p`` cycles ahead, where ``p`` is the part of a cycle by which the link delay
exceeds ``link_comp`` (0 to just under half a cycle when ``link_comp`` is set to the
half-cycle step below the delay). With ``c`` at least +4 that is more than a cycle at every
``p``, and a code of -2 or less means a neighbour at least a cycle behind. A channel that
follows the wide band therefore never steps past the channel it read, whatever the faulty
channel shows, and this is what bounds it at every phase.

The narrow band steps ahead on +3, which can pass a neighbour read with ``p`` near half a
cycle. A two-faced channel can then give the channel between the other two the vote it
needs, and two close channels overtake each other in turn while the third falls behind by
the drift. Near ``p`` = 0 this cannot happen and the narrow band holds the edges closer, so
it is the better choice for links programmed to the reference PHY.

A marker lost to a link error leaves its receiver with the other fault-free code and
possibly the faulty channel's, so the faulty channel can hold that receiver still for a
frame when it should have moved. This adds up to a cycle to the spread, which then shrinks
again over the following frames. The bounds of each case are given under `Proofs`_.

Initial synchronization
-----------------------

A fault-free channel goes through listen, announce, coarse and locked.

* **Listen.** After reset a channel sends idle flits for one frame (``FrameCycles``
  cycles). It announces when the time is up, or earlier when two fresh remotes show a
  state from 1 to 4. A remote state is fresh for ``FrameCycles + 256`` cycles after its
  last beacon or marker, and only while the link is aligned.
* **Announce.** The channel sends announce beacons. When two fresh remotes show a state
  from 1 to 4, it starts its own frame at frame 0, position 0. Its own announcement is
  the third of the threshold.
* **Coarse.** Beacons carry the frame number and sub-frame index, so each beacon gives
  the remote edge as an absolute offset (frames and cycles) from the local one. At the
  middle of each sub-frame the channel takes the four values own (0) and the three latest
  remote offsets, a missing one counting as own, and moves its frame by the midpoint of
  the two middle values, rounded down. Stored offsets move with the jump, so the next
  round is not short of values. An offset not refreshed for a whole round is dropped. An
  offset from a running sender is kept for a frame instead, because that sender sends one
  marker a frame and no beacons.
* **Leaving coarse mode.** A round settles when both middle values are within ±2 cycles
  and two remote offsets are themselves within ±2 cycles. The channel locks at the frame
  edge after three settled rounds in a row, or after 16 rounds in all.
* **Catch-up.** A locked channel whose cluster is not running and which reads two codes of
  +13 or more at its decision (a fault-free neighbour more than 6 cycles later) leaves
  locked mode at position 160, moves its position back by 4 cycles and locks again at the
  edge that ends the frame. Two codes of -13 or less move it forward by 4 cycles in the same
  way. Together with the slack of that decision the edge moves by 5 cycles, which is less
  than the distance the codes show, so the channel stays between the fault-free edges.
  The catch-up leaves locked mode because slots must run in order while a channel is
  locked.

The locked rule then holds the edges together. A catch-up never fires once the edges are
within the bounds under `Proofs`_, because a fault-free code is then at most +12.

Late join
---------

Each link keeps a record of the last remote edge it saw (local time of the edge, frame
number, sender state). When a new record agrees with another link's record that is less
than a frame old (same frame number, edges within 3 cycles), the channel takes the
frame number and the position of the new record's edge. It then locks at its next frame
edge if both remotes were running, or continues in coarse mode if not.

.. list-table::
   :header-rows: 1

   * - own mode
     - follows a pair of
   * - listen, announce
     - remotes in state 2 to 4
   * - coarse
     - running remotes (3 or 4)
   * - locked, with support below 2 at the last decision
     - running remotes whose edge is outside its own window or on another frame number

A locked channel whose support stays below 2 for 4 frames drops its frame and listens
again.

Why the start works
-------------------

The circle case (a two-faced channel D shows A, B and C edges a third of a frame apart
and then shows each its own edge) fails because each fault-free channel takes an edge
from D alone, and because the offsets are seen on a circle. We remove both causes.

* D alone can neither make a fault-free channel announce (two announced remotes are
  needed) nor make it start (two announced remotes plus its own announcement). So the
  first fault-free channel X to start, at time ``t0``, has heard at least one other
  fault-free channel Y announce.
* Announcements persist. Every other fault-free channel Z hears X and Y within one link
  delay L, announces, and sends its beacon at once. Every fault-free channel therefore
  starts by ``t0 + 2L`` plus a few cycles, at frame 0. The start spread is about 45
  cycles with the default compensation, far below half a frame.
* In coarse mode the values are absolute, so they lie on a line. With four values and at
  most one faulty, the two middle values lie between the lowest and the highest
  fault-free value, so the fault-free channels stay in their hull and its width roughly
  halves each round (approximate agreement). A silent channel counts as the own value,
  which is one possible faulty behaviour, so the argument also holds with one silent
  channel.
* The exit test needs two remote edges within ±2 cycles, so at least one of them is a
  fault-free channel and the own value counted for a missing channel never ends coarse
  mode. Once the fault-free channels are within 2 cycles of each other, every round
  settles at every fault-free channel whatever D shows, because three of the four values
  then lie within ±2 cycles. D can therefore neither hold coarse mode open nor, as in the
  former design, leave two fault-free channels in coarse mode next to each other while the
  third has locked a few cycles away.
* D can still end coarse mode early for a channel X that agrees with one fault-free
  neighbour Y while the third, Z, is further away. It must then do so in three rounds in a
  row, and in each of them Z sees X and Y within 2 cycles of each other, so its own middle
  values lie between its own value and theirs and it halves its distance to them. A Z
  more than 8 cycles away when X locks is therefore one that started far from the others.
* A channel that locked early and reads the other two more than 6 cycles away catches up
  by 5 cycles in one frame instead of one cycle a frame, and the others, which keep its
  offset for a frame, follow it in their rounds. Once two fault-free channels are locked
  within 3 cycles, a third that is still in coarse mode follows them by late join at the
  next pair of markers.
* Fault-free channels start at frame 0 within a small part of a frame, and the coarse
  rounds move frame number and position together, so they end with the same frame
  number.

With resets released at different times, a channel that comes out of reset after a group
has formed finds two agreeing running channels and joins. If D has helped one fault-free
channel to start while the others were still in reset, that channel has support below 2,
and it either follows the later pair or drops its frame after 4 frames and starts again
with them.

The start time is a written bound, not a proof, and ``make frame-start-sweep`` is its
check. A coarse round is half a frame at 512 cycles a frame and a sixteenth of one at
4,096, so we count at 512. From the last reset release R the phases take at most:

.. list-table::
   :header-rows: 1

   * - phase
     - frames at 512 cycles
   * - listen, or hearing two fresh remotes
     - 1
   * - announce and start, a beacon period and 2L
     - 0.6
   * - rounds until the fault-free edges are within 2 cycles, from a spread of ``w``
       cycles, the spread halving each round with up to a cycle of rounding
     - ``ceil(log2 w) / 2``
   * - three settled rounds
     - 1.5
   * - the frame edge at which the channel locks
     - 1

With every fault-free channel out of reset at the first start, ``w`` is the start spread of
about 45 cycles and the total is 7.1 frames. The bound does not close the case in which D
helps one fault-free channel start alone and the other two start up to a frame later.
There ``w`` is up to a frame, which takes 4.5 frames of rounds, and the early channel may
have locked with D's help and need a catch-up frame. The phases then add up to 9.6 frames,
and the 8-frame figure rests on the sweep only. Seed 381, which starts this way, took 7.22
frames.

The full sweep shows that the figure is not met in every run. Three of its 2,000 starts with
a two-faced channel take longer than 8 frames: seed 420 (8.40 frames, wide band), 1882
(9.34, both bands) and 1636 (9.69, both bands), with rounded and exact edges alike. In these
runs one channel locks early while the other two are still 2 to 6 cycles from it, which is
below the catch-up threshold, so the gap closes at the locked rule's one cycle a frame.
``test-frame`` runs them as known failures (``FRAME_START_KNOWN``).

Cluster release
---------------

The frame clock does not decide the cluster start. The fault unit does, from the agreed
health words, and hands the result over as ``cluster_run_i``. That input is a register
which changes only in the active cycle of the last slot of a frame, and it is low while
the share array is initialized.

``tbase.started`` is ``cluster_run_i`` of the same cycle, gated with the registered locked
mode, so it changes together with the cluster reset that the fault unit drives from the
same register, and it drops at once when the channel leaves its frame. In the restart slot
it is low whether or not a slack cycle came before it. A marker carries state 4 when
``cluster_run_i`` was high in the cycle before it and state 3 otherwise. After a frame
without slack the marker of slot 0 therefore still shows the previous value. No receiver
decides on the difference between states 3 and 4, so we keep the marker state registered
rather than put the fault unit's register in front of the marker encoder.

Constants
---------

.. list-table::
   :header-rows: 1

   * - name
     - value
   * - measurement window
     - ±16 codes (±8 cycles)
   * - slack decision
     - position 96
   * - listen time
     - ``FrameCycles`` cycles
   * - state freshness
     - ``FrameCycles + 256`` cycles
   * - coarse evaluation
     - position 128 of each sub-frame
   * - coarse exit band
     - ±2 cycles
   * - coarse rounds, at most
     - 16
   * - settled rounds in a row before locking
     - 3
   * - catch-up codes
     - two codes of +13 or more, or of -13 or less, in half cycles
   * - catch-up step and position
     - 4 cycles besides the slack, at position 160
   * - join agreement
     - 3 cycles
   * - frames without support before listening again
     - 4
   * - dead band after reset
     - wide

Verification
------------

The testbench (``dv/frame``) runs four frame clocks on separate oscillators with
``timeprecision 1fs``. A link model delays each marker or beacon by ``LinkCompReset`` half
cycles plus the phase of its link direction, and delivers it at the first receiving clock
edge of either kind at or after that time, a falling edge showing as an arrival in the next
cycle with ``early`` set. When the time falls within a tenth of a half cycle of an edge,
the next edge takes it with probability 1/2. The model places the half-cycle edges at
multiples of half the period rounded down to whole femtoseconds. With ``+exact`` it takes
the clock process's own edges, which moves a few deliveries a run by a few picoseconds. A
direction towards a higher channel number has the phase ``+phasehigh`` and one towards a
lower number ``+phaselow``, so that two channels read a common neighbour with different
phases. Per-direction extra delays model a channel whose markers arrive early at one
neighbour and late at another. The faulty channel is either silent (links not aligned),
two-faced (random codes in and around the window, or the spreading attack that shows the
earliest fault-free channel -8 and the latest +8), or the circle case. ``link_comp`` of
each link is the half-cycle step at or below its delay, so a phase of 0.95 runs with 35
half cycles and reads as ``p`` = 0.45. The narrow runs with a silent channel keep the reset
value instead, to cover any phase. Every run checks spread and frame sequence against the
bound of its band, and the first failing check ends it. A model of the fault unit raises
each fault-free channel's ``cluster_run_i`` at the same frame edge after synchronization,
keeps it low for a late joiner and drops it for channel 0 for two frames. The testbench
checks in every cycle that ``started`` follows it in the same cycle and that markers carry
the state of the cycle before. The bound checker ``ldr_frame_chk`` checks the time base and
recomputes the median rule every frame.

.. list-table::
   :header-rows: 1

   * - run (``make test-frame``)
     - frame
     - result
   * - random phases, ppm and reset releases: fault-free (4 seeds), one silent (2),
       one two-faced (2), spreading attack, circle case, skewed channel, each in both bands
     - 512
     - synchronized at most 6.21 frames after the last release, spread at most 1.75 cycles
       narrow and 2.21 wide
   * - late join, fault-free (seed 12) and with one two-faced channel (seed 13), both
       bands, rounded edges
     - 512
     - synchronized at most 6.36 frames after the last release, rejoined 1.50 frames after
       its reset release
   * - start cases (``FRAME_START_CASES``) with exact edges: late join with one two-faced
       channel, seed 413 wide and 410 narrow, and seed 13 two-faced, the former misses of
       8.69, 8.44 and 8.36 frames, the sweep's worst seeds 179 (exact, wide) and 129
       (rounded, narrow) with a two-faced channel and 31 with a silent one, and seed 381
       two-faced
     - 512
     - synchronized 4.70, 5.43 and 6.36 frames after the last release, 7.23, 7.85 and
       5.04 frames for the sweep's worst seeds and 7.22 for seed 381
   * - start sweep (``make frame-start-sweep``, outside CI): two-faced, silent and late join
       with a two-faced channel, seeds 1 to 2,000 each, both bands, rounded and exact
       edges, rates at random or at the 16 sign combinations of ±100 ppm
     - 512
     - 20 of 24,000 runs over 8 frames, all with a two-faced channel: seeds 420 (8.40,
       wide band only), 1882 (9.34) and 1636 (9.69), each with both kinds of edge and in
       the late-join scenario too. Worst start with a silent channel 5.04 frames, late
       join 1.50 frames. Seeds 1 to 300 of every case all start within 7.85 frames
   * - circle case and two-faced, random, both bands
     - 4,096
     - synchronized within 2.0 frames, spread at most 2.13 cycles narrow and 2.96 wide
   * - ±100 ppm, all 16 sign combinations, fault-free and with the spreading attack, link
       phase 0, both bands
     - 4,096
     - spread at most 2.36 and 2.51 cycles narrow, 2.77 and 2.80 wide
   * - ±100 ppm, all 16 sign combinations, one silent channel, link phase pairs (0, 0.95),
       (0.95, 0) and (0.45, 0.95) cycle
     - 4,096
     - narrow with ``link_comp`` at reset 2.31 cycles, wide 2.86 cycles
   * - ±100 ppm, all 16 sign combinations, spreading attack, link phase pairs (0, 0.09) and
       (0.09, 0) cycle
     - 4,096
     - spread at most 2.44 cycles in both bands
   * - skew model of the proof, 200,000 frames of random drift, synchronizer and faulty
       codes. Wide band at phases up to 31/64: two-faced, silent, and two-faced with a lost
       marker in at most one of 9 frames. Narrow band: two-faced at phases up to 6/64,
       silent at any phase, and two-faced with a lost marker in at most one of 65 frames
     - model
     - largest spread, wide 3.52, 3.63 and 4.00 cycles, narrow 2.88, 2.38 and 3.14 cycles,
       ``skew_bound`` never fired
   * - edge records, one frame clock with scripted arrivals: coarse beacons from sub-frames 0
       and the last, running markers 3 cycles apart, a record four frames old
     - 512 and 4,096
     - joined on the edge of the newer record, locked at the next frame edge after a running
       pair, stayed in announce with the old record
   * - edge records, a beacon that arrives in the cycle of a coarse jump, checked against
       a model of the round
     - 512 and 4,096
     - the edge lands where the midpoint of the two middle values puts it
   * - edge records, a locked channel that loses every marker
     - 512 and 4,096
     - stays locked with exact edges up to the fourth support decision, then listens
       with idle flits within 4 cycles
   * - locked proof harness in simulation: a join, a lock and 400 locked frames, 3 seeds
     - 512
     - every harness assertion held, 802 fault-free arrivals each

The worst phase pairs give the directions towards higher channel numbers one phase and the
others a second one, so that two channels read a common neighbour with phases far apart.
A pair is written (towards higher, towards lower). Each run prints its largest spread and
fails above the bound of its band, 3 cycles narrow and 4 wide. The 3-cycle target is
therefore measured in the narrow runs, and every wide run is checked against 4 cycles
only. The spreading attack does not play the overtaking moves with which the
model breaks the narrow band's bound beyond 6/64 cycle. Two-faced runs at (0, 0.95) stayed at 1.74 cycles
when we tried them by hand, so they would show nothing, and they are not in the target.

In the four-channel runs a late joiner can also join on two markers that arrive in the
same cycle, so those runs do not show whether a record stays valid. The directed testbench ``ldr_frame_rec_tb``
therefore drives one frame clock from a script. A listening channel receives a coarse
beacon with sub-frame index 0 and, most of a frame later, one from the last sub-frame whose
edge is 2 cycles later. It must take the frame number and the later edge, so that every
beacon it sends afterwards lies on that edge. A pair of running markers 3 cycles apart must
be followed into locked mode at the next frame edge. The expiry case sends a second beacon
exactly four frames after the first, with the same frame number, so that the record time
stamps (``FrameW + 2`` bits) coincide. The first record has expired and the channel must
stay in announce.

Proofs
~~~~~~

The skew bound is proved in two parts, both run by ``make formal-frame``. The skew model
steps three fault-free clocks one frame at a time around the ``ldr_frame_slack`` of the
RTL. The locked proof checks one ``ldr_frame`` cycle by cycle and shows that, once locked,
it takes exactly the step the model assumes. The locked proof needs remote edges within 5
cycles in the frame it steps, which the model gives for the frame before in every case
below, so the two together hold frame after frame from the first frame in which every
fault-free channel is locked with its edges within the bound of its band.

**Skew model.** ``ldr_frame_skew_fv`` keeps the edges of the three fault-free channels in
steps of 1/64 cycle, relative to channel 0. Each direction of each link has its own fixed
phase ``p`` of 0 to ``LinkPhase`` steps, chosen freely in the first frame. In each frame:

* every channel drifts by any amount up to ``DriftMax`` steps, chosen again every frame;
* a fault-free link reads a remote edge ``t`` cycles after the local one as
  ``ceil(2 (t + p))`` half cycles, and one more when ``t + p`` lies within ``LateWindow``
  steps before a sampling edge of either synchronizer;
* the faulty channel's code at each receiver is any 6-bit value, or missing, and with
  ``Silent`` set it is always missing;
* with ``LostOnce`` set, one fault-free marker at one receiver may be missing in one frame
  of the run, any frame;
* each channel's next edge moves by its slack minus one cycle plus its drift, with the band
  given by ``Narrow``.

The start is any set of edges within ``StartSteps`` of each other, 255 steps for the wide
band and 191 for the narrow one, so each bound is proved to be inductive and not only
reachable from one start. The property ``skew_bound`` is a spread of at most ``SpreadMax``
cycles less one step. The steps are a quantization of continuous time. A real edge or phase
lies between two steps, and its code is either the code of the step below or one more.
``LateWindow`` is 3 steps, which gives the model that choice for the rounding of the edge
and of the phase and leaves one step for the synchronizer. A real spread is at most one step
more than the model's, so 255 steps in the model is below 4 cycles in the design and 191
below 3.

**Lost markers.** Every-frame losses cannot be bounded. With the same link losing its
marker in every frame the faulty channel holds the lowest channel still for good, and the
others drift away from it. We therefore prove three lemmas and compose them.

* Without losses the bound of the band is inductive (``wide_twofaced``, ``narrow_twofaced``).
* From any start within that bound, one lost marker in any frame leaves the spread within
  a second bound in every later frame, as long as no further marker is lost
  (``wide_lost``, ``narrow_lost``).
* From any start within the second bound, a frame without a lost marker either takes the
  spread below the first bound or reduces it by at least ``StepDown`` steps (``wide_lost_step``
  and ``narrow_lost_step``, a BMC of one frame).

After a lost marker the spread is back within the first bound at the latest after
(second bound - first bound) / ``StepDown`` frames without a loss, and from there the next
loss starts again from the first lemma. This is the shortest gap between losses that these
lemmas give. A direct proof with a count of frames since the last loss might allow a shorter
one, but abc pdr did not finish it within 15 minutes for a gap of 8 frames.

.. list-table::
   :header-rows: 1

   * - band
     - link phase ``p``
     - lost markers
     - bound
   * - wide
     - 0 to 31/64
     - at most one in any 9 frames
     - 5 cycles (319 steps), back within 4 cycles 8 frames after the loss
   * - narrow
     - 0 to 6/64
     - at most one in any 65 frames
     - 4 cycles (255 steps), back within 3 cycles 64 frames after the loss

The lost marker is a real miss of the 4-cycle and 3-cycle targets. In the frame of the loss
the receiver has one fault-free code and possibly the faulty one, which it cannot tell from
two fault-free codes with a silent fourth channel. A rule that moves on one code lets the
faulty channel push it a cycle, and a rule that needs both lets the faulty channel hold it
still, so either way one lost marker can cost about a cycle. The model confirms that a
single loss is not bounded by 4.75 cycles in the wide band nor by 3.75 in the narrow one.
The narrow band recovers slowly because a two-faced channel can still make the two upper
channels overtake each other at phases up to 6/64, so the spread shrinks by as little as
one step a frame.

.. list-table::
   :header-rows: 1

   * - task
     - band
     - fourth channel
     - drift per frame
     - link phase
     - start
     - check
     - result
   * - ``wide_silent``
     - wide
     - silent
     - 27/64
     - 0 to 31/64
     - 255
     - 255 (4 cycles)
     - proved, abc pdr, 10 s
   * - ``wide_twofaced``
     - wide
     - any
     - 27/64
     - 0 to 31/64
     - 255
     - 255
     - proved, abc pdr, 15 s
   * - ``wide_lost``
     - wide
     - any, one lost marker
     - 27/64
     - 0 to 31/64
     - 255
     - 319 (5 cycles)
     - proved, abc pdr, 48 s
   * - ``wide_lost_step``
     - wide
     - any
     - 27/64
     - 0 to 31/64
     - 319
     - above 255, 8 steps less a frame
     - proved, smtbmc yices, depth 4 (one frame), 1 s
   * - ``narrow_silent``
     - narrow
     - silent
     - 27/64
     - 0 to 63/64
     - 191
     - 191 (3 cycles)
     - proved, abc pdr, 8 s
   * - ``narrow_twofaced``
     - narrow
     - any
     - 27/64
     - 0 to 6/64
     - 191
     - 191
     - proved, abc pdr, 18 s
   * - ``narrow_lost``
     - narrow
     - any, one lost marker
     - 27/64
     - 0 to 6/64
     - 191
     - 255 (4 cycles)
     - proved, abc pdr, 37 s
   * - ``narrow_lost_step``
     - narrow
     - any
     - 27/64
     - 0 to 6/64
     - 255
     - above 191, 1 step less a frame
     - proved, smtbmc yices, depth 4 (one frame), under 1 s
   * - ``narrow_twofaced_limit``
     - narrow
     - any
     - 27/64
     - 0 to 31/64
     - 0 (aligned)
     - 255
     - counterexample expected and found after 6 frames, smtbmc yices, depth 8, 1 s
   * - ``wide_silent512``
     - wide
     - silent
     - 4/64
     - 0 to 31/64
     - 255
     - 255
     - proved, abc pdr, 6 s
   * - ``wide_twofaced512``
     - wide
     - any
     - 4/64
     - 0 to 31/64
     - 255
     - 255
     - proved, abc pdr, 7 s
   * - ``narrow_silent512``
     - narrow
     - silent
     - 4/64
     - 0 to 63/64
     - 191
     - 191
     - proved, abc pdr, 5 s
   * - ``narrow_twofaced512``
     - narrow
     - any
     - 4/64
     - 0 to 47/64
     - 191
     - 191
     - proved, abc pdr, 7 s
   * - ``slack_symmetry``
     - either
     - ``ldr_frame_slack`` alone
     -
     -
     -
     -
     - proved, abc pdr, under 1 s

All proved tasks are unbounded except the two one-frame lemmas. The times were taken by
``make formal-frame`` on a shared machine, 2 min 53 s for the whole target including the
locked proofs. A drift of 27/64 cycle is more than the 0.41 cycles that 100 ppm gives over
a 4,096-cycle frame with 2 slack cycles, and 4/64 is more than the 0.05 cycles of a
512-cycle frame. ``narrow_twofaced_limit`` keeps in the flow the defect that the wide band
removes. With the narrow band, a two-faced channel and phases up to 31/64, the spread
passes 4 cycles 6 frames after aligned edges, and it fails its target if the
counterexample disappears. ``slack_symmetry`` shows for both bands that the slack does not
depend on which link carries which code, so the model may put the faulty channel on link 2
of every receiver.

Beyond these sets we measured the following by hand with the model (not in any make
target).

* The wide band without losses holds 251 steps (3.92 cycles) at phases up to 31/64 and
  fails 245, and at 512 cycles a frame it fails 3 cycles.
* The wide band at phases up to 63/64, that is with ``link_comp`` half a cycle short, fails
  5 and 6 cycles from starts within those bounds and passes 7 cycles 15 frames after
  aligned edges. We take it as unbounded there, so the wide band needs ``link_comp`` at
  the half-cycle step at or below the delay.
* The narrow band with a two-faced channel fails 3 cycles at 7/64 one frame after a start
  within 3 cycles, and at phases up to 31/64 it has no bound (6.4 cycles after 56 frames
  from aligned edges).

``make test-frame`` also runs the model in Verilator over 200,000 random frames for each
band with a silent channel, a two-faced channel, and a two-faced channel with lost markers
at the largest rate of the table above (``LostGap``, the frames from one loss to the next).

**Locked proof.** The harness ``ldr_frame_rtl_fv`` holds one ``ldr_frame`` with
``cfg.link_comp`` at ``LinkCompReset`` (34 half cycles, ``L`` = 17) and a reference of the locked rule
written from this page. The reference has its own cycle count since the last edge, its
own copy of the three held codes, and its own median and dead band. Its environment is as
follows:

* Links 0 and 1 stand for fault-free channels. While the channel runs, each delivers
  exactly one marker a frame, with the local frame number and a running state, between
  ``L - 5`` and ``L + 6`` cycles after the local edge, with either value of ``early``.
  This is any remote edge within 5 cycles, in any order and with any drift from frame to
  frame, plus the synchronizer cycle.
* The band setting is free in every cycle.
* Link 2 is free in every cycle (arrivals, kind, frame number, state, sub-frame and
  ``aligned``), which covers a two-faced channel.
* Before the channel locks, every input is free. The reference starts at the first locked
  edge from the codes the design holds at that point.

From that edge on, the proof shows the following at 512 and at 4,096 cycles a frame:

* every frame lasts exactly ``FrameCycles - 1`` cycles plus the slack the reference chose,
  and the channel never leaves the locked state;
* the slack decided at position 96 equals the reference's median rule on the held codes,
  with the band of that cycle;
* at the decision, links 0 and 1 are counted with the code twice the arrival cycle, less
  ``early`` and ``link_comp``, and link 2 is either missing or within ±16 codes;
* the channel sends its marker in every edge cycle and in no other, with state 3 or 4 and
  a frame number one more than at the last edge, and it sends slack flits exactly in the
  slack cycles.

The catch-up of the start never fires in this environment, because links 0 and 1 read
at most +12 half cycles, and an invariant states that none is pending. It is an 8-step
induction (smtbmc with yices), so it holds at any depth. Each task takes
a few seconds. A set of invariants ties the design's position, slack and measurements to the
reference and makes the properties inductive. ``ldr_frame_rtl_fv_tb`` runs the same
harness in Verilator through a join, a lock and 400 locked frames, to show that the
assumptions leave room for long runs.

**Link proof.** ``ldr_link_marker_formal`` loops one ``ldr_link`` back through a PHY
delay line, with the receive clock equal to the core clock, and drives its time base as a
locked frame clock with free payloads, slack and release requests. It shows that a marker
whose flit reaches the receiver in sync arrives exactly once, ``PhyLatency + 6`` cycles
after the sender's edge cycle, with its kind, frame number and state, and that nothing
else arrives. This is a BMC of depth 24 (abc bmc3) at 16 cycles a frame and a 2-cycle
PHY, which takes about a minute. A cover reaches a checked arrival in 19 steps, so the BMC
covers the first markers after the receiver aligns. ``make formal-link-marker`` runs
both. The proof script moves every flop to the rising edge, so the falling-edge stages count as
a third rising-edge stage and ``early`` stays low there. With the 12-cycle PHY the delay is
18 cycles in one clock domain, which is ``17 + ceil(2 (t + φ)) / 2`` for a receive clock
``φ`` of a cycle behind the sender's clock. So ``L`` = 17 (34 half cycles) and ``p`` =
``φ``.

**Assumptions of the model.** Each assumption of the skew model is either proved on the RTL
or is a property of the clocks and links stated in the specification.

.. list-table::
   :header-rows: 1

   * - skew model assumes
     - discharged by
   * - frame length ``FrameCycles - 1`` plus the slack
     - locked proof
   * - slack from the median rule of the held codes
     - locked proof, and the model holds the RTL ``ldr_frame_slack``
   * - a fault-free code is ``ceil(2 (t + p))``, or one more in the capture window
     - locked proof for code = twice the arrival cycle less ``early`` and ``link_comp``.
       The arrival time is a link assumption of the specification, whose ``L`` the link
       proof checks. The half-cycle bit is checked by the link testbench only. Nothing
       bounds ``p``.
   * - a faulty code is anything or missing
     - locked proof (missing or within ±16 codes), and ``slack_symmetry`` for the link it
       arrives on
   * - a fault-free sender sends one marker a frame at its edge, with a running state and
       the receiver's frame number
     - locked proof on the sender for the edge, state and frame count, and the link proof
       for delivery once with the fields as sent. The equal frame numbers at lock come from
       the start.
   * - drift per frame
     - clock assumption of ±100 ppm
   * - remote edges within 5 cycles (locked proof)
     - skew model, for the frame before
   * - every fault-free channel locked with its edges within the bound of its band
     - not proved, a written bound and ``make frame-start-sweep``, see `Why the start
       works`_
   * - at most one lost fault-free marker in 9 or 65 frames
     - link error rate, a property of the line

Not covered:

* No proof holds three frame clock RTL instances at once. A BMC of one instance from
  reset reaches only about 75 cycles in a minute, far from the first locked frame, so we
  did not try one with four.
* Both bands need ``LINK_COMP`` at the half-cycle step at or below the delay, and the
  narrow band with a two-faced channel needs ``p`` at most 6/64 cycle past it. In the real
  link ``p`` is the phase of the PHY's recovered clock behind the sender's clock, which
  nothing in the design measures. The half-cycle part can be programmed into ``LINK_COMP``,
  if the phase is known, but the rest cannot.
* The link proof is bounded and uses one clock, so the crossing from the recovered clock
  and the falling-edge stages are argued, not proved.
* The skew model rounds edge positions to its step and moves all channels one frame at a
  time.
* The start time is a written bound checked by simulation, not a proof. The bound closes
  at 7.1 frames when every fault-free channel is out of reset at the first start. A
  channel that starts alone with the faulty channel's help, a frame ahead of the other two,
  is covered by the sweep only, and three starts of the sweep miss 8 frames (up to 9.69).
* With a lost marker the spread exceeds the target of the band (5 cycles wide, 4 narrow)
  for up to 8 or 64 frames. The lost-marker bounds are composed by hand from three lemmas,
  and the locked proof has both fault-free links deliver in every frame, so the frame with
  the loss is checked on the RTL only through the rule it shares with a silent link 2.
* A faulty channel combined with a fault-free channel held in reset is outside the single
  fault hypothesis. A group that formed then may drop its frame and start again, within
  the time budget after the last reset release.
