# Ladder-CCDL

Ladder-CCDL is one channel of a four-channel, Byzantine-resilient shared memory and
cross-channel data link for a quadruplex flight-control SoC. Each channel stores one
32-bit share of every 64-bit word, encoded with a shortened Reed-Solomon (4,2) code
over GF(2^8). A read exchanges shares over three point-to-point links and decodes them
at a constant latency, so one arbitrarily faulty channel is masked on the fly. A frame
clock keeps the frames of the fault-free chips within four cycles of each other on links
up to 31/64 cycle past a half-cycle step of `LINK_COMP`. With the narrow dead band they
stay within three cycles on links up to 6/64 cycle past the step with a two-faced
channel, and at every phase with a silent one. A fault-free marker lost at most once in
9 frames (wide band) or 65 (narrow) raises these bounds to five and four cycles. Up to
three processing groups share the memory. A second tier in LPDDR5 is specified, and its
channel unit `ldr_t2` is built and tested on its own, but the block does not contain it
yet.

```
  AXI4 target x Groups   APB4        s_axis / m_axis, irq        cluster_ce_o
        |               |                      |                   cluster_rst_o
  +-----v----+   +------v-----+   +------------v-------------+          ^
  | ldr_axi  |   |  ldr_regs  |<--|         ldr_scx          |    +-----+-----+
  | x Groups |   | agreed     |   | records, two rounds,     |    | ldr_frame |<- markers
  +--+----^--+   | settings   |   | vote, streams, irq       |    +-----+-----+
     |    |      +------^-----+   |                          |          |
  +--v----+--+          |         |                          |          |
  | ldr_arb  |          |         |                          |          |
  +--+----^--+          |         |                          |          |
     |    | decoded     | agreed  +---^--------------+-------+          | time base
     |    | words       | status      | command      | agreed records   |
     |  +-+-------+  +--+--------+    | words        v                  |
     |  | ldr_dec |  | ldr_fault |<---+--------- health, reports,       |
     |  +----^----+  +--+--------+       commands, start, exclusion,    |
     |       |          | rebuild        restart                        |
     v       |       +--v--------+                                      |
  +----------+--+    | ldr_scrub |  scrub and rebuild reads             |
  |  ldr_share  |<---+-----------+  and write-backs                     |
  | banked SRAM |                                                       |
  +------+------+    +-------------+                                    |
         | share     | ldr_xsched  |<-----------------------------------+
         +---------->| schedule,   |
                     | release     |
                     +--+------^---+
                        |      |
                 +------v------+------+
                 | ldr_link x3        |  scrambled 40-bit flits, CRC-8,
                 +--+------+------+---+  delineation, markers
                    |      |      |
                   PHY    PHY    PHY
```

The design is specified in `doc/specification.rst`, and the ports in
`doc/interface.rst`. Each unit has a page in `doc/units/`.

## Features

- (4,2) encoder and a three-stage error-and-erasure decoder: any single bad symbol is
  corrected and its channel named; with one erasure any further error is flagged.
- Up to three processing groups (`Groups`, 1 to 3), each with its own AXI4 target and
  front end. `ldr_arb` hands out the processor slots by a registered turn, takes one
  write push a cycle round robin, and orders the writes and RMWs of different groups to
  one word by three hazard rules, so every fault-free channel queues them in one order.
  With `Groups` = 1 the ports are those of release 1.0, while the read latency has
  moved from 31 to 32 cycles.
- Reads at a constant first-beat latency of 32 cycles for every fault case and group, with
  8 reads outstanding, INCR bursts up to 16 beats, a 48-beat R buffer with credits
  reserved at acceptance, and SLVERR error bursts that cannot hang the AR channel.
  ARREADY comes from registers only: a burst is accepted when 16 credits are free,
  whatever its length, and reserves only what it needs.
- Writes with beat merging, read-modify-write through the exchange for partial
  words, per-word ordering against RMWs in flight and B in AW order.
- Banked share array (four banks) with per-bank write queues, forwarding to every
  read, the scrub and rebuild write-back drop rule, and zeroing at every core reset.
  At full size it maps to 256 fakeram7_2048x39 macros.
- Three links with CRC delineation from any bit rotation, a slot-keyed payload
  scrambler, a CRC coset that follows the slot so that a repeated or dropped flit
  becomes an erasure until the next marker, marker and beacon flits, slot counting through a lost control flit, a
  slot-addressed elastic buffer released by a Gray-coded written count, and receive
  resets that touch only the receive side.
- Slot schedule with marker, command-phase, scrub and rebuild slots, lookahead for AR
  gating, release at D = 23 with erasure masks.
- Frame clock with the median-of-three phase detector on half-cycle marker arrival
  codes (a falling-edge synchronizer beside the rising-edge one), `LINK_COMP` in half
  cycles, an agreed dead-band setting (`FRAME_BAND`: a wide band, the reset value, that
  never steps a channel past the one it read, or the narrow band for links near a
  compensation step), threshold start with announcements, coarse rounds on beacons that
  lock only after three settled rounds in a row, a one-time catch-up step for a channel
  that locked early far from the others before its cluster runs, and late join.
- Two-round source-congruent exchange of a 320-bit record per channel and frame,
  delivered at one slot in every channel: two input-stream words with keep and last,
  the interrupt requests, the command word with the command watchdog count, the health
  word, a rotating report slice and the channel's committed policy settings. Agreed streams leave through a 16-word FIFO with the
  source in TID, and agreed interrupts have an enable per source and request.
- Policy settings (watchdogs, accusation threshold and window, scrub and rebuild,
  the frame clock's dead band) as agreed data: every channel uses the bitwise majority of the settings of
  the channels that have run since the last restart or start, a late joiner's own left
  out, from the second frame edge after a write. `LINK_COMP` is the channel's own and
  survives a restart.
- Fault policy on agreed data only: syndrome and address captures naming the group of
  a failing processor read, per-channel and
  per-link error counters reported over 16 frames, commands (exclude, include,
  restart, reintegrate, clear) by majority with unanimity or a watchdog whose count a
  late joiner takes from its peers, the power-up start with its watchdog, adoption and
  late join, exclusion by two accusers, the restart with its flush and an 18-frame
  cluster reset, the rebuild decision, and agreed counts of lost scrub and rebuild
  write-backs.
- Block scrub of 64 words a frame from a pointer derived from the frame number, and
  a rebuild pass at a programmable rate under processor traffic, both writing back
  only correctable words under the drop rule.
- Second tier in LPDDR5, partly built. The specification (`doc/specification.rst`,
  section Second tier) and the port and parameter tables (`doc/interface.rst`) cover the
  whole feature, and a Murphi model checks its ordering (`make model`). The unit `ldr_t2`
  holds the controller manager port, the local issue queue, the landing buffer with
  deadlines and tags, the pending-write buffer with its lookup, snoop, fixed leave time
  and write-back drop check, the zero fill and the tier-2 event counts. `test-t2` runs four
  copies of it against LPDDR5 controller models whose timing, refresh and service order
  differ per channel. Not built yet: `ldr_t2` in `ldr_top` with the `s2_axi_*` and
  `m_axi_*` ports, the tier-2 front ends, the slot reservation in `ldr_arb`, the void
  flit in `ldr_xsched` and `ldr_link`, the tier-2 scrub and rebuild, the fill and holder
  policy in `ldr_fault` and the tier-2 registers.
- APB4 register file whose configuration commits at frame edges and whose status is
  agreed data only, with a C header (`sw/ldr_regs.h`) generated from the hand-written
  map `sw/ldr_regs.tsv` by `sw/gen_regs.py`. The version register reads 1.2, and
  `GROUPS` gives the number of processing groups.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make -j$(nproc) ci
```

It runs `lint` (Verilator `-Wall` and slang on the simulation build and on the ASAP7
macro build, plus each unit's own lint), `elab` (Yosys reads the whole design and fails
on a latch, a combinational loop, an undriven or multiply driven net, or an initial
value), `coverage` (every unit test and every top-level test at one, two and three
groups, built with Verilator line and branch coverage and the cover points of the test
plan), `formal` and `mutants`. The three-group run at 4,096-cycle frames, which gives the
throughput over all groups, is `make test-top-groups-full`, outside CI. The
plain `make test` runs the same tests without coverage and is not part of CI. Every
parallel job count follows the core count.

Outside CI: `make formal-axi-prove` (the read-path invariants by induction at the
package sizes, 4 minutes), `make formal-axi-full` (the latency property at the package
sizes, bounded, 12 minutes), `make frame-overtake-old` (the overtaking run that must exceed
4 cycles on a frame clock without the band setting, so it fails on this RTL), `make
frame-start-sweep` (the start of the frame unit over 2,000 seeds of every band, scenario
and kind of link edge, failing on any start over 8 frames), `make model` (the Murphi
protocol models, among them the write path of two processing groups and the tier-2
ordering), `make synth` (full-size synthesis at `Groups` = 3
with setup slack per clock; `LDR_GROUPS=1` for one group), `make pnr UNIT=...` (one unit
through the whole flow and the report check, for link, axi, arb, share, codec, xsched,
frame, scx, scrub, fault and regs), `make timing` (the block up to the floorplan at 2^13 words),
`make gls` (gate-level tests in Icarus, 31 minutes) and `make gls-rtl` (the four-copy
gate-level test on the RTL in Verilator, about 2 minutes). A layout of the whole block does
not fit the 24 GiB of the reference machine (the exchange's 60,594 cells took 17.8 GB, and
the gate-level netlist of the block has 242,667 cells at 2^12 words and one group), so
layout runs unit by unit, as `doc/units/layout.rst` describes.

The tools are those of the machine image (Verilator 5.052, slang, Yosys 0.69 with
SymbiYosys and eqy, OpenROAD flow scripts, Icarus Verilog, rumur); `.ci/run` installs
ccache from Debian's packages. The galois package is needed only to regenerate the
committed vectors in `dv/tests/cases/`. `lint-regs` fails if the header and the register
map no longer match each other or the register table in `doc/interface.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| first-beat read latency | one constant, at most 32 cycles, zero variance | 32 cycles in every one of 89,707 reads over the 62 one-group top-level tests and 28,923 reads over the 15 tests at two and three groups (each group on its own), variance 0 | `coverage` (top-level tests) |
| R beats in back-to-back 8-beat read bursts | at least 97% of cycles | 97.68% at a 4,096-cycle frame with one group, the most the schedule allows (4,000 processor slots); 97.68% over three groups streaming together at latency 32 (12,360 reads, commit 0e29926, before the scrubber and frame clock changes, which do not touch the processor slots) | `coverage` (`top_throughput_full`), `test-top-groups-full` |
| spread of fault-free frame edges, ±100 ppm, one two-faced channel | 3 cycles | with the wide band (reset value): 1.98 cycles (4,096-cycle frames, two-faced), 2.25 (4,096, early at one neighbour and late at another), 3.00 (4,096, silent channel, link phases 0 and 0.95 of a cycle, just within the test's 3-cycle check), 2.36 at most over the 512-cycle runs, and 1.82, 2.28 and 1.54 cycles in the overtaking tests against the band's 4-cycle bound; the 3-cycle bound is proved only for the narrow band (known issues) | `coverage` (top-level skew tests) |
| the same, frame unit alone, all sign combinations of ±100 ppm | 3 cycles | narrow band within its phase set: 2.75 cycles at most (two-faced, steered overtaking moves), 2.51 (phase 0 sweeps), 3.22 with a lost marker against its 4-cycle bound; wide band: 3.36 cycles at most against its 4-cycle bound, 3.70 with lost markers against 5 (`doc/test_plan.rst`, `doc/units/frame.rst`) | `test-frame` |
| initial synchronization after reset release | 8 frames | 3.93 frames at most in the top-level tests (earlier frame clock RTL); in the frame unit alone 20 of 24,000 runs over 8 frames, all with a two-faced channel (three starts: 8.40, 9.34 and 9.69 frames), 5.04 frames at most with a silent one, late join 1.50 frames (known issues) | `coverage` (top-level sync tests), `frame-start-sweep` |
| scrub coverage, scaled to 2^19 words and 4,096-cycle frames | every word within 34 million cycles | 33.55 million cycles (from 2^12 words at 512-cycle frames); 33.43 to 33.45 million (2^10 words) and 33.07 million (2^8 words, 1,024-cycle frames) | `coverage` (`top_scrub_cover`), `test-scrub` |
| full-size synthesis, 2^19 words, slow corner before placement, `Groups` = 3 | no negative setup slack at 480 MHz | core clock +144.3 ps (scrub write-back queue into the share write queue), receive clocks +336.7 ps, crossings +254.6 ps; 334,508 cells with 256 macros, 902,684 µm²; port-to-port paths from `rst_ni` only, 244 ps at most | `synth` |
| the same, `Groups` = 1 | no negative setup slack at 480 MHz | core clock +125.7 ps, receive clocks +257.0 ps, crossings +287.3 ps; 260,141 cells, 892,546 µm²; port-to-port paths from `rst_ni` only, 181 ps at most | `synth LDR_GROUPS=1` |
| setup and hold slack after routing, WC and BC, 480 MHz core and receive clocks | no negative slack | met by every unit laid out: link, arb, scrub and frame on their final RTL in this release, and axi, scx, fault, codec, share, xsched and regs; see the layout table | `pnr UNIT=...` |
| line and branch coverage, every unit and the block | 90% each | lines 1,234 of 1,236 (99.8%), branches 761 of 761 (100%); every unit at 99.0% or more (table below) | `coverage` |
| test-plan cover points | every point hit | all 7 hit | `coverage` |
| one-line RTL mutants | 30, at most two waived | 67 drawn over eleven units and 3 written by hand for the half-cycle marker codes and the frame clock's band (rows 90 to 92), 8 removed (3 do not build, 5 lines gone); of the 62 in the table 60 killed, 1 waived as equivalent, 1 proved equivalent by eqy | `mutants` |
| gate-level tests of the synthesized netlist (2^12 words, 512-cycle frames, one group) | one top-level test passes, every control output known after reset from X | both pass on a netlist of the final RTL (242,667 cells): four copies write and read back six bursts at latency 32 with every channel released 2,066 or 2,067 cycles after its core reset, and every control output is known from reset cycle 2 to cycle 1,219 | `gls` |
| CI run time | 120 minutes on 2 cores, about 30 on 8 | not known for this tree. A run pinned to 2 cores with taskset, from a clean clone of commit eaa267c (the final RTL and tests but for the list of known start failures) with an empty HOME, had passed lint and elab and was still in its coverage, formal and mutant steps after 80 minutes, with no failure so far (the unit tests of arb, axi, codec and fault, 27 of the 62 top-level tests of CI, the proofs it had reached and 9 of the 66 mutants), when it was stopped at the end of the working time; layouts and simulations ran on the other six cores. The other 35 top-level tests passed on that run's binaries beside it, and `test-frame` and `test-t2` passed on commit ea6f22a The earlier tree took 30.1 minutes (1,807 s) alone on 8 cores and 87.3 minutes (5,240 s) on 2 cores beside layouts (known issues) | `.ci/run` |

Layout runs (`make pnr`, stock OpenROAD flow on ASAP7, WC and BC corners, 480 MHz, two to four
threads, up to four runs side by side on a machine shared with simulation; time and memory
are the flow's own figures, and `doc/units/layout.rst` gives the commit of each run; the
link, arb, scrub and frame rows ran on commits 0e29926, 0e29926, 5cb838e and ea6f22a,
whose RTL of those units is the final one):

| unit | size | cells | area | setup WC / BC | hold WC / BC | router DRC | time, memory | make target |
|---|---|---|---|---|---|---|---|---|
| link | one link, 4,096-cycle frames | 23,916 | 3,312 µm² | +67.3 / +700.2 ps | +63.7 / +35.8 ps | 0, every net routed | 180 min, 7.8 GB | `pnr UNIT=link` |
| codec | encoder and decoder | 4,272 | 545 µm² | +45.2 / +245.3 ps | +9.5 / +19.5 ps | 0 | 12 min, 2.3 GB | `pnr UNIT=codec` |
| share | 2^13 words, 4 macros | 28,150 | 16,840 µm² | +3.8 / +238.6 ps | +73.5 / +12.5 ps | 0 | 69 min, 14.2 GB | `pnr UNIT=share` |
| xsched | 4,096-cycle frames | 5,313 | 731 µm² | +127.6 / +272.1 ps | +21.8 / +16.3 ps | 0 | 13 min, 2.2 GB | `pnr UNIT=xsched` |
| frame | 4,096-cycle frames | 8,435 | 1,012 µm² | +89.5 / +364.3 ps | +46.3 / +18.4 ps | 0 | 18 min, 3.2 GB | `pnr UNIT=frame` |
| regs | 4,096-cycle frames | 19,327 | 2,443 µm² | +164.7 / +298.1 ps | +28.5 / +40.6 ps | 0 | 57 min, 6.0 GB | `pnr UNIT=regs` |
| scrub | 4,096-cycle frames, 2^13 words | 5,144 | 667 µm² | +272.7 / +350.7 ps | +36.4 / +16.9 ps | 0 | 19 min, 2.5 GB | `pnr UNIT=scrub` |
| fault | 4,096-cycle frames | 12,361 | 1,655 µm² | +203.5 / +333.5 ps | +24.4 / +44.1 ps | 0 | 45 min, 4.3 GB | `pnr UNIT=fault` |
| arb | 3 groups | 14,000 | 1,839 µm² | +4.0 / +206.5 ps | +40.0 / +10.7 ps | 0 | 157 min, 5.7 GB | `pnr UNIT=arb` |
| axi | one group | 32,723 | 4,370 µm² | +29.2 / +241.4 ps | +42.5 / +49.0 ps | 0 | 67 min, 10.1 GB | `pnr UNIT=axi` |
| scx | 4,096-cycle frames | 60,594 | 7,293 µm² | +17.4 / +205.7 ps | +102.6 / +50.6 ps | 0 | 140 min, 17.8 GB | `pnr UNIT=scx` |

Coverage per unit (`make coverage`, Verilator line points and branches, bound checkers
and testbench code excluded, two exclusions listed in `dv/cover/exclusions.txt`):

| unit | lines | branches |
|---|---|---|
| codec | 44/44 | 24/24 |
| share | 84/84 | 47/47 |
| axi | 179/179 | 166/166 |
| arb | 71/71 | 44/44 |
| link | 117/117 | 72/72 |
| xsched | 54/54 | 30/30 |
| frame | 125/125 | 92/92 |
| scx | 105/105 | 44/44 |
| fault | 202/204 | 122/122 |
| scrub | 48/48 | 66/66 |
| regs | 196/196 | 46/46 |
| t2 (from `test-t2` with coverage on commit a3427d9, before its restart case was added) | 149/149 | 210/217 |
| top, packages, interfaces and synchronizers | 9/9 | 8/8 |

Proofs (`formal` in CI unless marked):

| proof | property | depth | make target |
|---|---|---|---|
| decoder, random mode | any single symbol error in any of the four codewords corrected and its channel named, all data and error values free | unbounded (k-induction, 5 steps) | `formal-codec` |
| decoder, erasure mode | erased symbol rebuilt, any further error flagged, never miscorrected, all four codewords, all data free | unbounded (k-induction, 5 steps) | `formal-codec` |
| exchange | agreement among fault-free channels and validity, one unconstrained channel, 4-bit payloads | unbounded | `formal-scx` |
| frame skew | edges of fault-free channels stay within the bound of the band in use, frame-by-frame model with the RTL slack logic and an independent phase per link direction in 1/64-cycle steps | unbounded (abc pdr): wide band 4 cycles at phases 0 to 31/64 with a silent or two-faced fourth channel; narrow band 3 cycles at every phase with a silent one and up to 6/64 with a two-faced one; with one lost fault-free marker 5 (wide) and 4 (narrow) cycles, composed by hand with a one-frame BMC step for losses at most once in 9 and 65 frames; a BMC run finds the narrow band's fault near half a cycle (`narrow_twofaced_limit`, expected to fail) | `formal-frame` |
| frame clock RTL | locked rule in either band (band free every cycle), held codes, marker and frame count of one channel | unbounded (8-step induction), 512 and 4,096-cycle frames | `formal-frame` |
| link marker delivery | one marker a frame, fields as sent, fixed delay | bounded, 24 steps (16-cycle frames) | `formal-link-marker` |
| read latency | every accepted read's first beat exactly `ReadLatency` slots after AR, RREADY and flush free, at a 9-beat R buffer, 4 outstanding bursts, 4-beat bursts and a 3-slot result delay (latency 5), sizes that take the same RTL paths as the package sizes; a cover reaches a full R-buffer turnover under backpressure, then a flush and a new read, at step 23 | unbounded (1-step induction); at the package sizes bounded, 36 steps (`formal-axi-full`, outside CI, 12 minutes) | `formal-axi` |
| read-path invariants | the lemmas the latency argument uses, package sizes, RREADY and flush free | unbounded (1-step induction, 4 minutes) | `formal-axi-prove` (outside CI) |
| fault policy | agreed outputs independent of local errors (two copies) | unbounded | `formal-fault` |
| processing groups | at 2 groups: one group per processor slot, grants only to requesters, the turn passes within the bound, a presented push held until taken, no push taken on another group's RMW in flight, no RMW read started on another group's presented push or RMW in flight | unbounded (abc pdr) | `formal-arb` |
| others | schedule (unbounded, 30-step induction), link receive (unbounded), share 12 steps, scrub 14 steps, registers 24 steps | as stated | `formal-xsched`, `formal-link`, `formal-share`, `formal-scrub`, `formal-regs` |

## Known issues

- The 3-cycle frame skew target is met only with the narrow dead band (`FRAME_BAND.NARROW`)
  on links within 6/64 cycle past a half-cycle step of `LINK_COMP` with a two-faced
  channel, and at every phase with a silent one, after two attempts at a rule that meets
  it at every phase. The wide band, the reset value, is proved within 4 cycles at every
  phase from 0 to 31/64, not 3 (`formal-frame`). The narrow band outside its phase set
  has no bound with a two-faced channel.
- A fault-free marker lost to a link error in the same frame as a two-faced channel's
  moves raises the proved bound to 5 cycles with the wide band (back within 4 after 8
  frames) and to 4 with the narrow one (back within 3 after 64), after two attempts at a
  rule that holds the band's bound. These bounds assume at most one lost marker in any 9
  (wide) or 65 (narrow) frames. A marker lost in every frame on the same link is not
  bounded. The release point covers 5 cycles plus a frame of drift with no slot to spare
  (`test-link`). The locked proof of the RTL assumes every fault-free marker arrives, so
  the frame of a loss is proved on the skew model only.
- The wide band needs `LINK_COMP` at the half-cycle step at or below each link's marker
  delay. With the compensation half a cycle short (a phase of 1/2 to 1 past it) the skew
  model passes 7 cycles after 15 frames. The top-level tests at such phases
  (`top_review_skew_overtake` and `_honest`, fixed oscillators) stay at 1.82 and 1.54
  cycles, where the former rule split the channels.
- The 8-frame start is missed in rare runs with a two-faced channel, after one redesign
  of the handover from coarse rounds to the locked rule (a channel locks only after three
  settled rounds in a row, and a catch-up step moves a channel that locked early and far
  from the others before its cluster runs). Over seeds 1 to 2,000 of every band,
  scenario and kind of link edge (`frame-start-sweep`, 24,000 runs at 512-cycle frames),
  three starts with a two-faced channel take longer: seed 420 (8.40 frames, wide band),
  1882 (9.34) and 1636 (9.69). One channel locks early with the faulty channel's help
  while the other two are 2 to 6 cycles away, below the catch-up threshold of 6.5
  cycles, and the gap closes at the locked rule's one cycle a frame. The threshold stays
  above the codes that the locked bounds allow, so that the step never fires between
  channels that are already locked together. `test-frame`
  runs these five cases with exact edges as known failures, and such a run stops at the
  start failure, so it does not check the spread or the cluster release that follow. The
  start time has a written bound (`doc/units/frame.rst`) only where every fault-free
  channel is out of reset at the first start (7.1 frames); otherwise it rests on the sweep.
  The late join took 1.50 frames in every run.
- The read latency is proved unbounded only at the small sizes of the proof harness
  (9-beat R buffer, 4 outstanding bursts, 4-beat bursts, 3-slot result delay), where
  bursts of 5 to 16 beats are left out. At the package sizes it is proved to 36 steps
  only, which does not span a turnover of the 48-beat R buffer (about 81 steps), and
  its induction did not close (stopped after 15 minutes with bitwuzla). The invariants
  it rests on are proved by induction at the package sizes outside CI. The concurrent
  form of the property runs in every top-level test.
- The layouts of units other than link, arb, scrub and frame did not record their
  commits, and `doc/units/layout.rst` gives the last change of each unit's RTL instead.
  Only the link, arb, scrub and frame runs used the 20 ps hold repair margin. Hold is not
  checked on the paths between the receive clocks and the core clock.
- The CI time of this tree was not measured to its end on 2 cores, nor on 8. It adds
  `test-t2` (an `-O0` build and about 5 CPU-minutes of cases) and four tier-2 mutant rows,
  each of which rebuilds that testbench, to a run that took 87.3 minutes on 2 cores, so it
  may come close to the 120-minute limit on a 2-core machine.
- The vote of the agreed settings is timed only in the full-size synthesis runs, which
  have ideal clocks and no wires.
- The gate-level tests run in Icarus on a testbench of their own, because Verilator did
  not finish elaborating four netlists. They run one short write and read sequence at
  zero delay, and the reset test's single copy never locks, so X that appears only once
  a channel locks is found by the four-copy test alone.
- The decoder proofs with two or more erasures and with double errors did not finish
  within six minutes. These cases are covered by the codec testbench.
- A data flit's CRC coset follows its slot modulo 4, so a net slip of four flits, or a
  multiple of four, is not detected. A slip erases the rest of that frame on the link,
  up to about 4,000 CRC errors at full size, and they count towards accusing the sender.
  One accuser excludes nobody, but slips on two links of one sender in one window could.
- The payload scrambler is still an additive key that depends on the slot, so a payload
  stream built to equal the key at one wrong offset could hold a false lock while a link
  relocks. Regular streams (zeros, ones, constants, counts, a walking one, alternating
  bits) never pass more than one window in a row at a wrong rotation, where presync needs
  four (`dv/link/flit_cosets.py`, run by `test-link`).
- A lost write-back delays the scrub of its word to the next pass, so the scrub bound
  can be missed under a long write storm on one bank. The agreed `WB_LOST` counts show
  it. A rebuild write-back lost after the pass's last read, while its queue drains, can
  miss the health word of the frame that decides the pass. A channel out of a core
  reset shows `WB_LOST` as zero until it has received a whole four-frame group.
- A late joiner recognises the counted command by its 8-bit sequence tag, so software
  must give every new command a new tag.
- PREADY no longer depends on PSEL and PENABLE in the response cycle. A master that
  drops PSEL before PREADY, against the APB protocol, sees PREADY although its write is
  not applied.
- The credit check asks for room for 16 beats whatever the burst, so under RREADY
  backpressure a short burst can wait where an exact check would accept it.
- A faulty channel together with a fault-free channel held in reset can dissolve a
  synchronized group, which then restarts after the last reset release (outside the
  single-fault hypothesis). While one channel is excluded or being rebuilt, a second
  fault is detected but not always masked.
- Under Verilator the PHY model loses half a cycle of any recovered-clock phase of half a
  cycle or more, because the simulator takes the right-hand side of a delayed nonblocking
  assignment when the delay ends. The top-level and link testbenches run the model with
  `ExactPhase`, which schedules such an edge from the next transmit edge. The gate-level
  testbench, which runs in Icarus, keeps the default. Top-level figures from earlier
  releases at phase 0.95 were measured at 0.45.
- The top-level skew cases approximate frame skew with PHY delays. Top-level tests run
  at 2^12 words. Verilator places no line coverage points on continuous assignments, so
  they count only through their conditional operators, and toggle coverage is not
  collected.
- A register read returns the channel's own committed setting, so software cannot read
  the agreed settings, and it must write the same settings in every channel in the same
  frame. With only two voters, one of them faulty, a disputed bit takes its reset value.
- The arbiter's proof and unit testbench drive a model of the group front end, with 2
  table entries and 2 words per group in the proof. At 2 groups the proved wait bound
  does not catch a missing turn-end flag, which only the unit testbench's exact turn
  check does. A group can win the turn and then have its RMW read held by a hazard,
  which leaves that slot empty. The front end's `rmw_fifo_q` and `word_addr_q` have no
  reset and rely on a valid bit at every use. An RMW that retires uncorrectable holds
  other groups' pushes and RMW reads to its word one cycle longer, because the arbiter's
  registered hazard does not see the retirement.
- The group tests' write model accepts every order that the precedences it can prove
  allow, so it may accept an order that the arbiter never produces. The row-11 test
  cannot confirm that the write queue was full, and no pair test meets a rebuild
  write-back (only scrub). The write-path model of two groups leaves out reads, bursts,
  B responses, the queue depth and a third group, and checks a hang as reachability.
- The second tier is not in the block yet (Features), so none of its top-level tests,
  proofs, figures or layouts exist, and the tier-2 first-beat latency, read throughput and
  scrub period in the specification are computed, not measured. The tier-2 registers are
  in the specification only, not in `sw/ldr_regs.tsv`. The report rotation moves to 32
  frames once tier 2 is in the block.
- `ldr_t2` has been simulated only in its unit testbench (`test-t2`), not synthesized or
  laid out. Its write-back drop check and the clearing of older live copies compare
  against all 24 request places within the push slot, which is the likely critical path
  at 480 MHz. The 4-place push and R-beat queues in front of its buffer RAMs have no
  proven bound, only a checker assertion and the tests. `stat.stray` is one bit, so an R
  stray and a B stray in the same cycle count once. Verilator writes about 25 MB of C++
  for the per-beat arrays of `ldr_t2_rd`, so `test-t2` builds at `-O0`.
- `test-t2` never drives a skipped scrub word, never refuses a write-back (the legal
  rates cannot), and gives a channel no requests after its own core reset. It checks
  fault events in the faulty channel as non-zero rather than as exact counts, and it
  does not check whether a cancelled read whose DRAM read was not yet sent is still sent.
- The join test changes the scrub and rebuild settings without observing their effect, and the
  `LINK_COMP` restart test uses one even half-cycle value.
