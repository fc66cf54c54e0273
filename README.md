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
| `make gate-sim` | Gate-level simulation of the synthesized top: a reset from unknown state and one top-level test (outside CI) |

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
| Post-FEC errors at pre-FEC BER 4.5e-3, RTL | none in 10^8 payload bits, bit-exact | 0 post-FEC payload errors and 0 unflagged wrong words in 1.018e8 payload bits after the 32-frame warm-up, at one word a cycle, data, flags and the correction counters after the drain equal to the model, no overrun or early departure. Measured with the form of the test that reads the counters after the drain; its per-period form does not run yet (known issue) | `make test` (`post_fec_4.5e-3`) |
| Post-FEC errors at 4.5e-3, model only | none in 10^8 payload bits | 0 on each of 3 seeds of 1.0e8 bits (P = 4, VETO_PASSES = 2); 0, 5, 0 with P = 3 | `make model-ber` |
| Receive latency at one word a cycle | constant, at most 2,940 cycles | 2,553 cycles (L 2,541 + D_RX 12) for every client word, also with gapped input | `make test` (`latency_*`) |
| One word a cycle in and out | no stall | the transmit line gives a word in every ready cycle, and the receiver takes a line word every cycle (it has no backpressure) with client words at a constant latency | `make test` (`tx_full_rate`, `loop_*_full`, `latency_full`) |
| Decoders clock-gated at BER 1e-4 | at least 90% of cycles | 94.6% | `make test` (`clock_gating_1e-4`) |
| RS mode, up to 8 byte errors per codeword | all corrected | every codeword of every row over more than a multiframe with 0 to 8 byte errors corrected at the top level, errors also in overhead and parity, a 9-error codeword flagged and counted | `make test` (`rs_8_errors`, `test-rs`) |
| Coverage | 90% of lines and branches, every cover point | 93.9% of lines and 98.6% of branches merged over the unit benches and both builds; 42 of 46 cover points hit, 4 listed as known gaps | `make coverage` |
| Formal | invariants proved at small size | 12 proofs and 2 simulation runs (component decoder, reset synchronizer, client FIFO, store update queue at 16 entries, syndrome store bounded at 6 steps, window flip queue, window departure timing), each passing in a single run (the decoder, synchronizer and FIFO proofs in an earlier run, on RTL unchanged since); a whole `make formal` run of this set was not timed; the decode core's three invariants are not proved as a whole (known issue) | `make formal` |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 30 rows: 25 killed, m20 and m30 proved equivalent with eqy, m28 and m32 waived (reset values only), m34 a known survivor (a branch that no build elaborates). In the last run of the whole table the m30 proof stopped on an ABC assertion, and m30 then passed alone with the proof in its present form | `make mutants` |
| Error inserter rate | within 10% | 1.002e-3 measured at 1.007e-3 programmed | `make test` (`errins_loopback`) |
| Gate-level simulation of the synthesized top | one top-level test passes, and from unknown state every control output is known after reset | reset check on the whole netlist fails: the receive client outputs are unknown from cycle 313, after the aligner first confirms the frame (known issue); `loop_ber0_full` passes in each of seven builds that together take every unit netlist, each with the glue netlist, some unit netlists and RTL for the other units | `make gate-sim` |
| Timing at 320 MHz, whole top, slow corner | no negative slack | missed: worst slack -150 ps, total -9,127 ps, all in the flip router (`level_q` to `upd_q`); 2,745,442 cells, 417,221 registers, 462,092 µm² for the full build | `make synth` |
| Layout at 320 MHz, slow and fast corner | every net routed, no router DRC violation, no negative setup or hold slack, routed netlist proved equal to the RTL | met by `dsn_regs` (with the monitor), `dsn_err_inserter`, `dsn_bch_decoder`, `dsn_rx_aligner`, `dsn_rx_deframer`, `dsn_tx_rs_stage` and `dsn_tx_framer`, each laid out alone at the full size; the decode core (store, scheduler), window memory, arrival unit, staircase encoder and RS decoder stage not laid out | `make pnr-units`, `make equiv PNR_UNIT=NAME` |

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
| Last blocks before a line stop | `lof_half_decoded_window`: design and model agree word for word, but one word in the last blocks before the final line stop leaves with payload errors and no flag. Those blocks keep their protection although the stop leaves them fewer decode periods. This is data corruption, so the block is not fit for release. |
| Bench of the 10^8-bit run | `post_fec_4.5e-3`: the per-period comparison of the correction counters waits four frame times for the first period start, which comes a few cycles later, so the run stops before it compares anything. |
| Early-departure edge | `early_departure_edge_3841`: design and model agree word for word and in cycle, but the test expects every word to leave early at L 3,841, where the model keeps 2,390 client words on time. |
| Test sizes after the settled rule | `lock_cold_staircase` and `row_flags_gapped` (also at L 3,561): design and model agree word for word, but the checks on how many words follow the vote, or how many leave unprotected, were sized for the earlier protection rule. |
| Word in the first cycle after reset | A word arriving in the first cycle after reset never fell due in the window memory. The start flag is now set one cycle earlier and `window_departure.first_arrival` passes. On the change, the four `latency_*` tests and `reset_rx_traffic` pass with the latency unchanged at 2,553 cycles, but the whole top-level CI set has not yet been run to its end, so the line stays until it has. |
| Cover point not reached | One cover point has no hit (`dv/cover/known_gaps.txt`): a veto of a row-side flip into a frozen block, which no stimulus within the specification seems to reach. |
| Mutant m34 | m21 left the table because its line in the departure unit is gone, and m34 was drawn in its place. It changes a line of the RS decoder's bypass branch, which no build elaborates, because the top instantiates the decoder only when the RS codec is built. No test can see it, both waivers are taken and no equivalence proof has been written for it, so it stays a known survivor. |
| Formal proof of the decode core | The scheduler, the arrival unit and the window memory place flips through the frame layout, which has no small form, so the decode core does not build at the formal size and its three invariants are not proved as a whole. The departure timing is proved for L of 64, 100 and 127 and for the first word after reset at any L from 64 to 127 (unbounded, `make formal`). The store update queue is proved unbounded at 16 entries (`store_queue.target_first`); the whole store is proved only up to step 5 after reset. |
| Timing | The whole top misses 320 MHz by 150 ps in the crossing-update router, from the buffer level through the direct pick to `upd_q` (`make synth`). Alone, the scheduler misses by 604 ps and the store by 200 ps on paths from their input ports, which come from registers at the top. The proposed RTL changes are in `doc/implementation.rst`. |
| Layout | Laid out clean and proved equal to the RTL: `dsn_regs` (with the monitor), `dsn_err_inserter`, `dsn_bch_decoder`, `dsn_rx_aligner`, `dsn_rx_deframer`, `dsn_tx_rs_stage` and `dsn_tx_framer` (`make pnr-units`). The syndrome store, the scheduler, the window memory, the arrival unit, the staircase encoder and the RS decoder stage have not been laid out on this RTL. The scheduler builds only at the full size, and the store, which also builds smaller (`doc/implementation.rst`, Reduced sizes), misses timing alone on a path from its input ports at every size. No gate-level simulation of a routed netlist has been run. |
| Area | About 3.4 million cells and 408,000 registers for the full build (`make synth`), well above the plan's estimate; the syndrome store alone is about 0.8 million cells after its reduction. |
| CI time | The last full CI run before the present scheme took 3,689 s (`.ci/run`), above the half hour aimed at. CI now starts the proofs and the mutant table first, lints and elaborates both builds at once, runs every test suite at once with the top-level tests three at a time on each build, builds unit mutants without coverage through ccache after their baseline, and starts the mutants' equivalence proofs with the table. A full run of this scheme has not been timed to its end. Under a load average of about 40 on the 8-core machine, lint and elaboration took 914 s (194 s of processor time) and the m20 proof 1,933 s (1,385 s of processor time); a top-level mutant then built in 6 to 13 s and a decoder mutant in 14 to 35 s. |
| Gate-level reset | `make gate-sim`: started from unknown state, the synthesized netlist leaves reset with every control output known, but once the receive aligner confirms the looped-back frame (cycle 294) its output word, valid included, goes unknown, and from cycle 313 so do `rx_client_tvalid_o`, `rx_client_tlast_o` and `rx_client_tuser_o`. The RTL under the same testbench stays known (`make gate-reset-rtl`), and the netlist with registers started at random values passes, so the unknown comes from a register without reset in the aligner. Which register it is, and whether its value matters in the hardware or only the gates pass the unknown on, has not been found. |
| Gate-level test | `make gate-sim` runs `loop_ber0_full` (BER 0, so the decoders correct nothing) once for each part of the netlist, with RTL for the other units, because a testbench build of the whole netlist would need about 20 GB. Unit netlists meet each other only in the reset check and in the part of the smaller units. The netlist was synthesized before the last change to the scheduler's slot eviction. |
| Assertions from an unknown start | In the RTL started from unknown state (`make gate-reset-rtl`), `gate_holds_a` of `dsn_store_lane` fails in every cycle because it compares syndrome state that has no reset, and `a_cycles_count` of `dsn_perf_monitor` fails once after reset. CI starts from random values and does not see this. |
| Simulator flow | The CI set ran once in the team's simulator (`make test-top-sim`: 34 passed, 5 known issues failed as listed) on an earlier tree, before the receive tests and cover tests were added; it is not part of CI because it takes about 15 minutes. |
| Model scope | The model does not describe the overrun schedule or the error inserter, whose timing and sequence the specification leaves to the design. The interrupt registers and the overrun cause are modeled (`dv/model/dsn_irq.h`), but the number of overruns is taken from the design's counter. For `DEC_ACTIVE` the model gives only a floor, the groups that any design must decode. |
