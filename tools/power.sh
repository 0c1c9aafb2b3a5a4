#!/usr/bin/env bash
# Power script run in laypnr, which takes OpenSTA's commands.
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 SCRIPT LOG" >&2
  exit 2
fi
script=$1
log=$2
command -v laypnr >/dev/null || { echo "power: laypnr is not on PATH" >&2; exit 1; }

status=0
laypnr -exit -no_splash "$script" >"$log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  grep -E '^\[ERROR|^Error' "$log" | head -10 >&2 || true
  echo "power: failed with status $status, see $log" >&2
  exit "$status"
fi

# WARNINGS
# Every warning fails the run but LPN-0068, which says that no LEF was read.
# The power is taken from Liberty alone on purpose, with pin loads and no wires.
# A warning of the waveform reader (a clock period other than the SDC's, a bus
# it could not parse, no transitions on the clock) would leave activities wrong.
warnings=$(grep -E '^\[WARNING ' "$log" | grep -v -E '^\[WARNING LPN-0068\]' || true)
if [ -n "$warnings" ]; then
  echo "$warnings" | head -10 >&2
  echo "power: $(echo "$warnings" | wc -l) warnings, see $log" >&2
  exit 1
fi
