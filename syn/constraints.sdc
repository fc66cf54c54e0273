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
if {[llength $neighbour_clock_pin] > 0} {
  set_input_delay -clock clk -max [expr {$clock_period * 0.33}] -reference_pin $neighbour_clock_pin \
    $data_inputs
  set_input_delay -clock clk -min 30 -reference_pin $neighbour_clock_pin $data_inputs
} else {
  set_input_delay -clock clk -max [expr {$clock_period * 0.33}] $data_inputs
  set_input_delay -clock clk -min 30 $data_inputs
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
