#!/bin/sh
# Link model runs

set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${THREADS:-0}
mkdir -p "$out"
fail=0

# Build and check one configuration: name, OTHER_FLITS, RETRAIN, ONE_SIDED, RB_N
run() {
  name=$1
  sed -e "s/^  OTHER_FLITS: .*/  OTHER_FLITS: $2;/" -e "s/^  RETRAIN: .*/  RETRAIN: $3;/" \
    -e "s/^  ONE_SIDED: .*/  ONE_SIDED: $4;/" -e "s/^  RB_N: .*/  RB_N: $5;/" \
    "$here/qd_link.m" > "$out/qd_link_$name.m"
  rumur --quiet --threads "$threads" --pack-state off --scalarset-schedules off \
    --set-capacity 2000000000 --output "$out/qd_link_$name.c" "$out/qd_link_$name.m"
  cc -std=c11 -O2 -mcx16 -o "$out/qd_link_$name" "$out/qd_link_$name.c" -lpthread
  echo "model $name: checking"
  start=$(date +%s)
  "$out/qd_link_$name" > "$out/qd_link_$name.log" 2>&1 || true
  states=$(grep -a -A2 'State Space Explored' "$out/qd_link_$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if grep -a -q 'No error found' "$out/qd_link_$name.log"; then
    echo "model $name: pass, $states ($(($(date +%s) - start)) s)"
  else
    echo "model $name: FAIL, see $out/qd_link_$name.log"
    fail=$((fail + 1))
  fi
}

run replay true false false 4
run resync false true false 4
run one_sided false false true 2

echo "$((3 - fail)) passed, $fail failed"
[ "$fail" -eq 0 ]
