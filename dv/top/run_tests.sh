#!/bin/sh
# Top-level test runner

bin=$1
logs=$2
scale=$3
jobs=$4
shift 4
mkdir -p "$logs"

# Run one test into its own log
run_one() {
  name=${1%%:*}
  seed=${1##*:}
  log="$logs/$name-$seed.log"
  echo "running $name seed $seed"
  if [ -x "$bin" ]; then
    start=$(date +%s)
    "$bin" +test="$name" +seed="$seed" +scale="$scale" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
    echo $? > "$log.rc"
    echo "finished $name seed $seed in $(( $(date +%s) - start )) s"
  else
    echo "testbench binary missing" > "$log"
    echo 1 > "$log.rc"
  fi
}

# Start the tests, a few at a time
running=0
for test in "$@"; do
  run_one "$test" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait
    running=0
  fi
done
wait

# Collect results in list order; a failure of a test listed in known_issues.txt is reported but does not fail the run
known_file=$(dirname "$0")/known_issues.txt
passed=0
failed=0
unexpected=0
for test in "$@"; do
  name=${test%%:*}
  seed=${test##*:}
  log="$logs/$name-$seed.log"
  grep -E "^(TARGET|RESULT)" "$log" 2>/dev/null || echo "RESULT $name seed=$seed: FAIL (did not finish)"
  if [ "$(cat "$log.rc" 2>/dev/null)" = "0" ] && grep -q "^RESULT .*: PASS" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file" 2>/dev/null)
    if [ -n "$reason" ]; then
      echo "KNOWN ISSUE $name seed=$seed: $reason"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
