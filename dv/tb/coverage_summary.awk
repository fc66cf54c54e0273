# Line and branch coverage of the RTL sources in an lcov file. Prints one line for the
# whole RTL, and the table by file into `table` when set. With `limit` set, a figure
# below it fails.

/^SF:/ {
  file = substr($0, 4)
  rtl = file ~ /(^|\/)rtl\//
  sub(/.*\/rtl\//, "rtl/", file)
  if (rtl && !(file in seen)) {
    seen[file] = 1
    order[++files] = file
  }
  next
}

!rtl { next }

/^DA:/ {
  split(substr($0, 4), field, ",")
  key = file SUBSEP field[1]
  if (!(key in line_hit)) {
    line_hit[key] = 0
    lines[file]++
  }
  if (field[2] > 0 && !line_hit[key]) {
    line_hit[key] = 1
    lines_hit[file]++
  }
  next
}

/^BRDA:/ {
  split(substr($0, 6), field, ",")
  key = file SUBSEP field[1] SUBSEP field[2] SUBSEP field[3]
  if (!(key in branch_hit)) {
    branch_hit[key] = 0
    branches[file]++
  }
  if (field[4] != "-" && field[4] > 0 && !branch_hit[key]) {
    branch_hit[key] = 1
    branches_hit[file]++
  }
}

function percent(hit, total) {
  return total ? sprintf("%.1f%%", 100 * hit / total) : "n/a"
}

END {
  if (!files) {
    print name ": no RTL source in the coverage data"
    exit 1
  }
  if (table != "") {
    printf "%-36s %16s %8s %16s %8s\n", "file", "lines hit", "", "branches hit", "" > table
  }
  for (i = 1; i <= files; i++) {
    f = order[i]
    if (table != "") {
      printf "%-36s %16s %8s %16s %8s\n", f, (lines_hit[f] + 0) "/" (lines[f] + 0), percent(lines_hit[f], lines[f]),
             (branches_hit[f] + 0) "/" (branches[f] + 0), percent(branches_hit[f], branches[f]) > table
    }
    total_lines += lines[f]
    total_lines_hit += lines_hit[f]
    total_branches += branches[f]
    total_branches_hit += branches_hit[f]
  }
  if (table != "") {
    printf "%-36s %16s %8s %16s %8s\n", "total", total_lines_hit "/" total_lines, percent(total_lines_hit, total_lines),
           total_branches_hit "/" total_branches, percent(total_branches_hit, total_branches) > table
  }
  printf "%-12s lines %6d/%-6d %7s   branches %6d/%-6d %7s", name, total_lines_hit, total_lines,
         percent(total_lines_hit, total_lines), total_branches_hit, total_branches,
         percent(total_branches_hit, total_branches)
  low = 0
  if (limit != "") {
    low = 100 * total_lines_hit < limit * total_lines || 100 * total_branches_hit < limit * total_branches
    printf "   %s", low ? "below " limit "%" : "at least " limit "%"
  }
  printf "\n"
  exit low
}
