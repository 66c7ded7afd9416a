#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${2:?output folder}

SYNTH_HIERARCHY=1 "$here/synth.sh" "$@"

report=$out/hierarchy.rpt
if [[ ! -s $report ]]; then
  echo "error: report section hierarchy is missing or empty in $out/synth.log" >&2
  exit 1
fi

# own cells of each kept module, largest first, then the whole design
awk '
  /^=== design hierarchy ===/ { done = 1 }
  done && / cells$/ && !total { total = $1; area = $2 }
  !done && /^=== / { name = $2; next }
  !done && / cells$/ && name != "" { printf "%s %d %s\n", name, $1, $2; name = "" }
  END {
    if (total == "") exit 1
    printf "total %d %s\n", total, area
  }
' "$report" >"$out/cells_by_module.tmp" || {
  echo "error: no design total in $report" >&2
  exit 1
}
{
  grep -v '^total ' "$out/cells_by_module.tmp" | sort -k2,2nr
  grep '^total ' "$out/cells_by_module.tmp"
} | awk 'BEGIN { printf "%-40s %10s %12s\n", "module", "cells", "area_um2" } { printf "%-40s %10d %12s\n", $1, $2, $3 }' \
  >"$out/cells_by_module.txt"
rm -f "$out/cells_by_module.tmp"

sum=$(awk 'NR > 1 && $1 != "total" { sum += $2 } END { print sum + 0 }' "$out/cells_by_module.txt")
total=$(awk '$1 == "total" { print $2 }' "$out/cells_by_module.txt")
if [[ $sum -ne $total ]]; then
  echo "error: module cells add up to $sum, the design has $total" >&2
  exit 1
fi
cat "$out/cells_by_module.txt"
