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
     - 3,419,241
     - 407,823
     - 537,697
     - -284
     - -652,454
   * - Lite (``rtl/dsn_fec_lite_syn.f``)
     - 3,099,064
     - 369,595
     - 493,884
     - -284
     - -652,454

The counts include the sixteen component decoders, the 24 ``fakeram7_256x256``
and 11 ``fakeram7_256x32`` macros, and 18,980 cells of the top's own logic.
The slacks time data pins and outputs with the reported-slack model (ideal
clocks, wires by fan-out). Recovery at the asynchronous resets is reported
apart and left out of these figures, because the synchronized resets are
buffered only in layout, as the clock is. Before that buffering a single
reset net drives every register of a unit, so its recovery slack is
meaningless here (-77,836 ps on the receive reset). The synthesis tool gives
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
     - 1,297,102
     - 117,344
     - 175,743
     - -12
     - +407
     - +14
   * - ``dsn_window_scheduler``
     - 422,137
     - 79,516
     - 60,424
     - -480
     - +214
     - +7
   * - ``dsn_window_memory``
     - 547,681
     - 50,513
     - 129,818
     - -283
     - -283
     - +10
   * - ``dsn_rx_aligner``
     - 21,844
     - 5,831
     - 3,245
     - +894
     - +894
     - +896
   * - ``dsn_rx_deframer``
     - 29,111
     - 7,808
     - 4,426
     - +509
     - +1,550
     - +438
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
     - 270,108
     - 38,018
     - 39,017
     - +744
     - +744
     - +277
   * - ``dsn_rs_decoder``
     - 266,408
     - 28,387
     - 35,646
     - +850
     - +879
     - +269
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
   * - ``dsn_window_memory``
     - ``u_flip_in.pending`` to ``g_bank[].g_half[].u_rmw.queue``
       (alone, and all 7,892 failing endpoints of the whole top)
     - -284
     - The lowest pending flip of each macro is picked in
       ``dsn_window_flip_in``, and in the same cycle ``dsn_window_rmw`` counts
       the pushes below each lane (the ``$countones`` prefix), adds that to
       ``tail`` and decodes the queue entry to write. Register the picked
       pushes (``push_i``, row and bit) at the input of ``dsn_window_rmw``
       and write the queue a cycle later, with ``room_o`` asking for room for
       one more set of pushes, so that the pick and the queue write fall in
       different cycles.
   * - ``dsn_window_scheduler``
     - ``resp_i`` to ``u_route.upd_q`` (alone)
     - -480
     - Met at the top, where ``resp_i`` comes from the output registers of the
       component decoders: the whole top has no failing endpoint in the
       scheduler. The miss is the unit's 1,031 ps input budget in front of
       the router's ranking of crossing updates. No change is needed for the
       design. To close it at the unit too, register ``resp_i`` in the veto
       stage before the ranking.
   * - ``dsn_syndrome_store``
     - ``row_syn_i`` to ``g_lane[].u_lane.state_q`` (alone)
     - -12
     - Met at the top, where ``row_syn_i`` comes from registers of
       ``dsn_sc_arrival``. The miss is the input budget in front of the lane
       routing of arrival rows. To close it at the unit too, register the
       routed rows (``row_upd``) before the lanes and delay ``complete_o`` of
       ``dsn_sc_arrival`` by the same cycle.

What was not run
----------------

- Units whose elaboration, script, constraints and libraries were the same
  as in an earlier run were not synthesized again. The synthesis tool gives
  the same netlist for the same inputs, and ``make synth`` checks the
  elaboration of every unit against the top's before it takes a netlist. So
  the figures of ``dsn_syndrome_store`` and ``dsn_window_memory`` come from
  runs made before the last changes to their files, which leave the
  elaborated design as it was, and the lite build takes every unit from the
  full build because each unit elaborates alike in both.
- The figures above predate the latest RTL changes to the syndrome store,
  the window memory, the scheduler's period logic, the receive aligner and
  deframer, the arrival unit and the RS decoder. Those seven units and the
  whole top were not synthesized again after these changes, and their
  elaborations no longer match the netlists measured here, so the next
  ``make synth`` builds them anew. The encoder, the transmit framer, the
  RS encoder and the component decoder are unchanged.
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
