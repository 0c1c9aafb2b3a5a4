#!/bin/sh
# Usage: run_cov.sh DATA_DIR PARALLEL LABEL[=NAME]:BINARY[:ARG[:ARG...]] ...
# LABEL=NAME runs the binary once as the test NAME, for a bench that runs all
# its groups in one process and lists none.
set -u
data=$1
parallel=$2
shift 2

rm -rf "$data"
mkdir -p "$data/logs" "$data/points"

# JOB LIST
jobs=$data/jobs.txt
: > "$jobs"
for entry in "$@"; do
  label=${entry%%:*}
  rest=${entry#*:}
  binary=${rest%%:*}
  args=
  [ "$rest" = "$binary" ] || args=$(echo "${rest#*:}" | tr ':' ' ')
  case $label in
    *=*)
      tests=${label#*=}
      label=${label%%=*}
      ;;
    *)
      tests=$("$binary" +list) || { echo "coverage: cannot list the tests of $binary"; exit 1; }
      [ -n "$tests" ] || { echo "coverage: $binary lists no tests"; exit 1; }
      ;;
  esac
  # xargs -L joins a line that ends in a blank to the next one
  for name in $tests; do echo "$label $binary $name${args:+ $args}" >> "$jobs"; done
done

# RUNS
# A test writes its counts under a temporary name, and they are kept only if
# it passes, so a failing test adds no coverage.
xargs -P "$parallel" -L 1 sh -c '
  data=$1 label=$2 binary=$3 name=$4
  shift 4
  base=$data/points/$label.$name
  log=$data/logs/$label.$name.log
  LDM_COV_FILE=$base.part timeout 900 "$binary" +test="$name" "$@" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then
    for part in "$base".part*; do
      [ -f "$part" ] && mv "$part" "$(echo "$part" | sed "s/\.part/.dat/")"
    done
    echo "PASS $label.$name"
  else
    rm -f "$base".part*
    echo "FAIL $label.$name (exit status $rc)"
  fi
' _ "$data" < "$jobs" > "$data/results.txt"

passed=$(grep -c '^PASS' "$data/results.txt")
failed=$(grep -c '^FAIL' "$data/results.txt")
grep '^FAIL' "$data/results.txt"
echo "coverage runs: $passed passed, $failed failed and left out"
[ "$passed" -gt 0 ]
