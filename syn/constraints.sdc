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

# Synthesis returns the design as an object and the router as a name
set unit [current_design]
if {![regexp {^\w+$} $unit]} {
  set unit [get_name $unit]
}

# In a unit rst_n is a synchronized reset (rx_rst_n, tx_rst_n or sys_rst_n at the top),
# released by a register of the synchronizer, so it takes the budget of a data input.
# Only the top's own rst_n is asynchronous and has none.
set data_inputs [all_inputs -no_clocks]
if {$unit eq "dsn_fec"} {
  set data_inputs [delete_from_list $data_inputs [get_ports rst_n]]
}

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

# Border nets
#
# Every unit takes the common budgets above at every port. What a unit alone cannot see of a
# border net is its load and slew at the whole top, which we model where they are large.

switch -- $unit {
  dsn_window_scheduler -
  dsn_window_scheduler_formal {
    # At the whole top word_i arrives on the aligner's unbuffered INVx1 with 44 loads,
    # and its 563 ps slew costs the first gate here about 200 ps. Alone the port would
    # switch at once, so we give it that slew.
    set_input_transition 563 [get_ports word_i*]
  }
  dsn_syndrome_store -
  dsn_syndrome_store_formal {
    # The merge and placement of the crossing updates drive nets of 30 to 40 loads on x1
    # cells, which synthesis would leave to layout to buffer. A fanout limit has it build
    # the trees, so that the reported slack counts them.
    set_max_fanout 16 [current_design]
  }
  dsn_rx_aligner {
    # The receiving units present 39.6 fF on the widest word_o net at the whole top
    # (44 pins and their wire), which the output alone would not see.
    set_load 40 [get_ports word_o*]
  }
}

# The top's rst_n is asserted asynchronously and reaches the logic only through the
# reset synchronizers, whose outputs are timed into the flops they reset. Its own release
# is the synchronizers' job, so it is not timed.
if {$unit eq "dsn_fec"} {
  set_false_path -from [get_ports rst_n]
}

# The test mode input is static in operation and only holds the clock gates open.
# Units laid out alone have no such port, so the exception is only set where it exists.
set test_ports [get_ports -quiet test_mode_i]
if {[llength $test_ports] > 0} {
  set_false_path -from $test_ports
}
