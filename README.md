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
registers. `doc/design.rst` describes the units, `doc/implementation.rst` the
synthesis and layout flow, and `doc/design_review.rst` keeps the findings of
the architecture reviews. The register header is `include/dsn_fec_regs.h`.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the full and the lite build |
| `make elab` | Synthesis elaboration checks on both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs on the decoder, reset synchronizer and client FIFO, and their assertions in simulation |
| `make test` | Model self-tests and cross-checks, the decoder, RS and decode-core unit benches, and the top-level tests on both builds |
| `make model-ber` | Model-only run at the operating point (outside CI) |
| `make synth-units`, `make pnr`, `make equiv` | Synthesis, layout and equivalence, unit by unit (outside CI) |

The test command is `make test`. `.ci/run` installs what the checks need and
runs `make lint`, `make elab`, `make formal` and `make test`. The vendor
tools are used through `tools/`, whose README gives their versions and steps.

The lite build leaves out the RS codec and the error inserter. It is selected
by `rtl/dsn_fec_lite.f`, which defines `DSN_LITE`.

## Features

- Transmit framer with a 256-word client FIFO, per-frame payload count and
  fill, overhead, scrambler and a line output that runs at every ready cycle.
- Staircase encoder and RS(255,239) encoder (build option), chained, each
  passing the other mode's frames through.
- Receive aligner: FAS search at all 512 bit offsets, error-tolerant in-frame
  check, OOF, LOF, multiframe lock with loss on MFAS mismatches, descrambler,
  receive mode vote.
- Window memory of 2,560 words in 20 `fakeram7_256x256` macros with timed
  departure at arrival + L, early departure, and write-combining flip queues.
- Staircase decode core: syndrome store of five sets, window scheduler with
  the pass order d = 2, 0, 3, 1, every veto of the specification, group skip,
  early stop, G_MAX budget, overrun cut-off, and 16 pipelined closed-form
  t = 3 decoders behind clock gates.
- RS decoder (build option) with parallel syndromes, Berlekamp-Massey, Chien
  and Forney, corrections written as flips.
- Deframer with fill removal and the uncorrectable, unprotected, RS and
  frame-start flags.
- APB4 registers, interrupts, counters, per-frame corrected-bit count and
  signal degrade. Error inserter (build option) and line loopback.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Post-FEC errors at pre-FEC BER 4.5e-3, model only | none in 10^8 payload bits | 0 on each of 3 seeds of 1.008e8 bits (P = 4, VETO_PASSES = 2) | `make model-ber` |
| Post-FEC errors at 4.5e-3, RTL | none in 10^8 bits, bit-exact | bit-exact with the model and no payload error in 3.29e6 payload bits after the warm-up at one word a cycle, and in 1.9e6 at two words in three; 10^8 bits not run on the RTL | `make test` (`loop_ber4.5e-3_*`) |
| Receive latency at one word a cycle | constant, at most 2,940 cycles | 2,553 cycles (L 2,541 + D_RX 12) for every client word, also with gapped input | `make test` (`latency_*`) |
| Decoders clock-gated at BER 1e-4 | at least 90% of cycles | 94.6% | `make test` (`clock_gating_1e-4`) |
| Top-level tests | | 63 passed on the two builds, 9 known issues failed as listed | `make test` |
| RS mode, up to 8 byte errors per codeword | all corrected | all corrected in the unit bench (0 to 8 errors, every codeword); the top-level test is a known issue | `make test` (`test-rs`, `rs_8_errors`) |
| Error inserter rate | within 10% | 1.002e-3 measured at 1.007e-3 programmed | `make test` (`errins_loopback`) |
| Mutants of the decoder, RS codec and decode core | every mutant caught | 11 of 11 killed, none removed | `make mutants` |
| Formal proofs | proved or bounded with depth | 5 proofs and 2 simulation runs pass, see known issues for what is not proved | `make formal` |

Synthesis was run unit by unit at the slow corner (`make synth-units`), and
three units were laid out to routed GDS (`make pnr`); the figures and the
failing paths are in `doc/implementation.rst`.

## Known issues

Each line is a test that fails, a target that is missed or a feature that is
not built, with its reason. Failing top-level tests stay in `make test` and are
named in `dv/tb/known_issues.txt`, which reports them without failing CI.

| Issue | Reason |
|---|---|
| Post-FEC target at 4.5e-3 not shown on the RTL over 10^8 bits | The model meets it (`make model-ber`) and the RTL is bit-exact with it in the CI runs, but the 10^8-bit RTL run (`make test-top-long`) was not made. |
| RS mode at the top level | `rs_8_errors` stops on the scheduler's flip-landing assertion, because the window memory's idle flag also covers RS corrections. The RS unit bench corrects every pattern of up to 8 byte errors. |
| Unprotected flag after a flush or a line stop | `oof_lof_relock`, `mf_jump`, `reset_tx_traffic` and `latency_line_stop`: the model and the design disagree on which words carry tuser bit 1 (data are equal). The specification has to settle the line-stop case. |
| Timing | Unit synthesis (`make synth-units`) showed `dsn_window_scheduler` at -2,506 ps and `dsn_syndrome_store` at -94 ps. The router and issue paths were shortened afterwards but not re-measured. Whole-top synthesis did not finish on this machine. |
| Layout | Only `dsn_bch_decoder`, `dsn_rx_aligner` and `dsn_rx_deframer` were routed clean (`make pnr`), and `dsn_rs_encoder` reached global route. `dsn_window_memory` stopped in clock-tree synthesis on hold repair. Other units were not laid out. |
| Area | About 2.9 million cells and 333,000 registers summed over the units (`make synth-units`), well above the plan's estimate. |
| Formal | The staircase decode core does not build at the formal size, so the stored-syndrome invariant is not proved. The decoder's decoding properties are proved only at t = 2 over GF(2^5); at production size the proof was undecided after 30 minutes. The client FIFO proof is bounded at 13 steps. |
| Coverage | `make coverage-top` is written but has not been run, so there are no line or branch figures and the coverage target is not in CI. |
| Mutants | The 19 rows for units tested only at the top level have not been run. The rows of the decoder, RS codec and decode core run in CI (`make mutants`). |
| Mode switch under traffic | The three tests are in the long set only (`make test-top-long`). Only the middle-of-multiframe case was run once, with assertions off. |
| Locking onto an RS stream | After a flush the receiver decodes in staircase mode until the first vote, so an RS stream is miscorrected for up to one multiframe. |
| Gapped-rate row flags | No test checks the flags of words that leave before their block freezes at a gapped line rate. |
| Simulator flow for the top-level harness | The harness has not been built with the vendor simulator's Verilator-compatible flow. |
| Known-issue matching | The runner matches listed tests by name, so a listed test that fails for a new reason is still reported as known. |
| Model scope | The model does not describe the overrun, DEC_ACTIVE, the interrupts or the error inserter. |
