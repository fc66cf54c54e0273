#!/bin/bash
# File list of one gate-level testbench build: the glue netlist, the unit netlists named,
# and the RTL of every other unit.
# Usage: gate_files.sh OUT_DIR RTL_ROOT FILE_LIST GLUE UNIT_NETLISTS NETLIST_UNITS [UNIT:NAME=VALUE ...]
set -euo pipefail

out=$1
rtl_root=$2
file_list=$3
glue=$4
unit_netlists=$5
netlist_units=$6
shift 6

# Sources of a file list and of the lists it includes
expand() {
  local first second
  while read -r first second; do
    if [ "$first" = -f ]; then
      expand < "$rtl_root/$second"
    elif [ -n "$first" ] && [ "${first#+}" = "$first" ]; then
      echo "$first"
    fi
  done
}

# The defines of the build (DSN_LITE) go first, because the RTL units read the
# configuration from the package
mkdir -p "$out/rtl"
grep -h '^+define+' "$rtl_root/$file_list" > "$out/files.f" || true
for source in $(expand < "$rtl_root/$file_list"); do
  module=$(basename "$source" .sv)
  [ "$module" = dsn_fec ] && continue
  case " $netlist_units " in *" $module "*) continue ;; esac
  echo "$(cd "$rtl_root" && realpath "$source")" >> "$out/files.f"
done

# An RTL unit takes the parameters that the top gives it from a copy of its source with
# the defaults changed, because the glue netlist instantiates it without parameters
for setting in "$@"; do
  unit=${setting%%:*}
  name=${setting#*:}
  name=${name%%=*}
  value=${setting#*=}
  case " $netlist_units " in *" $unit "*) continue ;; esac
  source=$(grep "/$unit\.sv\$" "$out/files.f")
  copy="$out/rtl/$unit.sv"
  [ -f "$copy" ] || cp "$source" "$copy"
  sed -i -E "s/(parameter[[:space:]]+int[[:space:]]+unsigned[[:space:]]+$name[[:space:]]*=[[:space:]]*)[0-9]+/\1$value/" "$copy"
  grep -Eq "parameter[[:space:]]+int[[:space:]]+unsigned[[:space:]]+$name[[:space:]]*=[[:space:]]*$value\b" "$copy" \
    || { echo "gate_files: no parameter $name in $source"; exit 1; }
  sed -i "s|^$source\$|$(realpath "$copy")|" "$out/files.f"
done

echo "$glue" >> "$out/files.f"
for unit in $netlist_units; do
  netlist=$(grep "/$unit\.v\$" "$unit_netlists") || { echo "gate_files: no netlist of $unit"; exit 1; }
  echo "$netlist" >> "$out/files.f"
done
