#!/usr/bin/env bash
# Run one test command and record its verdict
set -u
dir=$1
name=$2
shift 2
mkdir -p "$dir"
echo "== running $name"
if "$@" >"$dir/$name.log" 2>&1 && grep -q '^PASS' "$dir/$name.log"; then
  echo "PASS $name" | tee "$dir/$name.result"
  tail -n 5 "$dir/$name.log" | grep -E '^(MEASURE|PASS)' || true
  exit 0
fi
echo "FAIL $name" | tee "$dir/$name.result"
tail -n 20 "$dir/$name.log"
exit 1
