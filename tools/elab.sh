#!/usr/bin/env bash
set -euo pipefail

synthesis=gatesyn

if ! command -v "$synthesis" >/dev/null 2>&1; then
  echo "error: synthesis tool $synthesis not found on PATH" >&2
  exit 127
fi

top=${1:?top}
shift

sources=()
for item in "$@"; do
  if [[ ! -f $item ]]; then
    echo "error: $item not found" >&2
    exit 1
  fi
  if [[ $item == *.f ]]; then
    sources+=(-f "$item")
  else
    sources+=("$item")
  fi
done

blackboxes=()
for module in ${ELAB_BLACKBOX:-}; do
  blackboxes+=(--blackbox "$module")
done

# latches, loops and undriven or multiply driven nets pass unless these rules are named
exec "$synthesis" lint \
  --top "$top" \
  --rules chip \
  --no-latches \
  "${blackboxes[@]}" \
  "${sources[@]}"
