#!/usr/bin/env bash
# Run one proof and report it on one line
set -uo pipefail

sby_file=$1
work=$2
limit=${3:-300}
name=$(basename "$sby_file" .sby)

# Read the mode, depth and engine from the job file
mode=$(awk '/^\[options\]/ {on = 1; next} /^\[/ {on = 0} on && $1 == "mode" {print $2}' "$sby_file")
depth=$(awk '/^\[options\]/ {on = 1; next} /^\[/ {on = 0} on && $1 == "depth" {print $2}' "$sby_file")
engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {$1 = $1; print; exit}' "$sby_file")
depth=${depth:-20}

# Say what kind of proof the engine gives
case "$mode:$engine" in
  prove:abc\ pdr*) kind="unbounded" ;;
  prove:smtbmc*) kind="unbounded, k-induction at depth $depth" ;;
  bmc:*) kind="bounded to depth $depth" ;;
  *) echo "formal: $name has mode '$mode' and engine '$engine', which this script does not know"; exit 1 ;;
esac

# Run the proof in its own folder
mkdir -p "$work"
rm -rf "${work:?}/$name"
timeout "$limit" sby -f -d "$work/$name" "$sby_file" > "$work/$name.log" 2>&1
status=$?
seconds=$(awk '/Elapsed clock time/ {gsub(/[()]/, "", $NF); print $NF; exit}' "$work/$name.log")

# Take the result only from the final line of the run
result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' "$work/$name.log" | tail -n 1)
if [ $status -eq 124 ]; then
  result="TIMEOUT"
elif [ -z "$result" ]; then
  result="UNPARSED"
fi

printf 'formal: %-12s %-8s %-18s %s, %s s\n' "$name" "$result" "$engine" "$kind" "${seconds:-?}"
if [ "$result" != "PASS" ] || [ $status -ne 0 ]; then
  grep -E 'failed assertion|Assert failed|ERROR|error:' "$work/$name.log" | head -n 5 | sed 's/^/        /'
  echo "        log $work/$name.log"
  exit 1
fi
