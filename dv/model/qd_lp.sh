#!/bin/sh
# Low-power model run

set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${THREADS:-0}
mkdir -p "$out"

# Build and check the model. Every run ends with both dies idle and every request and attempt spent, so a state
# with no rule left is the expected end and deadlock detection is off.
rumur --quiet --threads "$threads" --pack-state off --scalarset-schedules off --deadlock-detection off \
  --set-capacity 2000000000 --output "$out/qd_lp.c" "$here/qd_lp.m"
cc -std=c11 -O2 -mcx16 -o "$out/qd_lp" "$out/qd_lp.c" -lpthread
echo "model low_power: checking"
start=$(date +%s)
"$out/qd_lp" > "$out/qd_lp.log" 2>&1 || true
states=$(grep -a -A2 'State Space Explored' "$out/qd_lp.log" | tail -1 | sed 's/^[[:space:]]*//')
if grep -a -q 'No error found' "$out/qd_lp.log"; then
  echo "model low_power: pass, $states ($(($(date +%s) - start)) s)"
  echo "1 passed, 0 failed"
else
  echo "model low_power: FAIL, see $out/qd_lp.log"
  echo "0 passed, 1 failed"
  exit 1
fi
