# Timing constraints of dsn_fec, ASAP7 units (ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]

# Hold takes 20 ps rather than the 60 ps of setup. Once the tree is built, the skew
# between our own registers is timed from it, so the margin only has to cover the
# skew to a neighbour's leaves and on-chip variation at the fast corner. With 60 ps
# every register-to-register copy missed hold there, because a register's
# clock-to-output at that corner is about 30 ps.
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

# Port budgets: a third of the cycle outside. Outputs are counted from the clock
# port, as before.
set_output_delay -clock clk -max [expr {$clock_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# Every input of a unit comes from a register of its neighbour, clocked from the
# same tree. We count input delays from the clock at one of our own registers on
# the undivided clock net, and model the neighbour's register by its shortest
# clock-to-output at the fast corner (30 ps, a DFFHQNx1 with one load). Counted
# from the port instead, an input would change a whole tree insertion delay before
# our registers see the edge, and hold repair would chain hundreds of picoseconds
# of buffers onto every input. The maximum keeps its budget and is counted from
# the same register, since the timer keeps one reference per port.
set neighbour_clock_pin {}
set register_clock_pins [all_registers -edge_triggered -clock_pins]
foreach pin [get_pins -quiet -of_objects [get_nets -quiet clk]] {
  if {[lsearch -exact $register_clock_pins $pin] >= 0} {
    set neighbour_clock_pin $pin
    break
  }
}

proc set_input_budget {ports max_delay} {
  global neighbour_clock_pin
  if {[llength $neighbour_clock_pin] > 0} {
    set_input_delay -clock clk -max $max_delay -reference_pin $neighbour_clock_pin $ports
  } else {
    set_input_delay -clock clk -max $max_delay $ports
  }
}

set_input_budget $data_inputs [expr {$clock_period * 0.33}]
if {[llength $neighbour_clock_pin] > 0} {
  set_input_delay -clock clk -min 30 -reference_pin $neighbour_clock_pin $data_inputs
} else {
  set_input_delay -clock clk -min 30 $data_inputs
}

# Border budgets from the whole top
#
# A unit laid out alone whose border path misses the common third of a cycle takes the
# budget of that path from the whole top instead. Each side is timed in its own unit
# netlist (make synth-unit-NAME, ports section of the log): the driver's arrival at its
# output and the receiver's path from its input to a register, setup included. What is
# left of the cycle less the setup uncertainty is split evenly, so the receiver's input
# delay and the driver's output delay add up to 3,065 ps. The minimum delays stay as
# above. The synthesis tool returns the design as an object and the router as a name.
set unit [current_design]
if {![regexp {^\w+$} $unit]} {
  set unit [get_name $unit]
}

# The synthesis tool aims at its own estimate of the layout, which starts every input
# path early by the depth of the clock tree it expects unless the clock is given a
# latency. Our inputs are counted from a register's clock pin and get no such head
# start, so in these two units, whose input paths are long, a zero latency keeps the
# estimate from spending that time. Once the tree is built its own delays count.
switch -- $unit {
  dsn_window_scheduler -
  dsn_window_scheduler_formal -
  dsn_syndrome_store -
  dsn_syndrome_store_formal {
    set_clock_latency 0 [get_clocks clk]
  }
}

# The two units laid out at the formal size (syn/formal) keep the budgets of the full
# size, which are the ones their borders must meet in the product.
switch -- $unit {
  dsn_window_scheduler -
  dsn_window_scheduler_formal {
    # Decoder responses leave the decoders' output registers after 98 ps and need
    # 2,239 ps from resp_i into the router's buffer and pick registers.
    set_input_budget [get_ports resp_i*] 462

    # The aligner's word leaves its output registers after 134 ps and needs 2,079 ps
    # from word_i into the row flags.
    set_input_budget [get_ports word_i*] 560

    # At the whole top word_i arrives on the aligner's unbuffered INVx1 with 44 loads,
    # and its 563 ps slew costs the first gate here about 200 ps. Alone the port would
    # switch at once, so we give it that slew.
    set_input_transition 563 [get_ports word_i*]

    # The column load comes 443 ps after the edge from the arrival unit's block
    # register and needs 2,090 ps from col_load_i into the row flags.
    set_input_budget [get_ports col_load_i*] 709

    # Far side of the store's upd_i, arriving_slot_i and col_slot_i
    set_output_delay -clock clk -max 2600 [get_ports upd_o*]
    set_output_delay -clock clk -max 2531 [get_ports arriving_slot_o*]
    set_output_delay -clock clk -max 1046 [get_ports col_slot_o*]
  }
  dsn_syndrome_store -
  dsn_syndrome_store_formal {
    # Updates leave the router's output registers after 99 ps and need 2,234 ps from
    # upd_i through the merges into the near and arriving-set queues.
    set_input_budget [get_ports upd_i*] 465

    # The arriving slot leaves its register in the scheduler after 110 ps and needs
    # 2,108 ps from arriving_slot_i into the arriving-set queues, once upd_i has its
    # budget above.
    set_input_budget [get_ports arriving_slot_i*] 534

    # The column slot is ready in the scheduler 1,880 ps after the edge, its latest
    # start being col_load_i, and needs 906 ps from col_slot_i into the lanes' stale
    # flags. With the common budget here the lanes' slot decode saw the slot early and
    # was left unbuffered, and the whole top missed on it.
    set_input_budget [get_ports col_slot_i*] 2019
  }
  dsn_bch_decoder {
    # Far side of the scheduler's resp_i
    set_output_delay -clock clk -max 2603 [get_ports resp_o*]
  }
  dsn_rx_aligner {
    # Far side of the scheduler's word_i
    set_output_delay -clock clk -max 2505 [get_ports word_o*]

    # The receiving units present 39.6 fF on the widest word_o net at the whole top
    # (44 pins and their wire), which the output alone would not see.
    set_load 40 [get_ports word_o*]
  }
  dsn_sc_arrival {
    # Far side of the scheduler's col_load_i
    set_output_delay -clock clk -max 2356 [get_ports col_load_o*]
  }
}

# The reset is asserted asynchronously and released through the reset synchronizers,
# so only the synchronized copies are timed.
set_false_path -from [get_ports rst_n]

# The test mode input is static in operation and only holds the clock gates open.
# Units laid out alone have no such port, so the exception is only set where it exists.
set test_ports [get_ports -quiet test_mode_i]
if {[llength $test_ports] > 0} {
  set_false_path -from $test_ports
}
