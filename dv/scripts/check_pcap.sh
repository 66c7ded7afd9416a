#!/usr/bin/env bash
# usage: check_pcap.sh [--allow tcp.analysis.NAME]... [--allow-peer tcp.analysis.NAME]...
#   [--block-mac MAC]... FILE.pcap...
# --allow takes a flag in both directions, --allow-peer only on frames whose
# source MAC is not one of the block's
set -euo pipefail

allowed=()
peer_allowed=()
block_macs=()
files=()
while [ $# -gt 0 ]; do
  case "$1" in
    --allow)
      allowed+=("$2")
      shift 2
      ;;
    --allow-peer)
      peer_allowed+=("$2")
      shift 2
      ;;
    --block-mac)
      block_macs+=("$2")
      shift 2
      ;;
    *)
      files+=("$1")
      shift
      ;;
  esac
done

if ! command -v tshark >/dev/null 2>&1; then
  echo "FAIL check_pcap: tshark not found"
  exit 2
fi
if [ ${#files[@]} -eq 0 ]; then
  echo "FAIL check_pcap: no capture given"
  exit 2
fi

analysis=(retransmission fast_retransmission spurious_retransmission
  out_of_order lost_segment ack_lost_segment window_update window_full
  zero_window zero_window_probe zero_window_probe_ack keep_alive
  keep_alive_ack duplicate_ack reused_ports)

if [ ${#peer_allowed[@]} -ne 0 ] && [ ${#block_macs[@]} -eq 0 ]; then
  echo "FAIL check_pcap: --allow-peer needs the block's MAC addresses"
  exit 2
fi
from_block="frame.number == 0"
for mac in "${block_macs[@]}"; do
  from_block="$from_block || eth.src == $mac"
done

# a flag outside the known list still fails unless allowed
allow_expr="frame.number == 0"
for name in "${allowed[@]}"; do
  allow_expr="$allow_expr || $name"
done
for name in "${peer_allowed[@]}"; do
  allow_expr="$allow_expr || ($name && !($from_block))"
done
filter="!(eth.fcs.status == 1) || ip.checksum.status == 0"
filter="$filter || tcp.checksum.status == 0 || udp.checksum.status == 0"
filter="$filter || _ws.malformed || (tcp.analysis.flags && !($allow_expr))"
for name in "${analysis[@]}"; do
  skip=0
  for permitted in "${allowed[@]}"; do
    [ "$permitted" = "tcp.analysis.$name" ] && skip=1
  done
  peer_only=0
  for permitted in "${peer_allowed[@]}"; do
    [ "$permitted" = "tcp.analysis.$name" ] && peer_only=1
  done
  if [ $skip -eq 0 ] && [ $peer_only -eq 1 ]; then
    filter="$filter || (tcp.analysis.$name && ($from_block))"
  elif [ $skip -eq 0 ]; then
    filter="$filter || tcp.analysis.$name"
  fi
done

# Payloads are decoded as plain data. Order payloads are random bytes, and a
# port or heuristic dissector (SAP on port 40000, SMPP) reports them malformed.
preferences=(-o eth.fcs:Always -o eth.check_fcs:TRUE -o ip.check_checksum:TRUE
  -o tcp.check_checksum:TRUE -o udp.check_checksum:TRUE
  -o tcp.analyze_sequence_numbers:TRUE
  --only-protocols frame,eth,ethertype,vlan,arp,ip,icmp,tcp,udp,data)

status=0
for file in "${files[@]}"; do
  if [ ! -s "$file" ]; then
    echo "FAIL check_pcap: $file missing or empty"
    status=1
    continue
  fi
  if ! total=$(tshark -r "$file" "${preferences[@]}" -T fields \
    -e frame.number 2>/dev/null | wc -l); then
    total=0
  fi
  if ! flagged=$(tshark -r "$file" "${preferences[@]}" -Y "$filter" \
    -T fields -e frame.number -e eth.src -e _ws.expert.message 2>/dev/null); then
    echo "FAIL check_pcap: tshark could not read $file"
    status=1
    continue
  fi
  count=$(printf '%s' "$flagged" | grep -c . || true)
  if [ "$total" -eq 0 ]; then
    echo "FAIL check_pcap: $file holds no frame"
    status=1
  elif [ "$count" -ne 0 ]; then
    echo "FAIL check_pcap: $file has $count flagged frames of $total"
    printf '%s\n' "$flagged" | head -20
    status=1
  else
    echo "ok check_pcap: $file, $total frames clean"
  fi
done
exit $status
