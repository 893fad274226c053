#!/usr/bin/env bash
# Count results and apply the known-issues list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
known=$root/dv/known_failures.txt
pass=0
fail=0
xfail=0
for name in "$@"; do
  result=$(cat "$root/build/results/$name.result" 2>/dev/null || echo MISSING)
  listed=0
  if [ -f "$known" ] && grep -qE "^$name([[:space:]]|$)" "$known"; then
    listed=1
  fi
  if [ "$result" = "PASS" ]; then
    pass=$((pass + 1))
    [ $listed -eq 1 ] && echo "note: $name passes but is listed as a known failure"
  elif [ $listed -eq 1 ]; then
    xfail=$((xfail + 1))
    echo "known failure: $name"
  else
    fail=$((fail + 1))
    echo "FAILED: $name ($result)"
  fi
done
# List the ten slowest tests, and any that used more than a third of its wall-clock limit
echo "slowest tests (seconds, limit):"
for name in "$@"; do
  [ -f "$root/build/results/$name.time" ] && echo "$name $(cat "$root/build/results/$name.time")"
done | sort -k2,2nr | head -n 10 | awk '{ printf "  %-36s %6d s %6d s\n", $1, $2, $3 }'
for name in "$@"; do
  [ -f "$root/build/results/$name.time" ] || continue
  read -r seconds limit <"$root/build/results/$name.time"
  [ $((3 * seconds)) -le "$limit" ] || echo "note: $name took $seconds s, more than a third of its $limit s limit"
done
echo "$xfail known failures (listed in dv/known_failures.txt and the README)"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
