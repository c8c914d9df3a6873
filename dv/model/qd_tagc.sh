#!/bin/sh
# Tag cache model runs

set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${THREADS:-0}
mkdir -p "$out"
fail=0
runs=0

# Build and check one configuration: name, WALK, LOOKS, PROGRESS, RAW_FILL, and the assertion that
# must fail, or nothing when the run must pass
run() {
  name=$1
  expect=$6
  runs=$((runs + 1))
  sed -e "s/^  WALK: .*/  WALK: $2;/" -e "s/^  LOOKS: .*/  LOOKS: $3;/" -e "s/^  PROGRESS: .*/  PROGRESS: $4;/" \
    -e "s/^  RAW_FILL: .*/  RAW_FILL: $5;/" "$here/qd_tagc.m" > "$out/qd_tagc_$name.m"
  rumur --quiet --threads "$threads" --pack-state off --scalarset-schedules off --deadlock-detection stuck \
    --set-capacity 2000000000 --output "$out/qd_tagc_$name.c" "$out/qd_tagc_$name.m"
  cc -std=c11 -O2 -mcx16 -o "$out/qd_tagc_$name" "$out/qd_tagc_$name.c" -lpthread
  echo "model $name: checking"
  start=$(date +%s)
  "$out/qd_tagc_$name" > "$out/qd_tagc_$name.log" 2>&1 || true
  seconds=$(($(date +%s) - start))
  states=$(grep -a -A2 'State Space Explored' "$out/qd_tagc_$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ -z "$expect" ]; then
    if grep -a -q 'No error found' "$out/qd_tagc_$name.log"; then
      echo "model $name: pass, $states ($seconds s)"
      return
    fi
    echo "model $name: FAIL, see $out/qd_tagc_$name.log"
  else
    # The old rule must give exactly this counterexample
    if grep -a -q "Assertion failed: .*: $expect\$" "$out/qd_tagc_$name.log"; then
      echo "model $name: pass, counterexample found as expected: $expect ($seconds s)"
      return
    fi
    echo "model $name: FAIL, the counterexample \"$expect\" was not found, see $out/qd_tagc_$name.log"
  fi
  fail=$((fail + 1))
}

run merged false 4 false false "an answered check sees the last tag stored to its granule before it"
run lookups false 4 false true ""
run walk true 2 true true ""

echo "$((runs - fail)) passed, $fail failed"
[ "$fail" -eq 0 ]
