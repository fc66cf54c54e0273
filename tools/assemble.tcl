# Slow-corner timing of a top assembled from netlists:
# gatesyn tools/assemble.tcl TOP SDC OUT GLUE UNIT_LIST THREADS
#
# GLUE is the netlist of the top with the units as black boxes, and UNIT_LIST a file that
# names one unit netlist a line. The design is linked as written, so nothing is built
# again, and timed as one with the wires of the estimate, the reset nets taken as ideal.

lassign $argv top sdc_file out_dir glue_netlist unit_list threads

if {$top eq "" || $sdc_file eq "" || $out_dir eq "" || $glue_netlist eq "" || $unit_list eq ""} {
  puts stderr "usage: gatesyn tools/assemble.tcl TOP SDC OUT GLUE UNIT_LIST THREADS"
  exit 2
}
if {$threads eq ""} {
  set threads 4
}

if {![info exists ::env(SYNTH_LIB_FILES)] || [llength $::env(SYNTH_LIB_FILES)] == 0} {
  puts stderr "assemble.tcl: SYNTH_LIB_FILES is empty"
  exit 2
}
foreach lib $::env(SYNTH_LIB_FILES) {
  read_liberty $lib
}

set netlists [list $glue_netlist]
set handle [open $unit_list r]
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] ne ""} {
    lappend netlists [string trim $line]
  }
}
close $handle
foreach netlist $netlists {
  if {![file readable $netlist]} {
    puts stderr "assemble.tcl: no netlist $netlist"
    exit 2
  }
}
puts "netlists: [join $netlists { }]"

set_thread_count $threads
read_verilog {*}$netlists
link_design -as_written $top
read_sdc $sdc_file

# The synchronized resets reach their registers by nets that only layout buffers, as it
# does the clock. Unbuffered, one synchronizer drives a whole unit's registers and misses
# recovery by tens of nanoseconds, so those nets are ideal here. Recovery is still timed
# from every synchronizer into the registers it resets, and counts in the figures below.
set reset_nets [get_nets -of_objects [all_registers -async_pins]]
puts "reset nets taken as ideal: [llength $reset_nets]"
set_ideal_network $reset_nets

puts "==== recovery"
report_checks -to [all_registers -async_pins] -format end
report_checks -to [all_registers -async_pins] -path_count 1

puts "==== results"
report_results
report_wns -max
report_tns -max

puts "==== groups"
puts "from inputs"
report_checks -from [all_inputs] -format end
puts "to outputs"
report_checks -to [all_outputs] -format end
puts "register to register"
report_checks -from [all_registers] -to [all_registers] -path_count 100 -format end
report_checks -from [all_registers] -to [all_registers] -path_count 3

puts "==== cells"
report_cell_usage
report_design_area

puts "==== endpoints"
report_checks -path_count 300 -format end

# Every failing endpoint, so that misses can be counted by unit
puts "==== failing"
report_checks -slack_max 0 -path_count 1000000 -format end

puts "==== paths"
report_checks -path_count 30

puts "==== estimate"
report_estimate -path_count 4
