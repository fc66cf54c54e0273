# Checks that every module of a unit's own elaboration stands, with the same text, in
# the elaboration of the whole top: tclsh tools/same_modules.tcl UNIT_ELAB TOP_ELAB
#
# gatesyn names a module after its parameter values (name__hash) only where the design
# holds several sets of them, so names are taken without that suffix and the text itself
# is compared: each module of the unit must equal one of the top's modules of its name.
# Exit 0 if all match, 1 if not, 2 on a bad input.

proc plain_names {text} {
  regsub -all {__[0-9a-f]{8}\M} $text {} text
  return $text
}

proc read_modules {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set modules [dict create]
  set text [plain_names $text]
  set name ""
  set body {}
  foreach line [split $text "\n"] {
    if {$name eq ""} {
      if {[regexp {^module\s+([A-Za-z0-9_$]+)} $line -> name]} {
        set body [list $line]
      }
    } else {
      lappend body $line
      if {[regexp {^endmodule} $line]} {
        dict lappend modules $name [join $body "\n"]
        set name ""
      }
    }
  }
  if {$name ne ""} {
    puts stderr "same_modules: $path ends inside module $name"
    exit 2
  }
  return $modules
}

lassign $argv unit_file top_file
if {$unit_file eq "" || $top_file eq ""} {
  puts stderr "usage: tclsh tools/same_modules.tcl UNIT_ELAB TOP_ELAB"
  exit 2
}
foreach path [list $unit_file $top_file] {
  if {![file readable $path]} {
    puts stderr "same_modules: cannot read $path"
    exit 2
  }
}

set unit_modules [read_modules $unit_file]
set top_modules [read_modules $top_file]
if {[dict size $unit_modules] == 0} {
  puts stderr "same_modules: no module in $unit_file"
  exit 2
}

set differing {}
dict for {name texts} $unit_modules {
  if {![dict exists $top_modules $name]} {
    lappend differing "$name (not in the top)"
  } else {
    foreach text $texts {
      if {[lsearch -exact [dict get $top_modules $name] $text] < 0} {
        lappend differing $name
        break
      }
    }
  }
}

if {[llength $differing] > 0} {
  puts "same_modules: $unit_file differs from the top in: [join $differing {, }]"
  exit 1
}
puts "same_modules: [dict size $unit_modules] modules of $unit_file match the top"
exit 0
