#!/usr/bin/env bash
# usage: dv/top/build.sh RTL_FILE_LIST OUTPUT_FOLDER
# VERILATOR may name another front end that takes Verilator's options.
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 RTL_FILE_LIST OUTPUT_FOLDER" >&2
  exit 2
fi
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
filelist=$(realpath "$1")
mkdir -p "$2"
out=$(realpath "$2")
verilator=${VERILATOR:-verilator}
jobs=$(nproc)
flags="-std=c++17 -O2"

model_sources=("$here"/model/gsk_net.cpp "$here"/model/gsk_model.cpp
  "$here"/model/gsk_pcap.cpp "$here"/model/gsk_records.cpp "$here"/model/gsk_risk.cpp)
harness_sources=()
for source in "$here"/tb/*.cpp; do
  [ "$(basename "$source")" = harness_check.cpp ] || harness_sources+=("$source")
done

# self-checks of the model and the harness pieces, no RTL needed
g++ $flags -Wall -Wextra -o "$out/model_test" "${model_sources[@]}" "$here"/model/model_test.cpp
g++ $flags -Wall -Wextra -o "$out/harness_check" "${model_sources[@]}" \
  "$here"/tb/harness_check.cpp "$here"/tb/xgmii.cpp "$here"/tb/peer.cpp "$here"/tb/scoreboard.cpp

# file lists name paths from the repository root
cd "$root"
$verilator --cc --exe --build --assert --timing -Wno-fatal \
  --x-initial unique --x-assign unique \
  --top-module gsk_toe -f "$filelist" \
  -CFLAGS "$flags" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" -j "$jobs" \
  --Mdir "$out/obj" -o sim \
  "${harness_sources[@]}" "${model_sources[@]}"
echo "built $out/obj/sim, $out/model_test and $out/harness_check"
