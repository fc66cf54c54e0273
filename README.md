# Daisen-FEC

Daisen-FEC is a line-side forward error correction and framing subsystem for a
100G-class coherent link, written in SystemVerilog. It encodes and decodes a
rate-239/255 staircase code whose components are triple-error-correcting BCH
codes, decoded iteratively over a five-block window, and has an RS(255,239)
mode. The datapaths are 512 bits wide at 320 MHz on ASAP7.

The tree holds release 1.0, whose ID register reads 0xD5EC0100 (version 1.0),
and the first of the later features, a four-lane receive line with lane
deskew. The results table below gives every target of the requirements
beside its measured figure and the make target that measured it. The targets
that are missed stand in the known-issue list with their reasons. None of
them is a wrong client word without a flag or a hang.

```
 client AXI-S --> tx framer --> staircase --> [RS enc] --> scrambler --> [error ins] --> tx line
  (tready)     FIFO, overhead    encoder                                      |  loopback
                                                                              v
 rx line --> [four-lane deskew] --> aligner --> arrival syndromes --> syndrome store <--> scheduler <--> 16 BCH decoders
  4 lanes     lane aligners, FIFOs      |                                                   |  data flips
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
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the full and the lite build, and on the decode core at the formal size (`lint-formal`) |
| `make elab` | Synthesis elaboration checks on both builds: no latch, loop, undriven or multiply driven net, and no read past the end of an array |
| `make formal` | SymbiYosys proofs (`dv/formal/README.rst` lists them) and their concurrent forms in two simulators |
| `make test` | Model self-tests and cross-checks, the decoder, RS and decode-core unit benches, the receive decode path at the formal size in both simulators (`test-rxpath`), the top-level tests on both builds with coverage counters, and a reset and short traffic run of both builds started from unknown state in the simulator with every assertion on (`test-xstart`) |
| `make coverage` | Line, branch and cover-point coverage merged from the runs of `make test`, judged against 90% |
| `make mutants` | The mutant table, each row on a copy of the tree against its named tests |
| `make model-ber` | Model-only runs at and above the operating point (outside CI) |
| `make model-ber-streams` | The model at the operating point and the register defaults over named streams, failing on any payload bit error (outside CI; `MODEL_BER_STREAMS`, `G_MAX`) |
| `make test-top-long`, `make test-top-sim` | The long set on both builds, with the random and stress tests of the CI set on further seeds (`make test-top-soak`), and the CI set in the team's simulator (outside CI) |
| `make synth`, `make synth-lite`, `make synth-units`, `make pnr`, `make equiv` | Synthesis of the whole top (full and lite build) and of each unit, layout and equivalence (outside CI) |
| `make gate-sim`, `make gate-sim-lite` | Gate-level simulation of the synthesized top (full and lite build): a reset from unknown state and one top-level test (outside CI) |

The test command is `make test`. `.ci/run` installs what the checks need,
runs `make test`, `make mutants`, `make formal`, `make lint` and `make elab`
as the steps of one job pool (`make -jN ci-steps`, with N from `CI_JOBS` or
the number of cores), and then `make coverage`. The steps start in that
order, the longest first, and within them every compile job, top-level test,
mutant row and proof takes one slot of the pool as it comes free. A core is
then idle only when no step has a job ready, and a run with a wall-clock
limit (a proof, a from-X test) has a core of its own. Each step writes `build/ci/STEP.log`,
and `build/ci/times.txt` gives its wall and processor time. With three slots,
`make -j3 ci-steps CI_STEPS="mutants formal"` ran the mutant table and the
proofs from an empty cache in 1,763 s of wall-clock time and 4,402 s of
processor time (mutants 3,386 s, formal 1,014 s), all passing, on the shared
eight-core machine at a load of about 25. Within `make test`
the suites start longest first (`TEST_PARALLEL=1`). The benches compile
through ccache, with the cache in `build/ccache`. The vendor tools are used
through `tools/`, whose README gives their versions and steps.

The lite build leaves out the RS codec and the error inserter. It is selected
by `rtl/dsn_fec_lite.f`, which defines `DSN_LITE`.

## Features

- Transmit framer with a 256-word client FIFO, per-frame payload count and
  fill, overhead, scrambler and a line output that runs at every ready cycle.
- Staircase encoder and RS(255,239) encoder (build option), chained, each
  passing the other mode's frames through.
- Four-lane receive line (set by `LANE_MODE` when the receive datapath leaves
  reset): lane marks in the overhead of rows 1 to 3 with MFAS copies, a lane
  aligner per physical lane that finds its logical lane and bit offset in any
  lane order, lane FIFOs in one `fakeram7_64x256` each for a skew of up to 64
  lane words, reassembly into frame-aligned words, and a lock that drops on a
  lane out of frame, a slip, a missing or duplicated lane, MFAS copies that
  disagree or a skew past the limit, forcing the aligner out of frame. In
  one-lane mode the deskew unit is idle and clock-gated and the path and its
  latency are those of release 1.0.
- Receive aligner: FAS search at all 512 bit offsets, error-tolerant in-frame
  check, OOF, LOF, multiframe lock with loss on MFAS mismatches, descrambler,
  receive mode vote. Nothing is decoded until the receive mode is known after
  a flush or a receive reset. A position is left after four failed staircase
  blocks or RS frames in a row, or after 1,024 frames in which no staircase
  block and no whole RS frame was decoded, and the search goes on past it.
  An image of the FAS in the payload therefore does not hold the aligner,
  except on a line that stops inside every other block. In four-lane mode
  the lane aligners leave their marks instead.
- Window memory of 2,560 words in 20 `fakeram7_256x256` macros with timed
  departure at arrival + L, early departure, and write-combining flip queues
  that keep staircase flips apart from RS corrections.
- Staircase decode core: syndrome store of five sets with clock-gated sets
  and queues, window scheduler with the pass order d = 2, 0, 3, 1, every veto
  of the specification with the last pass of a period free of the veto,
  group skip, early stop, a G_MAX budget of three passes over four sets, one
  pass fewer when fewer than four sets are live or the newest block is late,
  protection only for blocks decoded in four periods, overrun cut-off,
  a registered crossing-update router, and 16 pipelined closed-form t = 3
  decoders behind clock gates.
- RS decoder (build option) with parallel syndromes, Berlekamp-Massey, Chien
  and Forney, corrections written as flips.
- Deframer with fill removal and the uncorrectable, unprotected, RS and
  frame-start flags.
- APB4 registers, interrupts, counters, a corrected-bit count per frame time
  (in staircase mode half of each decode period's corrections) and signal
  degrade. Error inserter (build option) and line loopback.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Post-FEC errors at pre-FEC BER 4.5e-3, RTL | none in 10^8 payload bits, bit-exact | 1.018e8 payload bits after the 32-frame warm-up at one word a cycle: 0 post-FEC payload bit errors, 0 flagged words, 0 overruns, 0 early departures; 208,867 client words equal to the model in data and flags, CORR_ONES and CORR_ZEROS equal to the model in each of 440 periods, latency 2,553 cycles for every word; the last five blocks before the final line stop are flagged and counted apart | `make test` (`post_fec_4.5e-3`) |
| Post-FEC errors at 4.5e-3, model only | none in 10^8 payload bits | at the register defaults (P = 4, VETO_PASSES = 2) on 48 named streams of about 5.2e7 payload bits each after a 60-frame warm-up (2.53e9 bits): 0 errors with G_MAX 384, and 2 wrong bits in one flagged row of stream s30 with G_MAX 320 (`G_MAX=320`). On 200 streams (1.05e10 bits, `MODEL_BER_STREAMS=200`) G_MAX 384 left 6 wrong bits in three flagged rows of stream s122 and no unflagged one, which is a known issue; G_MAX 320 left 22 bits in six streams. 48 streams take about 67 s on one core at a load of 1 to 4 | `make model-ber-streams` |
| Three passes over the window in each block period | 16 decoders make at least three passes over 2,040 components | G_MAX is 384 groups of 16, three passes over the four live sets, and a period runs P - 1 = 3 passes only when fewer than four sets are live or the newest block is late. No overrun at BER 4.5e-3 with `DEC_CFG` at its reset value in the runs of `post_fec_4.5e-3`, `overrun_c_wait`, `newest_after_c_wait`, `newest_at_s65`, `newest_at_s96` and `newest_at_s98` (CI set, full build), which check `OVERRUNS`. The latest issue seen in a temporary trace of the sequencer was *s* + 446 against T_ISSUE 456, in a period after a lock before the rule of four live sets (`doc/design.rst`, Budgets) | `make test` |
| Receive latency at one word a cycle | constant, at most 2,940 cycles | 2,553 cycles (L 2,541 + D_RX 12) for every client word, also with gapped input. In four-lane mode 2,560 cycles (L + D_RX + D_DESKEW 7) from the latest lane's quarter of each word, for every word, in three lane orders at skews of up to 64 lane words and with independently gapped lanes | `make test` (`latency_*`, `lanes_latency`, `lanes_lock_orders`, `lanes_gapped`) |
| One word a cycle in and out | no stall | the transmit line gives a word in every ready cycle, and the receiver takes a line word every cycle (it has no backpressure) with client words at a constant latency | `make test` (`tx_full_rate`, `loop_*_full`, `latency_full`) |
| Decoders clock-gated at BER 1e-4 | at least 90% of cycles | 94.6% | `make test` (`clock_gating_1e-4`) |
| RS mode, up to 8 byte errors per codeword | all corrected | every codeword of every row over more than a multiframe with 0 to 8 byte errors corrected at the top level, errors also in overhead and parity, a 9-error codeword flagged and counted | `make test` (`rs_8_errors`, `test-rs`) |
| Coverage | 90% of lines and branches, every cover point | 91.3% of lines (2,228 of 2,441) and 93.8% of branches (1,244 of 1,326) merged over the unit benches and both builds in the final `.ci/run` of this tree (commit bb9b6a6, eight cores); 57 of 59 cover points hit, and the other two are listed as known gaps: `c_veto_block_row`, proved unreachable, and `c_lost_slip` of the deskew unit, argued unreachable from an assertion and a bounded proof but not proved as a whole (`dv/cover/known_gaps.txt`). The arrival unit's segment syndrome unit computes its tables in functions that run only at elaboration, and their lines and branches count as never run (`dsn_sc_seg_syndrome.sv`); they are not excluded | `make coverage` |
| Formal | invariants proved at small size | 31 proofs and 2 simulation runs of their concurrent forms, all passed in the final `.ci/run` of this tree (417 s wall, 1,093 s of processor time, eight cores shared with the other steps). The three invariants are proved link by link at the formal size against shared border checkers: the arrival unit, the store, the decoder, the result stage and the crossing-update router (at a buffer of 4 groups) unbounded, the window order bounded to step 15, the lane FIFO and lane reassembly bounded (16 and 14 steps). What is not proved is listed under Formal proof of the decode core in the known issues. `test-rxpath` runs the whole receive decode path at the formal size in both simulators with every border checker and a shadow of the window bits | `make formal`, `make test` (`test-rxpath`) |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 30 rows: 26 killed, m20 and m30 proved equivalent with eqy, m28 and m32 waived (reset values only), in the final `.ci/run` of this tree (1,257 s wall, 1,921 s of processor time). Each row names the cheapest bench and test that we saw catch it, top-level tests run at 0.75 of their CI length in the simulator, the copies share one compiler cache, and the rows take slots of the CI job pool. The deskew unit has no rows yet (known issue) | `make mutants` |
| CI time | about half an hour, and well under two hours on two cores | The final `.ci/run` of this tree (commit bb9b6a6, a clean clone with an empty HOME, `CI_JOBS` from all eight cores of an otherwise idle machine, whose load was that of the run's own eight slots, about 8) passed in 1,268 s (21 minutes) with about 8,300 s of processor time: lint and elaboration 125 s wall (220 s), proofs 417 s (1,093 s), tests 934 s (5,067 s, 101 top-level tests on the full build and 77 on the lite build), mutant table 1,257 s (1,921 s), coverage 3 s. No run on two cores was made on this tree; at this processor time two cores need at least 70 minutes. For that case `post_fec_4.5e-3` runs in CI on the full build only, and `latency_periodic`, `latency_random` and `tx_multiframe` of the full build are in its long set (`make test-top-long`). `mode_switch_start`, `mode_switch_middle` and `mode_switch_last` run in CI on the full build (the lite build has no RS mode and skips them), at 243 s, 258 s and 268 s in that run | `.ci/run` |
| Flush in mid-period | the words of every block that a flush releases flagged unprotected, and their data within the flush rule of the specification | When a flush cuts a decode period short, the design lands only part of that period's flips, while the model applies them all at the period start. The flips that have landed now stay and the rest are dropped. The words of the blocks that the flush releases are flagged unprotected, and each of their bits keeps its value at the start of the cut period unless the period flips it, in which case it may hold either value. The payload count of such a frame is free under the same rule, and `CORR_ONES` and `CORR_ZEROS` lie between the counts without and with the period's flips. The model gives the start state, the flipped bits and both counter bounds, and the testbench holds those words to the rule and every other word to the model exactly. `mf_jump_seed23`, `lof_half_decoded_window_seed41` and `reset_tx_traffic_seed41` now pass on both builds (`make test-top-long`, and `reset_tx_traffic_seed41` also in `make test`). On the lite build 71 words of `mf_jump_seed23` and 80 of `lof_half_decoded_window_seed41` are held to the rule, and 9 and 46 of them differ from the model's data within it, the words that failed before. `make tb-flush-faults` applies three deliberate checker faults to a copy of the tree (a bit outside the rule, a lost unprotected flag, a word lost after the stream is taken up again) and requires `reset_tx_traffic_seed41` to fail on each. | `make test` (`reset_tx_traffic_seed41`), `make test-top-long` (`mf_jump_seed23`, `lof_half_decoded_window_seed41`), `make tb-flush-faults` |
| Error inserter rate | within 10% | 1.002e-3 measured at 1.007e-3 programmed | `make test` (`errins_loopback`) |
| Gate-level simulation of the synthesized top | one top-level test passes, and from unknown state every control output is known after reset | on the netlists of commit 632ea35 (`make synth-lite`, 2,517,860 cells, and `make synth`, 2,839,165 cells): the reset check of each whole netlist passes, with every control output known to cycle 5,068 and 1,243 (lite) and 1,238 (full) receive client words looped back. `loop_ber1e-3_full` (BER 1e-3, so the decoders correct errors) passes in each of the six parts of the lite build and each of the seven parts of the full build, each with 6,632 client words equal to the model, 3,955 line bits flipped and no payload error between the warm-up and the last five blocks. A whole netlist does not fit in one testbench build (about 18 GB for the lite build by estimate), so the test ran in parts, with RTL in the other units. The RTL of these netlists is that of this tree, except for the arrival unit, the encoder and the window memory, which were rewritten after them to build at the formal size; the equivalence checker proves each of those three netlists equal to this tree's RTL (`doc/implementation.rst`, Netlists of the release RTL) | `make gate-reset-lite`, `make gate-sim-lite` (`make gate-test-NAME GATE_CONFIG=lite`); `make gate-reset`, `make gate-sim` (`make gate-test-NAME`) |
| Timing at 320 MHz, whole top, slow corner | no negative slack | release 1.0 RTL and constraints (this tree changed the scheduler, the arrival unit and the constraints after it, and `make synth` was not run on it, see Timing in the known issues): met on commit 632ea35, which models the aligner's `word_o` net in both units alone: +33 ps with no failing endpoint for the full build (2,839,165 cells, 418,439 registers, 472,265 µm²) and +34 ps for the lite build (2,517,860 cells, 380,214 registers, 428,416 µm²). The worst paths are the scheduler's row flags from the aligner's `word_o` (full) and a store lane's arriving-set queue from the scheduler's `upd_o` (lite). The margin is smaller than the scheduler's reported slack moves between runs. The same RTL under the constraints of commit 9a5beb8 missed by 44 ps at 255 row flags (a control run of `make synth-unit-dsn_window_scheduler` and the assembly). Alone, the scheduler misses by 63 ps on `word_i` into its row flags, where the unit sees the word at the end of its budget (known issue), and the store misses by 113 ps on `upd_i` (known issue) | `make synth`, `make synth-lite`; `make synth-unit-dsn_window_scheduler`, `make synth-unit-dsn_syndrome_store` |
| Layout at 320 MHz, slow and fast corner | every net routed, no router DRC violation, no negative setup or hold slack, routed netlist proved equal to the RTL | met by all fourteen layout units, each laid out alone with `rst_n` timed as a data input, so recovery and removal are met as well: `dsn_regs` (with the monitor), `dsn_err_inserter`, `dsn_bch_decoder`, `dsn_rx_aligner`, `dsn_rx_deframer`, `dsn_tx_rs_stage`, `dsn_tx_framer`, `dsn_rx_deskew`, `dsn_sc_encoder`, `dsn_rx_rs_stage`, `dsn_sc_arrival` and `dsn_window_memory` (480,870 cells, setup +225 / +563 ps, hold +10 / +10 ps at the slow / fast corner) at the full size. The syndrome store and the scheduler are laid out at the formal size of the specification, because at the full size (about 800,000 and 510,000 cells) they are too large for the time we have for a layout: `dsn_syndrome_store_formal` (31,225 cells, setup +350 / +666 ps, hold +18 / +12 ps) and `dsn_window_scheduler_formal` (39,789 cells, setup +712 / +861 ps, hold +20 / +6 ps, recovery +1,630 / +1,831 ps, removal +47 / +28 ps). The scheduler's wrapper is laid out on commit c55acec, after the changes to its sequencer, period unit and row flags for G_MAX, T_ISSUE, the pass rule and the four-period protection, and its routed netlist is proved equal to that RTL (layout 1:43 at a load of about 7). The register file, the aligner, the deframer and the receive RS stage are laid out on commit e220c14 after changes to their RTL, and the other nine, whose elaboration had not changed, again on e220c14 as a check, with the same figures as their earlier layouts. Each of these thirteen units elaborates on c55acec to the same text as on 323c509, and on 323c509 to the same text as on e220c14 (synthesis elaboration of each unit on both commits, compared byte for byte). Every unit has every net routed, no router DRC violation and its routed netlist proved equal, and `make pnr-summary` passed on all fourteen on the layouts of e220c14 and 323c509; on c55acec it was run for the scheduler's wrapper alone. The smallest margins are the window memory's setup of +225 ps at the slow corner, hold of +4 ps in the deframer at the fast corner (+5 to +6 ps in the aligner, deskew unit, encoder and arrival unit), and removal of +14 ps in the transmit framer at the fast corner (`doc/implementation.rst`, Reset timing in layout and Layouts of the changed units; runs at a load of 3.3 to 20) | `make pnr PNR_UNIT=NAME`, `make equiv PNR_UNIT=NAME`, `make pnr-summary` |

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
| Cover point not reached | Two cover points have no hit. The first (`dv/cover/known_gaps.txt`): a veto of a row-side flip into a frozen block. `make formal` proves that it cannot occur, at the formal and at the full size (`sched_issue.row_formal`, `sched_issue.row_full`), because the sequencer issues only sets whose own block is open. The veto stays in the RTL as a safety check with an assertion, and the list names the proofs. The second is `c_lost_slip` of the deskew unit, a drop of the lock on a slip while running. A lane aligner reports a slip only with the word that brings its lane back into frame (assertion `a_slip_at_confirm`), and the lane's loss of frame before it has already dropped a running reassembly, so the cause is never taken while running and a slipped lane shows as lane OOF or MFAS. The reassembly's other source of the cause, a read of words with different positions, is ruled out only up to the bound of its proof (14 steps). This is an argument, not a proof of the whole, and the `DESKEW_STATUS` slip bit therefore never reads 1. |
| Formal proof of the decode core | The three invariants are proved link by link at the formal size, each link against border properties that its neighbour proves (`doc/design.rst`, Invariants and how they are proved, and `dv/formal/README.rst`). Proved unbounded: the arrival unit's row states and column loads (`sc_arrival.sums_formal`), the store on the proved property of its queues (`syndrome_store.target_free`, `store_queue.target_free`), the decoder with its border to the scheduler, the result stage (`sched_veto.flips`) and the crossing-update router with free flips at a buffer of 4 groups (`sched_route.settled_4`). Not proved unbounded: the router at the core's buffer of 32 groups (undecided after 1,800 s with k-induction and after 1,500 s with abc pdr, `make formal-slow`) and the order of words through the window banks (bounded to step 15 in `make formal` and step 19 in `make formal-slow`). No proof covers the flip mapper (`dsn_sched_addr`), the store's read path into the decoders, or the scheduler's own clears, column loads, slot clears and tag slots at the store border, and the arrival proof assumes valid words at least two cycles apart, where the full size takes one a cycle in the aligner's order. These are checked only in simulation, by the receive decode path test at the formal size (`test-rxpath`), which checks invariant 1 in every settled cycle, invariant 2 at every flip group and invariant 3 at every departure in both simulators. |
| Timing | The per-port border budgets are retired, and every unit takes the common third of a cycle at its ports (`syn/constraints.sdc`). The scheduler now registers the framing fields of the aligner's word and the column event, and the arrival unit sends the column load a cycle after its completion, so the scheduler's row flags run from its own input register (`doc/design.rst`, Unit borders). Alone at full size the scheduler misses by 251 ps on `resp_i` into the router's pick and the store by 328 ps on `upd_i` into its arriving-set queue (`make synth-unit-dsn_window_scheduler`, `make synth-unit-dsn_syndrome_store`, at a load of 17 to 33). The scheduler's full-size figure is of its RTL before the latest changes to its sequencer, row flags and period logic, which were synthesized and laid out only at the formal size. Input registers on `upd_i` and on `resp_i` were each tried (best figures -27 ps for the store and -117 ps for the scheduler) and taken out again, because each adds a cycle to every drain between dependent sets and the core bench's directed overrun case then overruns in the period after the held one. The read path from the store to the decoders, the column slot, the slot clear, `own_i` and `arriving_slot_i` still carry more than a third of a cycle on one side (`doc/implementation.rst`, Border budgets). `make synth` and `make synth-lite` were not run on this tree, so the whole-top figures in the results are of the release 1.0 RTL and constraints. A unit run times `rst_n` as a data input, so recovery counts in unit synthesis and layout. The whole top takes the reset nets as ideal and has not been assembled since that change, so recovery from the reset synchronizers into the units is not timed at the top (`doc/implementation.rst`). |
| Layout | Every unit of `make pnr-units` is laid out alone with the reset timed and proved equal to its RTL, but the syndrome store and the scheduler only at the formal size, so whether they route and meet timing (recovery and removal included) at the full size is not known. A layout of the scheduler at full size was started and stopped for lack of time after global placement (33 minutes, 5.2 GB), with a worst slack of -425 ps in the placer's timing before any repair, and the store (about 800,000 cells) was not tried at full size. The window memory needed a full macro halo and 25% utilization for its global routing to converge. `make pnr-units` has not been run over its whole list in one call: the figures come from single runs of `make pnr` and `make equiv`, and `make pnr-summary` over all fourteen units passes. The layouts are of commit e220c14, and the scheduler's wrapper of commit c55acec. The other thirteen units elaborate to the same text on c55acec as when they were laid out. No gate-level simulation of a routed netlist has been run. The removal margins (as little as +14 ps at the fast corner, in the transmit framer) rest on the minimum input budget of `rst_n`, because a unit run does not model the top-level wire from each reset synchronizer. Alone at the formal size the store's wrapper misses in synthesis by 54 ps on `arriving_slot_i` (its layout meets with +350 ps), and the window memory's synthesis misses by 203 ps on `arrival_ahead_i` into its used count (its layout meets with +225 ps). |
| Area | About 2.84 million cells and 418,000 registers for the full build (`make synth`) and 2.52 million cells and 380,000 registers for the lite build (`make synth-lite`), both on commit f2c6353, well above the plan's estimate; the syndrome store alone is about 0.8 million cells and the scheduler about 0.5 million. |
| CI time | On all eight cores of an idle machine `.ci/run` took 21 minutes for commit bb9b6a6, with about 8,300 s of processor time, which needs at least 70 minutes on two cores. It was not run on two cores on this tree. The final run of commit 2efa303 took 12,681 s of processor time, and 109 minutes were measured on two cores for commit 45b1652 at 12,907 s, so the processor time varies by half between runs and the two-core margin is not known well. The top-level tests added since release 1.0 whose checks the build options do not change run in CI on one build only, most of them on the full build, and in the long set of the other. The older lite CI set still holds every test of its kind, and cutting it to the tests whose behaviour the build options change and one test of each group is not done yet. |
| Gate-level netlist of this tree | The gate-level runs are of the release 1.0 RTL: the scheduler, the arrival unit, the receive aligner, the transmit framer, the register file and the top have changed since, and no netlist of this tree was synthesized or simulated. The netlists of commit 632ea35 passed both reset checks and `loop_ber1e-3_full` in all six lite and all seven full parts. They are those of the whole-top timing run of that commit and were not synthesized again for the gate-level runs. The RTL of the glue (which now counts the flips for the monitor), the register file, the receive aligner, the scheduler, the receive RS stage and the deframer has changed since that commit, so these runs do not show this tree's netlist (`doc/implementation.rst`, Gate-level simulation). The parts run with our models of the sequential cells (`dv/gate/asap7_seq_models.v`), because with the kit's flop models the RTL decoders of the scheduler's part, on a gated clock, take the netlist scheduler's next request instead of the present one and fail; the reset checks keep the kit's models. In the RS decoder's part `loop_ber1e-3_full` runs in staircase mode, so the RS decoder corrects nothing in it. That part also passed `rs_8_errors` (`make gate-test-rsdecoder GATE_TEST=rs_8_errors`, 71,709 cycles, 63,546 words in RS mode equal to the model, codewords with up to eight byte errors corrected and the 60 words of the row with nine flagged). No test in RS mode ran in the full `misc` part, which holds the RS encoder netlist. |
| Gate-level test | `make gate-sim` and `make gate-sim-lite` run `loop_ber1e-3_full` once for each part of the netlist, with RTL for the other units, because a testbench build of the whole netlist would need about 20 GB (18 GB for the lite build). Unit netlists meet each other only in the reset check, which runs the whole netlist with the kit's cell models and checks only that control outputs are known, and in the part of the smaller units. |
| Simulator flow | The CI set of this tree was started in the team's simulator with `make test-top-sim SIM_RUN_JOBS=4` (four tests at a time at a lower priority, on a machine at a load of 30 to 40) and stopped after 94 minutes, having finished 17 of its 59 tests: 16 passed, and `one_lane_clean` stopped on the scheduler's assertion `sequence_ends_a`, as it did in Verilator on that tree. `post_fec_4.5e-3` fails in its first cycles there, because the simulator's build leaves out the queue probe, whose scope table its generated model lacks. The other 41 tests were not reached. In the two tests timed at the start (`tx_full_rate`, `tx_backpressure`) the simulator took about five times as long as the Verilator build in the last CI run, so the whole set takes hours there, and it is not part of CI. |
| Four-lane closure | The deskew unit has no rows in the mutant table yet, and it is not in a whole-top synthesis. Its lane FIFO and reassembly proofs are bounded (16 and 14 steps, `make formal`), with each lane's logical lane, start position and MFAS copy fixed for a trace, so the five-frame MFAS rules are checked only in simulation. The four-lane operating-point test `lanes_post_fec_4.5e-3` is in the long set (`make test-top-long`) and passes on both builds (run alone with seed 1). |
| Four-lane cause order | When a slipped lane is the latest lane, its fifth bad mark and its fifth wrong MFAS copy fall in the same lane word. The specification does not say which cause `DESKEW_STATUS` then shows (the design shows the MFAS cause, the model the lane OOF cause), so `lanes_slip_bit` and `lanes_slip_word` accept either. |
| Mode switch at the multiframe edge | The mode-switch tests write `TX_MODE` in the middle of a frame (word 127), so `mode_switch_last` writes about 128 words before the multiframe boundary. `mode_switch_start`, `mode_switch_middle` and `mode_switch_last` run in `make test` on the full build, and the lite build has no RS mode. No top-level test writes `TX_MODE` in the last words of the last frame of a multiframe or the first words of frame 0, which are the edges of the two-stage shadow. |
| Protection on gapped lines | A block is protected only when its set is live in four periods, so at the default L a line whose idle cycles add up to more than 12 to 17 cycles within the four periods of a block, and a newest block that completes after *s* + C_WAIT, leave the affected blocks' words flagged unprotected and without row flags. At two valid words in three no block is protected at the default L (`row_flags_gapped`), and L = 3,561 restores protection only for an even pattern, because bursts can still make a newest block complete after C_WAIT. This is the specified behaviour, not a fault, but it means that a gapped line needs its L set for its rate. In the twelve held periods of `overrun_c_wait`, `newest_after_c_wait` and `newest_at_s65`, `_s96` and `_s98` no client word without a flag differs from what the far end sent. |
| Post-FEC residue at 4.5e-3 | On 200 model streams of about 5.2e7 payload bits each (`make model-ber-streams MODEL_BER_STREAMS=200`), stream s122 keeps 6 wrong bits in three rows flagged uncorrectable at G_MAX 384, and no period of it is cut by the budget. The design gives the same client words (`operating_point_stream_s122`, long set, listed in `dv/tb/known_issues.txt`). The requirement of no post-FEC error in 10^8 payload bits counts flagged rows too, so it is met on 199 of these 200 stretches, and on every one of the 48 streams of the default target. The residue has not been traced to a stall pattern or a decoding limit. |
| Flip count timing | The top glue (`rtl/dsn_fec.sv`) counts the valid flips of each 48-flip group that the window memory takes, staircase and RS apart, for the monitor. That logic is in no unit layout, and no whole-top synthesis of this tree was run, so its timing is not known. |
| Mark image in four-lane mode | An image of a mark in one lane's payload can keep the deskew unit from locking, with the lane map or the MFAS cause. Nothing then reaches the receive aligner, so neither its failure count nor its watchdog moves, the lanes are never sent away, and the receiver stays on the image. No test shows it. |
| Leaving a position | Two statements of the specification are not exact yet. An RS frame's result is counted at most 600 cycles after the last word of its row 3, and the text does not relate that bound to the frame time into which the RS part of `FRAME_CORR` counts the frame's corrections. After an image is left the text says the true FAS is found next, which holds for one image, while several images in a frame take a round of the failure count or the watchdog each. No cover point reaches an exit by the failure count or by the watchdog, and no assertion checks the stated bounds (a block's result within 32 cycles of its freeze, an RS frame's within 600 cycles, the exit at the first word 0 after the count). The aligner's assertions check only the counts and that a due watchdog leaves. |
| Signal degrade at a mode switch or a flush | In the period of a switch between the modes `FRAME_CORR` reads about double or about zero, so with a small `SD_FRAMES` signal degrade can be raised or cleared by the switch alone. A flush sets the staircase part of `FRAME_CORR` to 0, which ends a run of degraded frame starts even under a steady BER. Neither is fixed. |
| Seams of a new lock | `seam_lanes_restarts_ber0` and `seam_lanes_restarts_1.5e-3` (long set) fail on both builds. In four-lane mode the words that the deskew unit delivers around each far-end restart at the same position agree with the model, but about 45 client words, all flagged unprotected, differ by one bit, and `CORR_ONES` and `CORR_ZEROS` read 20 to 40 above the model. Whether the design or the model is wrong there is not traced. The stall patterns of these tests were placed for an earlier flush time, so their check that protected old words depart after each flush no longer holds either (`dv/tb/known_issues.txt`). The one-lane seam tests (`seam_restarts_*`, `seam_realign_*`) pass on both builds. The model starts the search after a fifth bad FAS at bit 0 of the next line word, about 1,000 bits before the bit that the specification gives, so an exact FAS image in those bits would hold the model's search for a frame where the design's would not. No test shows it. |
| Model scope | The model does not describe the overrun schedule or the error inserter, whose timing and sequence the specification leaves to the design. The interrupt registers and the overrun cause are modeled (`dv/model/dsn_irq.h`), but the number of overruns is taken from the design's counter. For `DEC_ACTIVE` the model gives only a floor, the groups that any design must decode. |
| Row flags after two flushes | After a flush the scheduler holds the row flags of the unprotected blocks recorded since, until every word from before the flush has left (`doc/design.rst`), but it still sends an orphan at once, that is the flags of a record that a new block takes over before they were sent. When a block of a second lock takes the tag of a block recorded after the first flush, its orphan (no protection) can land while a frozen, protected block from before the first flush still departs with that tag, and the last words of that block then leave flagged unprotected. This was found by working through the timing and no test shows it. Such a block has left within T_SCHED and one block time of the first flush, while in one-lane mode a lock, a loss of it and a second lock take at least about six frame times, so it needs a line below about half a valid word a cycle before the first flush and a full one after it. A deskew drop in four-lane mode takes the aligner out of frame at once and may need less. The mend is to hold every such orphan until its own block departs, which needs a departure time for each pending orphan instead of the single orphan register. |
