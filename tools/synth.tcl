# Slow-corner synthesis of one module: gatesyn tools/synth.tcl TOP LIST SDC OUT THREADS [KEEP]
#
# LIST is a file list or a single source. The Liberty files come from SYNTH_LIB_FILES, in
# order. The first one sets the time unit, so the cell libraries (ps) must come before the
# macros (ns). KEEP is a list of module names whose borders stay in the netlist.
# SYNTH_PARAMETERS (NAME=VALUE words) sets parameters of the top, and SYNTH_BLACKBOXES
# names modules that are left as black boxes.

lassign $argv top file_list sdc_file out_dir threads keep_modules

if {$top eq "" || $file_list eq "" || $sdc_file eq "" || $out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP LIST SDC OUT THREADS \[KEEP\]"
  exit 2
}
if {$threads eq ""} {
  set threads 4
}
file mkdir $out_dir

# Libraries
if {![info exists ::env(SYNTH_LIB_FILES)] || [llength $::env(SYNTH_LIB_FILES)] == 0} {
  puts stderr "synth.tcl: SYNTH_LIB_FILES is empty"
  exit 2
}
foreach lib $::env(SYNTH_LIB_FILES) {
  read_liberty $lib
}

# Sizes that are fractions of a track block the router, and scan flops are not wanted
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# Sources from the file list. Nested lists are read in place: -f names a
# path from the current folder, -F one from the folder of the list.
set sources {}
set defines {}
set includes {}

proc read_file_list {path} {
  global sources defines includes
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f {
        read_file_list [lindex $words [incr index]]
      }
      -F {
        read_file_list [file join [file dirname $path] [lindex $words [incr index]]]
      }
      +define+* {
        foreach name [lrange [split $word "+"] 2 end] {
          if {$name ne ""} {
            lappend defines $name
          }
        }
      }
      +incdir+* {
        foreach folder [lrange [split $word "+"] 2 end] {
          if {$folder ne ""} {
            lappend includes $folder
          }
        }
      }
      default {
        lappend sources $word
      }
    }
  }
}

# A file list (.f), or one source such as an elaborated top
if {[file extension $file_list] eq ".f"} {
  read_file_list $file_list
} else {
  lappend sources $file_list
}

set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
foreach folder $includes {
  lappend read_options -include $folder
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting $::env(SYNTH_PARAMETERS) {
    lappend read_options -parameter $setting
  }
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend read_options -blackbox $module
  }
}
read_rtl {*}$read_options $sources

# Unit borders
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy {*}$keep_modules
}

# Registers keep the polarity of the text, which the equivalence check needs
set_design_rules -same_polarity
set_thread_count $threads

link_design $top
read_sdc $sdc_file

synthesize -stages $out_dir/stages

# Reports on standard output, which the make target keeps. They come before
# the netlist is written, because the design is handed over by write_netlist.
puts "==== results"
report_results
report_wns -max
report_tns -max

# Unit ports carry the common budget of the SDC, so paths from and to ports
# are told apart from those that start and end at registers
puts "==== groups"
puts "from inputs"
report_checks -from [all_inputs] -format end
puts "to outputs"
report_checks -to [all_outputs] -format end
puts "register to register"
report_checks -from [all_registers] -to [all_registers] -path_count 100 -format end
report_checks -from [all_registers] -to [all_registers] -path_count 3

# Worst path of each port bus, from which the budgets of a unit laid out alone are
# taken: an input's slack gives its path to the registers, an output's its arrival
puts "==== ports"
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [regsub {\[.*$} [get_name $port] {}] $port
  }
  foreach bus [lsort [dict keys $buses]] {
    puts "port $direction $bus bits [llength [dict get $buses $bus]]"
    if {$direction eq "input"} {
      report_checks -from [dict get $buses $bus] -format end
    } else {
      report_checks -to [dict get $buses $bus] -format end
    }
  }
}

puts "==== cells"
report_cell_usage
report_design_area

puts "==== endpoints"
report_checks -path_count 300 -format end

puts "==== paths"
report_checks -path_count 30

puts "==== estimate"
report_estimate -path_count 4

write_netlist $out_dir/$top.v
