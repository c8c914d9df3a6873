#!/bin/sh
# Tag cache model runs

set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${THREADS:-0}
mkdir -p "$out"
fail=0

# Build and check one configuration: name, WALK, LOOKS, PROGRESS, ANSWER
run() {
  name=$1
  sed -e "s/^  WALK: .*/  WALK: $2;/" -e "s/^  LOOKS: .*/  LOOKS: $3;/" -e "s/^  PROGRESS: .*/  PROGRESS: $4;/" \
    -e "s/^  ANSWER: .*/  ANSWER: $5;/" "$here/qd_tagc.m" > "$out/qd_tagc_$name.m"
  rumur --quiet --threads "$threads" --pack-state off --scalarset-schedules off --deadlock-detection stuck \
    --set-capacity 2000000000 --output "$out/qd_tagc_$name.c" "$out/qd_tagc_$name.m"
  cc -std=c11 -O2 -mcx16 -o "$out/qd_tagc_$name" "$out/qd_tagc_$name.c" -lpthread
  echo "model $name: checking"
  start=$(date +%s)
  "$out/qd_tagc_$name" > "$out/qd_tagc_$name.log" 2>&1 || true
  states=$(grep -a -A2 'State Space Explored' "$out/qd_tagc_$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if grep -a -q 'No error found' "$out/qd_tagc_$name.log"; then
    echo "model $name: pass, $states ($(($(date +%s) - start)) s)"
  else
    echo "model $name: FAIL, see $out/qd_tagc_$name.log"
    fail=$((fail + 1))
  fi
}

run lookups false 4 false true
run walk true 2 true true
run rerun false 4 false false

echo "$((3 - fail)) passed, $fail failed"
[ "$fail" -eq 0 ]
