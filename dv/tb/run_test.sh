#!/usr/bin/env bash
# usage: run_test.sh OUT_DIR TEST BUILD CASE MONITORS -- SIMULATOR COMMAND...
# Generates the case, runs the simulation from the repository root and compares with the model.
# A test passes with exit 0, a PASS line, no error in the log and a clean model comparison.
set -uo pipefail

out=$1
test=$2
build=$3
case_name=$4
monitors=$5
shift 6

rm -rf "$out"
mkdir -p "$out"
args=("+TEST=$test" "+SEED=${SEED:-1}" "+OUT_DIR=$out")
verdict=PASS

if [ "$case_name" != none ]; then
  if ! python3 dv/model/vn_case.py gen --case "dv/tests/cases/$case_name.json" --out "$out" \
      > "$out/gen.log" 2>&1; then
    echo "$test: case generation failed" >> "$out/reason"
    verdict=FAIL
  fi
  args+=("+CASE_DIR=$out")
  [ "$monitors" != none ] && args+=("+MON_DIR=$out")
fi

if [ "$verdict" = PASS ]; then
  "$@" "${args[@]}" > "$out/sim.log" 2>&1
  status=$?
  if [ "$status" -ne 0 ]; then
    echo "simulation exit $status" >> "$out/reason"
    verdict=FAIL
  fi
  if ! grep -q "^PASS $test" "$out/sim.log"; then
    echo "no PASS line" >> "$out/reason"
    verdict=FAIL
  fi
  if grep -q -i -E "%Error|error:|assertion failed|^FAIL" "$out/sim.log"; then
    echo "error in the simulation log" >> "$out/reason"
    verdict=FAIL
  fi
fi

if [ "$verdict" = PASS ] && [ "$case_name" != none ]; then
  check=(python3 dv/model/vn_case.py check --case "dv/tests/cases/$case_name.json" --dir "$out"
         --build "$build")
  [ "$monitors" != none ] && check+=(--monitors "$monitors")
  if ! "${check[@]}" > "$out/check.log" 2>&1; then
    echo "model comparison failed" >> "$out/reason"
    verdict=FAIL
  fi
fi

echo "$verdict" > "$out/result"
if [ "$verdict" = PASS ]; then
  echo "PASS $test ($build), $SECONDS s"
else
  echo "FAIL $test ($build), $SECONDS s: $(paste -sd ';' "$out/reason")"
  grep -m 5 -i -E "%Error|error:|assertion failed|^FAIL|MISMATCH|MISSING" "$out/sim.log" "$out/check.log" \
    2> /dev/null | sed 's/^/  /'
  exit 1
fi
