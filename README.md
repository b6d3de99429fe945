# Ladder-CCDL

Ladder-CCDL is one channel of a four-channel, Byzantine-resilient shared memory and
cross-channel data link for a quadruplex flight-control SoC. Each channel stores one
32-bit share of every 64-bit word, encoded with a shortened Reed-Solomon (4,2) code
over GF(2^8). A read exchanges shares over three point-to-point links and decodes them
at a constant latency, so one arbitrarily faulty channel is masked on the fly. A frame
clock keeps the four chips' frames within three cycles of each other.

```
   AXI4 target         APB4           s_axis / m_axis, irq        cluster_ce_o
        |               |                      |                   cluster_rst_o
  +-----v----+   +------v-----+   +------------v-------------+          ^
  | ldr_axi  |   |  ldr_regs  |<--|         ldr_scx          |    +-----+-----+
  +--+----^--+   +------^-----+   | records, two rounds,     |    | ldr_frame |<- markers
     |    |             |         | vote, streams, irq       |    +-----+-----+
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
- Reads at a constant first-beat latency of 31 cycles for every fault case, with
  8 reads outstanding, INCR bursts up to 16 beats, a 48-beat R buffer with credits
  reserved at acceptance, and SLVERR error bursts that cannot hang the AR channel.
- Writes with beat merging, read-modify-write through the exchange for partial
  words, per-word ordering against RMWs in flight and B in AW order.
- Banked share array (four banks) with per-bank write queues, forwarding to every
  read, the scrub and rebuild write-back drop rule, and zeroing at every core reset.
  At full size it maps to 256 fakeram7_2048x39 macros.
- Three links with CRC delineation from any bit rotation, a slot-keyed payload
  scrambler, marker and beacon flits, slot counting through a lost control flit, a
  slot-addressed elastic buffer released by a Gray-coded written count, and receive
  resets that touch only the receive side.
- Slot schedule with marker, command-phase, scrub and rebuild slots, lookahead for AR
  gating, release at D = 22 with erasure masks.
- Frame clock with the median-of-three phase detector and its dead band, threshold
  start with announcements, coarse rounds on beacons and late join.
- Two-round source-congruent exchange of a 256-bit record per channel and frame,
  delivered at one slot in every channel: two input-stream words with keep and last,
  the interrupt requests, the command word, the health word and a rotating report
  slice. Agreed streams leave through a 16-word FIFO with the source in TID, and
  agreed interrupts have an enable per source and request.
- Fault policy on agreed data only: syndrome and address captures, per-channel and
  per-link error counters reported over 16 frames, commands (exclude, include,
  restart, reintegrate, clear) by majority with unanimity or a watchdog, the power-up
  start with its watchdog, adoption and late join, exclusion by two accusers, the
  restart with its flush and an 18-frame cluster reset, and the rebuild decision.
- Block scrub of 64 words a frame from a pointer derived from the frame number, and
  a rebuild pass at a programmable rate under processor traffic, both writing back
  only correctable words under the drop rule.
- APB4 register file whose configuration commits at frame edges and whose status is
  agreed data only, with a C header (`sw/ldr_regs.h`) generated from the hand-written
  map `sw/ldr_regs.tsv` by `sw/gen_regs.py`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make -j4 ci
```

It runs `lint` (Verilator `-Wall` and slang on the simulation build and on the
ASAP7 macro build, plus each unit's own lint), `elab` (Yosys reads the whole design
and fails on a latch, a combinational loop, an undriven or multiply driven net, or an
initial value), `test`, `formal` and `mutants`. `make model` runs the Murphi
protocol models and is not part of CI. `make synth` runs the OpenROAD flow's
synthesis at full size, `make timing` the flow up to the floorplan timing report at a
reduced word count, and `make pnr` the whole flow at that word count. Software sees the
block through `sw/ldr_regs.h`, which `sw/gen_regs.py` generates from the register map
`sw/ldr_regs.tsv`; `lint-regs` fails if either no longer matches the other or the
register table in `doc/interface.rst`.
The tools are those of the machine image (Verilator 5.052, slang, Yosys 0.69 with
SymbiYosys and eqy, rumur); the galois package is needed only to regenerate the committed
vectors in `dv/tests/cases/`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| first-beat read latency | one constant, at most 32 cycles, zero variance | 31 cycles in every one of 36,918 reads over the 46 top-level tests, variance 0 | `test-top` |
| R beats in back-to-back 8-beat read bursts | at least 97% of cycles | 97.83% at a 4,096-cycle frame | `test-top` |
| spread of fault-free frame edges, ±100 ppm, one two-faced channel | 3 cycles | 1.93 cycles (512-cycle frames), 1.80 cycles (4,096-cycle frames, early at one neighbour and late at another) | `test-top` |
| the same, frame unit alone, all sign combinations of ±100 ppm | 3 cycles | 2.64 cycles (4,096-cycle frames) | `test-frame` |
| initial synchronization after reset release | 8 frames | 3.93 frames at most | `test-top` |
| scrub coverage, scaled to 2^19 words and 4,096-cycle frames | every word within 34 million cycles | 33.55 million cycles (from 2^12 words at 512-cycle frames); 33.43 million (from 2^10 words) | `test-top`; `test-scrub` |
| marker arrival delay of an aligned link | | 17 cycles (18 at some clock phases) | `test-link` |
| release margin at the worst frame skew | | 1 slot | `test-link` |
| one-line RTL mutants | 30, at most two waived | 54 drawn over ten units: 51 killed, 2 waived as equivalent, 1 proved equivalent by eqy | `mutants` |
| setup slack at 480 MHz (2,083 ps), slow corner, 2^13 words, after floorplan with ideal clocks | no negative slack | +20.2 ps worst (input ARLEN to ARREADY); core clock fmax 484.8 MHz | `timing` |
| full-size synthesis | | 228,717 cells including 256 macros, 888,972 um2 (213,076 cells at 2^13 words) | `synth`; `timing` |

A full `.ci/run` took 33 minutes on an 8-core machine.

## Known issues

- A link cannot tell a replayed or dropped flit with a good CRC from data, so a PHY
  that repeats or skips flits shifts that link's slots until the next marker. The
  decoders correct the shifted shares, but a frame of them is enough for the peers to
  accuse and exclude the sender. The PHY model does this when its delay is changed under
  traffic, so the skew tests set their delays before power-up.
- Timing is known only at the floorplan stage with ideal clocks and no wires, where
  the worst setup path (ARLEN to ARREADY, a combinational input-to-output path within
  the 20% of the period that the port budgets leave) has 20.2 ps of slack. Placement
  will very likely make it negative. A lasting fix needs a registered ARREADY, which
  changes the AR timing. Direct register outputs show up to -61 ps of hold slack
  against the 5% output hold budget, which the flow's hold repair after clock-tree
  synthesis is expected to fix. Not run: `make pnr`, timing after placement and
  routing, the gate-level simulation from X, and coverage.
- The payload scrambler is an additive key that depends on the slot, so a payload
  stream equal to the key itself would look like regular payloads again and could
  hold a false lock while a link relocks.
- `formal-frame` proves the skew bound on a frame-by-frame abstraction of the slack
  logic, and the locked rule (frame length, slack decision, held codes) by induction on
  the frame clock RTL of one channel against a free environment. No proof holds three
  RTL instances, and the marker arrival delay of 17 cycles is measured, not proved.
- Bounded proofs: `formal-axi` at depth 35 (its "on time" half covers bursts accepted
  in the first three slots after reset, and the restart flush is tied off there),
  `formal-share` at 12, `formal-scrub` at 14 with a 3-slot result latency and 2^2
  words, `formal-regs` at 24. `formal-scx` (agreement and validity of the vote at 4-bit
  payloads) and `formal-fault` (agreed state independent of local errors, at 512-cycle
  frames and 2^8 words) are unbounded. The codec proof task `free` does not finish
  within 20 minutes and is kept as `make formal-codec-free` outside `formal`; the codec
  proofs cover codeword 0 with the other three tied to zero. The schedule's per-frame
  counts are checked in simulation only.
- A late joiner adopts no running rebuild pass, and it does not adopt the command
  watchdog count, so a majority command in progress can execute later in the joiner
  than in the others. Lost scrub write-backs (queue full) are not reported.
- A faulty channel together with a fault-free channel held in reset can dissolve a
  synchronized group, which then restarts after the last reset release (outside the
  single-fault hypothesis). While one channel is excluded or being rebuilt, a second
  fault is detected but not always masked.
- The top-level skew cases approximate frame skew with PHY delays. Narrow transfers are
  tested in `test-axi` but not at the top level. Top-level tests run at 2^12 words.
- CI takes longer than the half hour aimed at.
