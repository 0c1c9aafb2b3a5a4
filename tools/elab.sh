#!/usr/bin/env bash
# Design-rule elaboration of one top; the verdict comes from tools/elab_check.py.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 OUT_DIR TOP FILE_LIST" >&2
  exit 2
fi
out=$1
top=$2
list=$3

log=$out/lint.log
record=$out/lint.run.json
rm -f "$log" "$record"

status=0
gatesyn --run-record "$record" lint \
  --top "$top" \
  --rules chip \
  --no-latches \
  --blackbox ldm_clk_gate \
  -f "$list" >"$log" 2>&1 || status=$?

exec python3 tools/elab_check.py "$log" "$record" "$status" tools/elab_waivers.txt
