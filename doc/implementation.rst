Implementation
==============

Daisen-FEC is synthesized for ASAP7 at the slow corner and laid out with the
stock OpenROAD flow scripts. The units below add up to about 2.9 million
cells (the decoder counted 16 times), 1.3 million of them in the syndrome
store, so layout takes one unit at a time from one config (``syn/config.mk``) and one constraint file (``syn/constraints.sdc``).
The commands of the synthesis tool, the router and the equivalence checker are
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

``make synth`` synthesizes the whole top ``dsn_fec`` from
``rtl/dsn_fec_syn.f`` with the ASAP7 RVT cells at the SS corner (NLDM) and
the Liberty views of ``fakeram7_256x256`` and ``fakeram7_256x32``. The borders
of the eleven units below are kept, so that the cell report counts each unit
alone. ``make synth-units`` synthesizes each unit on its own with the same
libraries and constraints, and ``make synth-unit-NAME`` does one. Each run
writes the netlist, the stages that guide the equivalence check, and a log
with cells, area, worst and total negative slack, the 300 worst endpoints,
the 30 worst paths, and the worst path from inputs, to outputs and between
registers. Everything goes to ``build/syn_flow``.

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

Synthesis at the slow corner, from ``make synth-units`` (each line is
``make synth-unit-NAME``):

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
     - 1,295,063
     - 117,312
     - 175,867
     - -94
     - +343
     - +42
   * - ``dsn_window_scheduler``
     - 251,451
     - 25,617
     - 33,069
     - -2,506
     - -1,696
     - -2,093
   * - ``dsn_window_memory``
     - 177,822
     - 33,961
     - 84,435
     - +215
     - +215
     - +140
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
     - 259,470
     - 38,385
     - 36,682
     - +263
     - +263
     - +15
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
with the change that we propose in the RTL. Slacks are the reported slack of
``make synth-unit-NAME`` at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 14 26 10 50

   * - Unit
     - Path
     - Slack (ps)
     - Proposed RTL change
   * - ``dsn_window_scheduler``
     - ``u_route.head_q`` to ``u_issue.token_q``, and to
       ``u_route.done_q``, ``level_q``, ``head_q`` and
       ``u_issue.route_out_q``
     - -1,696
     - In ``dsn_sched_route`` the head entry is read from the buffer, each
       flip's position is compared and reduced, its delta is looked up, and
       then a chain of 48 steps per lane counts the updates taken, before
       ``pop`` reaches the token counters of ``dsn_sched_issue``. Compute
       lane, entry, slot and delta of every flip when the result is written
       into ``buffer_q`` and keep those in the buffer. Pick the first four
       requests of a lane with a parallel prefix count, or four find-first
       stages on masked request vectors, in place of the serial
       ``picked`` counter. Register ``done_o`` so that the token update
       starts a new cycle. The in-flight count then drops one cycle later,
       which only delays issue.
   * - ``dsn_window_scheduler``
     - ``lane_ready_i`` to ``upd_o``
     - -2,506
     - The same picking chain lies between the port and the output, and at
       the top it continues into the merge and queue logic of the store.
       Register ``upd_o`` in the router and have the store's
       ``lane_ready_o`` mean room for two cycles of updates
       (``level_q <= DEPTH - 2 * PORTS`` in ``dsn_store_queue``), so that no
       path crosses from the store through the router and back.
   * - ``dsn_syndrome_store``
     - ``row_syn_i`` to ``g_lane[].u_lane.state_q`` and ``stale_q``
     - -94
     - The lane routing of arrival rows (the ``row_upd`` loop over
       ``ARRIVAL_ROWS``) and the slot and entry decode of the lane share a
       cycle with the 1,031 ps input budget. ``dsn_sc_arrival`` registers
       ``row_syn_o``, so at the top this path is likely to pass, but no
       whole-top figure shows it. To close it at the unit, register
       ``row_upd`` before the lanes and delay ``complete_o`` of
       ``dsn_sc_arrival`` by the same cycle, so that a set is still not
       issued before its last row is in.

Two units pass with little margin by the layout estimate. ``dsn_sc_encoder``
has 15 ps (``u_seg_syndrome.seg_q3`` to ``target_q``) and the syndrome store
42 ps, so a pipeline stage between the segment syndromes and the target
register of the encoder is worth planning now.

What was not run
----------------

- ``make synth`` on the whole top did not finish. It was stopped after 24.5
  minutes at 14 GB of memory, on a shared machine with 4 threads. The
  figures above are therefore per unit, and the top-level logic around the
  units (registers, monitor, error inserter, RS stages and the decode core
  wrapper) was not synthesized.
- Layout was run for five units. Three finished, ``dsn_rs_encoder`` was
  taken to global routing only, to try that stage, and ``dsn_window_memory``
  was stopped after 23 minutes in the clock tree step. Setup was met there
  (+1 ps at the slow corner), but the flow's hold repair stopped at its limit
  of 45,549 buffers with hold short by up to 354 ps at
  ``u_flip_in.input_flip``. The second repair had added 9,421 buffers and
  brought that to 126 ps when it was stopped. The clock reaches the
  registers of this unit up to 617 ps after the port, while an input may
  change 20 ps after the edge, so every input path needs a long chain of
  hold buffers. The other
  six units were not laid out.
- ``make equiv`` was run on the three routed units only.
- The lite build was not synthesized. No gate-level simulation of a netlist
  was run.
