#!/usr/bin/env bash
# Top-level test runner

bin=$1
logs=$2
scale=$3
jobs=$4
shift 4
mkdir -p "$logs"
here=$(dirname "$0")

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
    seconds=$(( $(date +%s) - start ))
    echo "$seconds" > "$log.seconds"
    echo "finished $name seed $seed in $seconds s"
  else
    echo "testbench binary missing" > "$log"
    echo 1 > "$log.rc"
  fi
}

# Expected seconds of a test: its last run here, else the figure in the seconds file, else unknown (first)
seconds_file=${TEST_SECONDS:-$here/test_seconds.txt}
expected_seconds() {
  name=${1%%:*}
  seed=${1##*:}
  if [ -f "$logs/$name-$seed.log.seconds" ]; then
    cat "$logs/$name-$seed.log.seconds"
  elif [ -f "$seconds_file" ]; then
    awk -v name="$name" -v seed="$seed" -v scale="$scale" \
      '$1 == name && $2 == seed { found = 1; print int($3 * scale); exit } END { if (!found) print 1000000 }' \
      "$seconds_file"
  else
    echo 1000000
  fi
}

# Order the tests longest first, so that the last ones to start are short
order=$(for test in "$@"; do echo "$(expected_seconds "$test") $test"; done | sort -k1,1nr -s | cut -d' ' -f2)

# Keep the pool full, starting the next test as soon as one ends
for test in $order; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$test" &
done
wait

# Collect results in list order; a failure of a test listed in known_issues.txt is reported but does not fail the run
known_file=$here/known_issues.txt
passed=0
failed=0
unexpected=0
for test in "$@"; do
  name=${test%%:*}
  seed=${test##*:}
  log="$logs/$name-$seed.log"
  grep -E "^(TARGET|FIGURE|RESULT)" "$log" 2>/dev/null || echo "RESULT $name seed=$seed: FAIL (did not finish)"
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file" 2>/dev/null)
  if [ "$(cat "$log.rc" 2>/dev/null)" = "0" ] && grep -q "^RESULT .*: PASS" "$log"; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "REMOVABLE $name seed=$seed passes, so its line in the known issues can be removed"
    fi
  else
    failed=$((failed + 1))
    if [ -n "$reason" ]; then
      echo "KNOWN ISSUE $name seed=$seed: $reason"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
