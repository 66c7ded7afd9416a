#!/usr/bin/env bash
# usage: dv/model/run_models.sh [build folder]
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
failures=0

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done
mkdir -p "$out" || exit 1

# run NAME MODEL EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or a pattern that the reported error must match
run() {
  local name=$1 model=$2 expect=$3
  shift 3
  local edits=() pair
  for pair in "$@"; do
    edits+=(-e "s/^\( *${pair%%=*}\): [a-z0-9]*;/\1: ${pair#*=};/")
  done

  local src=$out/$name.m log=$out/$name.log
  if [ ${#edits[@]} -eq 0 ]; then
    cp "$here/$model" "$src"
  else
    sed "${edits[@]}" "$here/$model" > "$src"
  fi
  for pair in "$@"; do
    if ! grep -q "^ *${pair%%=*}: ${pair#*=};" "$src"; then
      echo "$name: constant ${pair%%=*} not found" >&2
      failures=$((failures + 1))
      return
    fi
  done

  if ! rumur --deadlock-detection stuck --pack-state off -o "$out/$name.c" "$src" > "$out/$name.rumur.log" 2>&1 \
    || ! cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c" > "$out/$name.cc.log" 2>&1; then
    printf '%-34s %-6s %12s %8s\n' "$name" "BUILD" "-" "-"
    failures=$((failures + 1))
    return
  fi

  local start end rc
  start=$(date +%s.%N)
  timeout "$limit" "$out/$name" > "$log" 2>&1
  rc=$?
  end=$(date +%s.%N)

  local states seconds error verdict
  states=$(grep -oE '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | tr -d ' \t' | sed 's/states//')
  seconds=$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')
  error=$(grep -A 2 'error trace for the error' "$log" | sed -n '3p' | sed 's/^[[:space:]]*//')

  if [ "$rc" -eq 124 ]; then
    verdict=TIME
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$log" && [ "${states:-0}" -gt 0 ]; then
      verdict=PASS
    else
      verdict=FAIL
    fi
  elif [ "$rc" -ne 0 ] && printf '%s\n' "$error" | grep -qE "$expect"; then
    verdict=FOUND
  else
    verdict=MISSED
  fi

  printf '%-34s %-6s %12s %8s  %s\n' "$name" "$verdict" "${states:--}" "$seconds" "$error"
  case $verdict in
    PASS | FOUND) ;;
    *) failures=$((failures + 1)) ;;
  esac
}

printf '%-34s %-6s %12s %8s  %s\n' model result states seconds "first error"

# session transmit protocol
run tx_session gsk_tx_session.m pass
run tx_session_close gsk_tx_session.m pass \
  CLOSE_EVENTS=true TO_SESSION_CHANNEL=1
run tx_session_reorder gsk_tx_session.m pass \
  ORDERS=2 TO_PEER_CHANNEL=2 TO_SESSION_CHANNEL=1

# each session rule switched off
run tx_session_no_pin gsk_tx_session.m \
  'descriptor from a data block|differs from the committed stream' \
  PIN_ON_SELECT=false CLOSE_EVENTS=true TO_SESSION_CHANNEL=1
run tx_session_no_drain gsk_tx_session.m 'neither acknowledged nor handed' \
  DRAIN_ON_CLOSE=false CLOSE_EVENTS=true TO_SESSION_CHANNEL=1
run tx_session_no_abort_ack gsk_tx_session.m 'acknowledgment sent' \
  ACK_DUE_ON_ABORT=false TO_SESSION_CHANNEL=1
run tx_session_zero_window_persist gsk_tx_session.m 'deadlock' \
  PERSIST_ON_SHORT_WINDOW=false TO_SESSION_CHANNEL=1
run tx_session_rfc_window gsk_tx_session.m 'send window' \
  WINDOW_EDGE_KEPT=false

# trigger pipeline
run trigger_pipe gsk_trigger_pipe.m pass
run trigger_pipe_drain gsk_trigger_pipe.m pass \
  SWAPS=0 CHECK_DRAIN=true

# each pipeline rule switched off
run trigger_pipe_late_allocate gsk_trigger_pipe.m 'second order|inside the dedup window' \
  ALLOCATE_ON_COMPARE=false
run trigger_pipe_early_scrub gsk_trigger_pipe.m 'inside the dedup window' \
  SCRUB_AFTER_DRAIN=false
run trigger_pipe_entry_session gsk_trigger_pipe.m 'session other than' \
  COPY_OWN_SESSION=false
run trigger_pipe_slow_drop gsk_trigger_pipe.m 'has an outcome' \
  DROP_LEAVES_COMPARE=false

if [ "$failures" -ne 0 ]; then
  echo "$failures model run(s) failed" >&2
  exit 1
fi
