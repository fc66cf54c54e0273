# Routing and corner timing of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "layout_checks unrouted_nets $unrouted"

foreach corner $::env(CORNERS) {
  puts [format "layout_checks corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Worst endpoints of each corner
foreach corner $::env(CORNERS) {
  puts "layout_checks paths $corner setup"
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end
  puts "layout_checks paths $corner hold"
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end
}
report_checks -path_delay min -corner BC -group_path_count 1
