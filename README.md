# Ladder-CCDL

Ladder-CCDL is one channel of a four-channel, Byzantine-resilient shared memory and
cross-channel data link for a quadruplex flight-control SoC. Each channel stores one
32-bit share of every 64-bit word, encoded with a shortened Reed-Solomon (4,2) code
over GF(2^8). A read exchanges shares over three point-to-point links and decodes them
at a constant latency, so one arbitrarily faulty channel is masked on the fly. A frame
clock keeps the four chips' frames within three cycles of each other.

```
        AXI4 target                                          cluster_ce_o
             |                                               cluster_rst_o
        +----v-----+  decoded words   +---------+                  ^
        | ldr_axi  |<-----------------| ldr_dec |            +-----+-----+
        +--+-------+                  +----^----+            | ldr_frame |<-- marker
   share   |  encoder                      | four shares     +-----+-----+    arrivals
   reads,  |                          +----+-------+   time base   |
   writes  v                          | ldr_xsched |<--------------+
        +----------+  local share     | schedule,  |
        | ldr_share|----------------->| delay line,|
        +----------+                  | release    |
        banked SRAM                   +--+-----^---+
        behind ldr_sram          payload |     | elastic-buffer reads
                                 +-------v-----+-------+
                                 | ldr_link x3         |  40-bit flits, CRC-8,
                                 +---+-------+-------+-+  delineation, markers
                                     |       |       |
                                    PHY     PHY     PHY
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
- Three links with CRC delineation from any bit rotation, marker and beacon flits, a
  slot-addressed elastic buffer released by a Gray-coded written count, and receive
  resets that touch only the receive side.
- Slot schedule with marker, command-phase, scrub and rebuild slots, lookahead for AR
  gating, release at D = 22 with erasure masks.
- Frame clock with the median-of-three phase detector and its dead band, threshold
  start with announcements, coarse rounds on beacons and late join.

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
synthesis at full size, and `make pnr` the whole flow at a reduced word count.
The tools are those of the machine image (Verilator 5.052, slang, Yosys 0.69 with
SymbiYosys, rumur); the galois package is needed only to regenerate the committed
vectors in `dv/tests/cases/`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| first-beat read latency | one constant, at most 32 cycles, zero variance | 31 cycles in every read, variance 0 | `test-top` |
| R beats in back-to-back 8-beat read bursts | at least 97% of cycles | 97.83% at a 4,096-cycle frame | `test-top` |
| spread of fault-free frame edges, ±100 ppm, one two-faced channel | 3 cycles | 1.93 cycles (512-cycle frames); 2.58 cycles (4,096-cycle frames, all sign combinations) | `test-top`; `test-frame` |
| initial synchronization after reset release | 8 frames | 3.93 frames at most | `test-top` |
| scrub coverage | every word within 34 million cycles | not measured, the scrubber is not built | |
| marker arrival delay of an aligned link | | 17 cycles (18 at some clock phases) | `test-link` |
| release margin at the worst frame skew | | 1 slot | `test-link` |
| one-line RTL mutants killed | 30, at most two waived | 28 killed, 2 waived as equivalent | `mutants` |
| full-size synthesis | | 127,912 cells including 256 macros, 875,841 um2 | `synth` |

A full `.ci/run` took 20 minutes on an 8-core machine.

## Known issues

- Not built yet: the source-congruent exchange and command phase (`ldr_scx`), the
  scrubber and rebuild (`ldr_scrub`), fault capture, exclusion policy and watchdog
  (`ldr_fault`) and the register file (`ldr_regs`). APB answers every access with
  PSLVERR, the streams and interrupts are idle, scrub slots carry fillers and the
  exclusion mask is fixed at zero.
- The restart flush and the restart command are not built, so a channel that joins a
  running system keeps its cluster in reset.
- The cluster start uses an interim rule in the frame clock (the first frame number
  that is a multiple of 4 after lock). The agreed start through health words and its
  watchdog are not built. A faulty channel can leave one fault-free channel's cluster
  stopped under this rule.
- Design-review cases whose tests are not written because their units are not built:
  agreed status and `irq_o` under a two-faced fault, the restart flush, schedule
  rewrites with reads in flight at the top level, rejoin with an excluded channel,
  uncorrectable words under scrub and rebuild, status after a restart, a partial write
  to a never-written word with a faulty channel, the start with one dead channel, and
  interrupts from an excluded channel (`doc/design_review.rst`).
- The codec proof task `free`, which proves the checker's own rules with every input
  free, does not finish within 20 minutes. It is kept as `make formal-codec-free`
  outside `formal`. The codec proofs cover codeword 0, with the other three tied to
  zero; the testbench covers all four.
- `formal-axi` is a bounded proof (depth 35). Its "on time" half covers bursts accepted
  in the first three slots after reset. `formal-share` is bounded at depth 12.
  `formal-frame` proves the skew bound on a frame-by-frame abstraction of the slack
  logic, not cycle by cycle. The schedule's per-frame counts are checked in simulation
  only.
- The flit format has no scrambler, so regular payloads can make a link false-lock
  while it relocks (seen once in about 20 seeds of `test-link`). A corrupted marker
  costs its link one frame. A core reset shorter than about 3 cycles is not handled
  cleanly.
- Not run: coverage, the gate-level simulation from X, `make pnr`, and static timing.
  The longest paths are expected in the frame clock's coarse jump (a 28-bit add), the
  share array's 64-entry drop check and the decoder's second stage.
- A faulty channel together with a fault-free channel held in reset can dissolve a
  synchronized group, which then restarts after the last reset release (outside the
  single-fault hypothesis).
- The top-level skew cases approximate frame skew with PHY delays, and run at
  512-cycle frames only. Narrow transfers are tested in `test-axi` but not at the top
  level.
