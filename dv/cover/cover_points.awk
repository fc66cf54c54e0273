# Hit counts of the cover properties in dv/cover. Takes the cover sources, then the
# merged coverage data; a cover point with no hits or missing from the data fails,
# unless the list of known gaps (-v known=FILE) names it. A listed point that is hit
# fails too.

BEGIN {
  if (known != "") {
    while ((getline line < known) > 0) {
      if (line ~ /^#/ || line !~ /[^ \t]/) continue
      split(line, field, /[ \t]+/)
      gap[field[1]] = 1
    }
    close(known)
  }
}

FNR == 1 {
  data = FILENAME ~ /\.dat$/
}

!data && /^module / {
  module = $2
  sub(/[^A-Za-z0-9_].*/, "", module)
  next
}

!data && /^[ \t]*c_[A-Za-z0-9_]+[ \t]*:[ \t]*$/ {
  name = $1
  sub(/:.*/, "", name)
  key = module "." name
  if (!(key in expected)) {
    expected[key] = 1
    order[++points] = key
  }
  next
}

data && /\001t\002user\001/ {
  page = $0
  sub(/.*\001page\002v_user\//, "", page)
  sub(/\001.*/, "", page)
  # A module with type parameters is named with a suffix such as __pi4
  sub(/__.*/, "", page)
  name = $0
  sub(/.*\001o\002/, "", name)
  sub(/\001.*/, "", name)
  hits[page "." name] += $NF
  seen[page "." name] = 1
}

END {
  if (!points) {
    print "no cover property found in the cover sources"
    exit 1
  }
  for (i = 1; i <= points; i++) {
    key = order[i]
    if (!(key in seen)) {
      printf "%-56s %s\n", key, "MISSING from the data"
      missing++
    } else {
      if (key in gap) {
        printf "%-56s %12d%s\n", key, hits[key], (hits[key] > 0 ? "  HIT BUT LISTED AS A KNOWN GAP" : "  known gap")
        if (hits[key] > 0) wrong++
        known_gaps += (hits[key] == 0)
      } else {
        printf "%-56s %12d%s\n", key, hits[key], (hits[key] > 0 ? "" : "  NOT HIT")
      }
      if (hits[key] == 0) missing++
    }
  }
  for (key in gap) if (!(key in expected)) {
    printf "%-56s %s\n", key, "LISTED AS A KNOWN GAP BUT NOT IN THE SOURCES"
    wrong++
  }
  printf "cover points: %d of %d hit, %d of the misses listed as known gaps\n", points - missing, points, known_gaps
  exit (missing - known_gaps > 0 || wrong > 0)
}
