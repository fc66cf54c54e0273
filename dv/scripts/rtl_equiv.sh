#!/usr/bin/env bash
# Proves one module of rtl/ equal to its version at another commit
#
#   dv/scripts/rtl_equiv.sh MODULE [COMMIT] [PARAM=VALUE ...]
#
# Both versions are elaborated from rtl/dsn_fec.f and flattened. Signals of the same name
# are matched, registers included, so the proof covers rewrites that keep every register and
# its name. Each matched signal is proved equal on the assumption that the others are, then
# by induction, and the script exits 0 only when every one of them is proved. The router at
# full size needed over 9 GB in the simple proof step and was not proved this way.
set -euo pipefail

module=${1:?module name}
commit=${2:-main}
shift $(( $# < 2 ? $# : 2 ))
work=${EQUIV_BUILD:-build/equiv}/$module
root=$(git rev-parse --show-toplevel)

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$commit" rtl | tar -x -C "$work/gold"
cp -r "$root/rtl" "$work/gate/"

# Sources of a file list and of the lists it names, in order
sources() {
  local tree=$1 list=$2 line
  while read -r line; do
    case $line in
      -f\ *) sources "$tree" "${line#-f }" ;;
      *.sv) echo "$tree/$line" ;;
    esac
  done < "$tree/$list"
}

params=""
for setting in "$@"; do
  params="$params -G $setting"
done

# Each version is read, flattened and stashed on its own, since both have modules of the
# same names
read_version() {
  local name=$1
  echo "read_slang -D SYNTHESIS --unroll-limit=1000000 --top $module $params" \
    "$(sources "$work/$name" rtl/dsn_fec.f | tr '\n' ' ')"
  echo "hierarchy -top $module"
  echo "proc"
  echo "flatten"
  echo "memory -nomap"
  echo "memory_map"
  echo "opt_clean"
  echo "rename $module $name"
  echo "design -stash $name"
}

{
  read_version gold
  read_version gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "async2sync"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_struct"
  echo "equiv_simple"
  echo "equiv_induct"
  echo "equiv_status -assert"
} > "$work/equiv.ys"

if yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null; then
  grep -E 'Found [0-9]+ \$equiv cells' "$work/equiv.log" | tail -n 1
  echo "$module equal to $commit"
else
  grep -E 'Found [0-9]+ (\$equiv cells|unproven)|ERROR' "$work/equiv.log" | tail -n 3
  echo "$module not proved equal to $commit, see $work/equiv.log"
  exit 1
fi
