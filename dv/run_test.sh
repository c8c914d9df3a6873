#!/usr/bin/env bash
# Unit test run against the known issues

folder=$1
test=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
known_file=${KNOWN_ISSUES:-$here/known_issues.txt}

# Find the reason given for this test, if it is listed
reason=""
if [ -f "$known_file" ]; then
  reason=$(awk -v folder="$folder" -v test="$test" \
    '$1 == folder && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$known_file")
fi

echo "== $folder $test"
"$@"
status=$?

if [ $status -eq 0 ]; then
  echo "RESULT $folder $test: PASS"
  if [ -n "$reason" ]; then
    echo "REMOVABLE $folder $test passes, so its line in the known issues can be removed"
  fi
  exit 0
fi
echo "RESULT $folder $test: FAIL (exit status $status)"
if [ -n "$reason" ]; then
  echo "KNOWN ISSUE $folder $test: $reason"
  exit 0
fi
exit 1
