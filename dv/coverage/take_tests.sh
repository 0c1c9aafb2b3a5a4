#!/bin/sh
# Usage: take_tests.sh DATA_DIR LABEL BINARY COUNTS_DIR LOG_DIR
# Adds the counts that a bench's own test run left under COUNTS_DIR to the
# coverage run in DATA_DIR, as if run_cov.sh had run its tests. The counts of
# a test are taken only when its log in LOG_DIR shows exit status 0 and a
# PASS line. A test that did not run, or passed without counts, stops the run.
set -u
data=$1
label=$2
binary=$3
counts=$4
logs=$5

tests=$("$binary" +list) || { echo "coverage: cannot list the tests of $binary"; exit 1; }
[ -n "$tests" ] || { echo "coverage: $binary lists no tests"; exit 1; }

taken=0
failed=0
missing=""
for name in $tests; do
  echo "$label $binary $name" >> "$data/jobs.txt"
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo none)
  if [ "$rc" = none ]; then
    missing="$missing $name"
  elif [ "$rc" = 0 ] && grep -q '^PASS' "$logs/$name.log"; then
    if [ ! -f "$counts/$name.dat" ]; then
      missing="$missing $name"
      continue
    fi
    for part in "$counts/$name".dat*; do
      cp "$part" "$data/points/$label.$(basename "$part")"
    done
    echo "PASS $label.$name" >> "$data/results.txt"
    taken=$((taken + 1))
  else
    echo "FAIL $label.$name (exit status $rc)" | tee -a "$data/results.txt"
    failed=$((failed + 1))
  fi
done

echo "coverage runs of $label taken from its test run: $taken passed, $failed failed and left out"
if [ -n "$missing" ]; then
  echo "coverage: no counts of$missing in $counts (did its test target run on the coverage build?)"
  exit 1
fi
[ "$taken" -gt 0 ]
