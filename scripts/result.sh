#!/usr/bin/env bash
# Run one test command and record its verdict and its time
set -u
dir=$1
name=$2
shift 2
mkdir -p "$dir"

# Name the coverage file of every simulation that the command runs
export IBS_TEST=$name

echo "== running $name"
TIMEFORMAT="%R s wall, %U s user, %S s system"
status=0
{ time "$@" >"$dir/$name.log" 2>&1 || status=$?; } 2>"$dir/$name.time"
if [ "$status" -eq 0 ] && grep -q '^PASS' "$dir/$name.log"; then
  echo "PASS $name ($(cat "$dir/$name.time"))" | tee "$dir/$name.result"
  tail -n 5 "$dir/$name.log" | grep -E '^(MEASURE|PASS)' || true
  exit 0
fi
echo "FAIL $name ($(cat "$dir/$name.time"))" | tee "$dir/$name.result"
tail -n 20 "$dir/$name.log"
exit 1
