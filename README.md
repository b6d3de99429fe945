# Ladder-CCDL

Ladder-CCDL is one channel of a four-channel, Byzantine-resilient shared memory and
cross-channel data link for a quadruplex flight-control SoC. Each channel stores one
32-bit share of every 64-bit word, encoded with a shortened Reed-Solomon (4,2) code
over GF(2^8). A read exchanges shares over three point-to-point links and decodes them
at a constant latency, so one arbitrarily faulty channel is masked on the fly. A frame
clock keeps the four chips' frames within three cycles of each other.

```
              AXI4 target            APB4      streams    cluster
                  |                   |           |          |
             +----v-----+        (registers,  (command    ce, rst
             | ldr_axi  |         not built)   phase,        ^
             +--+----^--+                     not built)     |
        share   |    | decoded                          +----+------+
        requests|    | words                            | ldr_frame |<-- markers
             +--v----+--+     +-----------+            +----+------+
             | ldr_share|---->| ldr_xsched|<-- time base ----+
             +----------+     +--+-----^--+
              banked SRAM        |     | released shares
                                 |  +--+------+
                      payloads   |  | ldr_dec |
                                 v  +---------+
                  +-----------+-----------+-----------+
                  | ldr_link0 | ldr_link1 | ldr_link2 |  40-bit flits, CRC-8,
                  +-----+-----+-----+-----+-----+-----+  elastic buffers
                        |           |           |
                      PHY         PHY         PHY
```

## Features

The list below is filled in as units land.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint`, `elab`, `test`, `formal` and `mutants`. `make model` runs the Murphi
protocol models and is not part of CI.

## Measured results

## Known issues
