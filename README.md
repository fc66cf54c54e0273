# Daisen-FEC

Daisen-FEC is a line-side forward error correction and framing subsystem for a
100G-class coherent link, written in SystemVerilog. It encodes and decodes a
rate-239/255 staircase code whose components are triple-error-correcting BCH
codes, decoded iteratively over a five-block window, and has an RS(255,239)
mode. The datapaths are 512 bits wide at 320 MHz on ASAP7.

```
 client AXI-S --> tx framer --> staircase --> [RS enc] --> scrambler --> [error ins] --> tx line
  (tready)     FIFO, overhead    encoder                                      |  loopback
                                                                              v
 rx line --> aligner --> arrival syndromes --> syndrome store <--> scheduler <--> 16 BCH decoders
                 |                                                   |  data flips
                 +--> window memory (20 SRAM macros) <---------------+<-- [RS decoder]
                              +--> deframer --> client AXI-S (valid only)
 APB4 --> registers, interrupts, performance monitor
```

`doc/interface.rst` specifies the ports, frame, code, window schedule and
registers. `doc/design.rst` describes the units, and `doc/design_review.rst`
keeps the findings of the architecture review. The register header is
`include/dsn_fec_regs.h`.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the lite build |
| `make test` | Model self-tests and cross-checks, unit benches and top-level tests |
| `make elab` | Synthesis elaboration checks (latches, loops, drivers) on both builds |

The test command is `make test`, and `.ci/run` installs what the checks need
and runs `make lint`, `make elab` and `make test`. The vendor tools are used
through `tools/`, whose README gives their versions and steps.

The lite build leaves out the RS codec and the error inserter. It is selected
by `rtl/dsn_fec_lite.f`, which defines `DSN_LITE`.

## Features

Work in progress. The list below says what runs today.

## Measured results

None recorded yet.

## Known issues

None recorded yet.
