# Layout results of several units: tclsh syn/layout_summary.tcl LOGS UNIT...
#
# LOGS is the flow's log folder of the platform (logs/asap7). Each unit must
# have the output of layout_checks.tcl, complete and clean, or the run fails.

lassign $argv logs_dir
set units [lrange $argv 1 end]
if {$logs_dir eq "" || [llength $units] == 0} {
  puts stderr "usage: tclsh syn/layout_summary.tcl LOGS UNIT..."
  exit 2
}

set failed 0
puts [format "%-24s %9s %9s %5s %19s %19s  %s" unit cells unrouted drc \
  "setup WC/BC (ps)" "hold WC/BC (ps)" result]

foreach unit $units {
  set log [file join $logs_dir $unit base layout_checks.log]
  set misses {}
  array unset figure
  set figure(cells) -
  set figure(unrouted) -
  set figure(drc) -
  foreach corner {WC BC} {
    set figure(setup,$corner) -
    set figure(hold,$corner) -
  }
  set done 0

  if {![file exists $log]} {
    lappend misses "no layout_checks.log"
  } else {
    set handle [open $log r]
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^layout_checks cells (\d+)$} $line -> value]} {
        set figure(cells) $value
      } elseif {[regexp {^layout_checks unrouted_nets (\d+)$} $line -> value]} {
        set figure(unrouted) $value
      } elseif {[regexp {^layout_checks drc_violations (\d+)$} $line -> value]} {
        set figure(drc) $value
      } elseif {[regexp {^layout_checks (drc_report_\w+)} $line -> what]} {
        lappend misses $what
      } elseif {[regexp {^layout_checks corner (\w+) setup_ws (\S+) setup_tns \S+ hold_ws (\S+)} \
                   $line -> corner setup hold]} {
        set figure(setup,$corner) $setup
        set figure(hold,$corner) $hold
      } elseif {$line eq "layout_checks done"} {
        set done 1
      }
    }
    close $handle
  }

  foreach name {cells unrouted drc setup,WC setup,BC hold,WC hold,BC} {
    if {$figure($name) eq "-"} {
      lappend misses "no $name"
    } elseif {![string is double -strict $figure($name)]} {
      lappend misses "$name unread ($figure($name))"
    }
  }
  if {[file exists $log] && !$done} {
    lappend misses "checks ended early"
  }
  if {[string is integer -strict $figure(unrouted)] && $figure(unrouted) > 0} {
    lappend misses "unrouted nets"
  }
  if {[string is integer -strict $figure(drc)] && $figure(drc) > 0} {
    lappend misses "router DRC"
  }
  foreach name {setup,WC setup,BC hold,WC hold,BC} {
    if {[string is double -strict $figure($name)] && $figure($name) < 0} {
      lappend misses "negative [string map {, " "} $name]"
    }
  }

  if {[llength $misses] > 0} {
    set failed 1
    set result "FAIL: [join $misses {, }]"
  } else {
    set result pass
  }
  puts [format "%-24s %9s %9s %5s %19s %19s  %s" $unit $figure(cells) $figure(unrouted) \
    $figure(drc) "$figure(setup,WC) / $figure(setup,BC)" "$figure(hold,WC) / $figure(hold,BC)" \
    $result]
}

exit $failed
