Implementation
==============

Daisen-FEC is synthesized for ASAP7 at the slow corner and laid out with the
stock OpenROAD flow scripts. The whole top comes to about 3.4 million
cells, 1.3 million of them in the syndrome store, so layout takes one unit
at a time from one config (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The commands of the synthesis tool, the router and the equivalence checker are
kept in ``tools/``, whose README gives their versions.

Constraints
-----------

There is one clock, ``clk``, at 3,125 ps (320 MHz), with 60 ps of
uncertainty. Every data port has a maximum delay of a third of the period
(1,031 ps) and a minimum delay of 20 ps, on inputs and outputs alike. When a
unit is built alone, its ports take the same budgets, which is pessimistic
where the neighbour drives or captures the port with a register.

There are two exceptions. ``rst_n`` is a false path, because it is asserted
asynchronously and reaches the logic only through the reset synchronizers,
whose outputs are timed. ``test_mode_i`` is a false path because it is static
in operation and only holds the clock gates open. Units laid out alone have
no ``test_mode_i``, so that exception is set only where the port exists.

Synthesis
---------

``make synth-unit-NAME`` synthesizes one unit alone from ``rtl/dsn_fec_syn.f``
with the ASAP7 RVT cells at the SS corner (NLDM), the Liberty views of
``fakeram7_256x256`` and ``fakeram7_256x32``, and ``syn/constraints.sdc``.
Where the top gives a unit other parameter values than its defaults, the unit
is built with the top's values (``OUTSTANDING = 32`` for
``dsn_window_scheduler``). ``make synth-units`` runs every unit. Each run
writes the netlist, the stages that guide the equivalence check, and a log
with cells, area, worst and total negative slack, the 300 worst endpoints,
the 30 worst paths, and the worst path from inputs, to outputs and between
registers. Everything goes to ``build/syn_flow``.

The whole top is too large for one synthesis run on our machines, so
``make synth`` builds it in parts. The top is elaborated with its hierarchy
kept, and the units are checked against that elaboration, so that a unit
netlist built with other parameters or from older RTL is never used. The
units are then taken from ``make synth-unit-NAME`` (and synthesized again
where they are missing or out of date), and the top's own logic (registers,
monitor, error inserter, reset synchronizers, the RS stage and decode core
wrappers with the decoder clock gates) is synthesized with the units as black
boxes. Last, the top's netlist and the unit netlists are linked as written,
nothing is built again, and the whole is timed with ``syn/constraints.sdc``.
That last step is what times the paths across unit borders, which a unit
alone sees only as port budgets. ``tools/README.rst`` lists the steps and
their settings.

The synthesis tool gives two slack figures. The reported slack uses ideal
clocks and wires estimated from fan-out, before any repair. The tool's own
estimate of the layout adds wires, a clock tree and port buffers. Both are
given below.

Layout
------

``make pnr`` synthesizes ``PNR_UNIT`` (``dsn_bch_decoder`` by default) and
runs the flow scripts on its netlist through floorplan, placement, clock tree,
global and detailed routing, fill and the GDS merge. Timing is analysed and
repaired at the slow corner (``WC``, 0.63 V, 100 °C) and the fast corner
(``BC``, 0.77 V, 25 °C) together. The macros have one Liberty view, which
both corners share. ``PNR_STAGE=grt`` stops after global routing, for units
whose detailed routing would not finish in the time we have.

Two scripts in ``syn/`` extend the flow with OpenROAD commands only.
``post_cts.tcl`` repairs hold again after the clock tree with a higher buffer
limit, because wide register-to-register copies miss hold at the fast corner
and the flow's own repair stops at its limit. ``layout_checks.tcl`` counts
signal nets without wires and reports worst setup and hold slack at each
corner. After a finished layout ``make pnr`` fails on an unrouted net, a
router DRC violation or a negative slack at either corner.

``make equiv`` proves the routed netlist of ``PNR_UNIT`` (without fill and
tap cells) equal to its RTL, with registers free to move, and fails on any
answer other than a proof.

Results
-------

Synthesis of the whole top at the slow corner, from ``make synth`` (the
assembled netlist timed as one design):

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (µm²)
     - Worst setup slack (ps)
     - Total negative slack (ps)
   * - Full (``rtl/dsn_fec_syn.f``)
     - 2,829,081
     - 417,221
     - 471,741
     - +136
     - 0
   * - Lite (``rtl/dsn_fec_lite_syn.f``), earlier RTL
     - 3,099,064
     - 369,595
     - 493,884
     - -284
     - -652,454

The full build was synthesized on the RTL of this release. Its worst path
runs from the aligner's ``out_frame`` register into the scheduler's row flags
(``u_flags.rows_q``). The lite build was
synthesized once, on earlier RTL whose window memory still missed by 284 ps,
and has not been run again. The counts include the sixteen component decoders, the 24 ``fakeram7_256x256``
and 11 ``fakeram7_256x32`` macros, and 18,989 cells of the top's own logic.
The slacks time data pins and outputs with the reported-slack model (ideal
clocks, wires by fan-out). Recovery at the asynchronous resets is reported
apart and left out of these figures, because the synchronized resets are
buffered only in layout, as the clock is. Before that buffering a single
reset net drives every register of a unit, so its recovery slack is
meaningless here (-62,864 ps on the receive reset). The synthesis tool gives
no layout estimate for an assembled netlist.

Synthesis of each unit alone at the slow corner, from ``make synth-units``
(each line is ``make synth-unit-NAME``). These are the netlists that the
whole-top figures above assemble:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (µm²)
     - Worst setup slack (ps)
     - Register to register (ps)
     - Layout estimate (ps)
   * - ``dsn_bch_decoder`` (one of 16)
     - 12,519
     - 628
     - 1,489
     - +1,209
     - +1,209
     - +1,240
   * - ``dsn_syndrome_store``
     - 795,424
     - 118,576
     - 120,488
     - -200
     - +508
     - +9
   * - ``dsn_window_scheduler``
     - 504,805
     - 79,528
     - 70,265
     - -109
     - +528
     - +55
   * - ``dsn_window_memory``
     - 374,828
     - 58,664
     - 109,181
     - +227
     - +464
     - +20
   * - ``dsn_rx_aligner``
     - 21,872
     - 5,833
     - 3,247
     - +1,010
     - +1,010
     - +994
   * - ``dsn_rx_deframer``
     - 29,135
     - 7,808
     - 4,427
     - +437
     - +1,672
     - +175
   * - ``dsn_tx_framer``
     - 75,792
     - 20,632
     - 22,218
     - +957
     - +1,589
     - +814
   * - ``dsn_sc_encoder``
     - 231,946
     - 39,325
     - 34,716
     - +915
     - +915
     - +528
   * - ``dsn_sc_arrival``
     - 270,785
     - 38,018
     - 39,077
     - +471
     - +471
     - +471
   * - ``dsn_rs_decoder``
     - 267,373
     - 28,384
     - 35,675
     - +879
     - +879
     - +421
   * - ``dsn_rs_encoder``
     - 37,854
     - 6,629
     - 5,821
     - +885
     - +885
     - +216

A unit alone sees each input arrive 1,031 ps after the edge, so its worst
slack is often on an input. At the top most unit inputs come straight from a
neighbour's register and arrive far earlier, which the whole-top figures
show.

The encoder read its column entry for a closing row with one 510-way
multiplexer, written as a priority chain, between the segment registers and
``target_q``. That path had 15 ps in the layout estimate. The read is now
split across that register: one entry of each group of 32 columns is taken
in the cycle where the row closes, and the group is picked in the next cycle
on the way to the parity bits. The cycle timing of the unit is unchanged, so
the transmit line is the same word for word. The worst path in the layout
estimate is now ``target_q`` to ``parity_q`` at +528 ps.

Layout, from ``make pnr PNR_UNIT=NAME``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage reached
     - Cells after layout
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Router DRC
     - Unrouted nets
   * - ``dsn_bch_decoder``
     - routed, GDS
     - 15,168
     - +1,532 / +1,846
     - +81 / +6
     - 0
     - 0
   * - ``dsn_rx_aligner``
     - routed, GDS
     - 40,072
     - +1,108 / +1,797
     - +76 / +4
     - 0
     - 0
   * - ``dsn_rx_deframer``
     - routed, GDS
     - 59,408
     - +481 / +1,309
     - +76 / +5
     - 0
     - 0
   * - ``dsn_rs_encoder``
     - global route (``PNR_STAGE=grt``)
     - 59,032
     - +1,079 (worse corner)
     - +4 (worse corner)
     - not routed
     - not routed
   * - ``dsn_window_memory``
     - clock tree, stopped
     - not counted
     - +1 (after the clock tree)
     - -126 when stopped
     - not routed
     - not routed

Cells after layout count standard cells with tap cells and without fill. At
global route the flow gives one slack over both corners, with wires from the
global router. Most of
the growth is hold buffers. In ``dsn_rx_aligner`` 15,944 of the 40,072 cells
and in ``dsn_rx_deframer`` 28,147 of the 59,408 are buffers that timing repair
inserted. A register-to-register copy of a 512-bit word misses hold at the
fast corner because the 60 ps of clock uncertainty, which the constraints
apply to hold as well, is longer than the clock-to-output delay of a register
there (about 37 ps). ``dsn_bch_decoder`` needed 1,577.

The three routed units were proved equal to their RTL by
``make equiv PNR_UNIT=NAME``.

Failing paths
-------------

Every path with negative slack in the synthesis runs above is listed here
with the change that we propose in the RTL. Slacks are the reported slack at
the slow corner, of ``make synth`` for the whole top and of
``make synth-unit-NAME`` for a unit alone.

.. list-table::
   :header-rows: 1
   :widths: 14 26 10 50

   * - Unit
     - Path
     - Slack (ps)
     - Proposed RTL change
   * - ``dsn_window_scheduler``
     - ``resp_i`` to ``u_route.buffer_q`` and ``u_route.pick_q`` (alone)
     - -109
     - The unit's 1,031 ps input budget in front of the full ranks of an
       arriving group (pairwise lane compares and a popcount of up to 47
       bits) and the write into the 32 buffer entries. At the top ``resp_i``
       comes from the output registers of the component decoders and the
       path does not fail. To close it at the unit too, keep groups unranked
       in the buffer and rank the buffer head when it is loaded, and compare
       the raw lane bits of each pair of flips for each pair of halves beside
       the half compares.
   * - ``dsn_syndrome_store``
     - ``upd_i`` to ``g_lane[].u_near_queue.array_q`` (alone)
     - -200
     - The input budget in front of the two merges and the placement into
       the queue array. At the top ``upd_i`` comes from the router's output
       register and the path does not fail. To close it at the unit too,
       register the placed items with their places and write enables, write
       the banks from that stage in the next cycle, and let the head read take
       an item from the stage until it is in the array. About 900 ps of the
       path lie in the bank choice after the placement, which this cut takes
       off and a register on the bank items would not. A trial of this cut,
       not adopted because it has not been simulated, gave -175 ps in
       ``make synth-unit-dsn_syndrome_store``. The worst path then ran from
       ``upd_i`` through the merges and the room check into the
       ``lane_ready_o`` register, and register to register fell from +508 ps to
       +241 ps through the head read, so the room check needs a cut of its
       own as well.

The router's path from ``u_route.level_q`` to ``u_route.upd_q``, which missed
by 150 ps at the top and by 604 ps from ``resp_i`` alone, was closed by a
direct pick of its own. When the router is idle, an arriving group sends its
first wave in the same cycle, and that wave now comes from the arriving group
alone: its own delta lookup, and a tally of at most four earlier flips per
lane, counted in a prefix over the 16 decoder lanes, in place of the full
ranks. The buffer head feeds only the pick register, and the pick register's
own wave is selected against the direct one at the output. The cycle timing
of the router's outputs is unchanged. An assertion in ``dsn_sched_route``
checks the tally against the full ranks in every cycle of simulation. The
whole top then meets with +136 ps, and the worst path of the scheduler alone
that is not on an input is +528 ps. The list of the scheduler's 300 worst
endpoints holds only the router's buffer and pick registers, so other input
paths of the unit alone are not seen there. In an earlier run on nearly the
same RTL (only the router's pop differed) ``u_issue.budget_q`` from
``group_nonzero_i`` missed by 134 ps and ``u_flags.rows_q`` from
``col_load_i`` by 95 ps, both input budgets of the unit alone.

The window memory's path from ``u_flip_in.pending`` to the flip queues, which
missed by 284 ps, was closed by an intake register in front of each macro's
queue and a queue held as columns, and the arrival-row path of the syndrome
store by registering the routed rows.

What was not run
----------------

- ``make synth`` takes a unit's earlier netlist when its elaboration, script,
  constraints and libraries are unchanged, because the synthesis tool gives
  the same netlist for the same inputs. The full-build figures above come
  from one such run, in which the scheduler was synthesized again and every
  other unit's netlist was taken from an earlier run whose elaboration
  matched.
- The lite build was not synthesized again on this RTL.
- The synthesis tool times setup and recovery only, not hold, and gives no
  layout estimate for the assembled top.
- Layout was run for five units. Three finished, ``dsn_rs_encoder`` was
  taken to global routing only, to try that stage, and ``dsn_window_memory``
  was stopped after 23 minutes in the clock tree step. Setup was met there
  (+1 ps at the slow corner), but the flow's hold repair stopped at its limit
  of 45,549 buffers with hold short by up to 354 ps at
  ``u_flip_in.input_flip``. The second repair had added 9,421 buffers and
  brought that to 126 ps when it was stopped. The clock reaches the
  registers of this unit up to 617 ps after the port, while an input may
  change 20 ps after the edge, so every input path needs a long chain of
  hold buffers. The other six units were not laid out. These layouts were
  made before the later RTL changes and were not repeated.
- ``make equiv`` was run on the three routed units only.
- No gate-level simulation of a netlist was run.
