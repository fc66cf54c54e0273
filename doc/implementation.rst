Implementation
==============

Daisen-FEC is synthesized for ASAP7 at the slow corner and laid out with the
stock OpenROAD flow scripts. The whole top comes to about 2.8 million
cells, 0.8 million of them in the syndrome store, so layout takes one unit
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

Every unit takes its reset on a port named ``rst_n``, but what arrives there
is one of the top's synchronized resets (``sys_rst_n``, ``tx_rst_n`` or
``rx_rst_n``), which the last register of a reset synchronizer releases. In a
unit run ``rst_n`` therefore takes the budgets of a data input (1,031 ps
maximum and 30 ps minimum, from the same register clock pin), and layout
times recovery and removal at every register that it resets. Only the top's
own ``rst_n`` is asserted asynchronously. It reaches the logic only through
the synchronizers, so when the design is ``dsn_fec`` it has no input delay
and is a false path. The synchronizers' outputs are timed into the registers
they reset.

The other exception is ``test_mode_i``, a false path because it is static
in operation and only holds the clock gates open. Units laid out alone have
no ``test_mode_i``, so that exception is set only where the port exists.

Border budgets
~~~~~~~~~~~~~~

Every unit takes the common budgets at every port. Until this release the
scheduler's ``resp_i``, ``word_i`` and ``col_load_i`` and the store's
``upd_i``, ``arriving_slot_i`` and ``col_slot_i`` had budgets taken from the
whole top, because the receiving unit spent about two thirds of a cycle
behind each of them (2,079 ps from ``word_i`` and 2,090 ps from
``col_load_i`` into the scheduler's row flags, 2,239 ps from ``resp_i`` into
the router, 2,234 ps from ``upd_i`` into the store queues). ``word_i`` and
the tag of ``col_load_i`` now end in an input register of the scheduler (see
Unit borders in ``design.rst``). The input registers on ``resp_i`` and
``upd_i`` that we tried are not in the tree, because each adds a cycle to
every drain and the core bench's directed overrun case then fails. The
budgets are gone on every port, and so is the zero clock latency that the
two units took for their long input paths.
The table below shows what each border takes on either side.

.. list-table::
   :header-rows: 1

   * - Border (driver to receiver)
     - Driver side
     - Receiving side (ps)
   * - Aligner ``word_o`` to scheduler ``word_i``
     - output registers
     - 92, into ``word_q``
   * - Arrival unit ``complete_o`` to scheduler ``col_load_i``
     - ``complete_o`` registers, ``complete_q`` of the decode core
     - 30, into ``col_event_q``
   * - Decoder ``resp_o`` to scheduler ``resp_i``
     - output registers
     - 2,285, through the vetoes into the router's pick
   * - Scheduler ``upd_o`` to store ``upd_i``
     - router registers
     - 2,362, through the merges into the queues
   * - Scheduler ``arriving_slot_o`` to store ``arriving_slot_i``
     - slot register
     - 1,985, into the arriving-set queues
   * - Store ``group_nonzero_o`` to scheduler ``group_nonzero_i``
     - OR of the lanes' nonzero flags
     - 2,133, the popcount into ``u_issue.budget_q``
   * - Store ``slot_busy_o`` to scheduler ``slot_busy_i``
     - 400, an OR of the queue flags
     - 844, into the sequencer
   * - Scheduler ``read_slot_o`` to store ``read_slot_i``
     - 720 after ``u_issue.order_q``
     - 710, through the read multiplexer to ``read_state_o``
   * - Store ``read_state_o`` to scheduler ``read_state_i``
     - read multiplexer
     - 23, wired through to ``req_o`` and the decoders' input registers
   * - Scheduler ``col_slot_o`` to store ``col_slot_i``
     - 1,846 after ``word_q``
     - 784, into the lanes' stale flags
   * - Scheduler ``own_o`` to store ``own_i``
     - veto registers
     - 1,509, into the lane states
   * - Scheduler ``clear_valid_o`` to store ``clear_valid_i``
     - 1,508 after ``word_q``
     - 1,491, into the lanes and the arriving rows

The receiving side is what the unit alone spends after the port, taken
from the ports section of ``make synth-unit-NAME`` on this tree as the cycle
less the setup uncertainty, the input budget and the port's worst slack
(and the output budget too for the read path, which runs through to an
output), and the driver side likewise from the output's slack. A third of
the cycle is about 1,040 ps. The responses, the crossing updates and the
arriving slot, the nonzero flags, the read path, the column slot, the own
clears and the slot clear still run through more logic than that on one
side, and their cuts are proposed under Failing paths. The store also
takes a fan-out limit of 16 (``set_max_fanout``), which has synthesis build
the buffer trees of its merge and placement nets so that the reported slack
counts them.

At the whole top the aligner drives the frame-number
bits of ``word_o`` with an INVx1 that has 44 loads in the units that take
the word (39.6 fF), and the scheduler's first gate sees a slew of 563 ps. Alone, the aligner's output
drives nothing and the scheduler's input switches at once. We therefore give
the aligner a load of 40 fF on every ``word_o`` bit and the scheduler a
transition of 563 ps on every ``word_i`` bit (``set_load`` and
``set_input_transition``). Both only tighten the units. With the input
register, the word now reaches a register in the scheduler directly, so
the slew costs only that one gate.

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
the 30 worst paths, the worst path from inputs, to outputs and between
registers, and the worst path of each port bus (the ports section, from which
the border budgets below are taken). Everything goes to ``build/syn_flow``.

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
their settings. ``make synth-lite`` does the same for the lite build in
``build/syn_lite`` and takes every unit whose elaboration matches from the
full build's folder, so it is run after ``make synth``.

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
report, and reports worst setup and hold slack at each corner. On lines of
their own it gives the worst and total recovery and removal slack at each
corner, over the paths that end at the registers' asynchronous pins, with
the number of pins that are timed. The flops of ASAP7 have both a set and a
reset pin, and the one that a flop does not use is held by a tie cell and
has no check. Every other asynchronous pin must be timed, and the script
prints how many are not. It also prints the timer's switch for
these checks (``sta_recovery_removal_checks_enabled``, on by default) and
flags a recovery or removal slack below the corner's worst slack, which
would mean that the setup and hold figures leave them out. A third,
``layout_summary.tcl``, reads those figures for one unit or many and fails on
an unrouted net, a router DRC violation, a negative setup, hold, recovery or
removal slack at either corner, a slack that is missing or not a number,
an asynchronous pin that is not timed and not tied, the switch off, or a
check log or DRC report
that is missing or cut short. ``make pnr`` runs it on its unit after a
finished layout.

Synthesis builds no reset tree. ``rst_n`` drives the reset pins directly,
or through one buffer at the port in the window memory. In layout the
flow's own repair steps (the port buffers, the repair of slew and
capacitance, and timing repair) build the tree of ``rst_n`` as they do for
any large net, so no setting of ``syn/config.mk`` is specific to the reset
(see Reset timing in layout).

``make equiv`` proves the routed netlist of ``PNR_UNIT`` (without fill and
tap cells) equal to its RTL, with registers free to move, and fails on any
answer other than a proof.

``make pnr-units`` takes every unit of ``PNR_UNITS`` in turn, smallest first,
through ``make pnr`` and ``make equiv``, and ``make pnr-summary`` then gives
one line per unit and fails if any unit missed. The units are the ones that
``make synth`` builds apart, with four changes. The register file
``dsn_regs`` (with the performance monitor inside it) and the error inserter
are laid out on their own, although ``make synth`` builds them as part of the
top's logic. The RS codecs are laid out in their stage wrappers
(``dsn_tx_rs_stage``, ``dsn_rx_rs_stage``), which add the delay line of the
bypassed word. The sixteen component decoders are laid out as one
``dsn_bch_decoder``. The syndrome store and the scheduler are laid out at
the formal size, as described below.

Reduced sizes
~~~~~~~~~~~~~

The whole top is far too large for one layout, and the syndrome store (about
800,000 cells) and the scheduler (about 510,000) are the largest units. At
the full size neither fits in the time we have for a layout run: the
scheduler's layout was stopped after 39 minutes at the start of the resizing
after global placement, which alone took 33 minutes and 5.2 GB (see What was
not run), and the store is half as large again. Alone at the full size the
store misses by 129 ps after its update input register and the scheduler by
251 ps on ``resp_i`` in the reported slack (see Results). These two units are
therefore laid out at the formal size of the specification
(``DSN_CFG_FORMAL``: 16 x 16 blocks, GF(2^5), t = 2, four lanes), the size
that the specification already defines for the proofs of the decode core.

Each unit is laid out through a wrapper in ``syn/formal``
(``dsn_syndrome_store_formal``, ``dsn_window_scheduler_formal``). The wrapper
holds one instance of the unit with the parameters that
``dsn_sc_decode_core`` gives it at that size, and its ports have the unit's
names and the types of that size (``rtl/dsn_formal_pkg.sv``, which the
formal wrappers of ``dv/formal`` share). It adds no
logic. Because the port names are kept, the constraints of
``syn/constraints.sdc`` apply to the wrappers as they stand. The layouts of
the two wrappers under Reset timing in layout, and the scheduler's under
Layouts of the changed units, are of the RTL with registered borders, under
the common budgets and with the reset timed. The older ones in
the first results table were made under the full-size border budgets, now
retired. Synthesis and the reference of
``make equiv`` read the wrappers from ``syn/formal/dsn_units_formal.f``, and
``make synth`` still builds both units at the full size.

Before the scheduler took its sizes from the configuration, we tried which
smaller values of ``dsn_fec_pkg::dsn_cfg_t`` build, by elaborating each large
unit with the value set in the package and synthesizing the ones that
elaborated:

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
size exists for them. In those runs the store missed at every size on the
same path as at the full size (``upd_i`` into a lane, see Failing paths),
which is its input budget and does not shrink with the store. The component
decoder at the formal size takes the t = 2 locator, which is not the one of
the product.

Under the present constraints the wrappers synthesize at the formal size
as follows:

.. list-table::
   :header-rows: 1

   * - Unit at the formal size
     - Cells
     - Registers
     - Port bits
     - Worst setup slack (ps)
     - Worst path
   * - ``dsn_syndrome_store_formal``
     - 27,795
     - 3,996
     - 1,109
     - -54 (total -933)
     - ``arriving_slot_i`` into a lane's near queue (``u_near_queue.array_q``)
   * - ``dsn_window_scheduler_formal``
     - 34,994
     - 8,543
     - 1,398
     - +344
     - ``resp_i`` into the router's buffer (``u_route.buffer_q``)

These are ``make synth-unit-dsn_syndrome_store_formal`` on commit 1cd9c00
and ``make synth-unit-dsn_window_scheduler_formal`` on commit 0a4cae6, each
run by ``make pnr`` at two threads (6 s of processor time each). On commit
323c509 the scheduler's wrapper gives 35,104 cells and +322 ps, with its
worst path in the same place (Layouts of the changed units). The store's earlier run, on older RTL and under the border budgets that are now
retired, had its worst path on the read path at +472 ps. With the common
budget on ``arriving_slot_i`` it now misses alone by 54 ps into the lane
queues, and ``upd_i`` meets with +13 ps. Its layout estimate meets with
+87 ps and its layout with +350 ps. The paths that miss
at the full size run through nets of hundreds of loads and 510-row compares,
which are short at the formal size, so a clean layout at this size shows
that the units' structure routes and closes at both corners, not that the
full-size units do.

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
   * - Full (``rtl/dsn_fec_syn.f``), commit 632ea35
     - 2,839,165
     - 418,439
     - 472,265
     - +33
     - 0
   * - Lite (``rtl/dsn_fec_lite_syn.f``), commit 632ea35
     - 2,517,860
     - 380,214
     - 428,416
     - +34
     - 0
   * - Full, commit 9a5beb8
     - 2,835,714
     - 418,439
     - 471,993
     - -200
     - -62,735
   * - Lite, commit 9a5beb8
     - 2,514,409
     - 380,214
     - 428,144
     - -187
     - -56,502
   * - Full (``rtl/dsn_fec_syn.f``), RTL of commit f2c6353, older unit netlists
     - 2,833,740
     - 418,432
     - 472,235
     - +41
     - 0
   * - Full, commit f2c6353, every unit with the constraints of that commit
     - 2,843,753
     - 418,440
     - 472,727
     - -181
     - -16,832
   * - Lite (``rtl/dsn_fec_lite_syn.f``), commit f2c6353
     - 2,522,448
     - 380,215
     - 428,878
     - -173
     - -13,520
   * - Full, commit 6103fff
     - 2,831,490
     - 418,296
     - 472,309
     - -18
     - -480
   * - Full, commit ed91241 (6103fff with the window memory change)
     - 2,832,534
     - 418,396
     - 472,128
     - +24
     - 0
   * - Full, before the receive changes of this release
     - 2,829,081
     - 417,221
     - 471,741
     - +136
     - 0
   * - Lite (``rtl/dsn_fec_lite_syn.f``), commit 6103fff
     - 2,510,185
     - 380,071
     - 428,460
     - -18
     - -480

The first two lines are ``make synth`` and ``make synth-lite`` on commit
632ea35, which models the net from the aligner's ``word_o`` to the
scheduler's ``word_i`` in both units alone (see Border budgets). Only the
aligner and the scheduler were synthesized again. Every other unit netlist
was taken from the runs of the third and fourth lines, whose elaboration
matches the present RTL and whose constraints file differs from the present
one only in the aligner's and the scheduler's sections. Their recorded input sums were updated by hand for
that reason, and ``make synth`` still checked each elaboration against the
top's.

The full build meets with +33 ps and has no failing endpoint. Its worst
paths are still the scheduler's row flags from the aligner's ``out_frame``
register. The worst one leaves the aligner on ``word_o[3]`` at 338 ps, on
the same unbuffered INVx1 (42 loads, slew 529 ps), where the scheduler's
first inverter takes 170 ps. The start-word arithmetic and the row compare
of the new scheduler netlist reach the fan-out at 2,543 ps, against
2,692 ps before, and two nets of 256 and 255 loads (203 ps and 181 ps)
bring the path to ``u_flags.rows_q[162]`` at 3,002 ps, with 3,035 ps
required. The nearest store endpoints are the arriving-set queues of lane 11
(+34 ps from the scheduler's ``u_route.upd_q``). No store lane ``state_q``
register is among the 300 worst endpoints, the last of which has +71 ps.
The lite build meets with +34 ps. Its worst paths run from the same
``u_route.upd_q`` register into the arriving-set queue of lane 11, and its
worst row flag has +45 ps. The glue and the assembly took 3.6 minutes for
the full build with a peak of 3.3 GB and 3.3 minutes with a peak of 3.0 GB
for the lite build, each at two threads.

The gain comes from the scheduler netlist, for two reasons. Since commit
9a5beb8 the scheduler takes its sizes from the configuration, which changed
the elaboration of ``dsn_sched_period`` and ``dsn_sched_addr`` though it is
meant to leave the full build the same. To tell the two apart, the present
RTL of the scheduler was also synthesized under the constraints of commit
9a5beb8 and assembled with the aligner of that commit and the other units
above (a control run, not in the table). That top misses by 44 ps at 255
endpoints (total -4,583 ps), every one a row flag, on the same path through
``word_o`` (43 loads, slew 565 ps) and nets of 256 and 255 loads. Alone that
scheduler meets with +40 ps (520,306 cells) and gives ``word_i`` +212 ps.
With the rewrite alone the top misses by 44 ps, and with the modeled net as
well it meets with +33 ps, each from a single synthesis run of the
scheduler. The aligner's netlist differs by 7 cells and keeps the same
``word_o`` driver. Under the slew the scheduler alone misses
(``make synth-unit-dsn_window_scheduler``) by 63 ps on ``word_i[4]`` into
``u_flags.rows_q[223]``, with a total of -32,018 ps, and all 300
endpoints that its log lists are row flags, so the number of failing
endpoints is not known. Its layout estimate meets with +78 ps. Alone the
word arrives at the end of its 560 ps budget and with the slew of 563 ps,
while at the top it arrives at 338 ps, so the top meets where the unit
misses. This margin of +33 ps is smaller than the scheduler's reported
slack moves between runs (see the unit runs below).

Most of the 490 ps that the units alone did not see on this path is not on
the border. A unit alone counts a net that reaches many register pins as
the buffer tree that layout will build, while the assembled top times the
same net with all its pins. In the run of commit 9a5beb8 the nets of 223 and
253 loads carried 7 fF and 8 fF in the scheduler alone and 198 fF and
225 fF at the top, and took 102 ps and 116 ps alone against 236 ps and
196 ps at the top, about 210 ps in all. The slew of ``word_o`` at the
scheduler's first gate gives most of the rest. A scheduler built under the
same constraints with a fan-out limit of 32 (``set_max_fanout``), which has
the trees built in synthesis, was also tried and is not in the tree. Alone
it missed by 130 ps on ``word_i`` into the row flags with 527,095 cells,
because its reported slack now counts the trees. In the full top,
assembled with it in place of the scheduler above, no row flag was among
the 300 worst endpoints (the last at +43 ps) and the top met with +27 ps.
Its worst path then ran from the aligner's ``out_frame`` register into a
store lane (``g_lane[3].u_lane.state_q``).

The third and fourth lines are ``make synth`` and ``make synth-lite`` on commit
9a5beb8. That is the RTL of this release with the scheduler's word-wide
router update and group budget, and with the column-slot border budget of
Border budgets. On commit f2c6353, with every unit built under the budgets
before that one, both builds missed by 181 ps (full) and 173 ps (lite), every
failing endpoint a ``stale_q`` register or a set's clock-gate enable in the
store lanes, on the path from the aligner's ``out_frame`` register through
``word_o``, the scheduler's position logic and ``col_slot_o`` into the
lanes. Only the store and the scheduler were synthesized again for these
two lines. The other units are the netlists of the f2c6353 run, whose
constraints file differs from the present one only in the store's and the
scheduler's budgets. The component decoder was built again under the present
file as a check and came out the same netlist byte for byte.

The column-slot path now passes at the top: no ``stale_q`` register and no
clock-gate enable fails in either build. Alone, the store gives
``col_slot_i`` +210 ps with its new budget and the scheduler gives
``col_slot_o`` +299 ps. The builds still miss, by 200 ps at 516 endpoints
(full) and 187 ps at 511 (lite). 510 of them are the scheduler's row flags
(``u_flags.rows_q``), and the rest are store lane ``state_q`` registers
(6 in the full build, -20 ps at worst, and 1 in the lite build). Every
failing path starts at the aligner's ``out_frame`` register. The worst one
leaves the aligner on ``word_o`` at 353 ps, on an unbuffered net of 44 loads
with a slew of 563 ps, so the scheduler's first inverter takes 217 ps. It
then runs through the start-word arithmetic and the row compare to a net of
223 loads and one of 253 loads inside the scheduler (236 ps and 196 ps) and
reaches ``u_flags.rows_q[136]`` at 3,235 ps. The path has a border budget
already (``word_i``, 560 ps), and the scheduler alone gives the same
registers +113 ps from ``word_i``, so about 490 ps of the top's path is not
seen by the units alone: the load of ``word_o`` and the slew that it passes
into the scheduler. Neither unit run models the other side of the net.
The scheduler of commit f2c6353 had no failing row flag at the top, and its
worst ``word_i`` endpoint alone was ``col_slot_o`` at +190 ps.

For comparison, ``make synth-lite`` on commit 58d8d09, the same RTL without
the column-slot budget, with the scheduler synthesized for it and every
other unit from the f2c6353 run, misses by 289 ps at 37,236 endpoints (total
-1,659,970 ps). Of these, 36,849 are in the store lanes on the column-slot
path, where ``col_slot_o`` now arrives at 2,061 ps, and 387 are row flags
(-114 ps at worst). Alone, that scheduler gives the row flags +194 ps from
``word_i`` and ``col_slot_o`` +251 ps, against +113 ps and +299 ps with the
budget. The row flags therefore miss at the top with or without the budget,
and by how much moves with each synthesis run of the scheduler. The glue and
assembly took 3:40 (full) and 3:12 (lite) of wall time with peaks of
3.5 and 3.2 GB, both running at once with two threads each.

A rewrite of ``col_slot_o`` in ``dsn_sched_period`` was also tried, in which
``start_event`` picks between the slot worked out with a start word and the
one without, and the start word's mapping is read at ``col_tag``. Alone
under the same constraints that scheduler gave ``col_slot_o`` only +60 ps
from ``word_i`` and missed by 29 ps on ``word_i`` into the row flags
(516,257 cells), so it is not in the tree. It passed ``make lint`` but was
neither proved equal to the present RTL nor run through the tests.

The fifth line is the RTL of commit f2c6353, with the window memory's
flip-combining change and the line-stop protection in the scheduler. Only
the scheduler was synthesized again for it, and the other units were taken
from the runs below where their elaboration matched. Its worst paths are the
sequencer's group budget (``u_issue.budget_q``, +41 ps), then the store lanes
from the aligner's ``out_frame`` register (+230 ps).

The sixth and seventh lines are ``make synth`` and ``make synth-lite`` on
commit f2c6353, the RTL of the fifth line, with every unit synthesized under
the constraints of that commit. The store, the scheduler, the component decoder,
the aligner and the arrival unit therefore carry their border budgets. The
lite run built all nine of its units, and the full run took from it every
unit whose elaboration matched and built the transmit framer and both RS
codecs again. Both miss, the full build by 181 ps at 426 endpoints and the
lite build by 173 ps at 345. Every failing endpoint is in the store lanes, a
``stale_q`` register (409 in the full build, 331 in the lite build) or the
enable of a set's clock gate (17 and 14), and every failing path starts at
the aligner's ``out_frame`` register. The worst one leaves the aligner on
``word_o`` (412 ps, an unbuffered net of 55 loads), runs through the
scheduler's position arithmetic to ``col_slot_o`` (1,944 ps, 33 loads) and
through the store's column-slot fan-out (nets of 48, 242 and 256 loads) into
``g_lane[12].u_lane.stale_q[73]`` at 3,224 ps. The path crosses two unit
borders in one cycle. The scheduler alone gives ``col_slot_o`` +190 ps from
``word_i`` with its 560 ps budget, and the store alone gives the same
registers +1,128 ps from ``col_slot_i`` with the common budget, because
there its input has no driver and takes no time to reach the lanes. The
fifth line, which meets, was assembled from older netlists of these units.
Once the units were built, the glue and the assembly of the lite build
took 7 minutes with a peak of 3.2 GB, and those of the full build, with its
transmit framer, 10 minutes with a peak of 3.5 GB.

The eighth line is the RTL of commit 6103fff with the constraints of that time.
It misses by 18 ps at 28 endpoints, and their slacks add up to the total.
Every one of them is a ``gather_mask`` register of one flip-combining unit
of the window memory (``g_bank[3].g_half[0].u_rmw``), on the path from the
queue head (``u_rmw.head``) through the row compare to the mask enable,
whose fan-out grew when the count of flips taken into each mask was added
for the correction counters (see Failing paths). In the other nineteen
flip-combining units the same registers pass with +35 ps or more, and the
nearest passing endpoints are the ``used`` and ``filled`` registers of the
same unit and of ``g_bank[8].g_half[1]`` (+10 to +18 ps). The decode core
(scheduler, store, decoders) has no failing endpoint. The store, the
scheduler and both RS codecs were synthesized in that run, and the other
units were taken from earlier runs whose elaboration, script, constraints
and libraries matched. An earlier report of this line gave 115 failing
endpoints, which was a miscount. The tenth line is the run before the
receive changes (the correction counters, early departure in the arrival
cycle, the protection rule and the framer's lead). It met with +136 ps,
its worst path from the aligner's ``out_frame`` register into the
scheduler's row flags (``u_flags.rows_q``). The counts include the sixteen
component decoders, the 24 ``fakeram7_256x256`` and 11 ``fakeram7_256x32``
macros, and 19,012 cells of the top's own logic.

The ninth line is ``make synth`` on commit ed91241, which is 6103fff with
the window memory's flip-combining change (see Failing paths). The window
memory was taken from its own unit run on that RTL and every other unit
from the run of the fifth line. The whole top then meets with +24 ps and
has no failing endpoint. Its worst path runs from the aligner's
``out_frame`` register into a store lane (``u_store.g_lane[1].u_lane.state_q``).

The last line comes from ``make synth-lite`` on commit 6103fff. It misses at
the same 28 endpoints by the same amounts, because the window memory
elaborates to the same unit in both builds. The store and the scheduler
were taken from the full build, whose elaboration they share, and the other
units were synthesized again for the lite build. The window memory's netlist
from that run is the same file, byte for byte, as the one that the full
build took from an earlier run. Without the RS codecs and the error
inserter the build has 321,305 cells and 38,225 registers fewer, and the
top's own logic drops to 3,096 cells. An earlier lite run, on RTL whose
window memory still missed by 284 ps, gave 3,099,064 cells and a worst
slack of -284 ps.
The slacks time data pins and outputs with the reported-slack model (ideal
clocks, wires by fan-out). In these runs recovery at the asynchronous resets
was reported apart and left out of the figures, because the synchronized
resets are buffered only in layout, as the clock is. Before that buffering a
single reset net drives every register of a unit, so its recovery slack is
meaningless here (-62,864 ps on the receive reset). ``make synth`` now
takes every net that reaches a reset pin as ideal instead, as it takes the
clock, so recovery is timed from each synchronizer into the registers it
resets and counts in the figures, without the delay of the tree. The whole
top has not been assembled since that change (see What was not run). The
synthesis tool gives no layout estimate for an assembled netlist.

Synthesis of each unit alone at the slow corner, from ``make synth-units``
(each line is ``make synth-unit-NAME``). The scheduler and the aligner are
the runs of commit 632ea35 and the store the run of commit 9a5beb8, which
the first two whole-top lines assemble. The other units are older runs and
were not synthesized again for this table:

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
     - 12,523
     - 628
     - 1,490
     - +364
     - +1,209
     - +170
   * - ``dsn_syndrome_store``
     - 794,306
     - 118,576
     - 120,068
     - -113
     - +625
     - +7
   * - ``dsn_window_scheduler``
     - 510,327
     - 79,652
     - 70,673
     - -63
     - +540
     - +78
   * - ``dsn_window_memory``
     - 378,529
     - 59,758
     - 109,544
     - +295
     - +487
     - +85
   * - ``dsn_rx_aligner``
     - 21,968
     - 5,833
     - 3,299
     - +164
     - +982
     - +57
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
     - 272,776
     - 38,018
     - 39,193
     - +176
     - +242
     - -200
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

The decoder's, the aligner's and the arrival unit's worst paths are now the
outputs that carry the far side of a border budget (``resp_o``, ``word_o``
and ``col_load_o``). The aligner's ``word_o`` also carries the receivers'
load of 40 fF, which takes its worst slack from +426 ps to +164 ps and its
layout estimate from +169 ps to +57 ps. The scheduler misses alone on
``word_i``, which now has the slew of the aligner's driver (see the
whole-top results). The arrival unit misses its budget in the layout
estimate, which adds the clock tree at its outputs and buffers behind the
block register ``complete_block_q``, where its worst paths to ``col_load_o``
(16,324 bits) start. With the
common budgets it had +471 ps on every figure.

With the borders registered and the common budgets on every port, the
changed units were synthesized again alone (``make synth-unit-NAME``, two
threads for the store and the scheduler and one for the others, on a
machine shared with other work at a load of 17 to 33):

.. list-table::
   :header-rows: 1

   * - Unit, RTL
     - Cells
     - Registers
     - Worst setup slack (ps)
     - Worst path
     - Layout estimate (ps)
     - Wall time, peak memory
   * - ``dsn_window_scheduler``, commit 47c62d1 (with a response register)
     - 518,209
     - 80,849
     - -117 (total -336)
     - ``group_nonzero_i`` into ``u_issue.budget_q``
     - +12
     - 18.4 min, 2.7 GB
   * - ``dsn_window_scheduler``, this tree
     - 519,920
     - 79,689
     - -251 (total -114,132)
     - ``resp_i`` into ``u_route.pick_q``
     - 0
     - 21.7 min, 2.7 GB
   * - ``dsn_syndrome_store``, commit 47c62d1 (update input register)
     - 800,177
     - 121,203
     - -129 (total -18,322)
     - ``upd_q`` to ``g_lane[4].u_near_queue.array_q``
     - +36
     - 13.5 min, 2.0 GB
   * - ``dsn_syndrome_store``, commit cab121c (update input register,
       fan-out limit of 16)
     - 885,867
     - 121,208
     - -48 (total -15,339)
     - ``read_entry_i`` to ``read_state_o``, then ``upd_q`` to
       ``g_lane[4].u_lane.state_q`` (-27)
     - +303
     - 18.6 min, 2.1 GB
   * - ``dsn_syndrome_store``, this tree (fan-out limit of 16)
     - 881,750
     - 118,576
     - -328 (total -514,499)
     - ``upd_i`` to ``g_lane[3].u_arriving_queue.array_q``
     - +10
     - 12.6 min, 2.1 GB
   * - ``dsn_bch_decoder``, this tree
     - 12,519
     - 628
     - +1,209
     - ``g_t3.u_locator`` between registers
     - +1,240
     - 53 s, 0.1 GB
   * - ``dsn_rx_aligner``, this tree
     - 21,936
     - 5,833
     - +969
     - ``u_match.match_o`` to ``candidate`` between registers
     - +984
     - 53 s, 0.2 GB

The first scheduler run had a register on ``resp_i`` as well. With it, the
sequencer took two more cycles per drain (the response and the store's
update register), and the core bench's directed overrun case failed: the
period after the held one still issued at *s* + T_ISSUE and overran. The
register was therefore taken out again, and ``resp_i`` misses by 251 ps
alone. In both runs the scheduler's row flags, which took 2,079 ps behind
``word_i`` before, are register to register from ``word_q`` (+137 ps and
+32 ps), and ``word_i`` and ``col_load_i`` meet with +1,942 ps and
+2,004 ps. With its update input register the store's ``upd_i`` and
``arriving_slot_i`` met with +2,004 ps, and its worst path moved to the
merge and placement after the register, which took a whole cycle in the
reported slack (nets of 28 to 43 loads on x1 cells, slews up to 527 ps) and
met in the layout estimate. The fan-out limit took that path from -129 ps
to -27 ps. The register was taken out again for the overrun case, like the
response register (see Unit borders in ``design.rst``), and the store of
this tree misses by 328 ps from ``upd_i`` into its arriving-set queues with
the fan-out limit. It was not run without the limit on this RTL, so what
the limit does there is not known (the store of commit 9a5beb8 missed by
200 ps there under the common budgets, with the clock latency of that
time). The decoder and the aligner meet with the common output budget on
``resp_o`` and ``word_o`` (the aligner still with the 40 fF load). The
arrival unit, whose column output changed, was not synthesized again.

The store and the scheduler were synthesized four times on the way to the
border budgets, each run with ``make synth-unit-NAME`` at two threads on the
shared machine. The worst path is named with its slack:

.. list-table::
   :header-rows: 1

   * - Constraints
     - Scheduler (ps)
     - Store (ps)
     - Time and peak memory (scheduler, store)
   * - Common budgets
     - -205, ``resp_i`` into ``u_route.upd_q`` (estimate +40)
     - -200, ``upd_i`` into ``u_near_queue.array_q`` (estimate +9)
     - 14.4 min 2.7 GB, 14.2 min 2.0 GB
   * - ``resp_i`` and ``upd_i`` budgets
     - -56, ``col_load_i`` and ``word_i`` into ``u_flags.rows_q``
       (estimate +15)
     - -74, ``arriving_slot_i`` into ``u_arriving_queue.array_q``
       (estimate +11)
     - 12.3 min 2.5 GB, 8.0 min 2.0 GB
   * - All five budgets
     - -145, ``word_i`` into ``u_flags.rows_q`` (estimate +5)
     - -133, ``upd_i`` into ``u_arriving_queue.array_q`` (estimate +25)
     - 7.0 min 2.6 GB, 7.8 min 2.0 GB
   * - All five budgets and a zero clock latency
     - +94, ``resp_i`` into ``u_route.pick_q`` (estimate +35)
     - -158, ``upd_i`` into ``u_near_queue.array_q`` (estimate +25)
     - 5.6 min 2.5 GB, 4.6 min 1.9 GB
   * - Six budgets with ``col_slot``, scheduler rewrites (commit 9a5beb8)
     - +30, ``group_nonzero_i`` into ``u_issue.budget_q`` (estimate +26)
     - -113, ``upd_i`` into ``u_arriving_queue.array_q`` (estimate +7)
     - 8.1 min 2.8 GB, 6.9 min 2.0 GB, at once with two threads each
   * - Word net modeled (commit 632ea35)
     - -63, ``word_i`` into ``u_flags.rows_q`` (estimate +78)
     - not run again
     - 6.5 min 2.7 GB, at two threads

Each budget gave the receiving logic more time, and the next run used it.
In the second run the scheduler's path from ``resp_i`` had grown from 2,239
to 2,523 ps, and by the third the store's path from ``upd_i`` had grown from
2,234 to 2,733 ps, while the layout estimate stayed just met. With the clock tree taken out of
the estimate the scheduler meets alone on both figures, with +554 ps between
registers. The store still misses on the reported slack. Its path from
``upd_i`` runs through nets of 33 to 71 loads on x1 and x2 cells, which the
synthesis tool leaves for layout to buffer and counts as built only in its
estimate, where the store meets with +25 ps (worst path ``read_slot_i`` to
``read_state_o``). Between registers it has +515 ps, so no path inside the
store misses. The miss of 304 ps inside the arriving-set queue that was
reported for an earlier RTL is not seen on this one.

A unit alone sees each input arrive 1,031 ps after the edge, so its worst
slack is often on an input. At the top most unit inputs come straight from a
neighbour's register and arrive far earlier, which the whole-top figures
show.

The router's port select was later written as a word-wide AND-OR, which
the simulator runs far faster, and the issue stage now checks and adds the
nonzero-group count of every slot before the slot select picks one. Neither
change alters a register or a cycle. ``dv/scripts/rtl_equiv.sh`` proves a
module equal to its version at another commit, with the registers matched
by name, and it proved ``dsn_sched_issue`` equal at its own parameters and at
``OUTSTANDING = 32``. The router's select function was proved equal alone.
With both changes ``make synth-unit-dsn_window_scheduler`` gives 507,673
cells, 79,652 registers and a worst slack of +47 ps, on ``group_nonzero_i``
into ``u_issue.budget_q``, with no failing endpoint. The popcount takes about
750 ps of that path. A run on an earlier form of the issue change, which
differed only for slot numbers that never occur, missed by 86 ps on
``word_i`` into ``u_flags.rows_q``, a path that neither change touches, so
the scheduler's reported slack still moves by more than its margin from run
to run.

The encoder read its column entry for a closing row with one 510-way
multiplexer, written as a priority chain, between the segment registers and
``target_q``. That path had 15 ps in the layout estimate. The read is now
split across that register: one entry of each group of 32 columns is taken
in the cycle where the row closes, and the group is picked in the next cycle
on the way to the parity bits. The cycle timing of the unit is unchanged, so
the transmit line is the same word for word. The worst path in the layout
estimate is now ``target_q`` to ``parity_q`` at +528 ps.

Layout of each unit on its own, from ``make pnr PNR_UNIT=NAME``, and the
proof of the routed netlist from ``make equiv PNR_UNIT=NAME``. The first seven
units ran with ``PNR_CORES=4`` under ``make pnr-units``, the others one at a
time with ``PNR_CORES=3``. The component decoder, the aligner and the window
memory were laid out again for this release with ``PNR_CORES=2``, the first
two because they carry the far side of a border budget (2:42 and 2:44 of
wall time, 0.5 GB, and 35 s and 73 s for their proofs at 1.2 and 0.9 GB).
The window memory took 45 minutes to the checks with a peak of 6.5 GB in
detailed routing, which ended with no violation, and its proof 13.5 minutes
with a peak of 6.3 GB:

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
     - 13,712
     - +240 / +346
     - +22 / +11
     - 0
     - 0
     - proved
   * - ``dsn_rx_aligner``
     - routed, GDS
     - 26,281
     - +265 / +401
     - +15 / +5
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
     - 92,345
     - +549 / +748
     - +13 / +7
     - 0
     - 0
     - proved
   * - ``dsn_sc_encoder``
     - routed, GDS
     - 264,769
     - +1,321 / +1,734
     - +11 / +6
     - 0
     - 0
     - proved
   * - ``dsn_rx_rs_stage``
     - routed, GDS
     - 290,902
     - +1,408 / +1,678
     - +11 / +6
     - 0
     - 0
     - proved
   * - ``dsn_sc_arrival``
     - routed, GDS
     - 345,291
     - +794 / +1,353
     - +8 / +10
     - 0
     - 0
     - proved
   * - ``dsn_window_memory``
     - routed, GDS
     - 486,062
     - +241 / +548
     - +21 / +10
     - 0
     - 0
     - proved
   * - ``dsn_syndrome_store_formal`` (formal size)
     - routed, GDS
     - 34,837
     - +370 / +672
     - +17 / +10
     - 0
     - 0
     - proved
   * - ``dsn_window_scheduler_formal`` (formal size)
     - routed, GDS
     - 39,418
     - +143 / +288
     - +18 / +7
     - 0
     - 0
     - proved
   * - ``dsn_rx_deskew``
     - routed, GDS
     - 91,014
     - +565 / +797
     - +33 / +4
     - 0
     - 0
     - proved

The deskew unit holds its four lane aligners, the four lane FIFOs with one
fakeram7_64x256 each, and the reassembly. It was laid out with
``PNR_CORES=2`` at the usual 40% utilization, in a die of 208 µm on a side,
in 868 s of stage time with a peak of 1.4 GB, on the shared machine at a
load of about 25. Its synthesis gives 74,605 cells, 15,853 registers and a
worst slack of +553 ps (``make synth-unit-dsn_rx_deskew``), and its routed
netlist is proved equal to the RTL by ``make equiv PNR_UNIT=dsn_rx_deskew``.
That layout was made with ``make pnr-only`` on a netlist of its RTL before
two later changes (the lane aligner's loss-of-frame clear and the clock
gate held open in reset). The unit was laid out again on the present RTL
(see Reset timing in layout).

Cells after layout count standard cells with tap cells and without fill.
Every layout in the table above was made while ``rst_n`` was a false path in
every unit, so none of them times recovery or removal. Every unit of the
table has since been laid out again with the reset timed, and those layouts,
under Reset timing in layout, replace these figures.
The arrival unit has 17,595 port bits, and at the usual 40% utilization its
die edge has room for only 13,128 pins, so ``syn/config.mk`` places it at 20%.
The scheduler has 26,922 port bits and is placed at 15%.

The first layouts of the store and the scheduler at the formal size (see
Reduced sizes) were made with
``make pnr-units PNR_UNITS="dsn_syndrome_store_formal dsn_window_scheduler_formal" PNR_CORES=2 SYN_THREADS=2``,
which took 568 s for both: 3:25 for the store's synthesis and layout and
37 s for its proof, 4:43 and 42 s for the scheduler. Both take the usual
40% utilization, in dies of 108 µm and 117 µm on a side, and neither needed
a setting of its own. Detailed routing left no violation after its sixth
round in both. An earlier run of ``make pnr-only`` and ``make equiv``
on each, with one core each and both at once, gave the same figures, with
peaks of 0.67 GB and 0.71 GB in layout and 0.67 GB and 0.81 GB in the
proofs. The scheduler's worst setup
path at the slow corner is ``upd_o``, which must leave by 465 ps for the
store's ``upd_i`` budget and leaves at 322 ps. The store's is the path from
``read_entry_i`` through the read multiplexer to ``read_state_o``, which has
no register and takes both port budgets. These layouts held the full-size
border budgets. The full-size units' long paths are much shorter at this
size, so neither these nor the later layouts show that the full-size units
route or meet timing.

The window memory has 31 macros (20 ``fakeram7_256x256`` and 11
``fakeram7_256x32``), each with every pin on one edge, 525 of them on a wide
macro. With the usual 2 µm halo, which the macro placer keeps only on the
pin side, it packed them about 3 µm apart in a band across the middle of
the die, with pins facing the back of the next macro. At 40% utilization the
global routing then ended with an overflow of 31,686 tracks after repair. At
25% utilization and a placement density of 0.45 with the same halo it was
no better (first routes 460,866 tracks over, still 3,037 after 22 of its
30 rounds, when we stopped it). ``syn/config.mk`` now gives the window
memory a full 10 µm halo on every side as well, so the macros stand 20 µm
apart, and global routing then converged after 11 rounds with 0.4% of the
die above what detailed routing can fill. Hold repair added 747 buffers
after the clock tree and 8,570 after global routing, and the worst setup
slack at the slow corner was +161 ps after the clock tree and +86 ps after
global routing.
Every unit was laid out at the full size of the configuration, on the RTL of
this release. With hold
apart from setup and the inputs counted from the unit's own clock tree, hold
repair after the clock tree inserted 760 buffers in ``dsn_rx_aligner`` and 15
in ``dsn_rx_deframer``. Under the earlier constraints, with 60 ps on hold and
inputs counted from the port, timing repair had added 15,944 and 28,147
buffers to these two units, most of them for hold.

Reset timing in layout
~~~~~~~~~~~~~~~~~~~~~~

With ``rst_n`` timed as a data input, every unit of ``PNR_UNITS`` was laid
out again alone at its usual size, with
``make pnr PNR_UNIT=NAME PNR_CORES=2 SYN_THREADS=2``, and its routed netlist
was proved equal to its RTL with ``make equiv PNR_UNIT=NAME``. Each layout
synthesizes its unit again first (``make synth-unit-NAME``). At most two
runs went at once, with two threads each, on a machine shared with other
work. The units in the first table were laid out on the RTL of commit
a6869d0, and the other seven after later changes to their RTL (second
table). Five of the fourteen have changed again since, and Layouts of the
changed units gives their present layouts. The
figures of every column but the last two come from the check log of
``make pnr`` (``layout_checks.log``), and ``make pnr-summary`` over all
fourteen units passes on every line. Every net is routed and the router left
no DRC violation in any of them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Reset pins timed
     - ``make pnr``: wall time, peak, load at start / end
     - ``make equiv``: result, wall time, peak
   * - ``dsn_err_inserter``
     - 13,718
     - +806 / +890
     - +20 / +14
     - +1,636 / +1,843
     - +50 / +30
     - 522
     - 3:00, 0.47 GB, 1.4 / 16
     - proved, 7 s, 0.26 GB
   * - ``dsn_bch_decoder``
     - 13,745
     - +1,542 / +1,913
     - +24 / +11
     - +1,917 / +1,977
     - +27 / +17
     - 10
     - 3:03, 0.47 GB, 16 / 18
     - proved, 1:19, 1.2 GB
   * - ``dsn_rx_deframer``
     - 34,523
     - +922 / +1,483
     - +16 / +4
     - +1,783 / +1,912
     - +16 / +16
     - 656
     - 4:04, 0.68 GB, 16 / 17
     - proved, 2:04, 1.1 GB
   * - ``dsn_tx_rs_stage``
     - 45,075
     - +1,461 / +1,725
     - +14 / +7
     - +1,926 / +1,981
     - +36 / +19
     - 9
     - 5:18, 0.87 GB, 19 / 18
     - proved, 59 s, 0.73 GB
   * - ``dsn_tx_framer``
     - 91,932
     - +538 / +737
     - +19 / +12
     - +1,610 / +1,818
     - +21 / +14
     - 134
     - 6:55, 1.5 GB, 17 / 16
     - proved, 1:11, 1.3 GB
   * - ``dsn_sc_encoder``
     - 265,486
     - +1,268 / +1,678
     - +16 / +6
     - +1,295 / +1,678
     - +240 / +123
     - 476
     - 10:53, 3.8 GB, 17 / 3
     - proved, 3:12, 4.8 GB
   * - ``dsn_window_memory``
     - 480,870
     - +225 / +563
     - +10 / +10
     - +783 / +1,419
     - +347 / +188
     - 2,650
     - 37:29, 6.4 GB, 1.0 / 11
     - proved, 5:59, 6.3 GB

Wall time and peak are those of the whole make call, synthesis and checks
included. The load is the one-minute load average of ``uptime``, read as
each run started and ended. The error inserter's end was read 25 s after it
and the window memory's two minutes before it. Between those readings the
load stood at 15 to 20 for most of the window memory's run. Its proof ran
alone afterwards, at a load of 6 to 9. Every ASAP7 flop
with an asynchronous input has both a set and a reset pin, so the check log
counts twice as many asynchronous pins as are timed. The other half is held
by tie cells.

The register file and the receive aligner were laid out once more as trials
of the reset timing, with
``make pnr-units PNR_UNITS="dsn_regs dsn_rx_aligner" PNR_CORES=2 SYN_THREADS=2``,
which ran both layouts and both proofs in 2 min 14 s at a load of 5 to 7,
with a peak of 1.5 GB. Their RTL changed after that, so these figures are
trials only, and the second table below replaces them.

.. list-table::
   :header-rows: 1

   * - Unit (trial)
     - Cells after layout
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Reset pins timed
     - Equivalence
   * - ``dsn_regs``
     - 3,513
     - +680 / +836
     - +9 / +7
     - +1,867 / +1,951
     - +36 / +22
     - 604
     - proved
   * - ``dsn_rx_aligner``
     - 26,523
     - +1,050 / +1,776
     - +15 / +4
     - +1,504 / +1,776
     - +93 / +47
     - 716
     - proved

The seven units whose RTL changed after those runs, or whose layout
predated the timed reset, were then laid out in the same way: the
register file with the monitor, the receive aligner, the deskew unit, the
receive RS stage, the arrival unit, and the store and the scheduler at the
formal size. The scheduler's wrapper was laid out on commit 0a4cae6, after
the change that caps the vetoed passes of a shortened period, and the other
six on commit 1cd9c00. Between the two commits only ``dsn_sched_issue.sv``
changed in ``rtl/``, and no other unit of the seven holds it, so the proofs
that read the RTL of the later commit compare the same RTL. The deskew unit, which
was laid out before with ``make pnr-only`` on an older netlist, was
synthesized again by ``make pnr`` like the others. The proofs ran one at a
time beside the layouts with one thread
(``make equiv PNR_UNIT=NAME SYN_THREADS=1``). Every unit met every check at
its first run, so none needed a setting of its own, and ``syn/config.mk``
is unchanged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Reset pins timed
     - ``make pnr``: wall time, peak, load at start / end
     - ``make equiv``: result, wall time, peak
   * - ``dsn_regs``
     - 3,681
     - +697 / +846
     - +8 / +7
     - +1,903 / +1,968
     - +51 / +28
     - 648
     - 0:40, 0.40 GB, 6.7 / 6.8
     - proved, 2 s, 0.13 GB
   * - ``dsn_rx_aligner``
     - 29,487
     - +747 / +1,743
     - +11 / +5
     - +1,598 / +1,833
     - +91 / +44
     - 723
     - 1:02, 0.58 GB, 6.8 / 6.7
     - proved, 43 s, 1.4 GB
   * - ``dsn_syndrome_store_formal``
     - 31,225
     - +350 / +666
     - +18 / +12
     - +1,761 / +1,911
     - +79 / +48
     - 404
     - 1:34, 0.63 GB, 6.8 / 8.1
     - proved, 11 s, 0.49 GB
   * - ``dsn_window_scheduler_formal``
     - 39,967
     - +682 / +864
     - +31 / +7
     - +1,659 / +1,850
     - +68 / +33
     - 946
     - 1:55, 0.74 GB, 7.0 / 13
     - proved, 20 s, 0.91 GB
   * - ``dsn_rx_deskew``
     - 97,767
     - +568 / +802
     - +33 / +5
     - +1,339 / +1,697
     - +198 / +91
     - 1,142
     - 2:43, 1.5 GB, 7.1 / 8.2
     - proved, 70 s, 1.4 GB
   * - ``dsn_rx_rs_stage``
     - 290,962
     - +1,326 / +1,650
     - +13 / +7
     - +1,385 / +1,712
     - +107 / +56
     - 675
     - 8:02, 3.8 GB, 5.5 / 6.8
     - proved, 3:15, 4.6 GB
   * - ``dsn_sc_arrival``
     - 344,278
     - +776 / +1,328
     - +6 / +6
     - +1,304 / +1,688
     - +43 / +24
     - 1,313
     - 8:32, 4.6 GB, 5.5 / 7.1
     - proved, 4:15, 4.6 GB

The synthesis that each of these layouts starts from gave:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst setup slack (ps)
     - Layout estimate (ps)
   * - ``dsn_regs``
     - 2,898
     - 648
     - +767
     - +657
   * - ``dsn_rx_aligner``
     - 25,059
     - 6,351
     - +558
     - +572
   * - ``dsn_syndrome_store_formal``
     - 27,795
     - 3,996
     - -54 (total -933)
     - +87
   * - ``dsn_window_scheduler_formal``
     - 34,994
     - 8,543
     - +344
     - +462
   * - ``dsn_rx_deskew``
     - 78,991
     - 16,418
     - +179
     - +210
   * - ``dsn_rx_rs_stage``
     - 267,290
     - 28,380
     - +879
     - +241
   * - ``dsn_sc_arrival``
     - 270,592
     - 38,021
     - +592
     - +296

The store's wrapper misses alone on ``arriving_slot_i`` (see Reduced
sizes), and the deskew unit's worst path runs from ``enable_i`` into the
write pointer of a lane FIFO. Both meet in layout. The worst setup paths of
the layouts at the slow corner are the store's read path to
``read_state_o``, the scheduler's protection flags
(``u_period.protected_q``), the deskew unit's ``force_oof_o``, the
aligner's candidate register, the register file's ``apb_resp_o``, the
arrival unit's ``col_load_o`` and the RS stage's correction entries. The
loads are the one-minute load average of ``uptime`` as each run started and
ended, and the proofs ran at loads of 6.8 to 13.

For ``make pnr-summary`` over all fourteen units in that round, the check
logs of the seven units of the first table were those of their runs there.
Each of them then elaborated to exactly the same text as the elaboration
written beside its netlist, and the sums of synthesis script, constraints
and libraries beside each netlist equalled those of the tree.

No unit needed a layout setting for its reset. The flow's own repair
builds each tree from the slew repair after placement (``load_slew``
buffers) and timing repair (``rebuffer`` buffers), behind a port buffer in
the smaller units. In the error inserter that is 19 buffers, at most five
deep, for 522 pins, and in the window memory 252 buffers for 2,650 pins
spread over a die at 25% utilization, up to 27 deep.
Its worst recovery path at the slow corner leaves ``rst_n`` at 1,669 ps
(the budget of 1,031 ps after a clock insertion delay of 638 ps at the
reference register) and reaches a reset pin of ``u_rmw.stage_valid`` at
2,924 ps, 783 ps before it is required.

Removal is the tight check. At the fast corner the reset leaves the port
30 ps after the edge at the reference register and must reach each flop
after that flop's own clock edge, plus its removal time (about 24 ps) and
the hold uncertainty of 20 ps. A short branch of the tree and a late leaf
of the clock tree leave little, as in the framer (+14 ps) and in the
deframer's layout of the first table (+16 ps). Where a unit's worst hold
slack equals its removal slack, as in that layout of the deframer at the
slow corner, the worst hold endpoint is a reset pin.

The window memory's synthesis in that run (``make synth-unit-dsn_window_memory``,
378,742 cells) is the first of its RTL since the rewrite for the formal
size, and its reported slack misses by 203 ps on ``arrival_ahead_i`` into
``u_rmw.used`` (see Failing paths), with the layout estimate at +13 ps.
The same synthesis with the constraints from before this change, in which
``rst_n`` was a false path, gives the same cells and slack, so the reset
timing does not cause it. The layout of that netlist meets setup with
+225 ps at the slow corner.

Layouts of the changed units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the layouts above, the RTL of five layout units changed. The monitor
in the register file judges signal degrade on the value that FRAME_CORR
takes at each frame start, so that STATUS.SD changes in the same cycle, and
shows a period's staircase part of FRAME_CORR from s + T_SCHED + 16. The
receive aligner has a watchdog that leaves a position after 1,024 frames in
frame with no decoded block or RS frame, restarted by the decoded-block
pulse on ``decoded_i``. The scheduler's row flags give no result for a
decoded block whose predecessor was not decoded, at most two passes of a
period are vetoed, PASSES above 8 is taken as 8, and the scheduler drives
that decoded-block pulse (``block_decoded_o``). The deframer keys its RS
row results by a frame tag instead of the MFAS, and the receive RS stage
carries the tag with each row through its syndrome and correction stages.
The five were laid out again on commit e220c14 with
``make pnr PNR_UNIT=NAME PNR_CORES=2 SYN_THREADS=2``, and each routed
netlist was proved equal to that RTL with
``make equiv PNR_UNIT=NAME SYN_THREADS=2``. At most two runs went at once,
on a machine shared with other work. During these runs the scheduler's
period unit changed once more, so that the row flags of a block recorded
since a flush wait until the words from before the flush have left
(``dsn_sched_period.sv``). The scheduler's wrapper was therefore laid out
and proved again on commit 323c509, and its rows below are of that run. The
other thirteen units elaborate on commit 323c509 to the same text as on
e220c14.

To find these units we elaborated each of the fourteen on the commit of its
last layout and on commit e220c14, with the command that
``make synth-unit-NAME`` uses for the ``elaborated.v`` it writes beside the
netlist, run on an export of each commit's ``rtl/`` and ``syn/``. The
elaboration leaves out comments and everything under ```ifndef SYNTHESIS``.
The synthesis script, the constraints, the libraries, ``syn/config.mk`` and
the layout scripts have not changed since either round, so a unit whose
elaboration is the same text on both commits gets the same netlist and the
same layout. Nine units are of this kind. Their sources changed only in
package declarations that they do not read, and in the arrival unit in the
assertion ``a_one_complete`` and the register that only it reads, both under
```ifndef SYNTHESIS``. Since commit a6869d0 ``dsn_fec_pkg.sv`` has changed
in the schedule constants (C_WAIT, C_LATE and G_MAX), the frame tag and the
monitor's event fields, and since commit 1cd9c00 only in the frame tag.
``dsn_rs_pkg.sv`` has the frame tag in the row information of the RS
decoder, which the transmit RS stage does not hold.

.. list-table::
   :header-rows: 1

   * - Unit
     - Last layout on
     - Sources changed since (``rtl/`` unless named)
     - Elaboration
   * - ``dsn_regs``
     - 1cd9c00
     - ``dsn_perf_monitor.sv``, ``dsn_fec_pkg.sv``
     - changed
   * - ``dsn_err_inserter``
     - a6869d0
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_bch_decoder``
     - a6869d0
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_rx_aligner``
     - 1cd9c00
     - ``dsn_rx_aligner.sv``, ``dsn_fec_pkg.sv``
     - changed
   * - ``dsn_syndrome_store_formal``
     - 1cd9c00
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_rx_deframer``
     - a6869d0
     - ``dsn_rx_deframer.sv``, ``dsn_fec_pkg.sv``
     - changed
   * - ``dsn_window_scheduler_formal``
     - 0a4cae6
     - ``dsn_sched_flags.sv``, ``dsn_sched_issue.sv``,
       ``dsn_sched_period.sv``, ``dsn_window_scheduler.sv``, ``dsn_fec_pkg.sv``,
       ``syn/formal/dsn_window_scheduler_formal.sv``
     - changed
   * - ``dsn_tx_rs_stage``
     - a6869d0
     - ``dsn_fec_pkg.sv``, ``dsn_rs_pkg.sv``
     - same
   * - ``dsn_tx_framer``
     - a6869d0
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_rx_deskew``
     - 1cd9c00
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_sc_encoder``
     - a6869d0
     - ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_rx_rs_stage``
     - 1cd9c00
     - ``dsn_rs_syndrome.sv``, ``dsn_rs_correct.sv``, ``dsn_rs_pkg.sv``,
       ``dsn_fec_pkg.sv``
     - changed
   * - ``dsn_sc_arrival``
     - 1cd9c00
     - ``dsn_sc_arrival.sv`` (assertion only), ``dsn_fec_pkg.sv``
     - same
   * - ``dsn_window_memory``
     - a6869d0
     - ``dsn_fec_pkg.sv``
     - same

Commit a6869d0 holds the RTL of the first table of Reset timing in layout,
and the commits between it and those runs changed no RTL. The seven units
of that table also elaborate on commit 1cd9c00 to the same text as on
a6869d0.

The five changed units met every check at their first run, so none needed
a setting of its own and ``syn/config.mk`` is unchanged. The columns are
those of the tables above, and the figures of all but the last two come
from the check log of ``make pnr``. Wall time and peak are those of the
whole make call, and the load is the one-minute load average, read as each
run started and ended.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Reset pins timed
     - ``make pnr``: wall time, peak, load at start / end
     - ``make equiv``: result, wall time, peak
   * - ``dsn_regs``
     - 3,563
     - +681 / +834
     - +9 / +7
     - +1,876 / +1,952
     - +30 / +20
     - 619
     - 2:18, 0.40 GB, 8.2 / 15
     - proved, 7 s, 0.15 GB
   * - ``dsn_rx_aligner``
     - 29,796
     - +895 / +1,735
     - +15 / +5
     - +1,666 / +1,853
     - +49 / +29
     - 736
     - 4:59, 0.58 GB, 16 / 18
     - proved, 2:34, 1.6 GB
   * - ``dsn_rx_deframer``
     - 34,436
     - +1,083 / +1,567
     - +19 / +4
     - +1,836 / +1,939
     - +48 / +29
     - 672
     - 6:48, 0.69 GB, 13 / 15
     - proved, 2:20, 1.3 GB
   * - ``dsn_window_scheduler_formal``
     - 39,724
     - +749 / +866
     - +18 / +8
     - +1,723 / +1,869
     - +40 / +26
     - 979
     - 3:01, 0.73 GB, 4.1 / 3.3
     - proved, 27 s, 0.97 GB
   * - ``dsn_rx_rs_stage``
     - 293,583
     - +1,311 / +1,660
     - +16 / +7
     - +1,355 / +1,712
     - +56 / +27
     - 691
     - 24:46, 3.9 GB, 14 / 9.3
     - proved, 4:46, 4.6 GB

Each proof ran right after its layout, at loads of 3.3 to 20. The
synthesis that each layout starts from gave:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst setup slack (ps)
     - Layout estimate (ps)
   * - ``dsn_regs``
     - 2,794
     - 619
     - +768
     - +661
   * - ``dsn_rx_aligner``
     - 25,135
     - 6,364
     - +515
     - +521
   * - ``dsn_rx_deframer``
     - 29,185
     - 7,824
     - +774
     - +609
   * - ``dsn_window_scheduler_formal``
     - 35,104
     - 8,576
     - +322
     - +454
   * - ``dsn_rx_rs_stage``
     - 267,373
     - 28,453
     - +899
     - +387

The register file has 29 registers fewer than before, because the monitor
no longer keeps its own copies of the signal-degrade threshold and frame
count. The scheduler wrapper's worst path in synthesis runs from ``resp_i``
into the router's buffer (``u_route.buffer_q``). The worst setup
paths of the layouts at the slow corner are the register file's
``apb_resp_o``, the aligner's candidate register, the deframer's first
rotation stage (``s1_rotated``), the scheduler's protection flags
(``u_period.protected_q``) and the RS stage's count of arrived frames in
the syndrome stage.

As a check, the nine units whose elaboration did not change were laid out
again in the same way on commit e220c14, and each routed netlist was proved
equal to that RTL. Each layout gave exactly the cells and the setup, hold,
recovery and removal slacks of its row in the tables of Reset timing in
layout, so an unchanged elaboration gave the same layout. The runs took:

.. list-table::
   :header-rows: 1

   * - Unit
     - ``make pnr``: wall time, peak, load at start / end
     - ``make equiv``: result, wall time, peak, load at start / end
   * - ``dsn_err_inserter``
     - 3:18, 0.47 GB, 10 / 11
     - proved, 8 s, 0.26 GB, 11 / 11
   * - ``dsn_bch_decoder``
     - 3:28, 0.47 GB, 11 / 13
     - proved, 1:00, 1.1 GB, 13 / 14
   * - ``dsn_syndrome_store_formal``
     - 3:27, 0.63 GB, 14 / 8.2
     - proved, 20 s, 0.56 GB, 8.2 / 8.4
   * - ``dsn_tx_rs_stage``
     - 4:41, 0.86 GB, 8.4 / 10
     - proved, 51 s, 0.74 GB, 10 / 11
   * - ``dsn_tx_framer``
     - 8:23, 1.5 GB, 17 / 7.9
     - proved, 52 s, 1.2 GB, 7.9 / 8.4
   * - ``dsn_rx_deskew``
     - 7:53, 1.5 GB, 11 / 16
     - proved, 2:00, 1.5 GB, 16 / 17
   * - ``dsn_sc_encoder``
     - 16:32, 3.8 GB, 8.4 / 6.9
     - proved, 5:50, 4.7 GB, 6.9 / 5.5
   * - ``dsn_sc_arrival``
     - 24:41, 4.6 GB, 8.4 / 8.2
     - proved, 6:45, 4.2 GB, 8.2 / 11
   * - ``dsn_window_memory``
     - 56:49, 6.5 GB, 9.7 / 11
     - proved, 10:53, 6.4 GB, 11 / 8.4

``make pnr-summary`` over all fourteen units, on the check logs of these
nine runs and of the five above (the scheduler's of commit 323c509), passes
on every line. Every net is routed
and the router left no DRC violation in any of them. The smallest margins
are the window memory's setup of +225 ps at the slow corner, the
deframer's hold of +4 ps at the fast corner and the framer's removal of
+14 ps at the fast corner.

The scheduler changed once more for the budget of three passes (G_MAX 384,
T_ISSUE 456), the rule of one pass fewer with fewer than four live sets and
the protection of blocks decoded in four periods. Its wrapper was laid out
again on commit c55acec with ``make pnr PNR_UNIT=dsn_window_scheduler_formal
PNR_CORES=2 SYN_THREADS=2`` and proved equal with ``make equiv``, and the
other thirteen units elaborate on that commit to the same text as on
323c509. The synthesis gave 35,211 cells and 8,599 registers with a worst
setup slack of +135 ps (from ``resp_i`` into the router's buffer). The
layout took 1:43 at a load of about 7.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - ``make equiv``
   * - ``dsn_window_scheduler_formal``
     - 39,789
     - +712 / +861
     - +20 / +6
     - +1,630 / +1,831
     - +47 / +28
     - proved

Every net is routed, the router left no DRC violation, and ``make
pnr-summary PNR_UNITS=dsn_window_scheduler_formal`` passes on this run.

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
     - -251 with the common budgets on this tree (-205 on an earlier RTL,
       +94 with the border budgets that are now retired)
     - A register on ``resp_i`` closes it (+2,004 ps), but it adds a cycle
       to every drain, and together with the store's update register the
       core bench's directed overrun case then overran in the period after
       the held one. We propose to take the cycle back inside the component
       decoder, which has +1,209 ps between registers alone, by merging two
       of its ten stages, so that the register in the scheduler keeps
       ``BCH_LATENCY`` + 1 at ten cycles and the schedule as it is. The
       earlier proposal (rank the buffer head when it is loaded) would
       shorten the path without a register but keep the border unregistered.
   * - ``dsn_window_scheduler``
     - ``group_nonzero_i`` to ``u_issue.budget_q`` (alone)
     - -99 on this tree, -117 with the response register
     - The popcount of each slot's nonzero groups (about 1,070 ps) runs
       behind the port. Count the groups in the store from its lane flags
       and register the counts there, and let the sequencer wait SETTLE = 2
       cycles after the last update of a set, so that it never reads the
       count of flags that are still changing. That costs one more cycle per
       drain, so it needs the cycle of the row above as well.
   * - ``dsn_syndrome_store``
     - ``upd_i`` to ``g_lane[].u_near_queue.array_q`` (alone)
     - -328 on this tree with the common budgets and a fan-out limit of 16
       (layout estimate +10); -129 and -27 (between registers) with an
       update input register
     - The two merges and the placement into the queue array take about two
       thirds of a cycle behind the port. An input register closes the port
       but costs a cycle per drain, which the directed overrun case of the
       core bench does not survive. We propose to register the placed items
       with their places and write enables and write the banks from that
       stage in the next cycle, with the head read taking an item from the
       stage until it is in the array (the cut described before, which gave
       -175 ps on an earlier RTL, with its room check still to cut), so that
       the update lands no later than now. An input register needs a cycle
       won back elsewhere in the drain.
   * - ``dsn_window_memory``
     - ``arrival_ahead_i`` through the macro's free signal to
       ``g_bank[4].g_half[1].u_rmw.used`` (alone)
     - -203 on this tree (+295 before the rewrite for the formal size;
       the layout meets with +225)
     - The RTL forms each queue count for both values of ``free_i`` and
       lets the free signal pick one at the register, but in this netlist
       the free signal (509 loads on one buffer) selects the pop count ahead
       of a single adder chain into ``used``. We propose to keep the two
       sums apart as signals of their own, so that only the select is late,
       and to check in the netlist that they stay apart.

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

Two later paths of the window memory run through the flip combining
(``dsn_window_rmw``). The first ran from the queue head through the front-row
compare ``same_row`` into the enable of ``gather_mask`` and missed by 18 ps
in the whole top. The second ran from ``arrival_ahead_i`` through the
macro's free signal into ``used`` and ``filled`` and missed by 106 ps in the
unit alone. The free signal comes late from the departure decode, so every
queue count is now formed for both of its values and the free signal only
picks one at the register. The mask takes the row compare and the free
signal as its last two selects, and the flight registers follow the gather
while the access is idle, so the issue enables none of them. The count of
flips in each mask is kept one cycle behind the mask, from registered copies
of ``run_pops`` and ``same_row``, and the last step is added when the count
is read. An assertion compares it at every issue with a count kept in step
with the mask. The changes leave the cycle timing of the unit's ports as it
was. Alone the unit then meets with +295 ps
(``make synth-unit-dsn_window_memory``, 378,529 cells), and register to
register with +487 ps where it had +237 ps. With this change the whole top meets with +24 ps (``make synth``, commit
ed91241, in the whole-top table above).

Gate-level simulation
---------------------

``make gate-sim`` simulates the netlist that ``make synth`` assembles in
``build/syn_flow/dsn_fec``: the glue netlist of the top's own logic and the
unit netlists that its ``units.txt`` names. The cells are the ASAP7 RVT
models and ``empty.v`` of the flow scripts' platform (``verilog/stdcell``),
and the macros are the models in ``rtl/macros``. The cells run without their
timing, so this checks the function and the reset of the netlist, not its
timing. ``make gate-sim-lite`` and ``make gate-reset-lite`` run the same on
the netlist of ``make synth-lite`` in ``build/syn_lite/dsn_fec``. Like
``make pnr``, they are not part of CI. It fails on an unknown
control output after reset, a failing test, a run without its pass line, and
a missing netlist, unit netlist or cell model file.

The reset check (``dv/gate/dsn_gate_reset_tb.sv``) runs the whole netlist in
four states with no random start value, so every register and every macro
word starts unknown. ``rst_n`` is low from time zero for four clock cycles,
as in the top-level testbench. The specification sets no minimum, because
the assertion is asynchronous. The block leaves reset at the second rising
edge after ``rst_n`` rises, and from that edge on the testbench checks in
every cycle that the control outputs are known: ``rx_client_tvalid_o``,
``rx_client_tlast_o``, ``rx_client_tuser_o``, ``tx_client_tready_o``,
``tx_line_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o``. In the first
cycle after reset it reads ID, which must return 0xD5EC0100 without an
error, and then BUILD, which must be known. After that the transmit line is
looped back to the receive line with random client words for
``GATE_TRAFFIC`` cycles (5,000 by default), so that the control outputs are
also checked while the datapaths run on macros that started unknown. The
receiver delivers its first client words only after it has locked and the
receive latency (2,553 cycles) has passed, so a run of 4,000 cycles or more
fails when no receive client word has come out. On the RTL
(``make gate-reset-rtl``) the default run delivers 1,238 client words. With
1,000 cycles, the length used before, no receive client word came out.

The top-level test is the C++ testbench of ``dv/tb``, built as for
``make test-top-sim`` but without the queue probe (``TB_NO_SCOPE_TABLE``),
which reads internal scopes that a netlist does not have. It runs
``GATE_TEST``, by default ``loop_ber1e-3_full``. That is 30 frames from the
client through the transmitter and a line with a BER of 10⁻³ into the
receiver at one word a cycle, with every client word compared with the
model, so the component decoders correct errors in it. The runs on older
netlists below took ``loop_ber0_full``, the default then, in which nothing
is corrected. One testbench build of the
whole netlist would need about 20 GB by the estimate below (about 18 GB for
the 2.5 million cells of the lite build), more than our shared 24 GB machine
can give one job, so the test runs once for each of seven parts
(``GATE_PARTS``). The lite build has six, because it has no RS codecs. Its
``misc`` part has no RS encoder and it has no ``rsdecoder`` part. With
``GATE_CONFIG=lite`` the RTL units of a part come from
``rtl/dsn_fec_lite_syn.f`` with ``DSN_LITE`` defined, and the testbench is
built for the lite build. A part takes the glue
netlist, the netlists of its own units and the RTL of the other units, and
every unit netlist is in exactly one part. A unit built from RTL gets the
parameters that the top gives it (``SYN_PARAMS_NAME``, so
``OUTSTANDING=32`` for the scheduler) from a copy of its source in the
build folder, because the glue netlist instantiates it without parameters.
``GATE_RTL_ROOT`` names the tree whose RTL fills the parts, which must be
the tree the netlist was synthesized from, and ``GATE_NETLIST`` and
``GATE_ROOT`` can point at a netlist that another tree made.

The netlists of commit 632ea35 (the first two lines of the whole-top table)
are the ones of this tree, whose RTL has not changed since that commit. They
come from the whole-top timing run of that commit and were not synthesized
again. Before the runs we elaborated this tree's RTL for both builds, as
``make synth`` does, and compared the result with what each netlist was made
from. Both glue elaborations are identical to this tree's, every module of
each of the thirteen unit elaborations equals the module of that name in the
elaboration of its build (``tools/same_modules.tcl``, which does find the
changed scheduler modules of the f2c6353 netlists), and the sums of script,
constraints and libraries beside every netlist equal this tree's. Only the
scheduler, the aligner and the two glue netlists were synthesized on commit
632ea35. The other eleven unit netlists are earlier runs whose elaboration
is the same, and their sum files are dated after the netlists, so for those
eleven the sums do not show what their synthesis read. The constraints
changed in between only for the scheduler, the store and the aligner, and
constraints do not change what a netlist computes. The transmit framer and
the RS codecs of the full build are its own netlists. Its other units are
the same files as the lite build's, the component decoder included.

Each part ran ``loop_ber1e-3_full`` with seed 1, for 10,743 cycles in the
lite build and 10,748 in the full build, with this tree's RTL in the units
outside the part. In every part the line flipped 3,955 bits and the
receiver gave 6,632 client words equal to the model in data and flags,
6,255 of them inside the latency check at 2,553 cycles. Of the 472 payload
bits in error, 457 came in the warm-up and 15 in the last five blocks,
which the test leaves out, and none in the 2,380 words between, so the
decoders corrected every error they were given there. The runs went one at
a time on a shared six-core machine at a load of about 5 to 10. Builds give
the time of the whole build and the peak of its first step, and peaks are
resident memory. The lite parts were started with
``make gate-test-NAME GATE_CONFIG=lite`` and the netlist and build folder
of ``make gate-sim-lite``, which is what that target runs one after
another, and the full parts with ``make gate-test-NAME``.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Build
     - Run
     - Result
   * - Reset check, lite (``make gate-reset-lite``)
     - Whole lite top (2,517,860 cells)
     - 80 s and 4.0 GB with the run
     - 5,068 cycles
     - Pass. Every control output known from the end of reset to cycle
       5,068, ID read as 0xD5EC0100, 4,764 line words looped back and 1,243
       receive client words
   * - Reset check, full (``make gate-reset``)
     - Whole full top (2,839,165 cells)
     - 159 s and 4.5 GB with the run
     - 5,068 cycles
     - Pass. As above, with 4,759 line words and 1,238 receive client words
   * - Lite part ``misc`` (``make gate-test-misc GATE_CONFIG=lite``)
     - Sixteen component decoders, transmit framer, deframer and aligner
       (326,904 cells)
     - 27 s, 1.7 GB
     - 75 cycles/s, 0.5 GB
     - Pass
   * - Lite part ``scheduler``
     - Window scheduler (510,327 cells)
     - 154 s, 4.4 GB
     - 597 cycles/s, 2.1 GB
     - Pass
   * - Lite part ``memory``
     - Window memory (378,529 cells)
     - 65 s, 2.7 GB
     - 90 cycles/s, 1.0 GB
     - Pass
   * - Lite part ``store``
     - Syndrome store (794,306 cells)
     - 101 s, 5.8 GB
     - 164 cycles/s, 3.9 GB
     - Pass
   * - Lite part ``arrival``
     - Arrival syndromes (272,776 cells)
     - 45 s, 2.2 GB
     - 52 cycles/s, 0.7 GB
     - Pass
   * - Lite part ``encoder``
     - Staircase encoder (231,946 cells)
     - 58 s, 2.1 GB
     - 42 cycles/s, 0.6 GB
     - Pass
   * - Full part ``misc`` (``make gate-test-misc``)
     - Sixteen component decoders, transmit framer, RS encoder, deframer
       and aligner (364,922 cells)
     - 47 s, 2.1 GB
     - 53 cycles/s, 0.6 GB
     - Pass
   * - Full part ``rsdecoder``
     - RS decoder (267,373 cells)
     - 45 s, 2.2 GB
     - 83 cycles/s, 0.6 GB
     - Pass. The test runs in staircase mode, so the RS decoder corrects
       nothing in it
   * - Full part ``rsdecoder`` with ``rs_8_errors``
       (``make gate-test-rsdecoder GATE_TEST=rs_8_errors``)
     - RS decoder
     - 61 s, 2.2 GB
     - 71,709 cycles, 37 cycles/s, 0.6 GB
     - Pass. 63,546 receive words in RS mode equal to the model, with up to
       eight byte errors in a codeword corrected and the 60 words of the
       row with nine flagged uncorrectable
   * - Full part ``scheduler``
     - Window scheduler (510,327 cells)
     - 164 s, 4.5 GB
     - 279 cycles/s, 1.9 GB
     - Pass
   * - Full part ``memory``
     - Window memory (378,529 cells)
     - 67 s, 2.8 GB
     - 73 cycles/s, 1.1 GB
     - Pass
   * - Full part ``store``
     - Syndrome store (794,306 cells)
     - 119 s, 5.8 GB
     - 98 cycles/s, 3.8 GB
     - Pass
   * - Full part ``encoder``
     - Staircase encoder (231,946 cells)
     - 54 s, 2.2 GB
     - 37 cycles/s, 0.6 GB
     - Pass
   * - Full part ``arrival``
     - Arrival syndromes (272,776 cells)
     - 63 s, 2.2 GB
     - 55 cycles/s, 0.7 GB
     - Pass

The part cells are the sums of the unit netlists' own counts, without the
glue (3,096 cells in the lite build, 19,012 in the full build).

The netlists of commit f2c6353, before the router, the group budget and the
formal-size rewrites, ran as follows. Each part ran
``loop_ber1e-3_full`` with seed 1 for 10,743 cycles, with the RTL of the
same commit in the units outside the part. In every part that passed, the
line flipped 3,955 bits and the receiver gave 6,632 client words equal to
the model in data and flags, 6,255 of them inside the latency check at
2,553 cycles. Of the 472 payload bits in error, 457 came in the warm-up and
15 in the last five blocks, which the test leaves out, and none in the
2,380 words between, so the decoders corrected every error they were given
there. The machine ran at a load of about 25 on 8 cores, with two of these
jobs at a time. Builds give the time of the whole build and the peak of its
first step, and peaks are resident memory.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Build
     - Run
     - Result
   * - Reset check, lite (``make gate-reset-lite``)
     - Whole lite top (2,522,448 cells)
     - 382 s and 3.9 GB with the run
     - 5,068 cycles
     - Pass. Every control output known from the end of reset to cycle
       5,068, ID read as 0xD5EC0100, 4,764 line words looped back and 1,243
       receive client words
   * - Reset check, full (``make gate-reset``)
     - Whole full top (2,843,753 cells)
     - 313 s and 4.1 GB with the run
     - 5,068 cycles
     - Pass. As above, with 4,759 line words and 1,238 receive client words
   * - Lite part ``misc`` (``make gate-test-misc GATE_CONFIG=lite``)
     - Sixteen component decoders, transmit framer, deframer and aligner
       (326,897 cells)
     - 167 s, 1.9 GB
     - 17 cycles/s, 0.6 GB
     - Pass
   * - Lite part ``arrival``
     - Arrival syndromes (272,776 cells)
     - 176 s, 2.3 GB
     - 14 cycles/s, 0.7 GB
     - Pass
   * - Lite part ``encoder``
     - Staircase encoder (231,946 cells)
     - 134 s, 2.3 GB
     - 19 cycles/s, 0.7 GB
     - Pass
   * - Lite part ``memory``
     - Window memory (378,529 cells)
     - 147 s, 2.9 GB
     - 28 cycles/s, 1.2 GB
     - Pass
   * - Lite part ``scheduler``, with the kit's cell models
     - Window scheduler (512,802 cells)
     - 257 s, 4.6 GB
     - 2,072 cycles
     - Fail, a testbench fault (see below). Assertions of the RTL decoders
       failed in cycle 2,071 and the run stopped
   * - Lite part ``scheduler``, with our cell models
     - Window scheduler
     - 285 s, 4.3 GB
     - 474 cycles/s, 2.1 GB
     - Pass
   * - Lite part ``store``
     - Syndrome store (796,426 cells)
     - 148 s, 6.2 GB
     - 30 cycles/s, 4.3 GB
     - Pass
   * - Lite part ``misc`` again, with our cell models
     - as above
     - 66 s, 1.7 GB
     - 64 cycles/s, 0.5 GB
     - Pass
   * - Full part ``rsdecoder`` (``make gate-test-rsdecoder``), with our
       cell models
     - RS decoder (267,373 cells)
     - 72 s, 2.2 GB
     - 68 cycles/s, 0.6 GB
     - Pass. 10,748 cycles, the rest as in the lite parts. The test runs in
       staircase mode, so the RS decoder corrects nothing in it

The scheduler's part first failed. In cycle 2,071 the assertions of twelve
of the sixteen RTL decoders in that part failed together (``latency_a``,
``tag_a``, ``flips_packed_a`` and four others) and the run stopped. The
decoders run on the clock gates of the decode core, which are cells of the
glue netlist, and in this part they took their requests from the netlist of
the scheduler. The kit's flop models are tables whose outputs change in the
active region, while an RTL flop's output changes in the NBA region. With no
cell delays, the gated clock rises a step after the main clock, so a decoder
flop took the scheduler's new request instead of the one it was meant to
take. In the other parts the scheduler was RTL, so its requests changed late
enough, and at BER 0, the test of the older runs, the decoders never got a
request, so the fault did not show there. The testbench builds now take our
own models of the five sequential cells in the netlists
(``dv/gate/asap7_seq_models.v``), whose flops update like RTL flops and
whose clock gate is the cell's latch and AND, and with them the scheduler's
part passes. The reset check keeps the kit's models. The ``arrival``,
``encoder``, ``memory`` and ``store`` parts above ran with the kit's models,
before the change, and the ``misc`` part passed with both. A first run of
the full build's ``rsdecoder`` part with the kit's models was stopped
unfinished to free a slot for the scheduler's second run.

The lite parts were started with ``make gate-test-NAME`` and the variables
of ``make gate-sim-lite``, two at a time, which is what
``make gate-sim-lite`` runs one after another. In both reset checks the
control outputs were already known at the first sample in reset. The full netlist takes
every unit but the transmit framer and the RS codecs from the lite run, as
the same files, so the lite parts of the window memory, store, encoder,
scheduler, arrival unit, decoders, deframer and aligner also ran those unit
netlists of the full build, though with the lite glue around them.

The netlist of commit 6103fff (the eighth line of the whole-top table) was
simulated as far as the shared machine's memory allowed. Every run that was
started is listed. Peaks are resident memory.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Build
     - Run
     - Result
   * - Reset check (``make gate-reset``)
     - Whole top
     - not finished
     - not finished
     - Not decided. Stopped by the machine's out-of-memory killer twice,
       after 103 s at 3.6 GB and after 140 s at 3.4 GB resident, while other
       jobs held the rest of the 24 GB. Both were stopped before the
       testbench printed anything, so no cycle was checked.
   * - Part ``arrival`` (``make gate-test-arrival``)
     - Arrival syndromes (270,785 cells)
     - 117 s, 2.3 GB
     - 10 cycles/s, 0.8 GB
     - Pass. 10,748 cycles, 6,664 receive client words equal to the model,
       latency 2,553 cycles for every word
   * - Part ``misc`` (``make gate-test-misc``)
     - Sixteen component decoders, transmit framer, RS encoder, deframer
       and aligner
     - 67 s, 2.3 GB
     - 32 cycles/s, 0.8 GB
     - Pass. 10,748 cycles, 6,664 receive client words equal to the model,
       with the RTL of commit d59678b in the other units
   * - Part ``scheduler`` (``make gate-test-scheduler``)
     - Window scheduler
     - 221 s, 4.6 GB
     - 288 cycles/s, 2.2 GB
     - Pass. 10,748 cycles, 6,664 receive client words equal to the model,
       with the RTL of commit d59678b in the other units
   * - Parts ``memory``, ``store``, ``encoder`` and ``rsdecoder``
     - four unit netlists
     - not run
     - not run
     - Not run. Each waited for free memory, which the machine did not have
       before the time for this run was up.

The arrival part ran with the RTL of commit 6103fff in its other units. The
later parts ran on the tree of commit d59678b, which adds the window
memory change and later changes to the scheduler's issue stage and the RS
decoder, so the units outside each part were built from that RTL. The unit
netlists inside each part are those of commit 6103fff, and no port of any
unit changed in between, so the mix builds and runs as one design. The
netlist of commit 6103fff has therefore passed three of the seven
parts, and its reset from an unknown state has not been checked. The reset
checks of this tree's netlists, above, replace it.

The runs below took an earlier netlist of the full build (2,745,442 cells),
made from the tree of commit 368b8b0,
with the RTL of that commit in the parts. That RTL differs from this release
only in the scheduler's slot eviction after a flush. The machine was shared
and heavily loaded (a load of about 45 on 8 cores), so the times are long
and vary. Peaks are resident memory. Each part ran ``loop_ber0_full`` with
seed 1, 10,751 cycles, and each compared 6,664 receive client words with
the model without a difference. A first run of the store's part at half
length (``GATE_SCALE=0.5``) compared 3,094 words without a difference but
failed the test's own check for words after the warm-up, which that length
does not reach. Its binary then passed at full length.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Build
     - Run
     - Result
   * - Reset check
     - Whole top
     - 509 s and 4.7 GB with the run
     - 1,068 cycles
     - Failed before the aligner's fix: ``rx_client_tvalid_o``,
       ``rx_client_tlast_o`` and ``rx_client_tuser_o`` were unknown from
       cycle 313 to the end. Passes with the aligner's netlist after its
       reset change (see below).
   * - Part ``misc``
     - Sixteen component decoders, transmit framer, RS encoder, deframer
       and aligner (364,957 cells)
     - 55 s
     - 43 cycles/s
     - Pass
   * - Part ``scheduler``
     - Window scheduler (421,166 cells)
     - 385 s, 4.2 GB
     - 47 cycles/s, 1.9 GB
     - Pass
   * - Part ``memory``
     - Window memory (374,828 cells)
     - 169 s, 3.0 GB
     - 8 cycles/s, 1.3 GB
     - Pass
   * - Part ``arrival``
     - Arrival syndromes (270,785 cells)
     - 191 s, 2.4 GB
     - 4 cycles/s, 0.8 GB
     - Pass
   * - Part ``encoder``
     - Staircase encoder (231,946 cells)
     - 178 s, 2.3 GB
     - 4 cycles/s, 0.7 GB
     - Pass
   * - Part ``rsdecoder``
     - RS decoder (267,373 cells)
     - 263 s, 2.2 GB
     - 5 cycles/s, 0.7 GB
     - Pass
   * - Part ``store``
     - Syndrome store (795,424 cells)
     - 204 s, 6.3 GB
     - 55 cycles/s, 4.3 GB
     - Pass

The first reset check failed in the receive aligner. Its output word,
``valid`` included, became unknown in cycle 294, when the aligner first
confirmed the frame, and the deframer's outputs followed from cycle 313. The
RTL under the same testbench (``make gate-reset-rtl``) stayed known, and the
netlist started from random register values passed, so the unknown came
from a register without reset. We traced it to the older of the aligner's
two word registers. After reset the first valid word was searched together
with the word before it, which is unknown, so the search state could take
unknowns that the gates keep where the RTL's ``if`` hides them. In the hardware that first
search could at worst find a false candidate, which the next frame would
not confirm. The aligner's newer word register now has a reset, so the
older word of the first pair after reset is a known word. With the aligner
synthesized again from that change (``make synth-unit-dsn_rx_aligner``) and
the glue and the other ten unit netlists of the run above, the reset check
passes: every control output is known in every cycle from the end of reset
to cycle 1,068, and ID reads 0xD5EC0100 (``make gate-reset``, 190 s,
3.9 GB).

The RTL run also showed two assertions failing from an unknown start, though
the design was right in both cases. ``gate_holds_a`` of ``dsn_store_lane``
compares the next state of each syndrome set with its held state whenever the
set's clock gate is closed. The entries have no reset, so before a set is
first given to a block both sides are unknown, an unknown never equals
itself in four states, and the check failed in every cycle. The scheduler
clears a set whenever it gives the set out, and nothing written before that
clear survives it. The check now starts at each set's first clear after
reset, which a flag per set records. The flag has a reset and sits with the
assertions, so synthesis does not see it. ``a_cycles_count`` of
``dsn_perf_monitor`` failed once, in the first cycle after reset. The reset
is released at a clock edge, and ``disable iff`` reads the reset's value after
that edge, as the standard says, so the attempt that starts there is not
disabled although the counter was still held at zero. The Verilator runs of
``make test`` never reported it. The antecedent now also takes the sampled
reset, which leaves out that one attempt and no other. The random start
values of the Verilator tests showed neither failure. No register of the
design changed, because the new flag is in the assertion code, which
synthesis does not read.

We ran each changed assertion against a copy of the RTL with a planted fault
(deliberate test bugs, never in the tree), in the RTL run from an unknown
start with 5,000 cycles of traffic:

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Result
   * - The store lane's clock gate misses the last row port
     - ``gate_holds_a`` fails from cycle 1,667 in sets 0 to 3, the sets given
       out within the run. The formal bench, run from X, fails on it too.
   * - The cycle counter skips cycles with a frame start
     - ``a_cycles_count`` fails 17 times

``make test`` now runs the RTL of both builds from an unknown start
(``make test-xstart``). It is the reset check above on the RTL, with 5,000
cycles of traffic and every assertion on, so the receiver delivers client
words and the store's gate check runs once the first sets are given out.
A build fails on a simulator error report (a failed assertion included), an
unknown control output after reset, an exit status other than zero, a time-out
(``XSTART_WALL``) or a missing pass line, and the suite closes with one line
of passed and failed builds. On our shared machine at a load of about 24,
``make test-xstart JOBS=1`` took 78 s and 92 s of processor time for both
builds, the full build's run 47 s and the lite build's 30 s of processor
time, each under 1.2 GB resident. The simulator builds the model in about
2 s. Each build delivered about 1,240 client words in its 5,000 cycles.

A testbench build of the whole netlist was not tried. Builds of single
units with the simulator and a small harness of our own took 0.54 GB for 76,000 cells, 1.95 GB for 232,000
and 3.0 GB for 421,000, about 7 kB a cell, which gives about 20 GB for the
2.7 million cells of the top. Under an address space limit of 10 GB, parts
of 375,000 to 796,000 cells stopped at 3.0 to 5.8 GB resident, because the
build reserves far more address space than it uses. The store's part
stopped in the same way under 20 GB and built under 40 GB, so
``GATE_MEMORY`` is 40 GB.

Netlists of the release RTL
---------------------------

The gate-level runs and the whole-top timing use the unit netlists of commit
632ea35. After them, the arrival unit, the encoder and the window memory were
rewritten so that they also build at the formal size, with every full-size
table and figure meant to stay as it was. Their netlists were not made
again. Instead, the equivalence checker proves each of the three netlists of
632ea35 equal to the rewritten RTL, with ``make equiv PNR_UNIT=NAME`` and
``PNR_RESULTS`` and ``EQ_STAGES`` pointing at the synthesized netlist and its
stages, so that the check reads the synthesized netlist in place of a
routed one. The rest of the RTL in these netlists is unchanged since 632ea35.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Wall time
   * - ``dsn_sc_arrival``
     - 272,776
     - equivalent (exit 0)
     - 4 min 49 s
   * - ``dsn_sc_encoder``
     - 231,946
     - equivalent (exit 0)
     - 5 min 44 s
   * - ``dsn_window_memory``
     - 378,529
     - equivalent (exit 0), its 31 macros compared at their pins
     - about 8 min

The runs took two threads each for the arrival unit and the encoder, which
ran at the same time, and four for the window memory.

The encoder and the window memory were then laid out again from these
netlists (``make pnr-only PNR_UNIT=NAME PNR_CORES=2``, the two at once) and
their routed netlists checked against the rewritten RTL
(``make equiv PNR_UNIT=NAME``). Both layouts gave exactly the figures of the
results table above, which came from the same netlists: the encoder 264,769
cells, setup +1,321 / +1,734 ps and hold +11 / +6 ps, in 20 min 31 s with a
peak of 3.8 GB, and the window memory 486,062 cells, setup +241 / +548 ps
and hold +21 / +10 ps, in 40 min 31 s with a peak of 6.5 GB, each with
every net routed and no router DRC violation. The checker proved both
routed netlists equal to the rewritten RTL (encoder about 11 minutes,
window memory about 6 minutes, two threads each). The arrival unit's
routed netlist in the first results table is of the RTL before the rewrite.
The unit was later synthesized and laid out again on the present RTL, and
that routed netlist is proved equal to it (Reset timing in layout).

Units changed for four-lane mode
--------------------------------

The four-lane changes touch three units that the tables above give for the
release RTL: the receive aligner (its force out of frame), the transmit
framer (the overhead of rows 1 to 3) and the register file (the lane mode
and deskew registers). We synthesized, laid out and proved each of them
again on the RTL of commit 56b98b4, alone as before, with ``PNR_CORES=2`` and ``SYN_THREADS=2`` while the
machine's load average stood between 17 and 27. The lane aligner was
synthesized alone on commit 37f4382, from a file list of its own, before the
deskew unit had joined the top's lists.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis: cells, worst setup slack, layout estimate (ps)
     - Layout: cells, setup WC / BC, hold WC / BC (ps)
     - Router DRC, unrouted nets
     - Equivalence of the routed netlist
   * - ``dsn_rx_aligner``
     - 21,922, +158, +50
     - 26,400, +186 / +360, +14 / +6
     - 0, 0
     - equivalent (exit 0), 95 s
   * - ``dsn_tx_framer``
     - 75,562, +958, +590
     - 91,167, +518 / +736, +11 / +10
     - 0, 0
     - equivalent (exit 0), 62 s
   * - ``dsn_regs``
     - 2,784, +657, +654
     - 3,516, +709 / +852, +9 / +7
     - 0, 0
     - equivalent (exit 0), 5 s
   * - ``dsn_rx_lane_align``
     - 9,482, +1,071, +1,056
     - not laid out alone
     -
     -

The aligner, framer and register file layouts took 4 min 50 s, 7 min 49 s
and 1 min 22 s. The
framer's layout estimate fell from +814 to +590 ps, because the word index
now also picks the quarter that takes the overhead on the way into the
encoder word. Its worst path in the layout is still above +500 ps.

What was not run
----------------

- ``make synth`` takes a unit's earlier netlist when its elaboration, script,
  constraints and libraries are unchanged, because the synthesis tool gives
  the same netlist for the same inputs. The full-build figures above come
  from one such run on commit 6103fff, in which the store, the scheduler and
  both RS codecs were synthesized again and every other unit's netlist was
  taken from an earlier run whose elaboration matched.
- Neither whole netlist was built into one testbench, because by the
  estimate above the lite one alone needs about 18 GB, so the top-level test
  ran in six parts of the lite netlist and seven of the full one. Unit netlists meet each other only in the reset check, which
  runs the whole netlist with the kit's cell models and checks only that the
  control outputs are known, so a race like the one of the scheduler's part
  between two netlist units on different clocks would not show there.
- The synthesis tool times setup and recovery only, not hold, and gives no
  layout estimate for the assembled top.
- The whole top was not assembled again (``make synth``, ``make
  synth-lite``) on the RTL with registered borders. The whole-top figures
  above are of commit 632ea35 and its per-port budgets, and no gate-level
  run is of the present RTL of the store, the scheduler, the arrival unit
  or the decode core. Of these, only the arrival unit has a layout of the
  present RTL at full size, and the store and the scheduler have one at
  the formal size (Reset timing in layout).
- The syndrome store and the scheduler were laid out at the formal size
  only (see Reduced sizes). A layout of the scheduler
  at full size, on the netlist that meets alone, was started
  (``make pnr-only PNR_UNIT=dsn_window_scheduler`` with ``PNR_CORES=2``, a
  die of 692 µm at 15% utilization) and stopped for lack of time after
  39 minutes, at the start of the resizing after global placement. Global
  placement alone took 33 minutes with a peak of 5.2 GB. It ended with the
  worst 1% of the die at 1.12 times the routing target (1.96 early on) and
  a worst slack of -425 ps in the placer's own timing, before any repair.
  Whether the scheduler routes and meets timing at both corners at the full
  size is therefore not known.
- The store was not laid out at the full size. Alone at that size it still
  misses on ``upd_i`` in the reported slack, and a layout of about 800,000
  cells was not tried in the time and memory we had.
- ``make pnr-units`` was not run over its whole list on this tree. Only the
  two formal-size units went through it, and later the register file and
  the aligner as trials of the reset timing. The figures of Reset timing in
  layout and of Layouts of the changed units come from single runs of
  ``make pnr`` and ``make equiv``, at most two runs at a time, and
  ``make pnr-summary`` read their check logs. The window memory alone needs
  37 to 57 minutes and a peak of 6.5 GB.
- Every unit of ``PNR_UNITS`` has a layout with the reset timed (Reset
  timing in layout), but the store and the scheduler only at the formal
  size, so their recovery and removal at the full size are not known.
  ``make synth`` was not run with the
  reset nets taken as ideal, so recovery from the reset synchronizers at
  the whole top has not been timed. The assembly script's ideal reset nets
  were tried only on a small assembled netlist, one register driving
  ``rst_n`` of the error inserter's unit netlist. There the recovery from
  that register into the unit's 522 reset pins went from -2,002 ps
  (unbuffered, with a slew of 8 ns) to +2,985 ps, with the net taken as
  ideal across the unit border.
- The arrival unit once carried the far side of the scheduler's
  ``col_load_i`` budget (``col_load_o`` within 709 ps). Its synthesis with
  that budget (``make synth-unit-dsn_sc_arrival``, 272,776 cells) met it
  with +176 ps in the reported slack and missed by 200 ps in the layout
  estimate, and no layout was made under it. That budget is retired with
  the others, and both layouts of the unit take the common budgets.
- The window memory's earlier layout, on the RTL before the change to the
  flip combining, reached global routing with setup +83 ps at both corners
  and one hold endpoint 1 ps short at the slow corner. On the present RTL
  at 40% utilization it was stopped in global routing after its repair had
  left an overflow of 31,686 tracks. The layout in the table above is the
  first one of this RTL to finish.
- On the netlist of commit 6103fff the top-level test ran in three of the
  seven parts, and the reset check did not finish (see Gate-level
  simulation).
- Gate-level simulation ran on the synthesized netlists only, not on routed
  netlists, and without timing. The top-level test ran in each part, with
  RTL for the units outside it, never on a whole netlist at once, and only
  as ``loop_ber1e-3_full`` with seed 1, besides ``rs_8_errors`` in the RS
  decoder's part. The full ``misc`` part, which holds the RS encoder, did
  not run a test in RS mode.
