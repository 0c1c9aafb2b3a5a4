#!/bin/sh
set -u
binary=$1
known=$2
logs=$3
parallel=$4
shift 4

mkdir -p "$logs"
if [ $# -eq 0 ] || [ "$1" = all ]; then
  tests=$("$binary" +list) || { echo "cannot list the tests of $binary"; exit 1; }
else
  tests=$*
fi
[ -n "$tests" ] || { echo "no tests to run"; exit 1; }

# Each test runs under a time limit, so a hang fails instead of stalling CI.
for name in $tests; do echo "$name"; done |
  xargs -P "$parallel" -I NAME sh -c \
    'timeout 600 "$1" +test=NAME > "$2/NAME.log" 2>&1; echo $? > "$2/NAME.rc"' _ "$binary" "$logs"

passed=0
failed=0
unexpected=0
for name in $tests; do
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo 99)
  line=$(grep -h -E '^(PASS|FAIL) ' "$logs/$name.log" | tail -1)
  if [ "$rc" = 0 ] && [ -n "$line" ]; then
    echo "$line"
    passed=$((passed + 1))
    continue
  fi
  [ -n "$line" ] || line="FAIL $name: exit status $rc, $(tail -3 "$logs/$name.log" | tr '\n' ' ')"
  failed=$((failed + 1))
  if grep -q "^$name " "$known" 2>/dev/null; then
    echo "$line (known issue)"
  else
    echo "$line"
    unexpected=$((unexpected + 1))
  fi
done
# A listed known issue is reported on a line of its own and does not count
# as a failure of the run.
known_failed=$((failed - unexpected))
if [ "$known_failed" -ne 0 ]; then
  echo "$known_failed known issues failed as listed in $known"
fi
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
