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

# A figure is a plain decimal number, so that nan or inf is never read as a slack
proc is_number {text} {
  return [regexp {^-?[0-9]+(\.[0-9]+)?$} $text]
}

set failed 0
set row "%-24s %9s %9s %5s %19s %19s %19s %19s  %s"
puts [format $row unit cells unrouted drc "setup WC/BC (ps)" "hold WC/BC (ps)" \
  "recovery WC/BC (ps)" "removal WC/BC (ps)" result]

foreach unit $units {
  set log [file join $logs_dir $unit base layout_checks.log]
  set misses {}
  array unset figure
  set figure(cells) -
  set figure(unrouted) -
  set figure(drc) -
  set checks {setup hold recovery removal}
  foreach corner {WC BC} {
    foreach check $checks {
      set figure($check,$corner) -
    }
  }
  set enabled -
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
      } elseif {[regexp {^layout_checks corner (\w+) (recovery|removal)_ws (\S+) } \
                   $line -> corner check slack]} {
        set figure($check,$corner) $slack
      } elseif {[regexp {^layout_checks corner (\w+) ((recovery|removal)_\w+)( \d+)?$} \
                   $line -> corner what - count]} {
        lappend misses "[string map {_ " "} $what]$count $corner"
      } elseif {[regexp {^layout_checks recovery_removal_enabled (\S+)$} $line -> value]} {
        set enabled $value
      } elseif {$line eq "layout_checks done"} {
        set done 1
      }
    }
    close $handle
  }

  if {[file exists $log] && $enabled ne "1"} {
    lappend misses "recovery and removal checks not enabled ($enabled)"
  }
  set slacks {}
  foreach check $checks {
    lappend slacks $check,WC $check,BC
  }
  foreach name [list cells unrouted drc {*}$slacks] {
    set label [string map {, " "} $name]
    if {$figure($name) eq "-"} {
      lappend misses "no $label"
    } elseif {![is_number $figure($name)]} {
      lappend misses "$label unread ($figure($name))"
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
  foreach name $slacks {
    if {[is_number $figure($name)] && $figure($name) < 0} {
      lappend misses "negative [string map {, " "} $name]"
    }
  }

  if {[llength $misses] > 0} {
    set failed 1
    set result "FAIL: [join $misses {, }]"
  } else {
    set result pass
  }
  set columns {}
  foreach check $checks {
    lappend columns "$figure($check,WC) / $figure($check,BC)"
  }
  puts [format $row $unit $figure(cells) $figure(unrouted) $figure(drc) {*}$columns $result]
}

exit $failed
