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

There is one clock, ``clk``, at 3,125 ps (320 MHz). Setup is checked with
60 ps of clock uncertainty and hold with 20 ps. After the clock tree is built
the skew between the registers of a unit is timed from the tree itself, so the
hold margin only covers the skew to a neighbour's leaves and on-chip
variation at the fast corner. With 60 ps on hold as well, every
register-to-register copy missed hold at the fast corner, where a register's
clock-to-output is about 30 ps, and layout spent most of its buffers on that.

Every data port has a maximum delay of a third of the period (1,031 ps). The
minimum delay of an output is 20 ps. An input of a unit is always driven by a
register of its neighbour on the same clock tree, so its minimum delay is that
register's shortest clock-to-output at the fast corner (30 ps, a
``DFFHQNx1`` with one load), and both input delays are counted from the clock
at one of the unit's own registers rather than at the port. Counted from the
port, an input would change a whole tree insertion delay (up to 617 ps in the
window memory) before the unit's registers see the edge, and every input would
need a chain of hold buffers as long as that. The synthesis tool takes that
register's clock as ideal, so its figures do not change. When a unit is built
alone its outputs take the same budgets as at the top, which is pessimistic
where the neighbour captures the port with a register.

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
limit, because wide register-to-register copies can miss hold at the fast
corner and the flow's own repair stops at its limit. ``layout_checks.tcl``
counts cells, signal nets without wires and the entries of the router's DRC
report, and reports worst setup and hold slack at each corner. A third,
``layout_summary.tcl``, reads those figures for one unit or many and fails on
an unrouted net, a router DRC violation, a negative slack at either corner, or
a check log or DRC report that is missing or cut short. ``make pnr`` runs it
on its unit after a finished layout.

``make equiv`` proves the routed netlist of ``PNR_UNIT`` (without fill and
tap cells) equal to its RTL, with registers free to move, and fails on any
answer other than a proof.

``make pnr-units`` takes every unit of ``PNR_UNITS`` in turn, smallest first,
through ``make pnr`` and ``make equiv``, and ``make pnr-summary`` then gives
one line per unit and fails if any unit missed. The units are the ones that
``make synth`` builds apart, with three changes. The register file
``dsn_regs`` (with the performance monitor inside it) and the error inserter
are laid out on their own, although ``make synth`` builds them as part of the
top's logic. The RS codecs are laid out in their stage wrappers
(``dsn_tx_rs_stage``, ``dsn_rx_rs_stage``), which add the delay line of the
bypassed word. The sixteen component decoders are laid out as one
``dsn_bch_decoder``.

Reduced sizes
~~~~~~~~~~~~~

The whole top is far too large for one layout, and the syndrome store (about
800,000 cells) and the scheduler (about 420,000) are the largest units. We
tried which smaller values of ``dsn_fec_pkg::dsn_cfg_t`` build, by elaborating
each large unit with the value set in the package and synthesizing the ones
that elaborated:

.. list-table::
   :header-rows: 1

   * - Configuration (block, field, t, lanes)
     - Elaborates
     - Refused
     - Store after synthesis
   * - 510, GF(2^10), 3, 16 (full)
     - every unit
     -
     - 795,424 cells, -200 ps
   * - 510, GF(2^10), 3, 4
     - store, component decoder
     - scheduler (48 flips a group, power-of-two router ports)
     - 496,197 cells, -214 ps
   * - 510, GF(2^10), 3, 8
     - store, component decoder
     - scheduler (as above)
     - not run
   * - 128, GF(2^8), 3, 4
     - store
     - scheduler (510-bit blocks), arrival and encoder (510 x 510 over
       GF(2^10)), component decoder (locator tables for GF(2^10), t = 3)
     - 167,238 cells, -10 ps
   * - 16, GF(2^5), 2, 4 (formal size)
     - store, component decoder
     - scheduler, arrival, encoder (as above)
     - 33,943 cells, -108 ps

The window memory, the arrival unit and the encoder read no field of the
struct, so they elaborate to the same unit at every size, and only the full
size exists for them. The scheduler builds at the full size only. The store
builds at every size we tried, but misses at each of them on the same path as
at the full size (``upd_i`` into a lane, see Failing paths), which is its
input budget and does not shrink with the store. The component decoder at the
formal size takes the t = 2 locator, which is not the one of the product.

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
     - 2,745,442
     - 417,221
     - 462,092
     - -150
     - -9,127
   * - Lite (``rtl/dsn_fec_lite_syn.f``), earlier RTL
     - 3,099,064
     - 369,595
     - 493,884
     - -284
     - -652,454

The full build was synthesized on the RTL of this release but for the last
change to the scheduler's slot eviction (see below). The lite build was
synthesized once, on earlier RTL whose window memory still missed by 284 ps,
and has not been run again. The counts include the sixteen component decoders, the 24 ``fakeram7_256x256``
and 11 ``fakeram7_256x32`` macros, and 18,980 cells of the top's own logic.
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
     - 421,166
     - 79,528
     - 60,616
     - -604
     - +195
     - +67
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

Layout of each unit on its own, from ``make pnr PNR_UNIT=NAME`` with
``PNR_CORES=4`` (run by ``make pnr-units``), and the proof of the routed
netlist from ``make equiv PNR_UNIT=NAME``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage reached
     - Cells after layout
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Router DRC
     - Unrouted nets
     - Equivalence
   * - ``dsn_regs``
     - routed, GDS
     - 3,405
     - +705 / +848
     - +9 / +7
     - 0
     - 0
     - proved
   * - ``dsn_err_inserter``
     - routed, GDS
     - 13,738
     - +805 / +891
     - +21 / +14
     - 0
     - 0
     - proved
   * - ``dsn_bch_decoder``
     - routed, GDS
     - 13,787
     - +1,531 / +1,913
     - +24 / +11
     - 0
     - 0
     - proved
   * - ``dsn_rx_aligner``
     - routed, GDS
     - 26,219
     - +1,122 / +1,823
     - +17 / +5
     - 0
     - 0
     - proved
   * - ``dsn_rx_deframer``
     - routed, GDS
     - 34,534
     - +914 / +1,488
     - +9 / +5
     - 0
     - 0
     - proved
   * - ``dsn_tx_rs_stage``
     - routed, GDS
     - 45,288
     - +1,439 / +1,717
     - +16 / +6
     - 0
     - 0
     - proved
   * - ``dsn_tx_framer``
     - routed, GDS
     - 89,926
     - +544 / +733
     - +15 / +14
     - 0
     - 0
     - proved

Cells after layout count standard cells with tap cells and without fill.
Every unit was laid out at the full size of the configuration. With hold
apart from setup and the inputs counted from the unit's own clock tree, hold
repair after the clock tree inserted 778 buffers in ``dsn_rx_aligner`` and 15
in ``dsn_rx_deframer``. Under the earlier constraints, with 60 ps on hold and
inputs counted from the port, timing repair had added 15,944 and 28,147
buffers to these two units, most of them for hold.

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
     - ``u_route.level_q`` to ``u_route.upd_q`` (whole top, every one of its
       failing endpoints)
     - -150
     - The router picks a group straight from its input when it is idle, and
       otherwise from the buffer head. The buffer-head multiplexer, steered
       by the level, feeds the direct-pick multiplexer and the delta lookup
       in front of ``upd_q``. Give the direct pick its own delta lookup on
       the incoming group number, so that the buffer multiplexer leaves this
       path, and compare the raw position bits (with the offset of the row
       half) beside the half compare. Two attempts were made on this unit's
       paths, so this is listed rather than changed.
   * - ``dsn_window_scheduler``
     - ``resp_i`` to ``u_route.upd_q`` (alone)
     - -604
     - The unit's 1,031 ps input budget in front of the direct pick. At the
       top ``resp_i`` comes from the output registers of the component
       decoders and the path does not fail. The change above also takes the
       ranking off this path.
   * - ``dsn_syndrome_store``
     - ``upd_i`` to ``g_lane[].u_near_queue.array_q`` (alone)
     - -200
     - The input budget in front of the two merges and the placement into
       the queue array. At the top ``upd_i`` comes from the router's output
       register and the path does not fail. To close it at the unit too,
       register the queue's bank items and write enables for one cycle and
       forward from that stage to the head read.

The window memory's path from ``u_flip_in.pending`` to the flip queues, which
missed by 284 ps, was closed by an intake register in front of each macro's
queue and a queue held as columns, and the arrival-row path of the syndrome
store by registering the routed rows.

What was not run
----------------

- ``make synth`` takes a unit's earlier netlist when its elaboration, script,
  constraints and libraries are unchanged, because the synthesis tool gives
  the same netlist for the same inputs. The full-build figures above come
  from one such run, in which every unit whose RTL had changed was
  synthesized again. The last change to the scheduler's slot eviction after a
  flush (a tag and slot compare in ``dsn_sched_period``) came after that run
  and was not synthesized.
- The lite build was not synthesized again on this RTL.
- The synthesis tool times setup and recovery only, not hold, and gives no
  layout estimate for the assembled top.
- Layout was run only for the units that can be laid out before the
  scheduler's timing fix: the registers, the error inserter, the component
  decoder, the aligner, the deframer, the framer and the two RS stages. The
  syndrome store, the scheduler, the window memory, the arrival unit and the
  staircase encoder were not laid out on this RTL and these constraints. The
  RS decoder stage (``dsn_rx_rs_stage``, 267,178 cells after synthesis) was
  started last and stopped in synthesis, before its layout began, for lack
  of time.
- The store was not laid out at a reduced size. Selecting one needs a
  configuration value in the package that the layout's file list can pick,
  which is not there yet, and the store misses its input budget at every
  size that builds (see Reduced sizes).
- No gate-level simulation of a netlist was run.
