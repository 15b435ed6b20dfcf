#!/usr/bin/env bash
# Count test verdicts, letting listed known issues fail without failing the run
set -u
dir=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
for name in "$@"; do
  verdict=MISSING
  [ -e "$dir/$name.result" ] && read -r verdict _ <"$dir/$name.result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <(cut -d' ' -f1 "$known"); then
    echo "known issue: $name ($verdict)"
    known_failed=$((known_failed + 1))
  else
    echo "failed: $name ($verdict)"
    failed=$((failed + 1))
  fi
done
grep -h '^MEASURE' "$dir"/*.log 2>/dev/null || true

# Add up the CPU time of the named targets from their time files
for name in "$@"; do
  [ -e "$dir/$name.time" ] && tail -n 1 "$dir/$name.time"
done | awk '$6 ~ /^user/ { cpu += $4 + $7 } END { printf "CPU time of the targets: %.0f s user and system\n", cpu }'
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
