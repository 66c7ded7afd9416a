#!/usr/bin/env bash
set -euo pipefail

synthesis=gatesyn
here=$(cd "$(dirname "$0")" && pwd)

if ! command -v "$synthesis" >/dev/null 2>&1; then
  echo "error: synthesis tool $synthesis not found on PATH" >&2
  exit 127
fi

top=${1:?top}
out=${2:?output folder}
shift 2

for name in SYNTH_LIBS SYNTH_DONT_USE SYNTH_SDC SYNTH_DEFINES SYNTH_RESET; do
  if [[ -z ${!name:-} ]]; then
    echo "error: $name is not set" >&2
    exit 2
  fi
done
for lib in $SYNTH_LIBS; do
  [[ -f $lib ]] || { echo "error: library $lib not found" >&2; exit 1; }
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# file lists expanded in order, each file once
expand() {
  local item=$1
  if [[ ! -f $item ]]; then
    echo "error: $item not found" >&2
    return 1
  fi
  if [[ $item == *.f ]]; then
    local entry
    while read -r entry; do
      entry=${entry%%//*}
      entry=${entry%%#*}
      [[ -n ${entry// /} ]] || continue
      expand "$entry" || return 1
    done <"$item"
  else
    realpath "$item"
  fi
}

: >"$out/sources.txt"
for item in "$@"; do
  expand "$item" >>"$out/sources.txt"
done
awk '!seen[$0]++' "$out/sources.txt" >"$out/sources.tmp"
mv "$out/sources.tmp" "$out/sources.txt"

export SYNTH_TOP=$top
export SYNTH_OUT=$out
export SYNTH_SOURCES=$out/sources.txt
export SYNTH_SDC=$(realpath "$SYNTH_SDC")
export SYNTH_LIBS SYNTH_DONT_USE SYNTH_DEFINES SYNTH_RESET
export SYNTH_PATHS=${SYNTH_PATHS:-2000}
export SYNTH_THREADS=${SYNTH_THREADS:-4}
export SYNTH_MARGIN=${SYNTH_MARGIN:-0}

log=$out/synth.log
status=0
"$synthesis" "$here/synth.tcl" >"$log" 2>&1 || status=$?
if ((status)); then
  grep -E '^(ERROR|Error)' "$log" >&2 || tail -n 20 "$log" >&2
  echo "error: synthesis of $top failed, see $log" >&2
  exit "$status"
fi

# one report file per section, each must hold something
rm -f "$out"/*.rpt
awk -v dir="$out" '
  /^@@ / { name = $2; if (name != "end") printf "" > (dir "/" name ".rpt"); next }
  name != "" && name != "end" { print > (dir "/" name ".rpt") }
' "$log"
for name in results area cells memories linked timing outputs; do
  if [[ ! -f $out/$name.rpt ]]; then
    echo "error: report section $name is missing from $log" >&2
    exit 1
  fi
done

# a design without memories or macros leaves those sections empty
for name in results area cells timing; do
  if [[ ! -s $out/$name.rpt ]]; then
    echo "error: report section $name is empty in $log" >&2
    exit 1
  fi
done
grep -q '^worst slack' "$out/results.rpt" || { echo "error: no worst slack in $out/results.rpt" >&2; exit 1; }
grep -q '^Endpoint' "$out/timing.rpt" || { echo "error: no timed path in $out/timing.rpt" >&2; exit 1; }

"$here/synth_summary.sh" "$top" "$out" | tee "$out/summary.txt"
