# Verilator configuration that turns coverage off in the `ifndef SYNTHESIS regions of the
# files named on the command line

BEGIN {
  print "`verilator_config"
}

FNR == 1 {
  depth = 0
  start = 0
}

/^[ \t]*`if(n?def)[ \t]/ {
  depth++
  if (!start && $1 == "`ifndef" && $2 == "SYNTHESIS") {
    start = FNR
    start_depth = depth
  }
  next
}

/^[ \t]*`endif/ {
  if (start && depth == start_depth) {
    name = FILENAME
    sub(/.*\//, "", name)
    printf "coverage_off -file \"*/%s\" -lines %d-%d\n", name, start, FNR
    start = 0
  }
  depth--
}

END {
  if (depth != 0) {
    print "unbalanced `ifdef in " FILENAME > "/dev/stderr"
    exit 1
  }
}
