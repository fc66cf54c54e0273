# Timing constraints of dsn_fec, ASAP7 units (ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

# Port budgets: a third of the cycle outside, with a short minimum for hold
set_input_delay -clock clk -max [expr {$clock_period * 0.33}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is asserted asynchronously and released through the reset synchronizers,
# so only the synchronized copies are timed.
set_false_path -from [get_ports rst_n]

# The test mode input is static in operation and only holds the clock gates open.
# Units laid out alone have no such port, so the exception is only set where it exists.
set test_ports [get_ports -quiet test_mode_i]
if {[llength $test_ports] > 0} {
  set_false_path -from $test_ports
}
