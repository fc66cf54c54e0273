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
| `make elab` | Synthesis elaboration checks on both builds: no latch, loop, undriven or multiply driven net, and no read past the end of an array |
| `make formal` | SymbiYosys proofs (`dv/formal/README.rst` lists them) and their concurrent forms in two simulators |
| `make test` | Model self-tests and cross-checks, the decoder, RS and decode-core unit benches, and the top-level tests on both builds, with coverage counters |
| `make coverage` | Line, branch and cover-point coverage merged from the runs of `make test`, judged against 90% |
| `make mutants` | The mutant table, each row on a copy of the tree against its named tests |
| `make model-ber` | Model-only runs at and above the operating point (outside CI) |
| `make test-top-long`, `make test-top-sim` | The long set, and the CI set in the team's simulator (outside CI) |
| `make synth`, `make synth-units`, `make pnr`, `make equiv` | Synthesis of the whole top and of each unit, layout and equivalence (outside CI) |

The test command is `make test`. `.ci/run` installs what the checks need and
runs `make lint`, `make elab`, `make formal`, `make mutants`, `make test` and
`make coverage`. The vendor tools are used through `tools/`, whose README gives
their versions and steps.

The lite build leaves out the RS codec and the error inserter. It is selected
by `rtl/dsn_fec_lite.f`, which defines `DSN_LITE`.

## Features

- Transmit framer with a 256-word client FIFO, per-frame payload count and
  fill, overhead, scrambler and a line output that runs at every ready cycle.
- Staircase encoder and RS(255,239) encoder (build option), chained, each
  passing the other mode's frames through.
- Receive aligner: FAS search at all 512 bit offsets, error-tolerant in-frame
  check, OOF, LOF, multiframe lock with loss on MFAS mismatches, descrambler,
  receive mode vote. Nothing is decoded until the receive mode is known after
  a flush or a receive reset.
- Window memory of 2,560 words in 20 `fakeram7_256x256` macros with timed
  departure at arrival + L, early departure, and write-combining flip queues
  that keep staircase flips apart from RS corrections.
- Staircase decode core: syndrome store of five sets with clock-gated sets
  and queues, window scheduler with the pass order d = 2, 0, 3, 1, every veto
  of the specification, group skip, early stop, G_MAX budget, overrun cut-off,
  a registered crossing-update router, and 16 pipelined closed-form t = 3
  decoders behind clock gates.
- RS decoder (build option) with parallel syndromes, Berlekamp-Massey, Chien
  and Forney, corrections written as flips.
- Deframer with fill removal and the uncorrectable, unprotected, RS and
  frame-start flags.
- APB4 registers, interrupts, counters, per-frame corrected-bit count and
  signal degrade. Error inserter (build option) and line loopback.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Post-FEC errors at pre-FEC BER 4.5e-3, RTL | none in 10^8 payload bits, bit-exact | 0 post-FEC payload errors and 0 unflagged wrong words in 1.018e8 payload bits after the 32-frame warm-up, at one word a cycle, data and flags bit-exact with the model, no overrun or early departure; CORR_ONES and CORR_ZEROS each read one less than the model (known issue) | `make test` (`post_fec_4.5e-3`) |
| Post-FEC errors at 4.5e-3, model only | none in 10^8 payload bits | 0 on each of 3 seeds of 1.0e8 bits (P = 4, VETO_PASSES = 2); 0, 5, 0 with P = 3 | `make model-ber` |
| Receive latency at one word a cycle | constant, at most 2,940 cycles | 2,553 cycles (L 2,541 + D_RX 12) for every client word, also with gapped input | `make test` (`latency_*`) |
| One word a cycle in and out | no stall | the transmit line gives a word in every ready cycle, and the receiver takes a line word every cycle (it has no backpressure) with client words at a constant latency | `make test` (`tx_full_rate`, `loop_*_full`, `latency_full`) |
| Decoders clock-gated at BER 1e-4 | at least 90% of cycles | 94.6% | `make test` (`clock_gating_1e-4`) |
| RS mode, up to 8 byte errors per codeword | all corrected | every codeword of every row over more than a multiframe with 0 to 8 byte errors corrected at the top level, errors also in overhead and parity, a 9-error codeword flagged and counted | `make test` (`rs_8_errors`, `test-rs`) |
| Coverage | 90% of lines and branches, every cover point | 93.9% of lines and 98.6% of branches merged over the unit benches and both builds; 42 of 46 cover points hit, 4 listed as known gaps | `make coverage` |
| Formal | invariants proved at small size | 8 proofs and 2 simulation runs pass (component decoder, reset synchronizer, client FIFO, window departure timing); the decode core's three invariants are not proved as a whole (known issue) | `make formal` |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 30 rows: 26 killed, m20 proved equivalent with eqy, m28 and m32 waived (reset values only), m30 a known survivor | `make mutants` |
| Error inserter rate | within 10% | 1.002e-3 measured at 1.007e-3 programmed | `make test` (`errins_loopback`) |
| Timing at 320 MHz, whole top, slow corner | no negative slack | missed: worst slack -150 ps, total -9,127 ps, all in the flip router (`level_q` to `upd_q`); 2,745,442 cells, 417,221 registers, 462,092 µm² for the full build | `make synth` |

The per-unit synthesis figures, the paths that still miss and the layout
results are in `doc/implementation.rst`. The pass-order comparison is in
`doc/design.rst`.

## Known issues

Each line is a test that fails, a target that is missed or a feature that is
not built, with its reason. Failing top-level tests stay in `make test` and are
named in `dv/tb/known_issues.txt` with the failure texts they must show, so the
runner fails on any other failure and on a listed test that passes.

| Issue | Reason |
|---|---|
| Loss of frame with a half-decoded window | `lof_half_decoded_window`: after the flush and the relock the design corrects fewer bits than the model, flags other rows and delivers some wrong words without a flag. The cause is not found. This is data corruption, so the block is not fit for release. |
| Correction counters in the 10^8-bit run | `post_fec_4.5e-3`: data and flags are bit-exact and no payload error is left, but CORR_ONES and CORR_ZEROS each read one less than the model. |
| Cycle of an early departure | `early_departure`: every early word has the model's data and flags but leaves two cycles after the model's cycle. The specification gives no cycle for an early departure, so it has to settle which side is right. |
| Payload count after a client stop | `tx_client_stop` (full build): after the client FIFO drains and the client resumes, a frame carries N = 235 although the client was valid for the whole previous frame. |
| Word in the first cycle after reset | The formal proof `window_departure.first_arrival` shows that a word arriving in the first cycle after reset never falls due in the window memory. The aligner cannot deliver a word that early, so no top-level test shows it; the proposed fix sets the start flag one cycle earlier. |
| Cover point not reached | One cover point has no hit (`dv/cover/known_gaps.txt`): a veto of a row-side flip into a frozen block, which no stimulus within the specification seems to reach. |
| Smallest L on a gapped line | `latency_min_gapped`: at L 1,024 and two valid words in three, blocks that are complete in time but frozen at the period start are protected with row flags in the model, while the design flags all their words unprotected and counts no uncorrectable row. |
| Mutant m30 | It changes only the reset value of the transmit overhead's chain register and survives; its equivalence proof is not finished, so it stays a known survivor. Two other reset-value mutants are waived and m20 is proved equivalent with eqy. |
| Formal proof of the decode core | The scheduler, the arrival unit and the window memory place flips through the frame layout, which has no small form, so the decode core does not build at the formal size and its three invariants are not proved as a whole. The departure timing is proved for L from 64 to 127 (unbounded, `make formal`). Proofs of one store update queue, the whole store at the formal size and the window flip queue passed on earlier RTL, but their wrappers predate the store's clock gates and new queue ports and the window's staircase flip count, so they do not build now and stand in `make formal-slow`, failing. |
| Timing | The whole top misses 320 MHz by 150 ps in the crossing-update router, from the buffer level through the direct pick to `upd_q` (`make synth`). Alone, the scheduler misses by 604 ps and the store by 200 ps on paths from their input ports, which come from registers at the top. The proposed RTL changes are in `doc/implementation.rst`. |
| Layout | Only `dsn_bch_decoder`, `dsn_rx_aligner` and `dsn_rx_deframer` have been routed clean (`make pnr`). The other units have not been laid out since the decode core's timing changed, and gate-level simulation and equivalence of routed netlists have not been run. |
| Area | About 3.4 million cells and 408,000 registers for the full build (`make synth`), well above the plan's estimate; the syndrome store alone is about 0.8 million cells after its reduction. |
| CI time | CI runs the proofs and the mutant table beside the tests. A full CI run of this state was not timed to its end; the parts took about 24 minutes for the top-level tests and 23 minutes for the mutant table on a loaded machine, so CI is above the half hour aimed at. |
| Simulator flow | The CI set ran once in the team's simulator (`make test-top-sim`: 34 passed, 5 known issues failed as listed) on an earlier tree, before the receive tests and cover tests were added; it is not part of CI because it takes about 15 minutes. |
| Model scope | The model does not describe the overrun schedule, DEC_ACTIVE or the error inserter. The interrupt registers and the overrun cause are modeled (`dv/model/dsn_irq.h`), but the number of overruns is taken from the design's counter. |
