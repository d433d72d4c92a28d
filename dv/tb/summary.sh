#!/usr/bin/env bash
# usage: summary.sh [--data FILE] RESULT_DIR KNOWN_FAILURES TEST...
# Counts the results of a test run; a failing test listed as a known failure does not fail the run.
# With --data, a passing test must also have left FILE in its folder.
set -uo pipefail

data=
if [ "${1:-}" = --data ]; then
  data=$2
  shift 2
fi
dir=$1
known=$2
shift 2
passed=0
failed=0
expected=0

for test in "$@"; do
  result=$(cat "$dir/$test/result" 2> /dev/null || echo MISSING)
  if [ "$result" = PASS ] && [ -n "$data" ] && [ ! -s "$dir/$test/$data" ]; then
    result="PASS without $data"
  fi
  listed=$(awk -v name="$test" '$1 == name { print; exit }' "$known" 2> /dev/null)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    [ -n "$listed" ] && echo "note: $test passes but is listed as a known failure"
  elif [ -n "$listed" ]; then
    expected=$((expected + 1))
    echo "known failure: $listed"
  else
    failed=$((failed + 1))
    echo "failed: $test ($result)"
  fi
done

echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
