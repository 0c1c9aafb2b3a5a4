#!/usr/bin/env bash
# Runs one compiled model and checks its outcome against the expected one.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 VERIFIER RESULT EXPECTED" >&2
  exit 2
fi
verifier=$1
result=$2
expected=$3
name=$(basename "$verifier" .bin)
log=${result%.result}.log

start=$(date +%s.%N)
status=0
timeout 300 "$verifier" >"$log" 2>&1 || status=$?
end=$(date +%s.%N)
seconds=$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')

states=$(sed -n -E 's/^[[:space:]]*([0-9]+) states, ([0-9]+) rules fired.*/\1/p' "$log" | tail -n 1)
rules=$(sed -n -E 's/^[[:space:]]*([0-9]+) states, ([0-9]+) rules fired.*/\2/p' "$log" | tail -n 1)
if [ -z "$states" ]; then
  echo "$name: FAIL, no state count in $log (exit $status)" | tee "$result.fail"
  exit 1
fi

# A verifier exits 1 when it finds an error and 124 on the time limit.
if [ "$status" -eq 124 ]; then
  outcome="timeout"
elif [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
  outcome="pass"
elif [ "$status" -eq 1 ]; then
  outcome=$(grep -m 1 -A 2 "error trace for the error" "$log" | sed -n 3p | sed -E 's/^[[:space:]]+//')
  [ -n "$outcome" ] || outcome="error"
else
  outcome="crash (exit $status)"
fi

line="$name: $outcome, $states states, $rules rules, ${seconds} s"
if [ "$outcome" = "$expected" ]; then
  echo "$line, as expected" >"$result"
  cat "$result"
else
  echo "$line, expected $expected" | tee "$result.fail"
  exit 1
fi
