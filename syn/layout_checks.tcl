# Routing, router DRC and corner timing of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]

# Cells without fill
set cells 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![string match FILLER* $master] && ![string match DECAP* $master]} {
    incr cells
  }
}
puts "layout_checks cells $cells"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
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

# The router writes one entry per violation left after its last iteration. An
# empty file means none, a missing one that the router never finished.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set text [read $handle]
  close $handle
  set violations [regexp -all -line {^\s*violation type} $text]
  if {$violations == 0 && [string trim $text] ne ""} {
    puts "layout_checks drc_report_unread $drc_report"
  } else {
    puts "layout_checks drc_violations $violations"
  }
} else {
  puts "layout_checks drc_report_missing $drc_report"
}

foreach corner $::env(CORNERS) {
  puts [format "layout_checks corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Recovery and removal at the asynchronous resets. The timer must have them enabled, and
# its worst slack must already count them, so the line above covers them too.
puts "layout_checks recovery_removal_enabled $::sta_recovery_removal_checks_enabled"
set async_pins [all_registers -async_pins]
puts "layout_checks async_pins [llength $async_pins]"

# A pin held by a tie cell is constant and has no check. Every other one must be timed.
set tied 0
foreach pin $async_pins {
  set drivers [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] \
    -filter "direction == output"]
  if {[llength $drivers] == 1 &&
      [string match TIE* [get_property [get_cells -of_objects $drivers] ref_name]]} {
    incr tied
  }
}
set live [expr {[llength $async_pins] - $tied}]
puts "layout_checks async_pins_tied $tied"

proc async_slack {async_pins delay corner} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -to $async_pins \
    -group_path_count [llength $async_pins] -endpoint_path_count 1]
  set worst {}
  set total 0.0
  set failing 0
  set endpoints [dict create]
  foreach path_end $ends {
    dict set endpoints [get_full_name [get_property $path_end endpoint]] 1
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  return [list [dict size $endpoints] $worst $total $failing]
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    if {$live == 0} {
      puts "layout_checks corner $corner ${check}_untimed"
      continue
    }
    lassign [async_slack $async_pins $delay $corner] timed worst total failing
    if {$timed == 0} {
      puts "layout_checks corner $corner ${check}_untimed"
      continue
    }
    puts [format "layout_checks corner %s %s_ws %.2f %s_tns %.2f timed %d failing %d" \
      $corner $check $worst $check $total $timed $failing]
    if {$timed < $live} {
      puts "layout_checks corner $corner ${check}_pins_untimed [expr {$live - $timed}]"
    }
    if {$worst < [worst_slack -$delay -corner $corner] - 0.01} {
      puts "layout_checks corner $corner ${check}_outside_worst_slack"
    }
  }
}

# Worst endpoints of each corner
foreach corner $::env(CORNERS) {
  puts "layout_checks paths $corner setup"
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end
  puts "layout_checks paths $corner hold"
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end
  puts "layout_checks paths $corner recovery"
  report_checks -path_delay max -corner $corner -to $async_pins -group_path_count 5 -format end
  puts "layout_checks paths $corner removal"
  report_checks -path_delay min -corner $corner -to $async_pins -group_path_count 5 -format end
}
report_checks -path_delay max -corner WC -group_path_count 1
report_checks -path_delay min -corner BC -group_path_count 1
report_checks -path_delay max -corner WC -to $async_pins -group_path_count 1
report_checks -path_delay min -corner BC -to $async_pins -group_path_count 1
report_clock_skew -corner BC
puts "layout_checks done"
