#!/usr/bin/env bash
# Count results and apply the known-issues list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)

# List the ten slowest tests, and any that used more than a third of its wall-clock limit
echo "slowest tests (seconds, limit):"
for name in "$@"; do
  [ -f "$root/build/results/$name.time" ] && echo "$name $(cat "$root/build/results/$name.time")"
done | sort -k2,2nr | head -n 10 | awk '{ printf "  %-36s %6d s %6d s\n", $1, $2, $3 }'
for name in "$@"; do
  [ -f "$root/build/results/$name.time" ] || continue
  read -r seconds limit _ <"$root/build/results/$name.time"
  [ $((3 * seconds)) -le "$limit" ] || echo "note: $name took $seconds s, more than a third of its $limit s limit"
done

# Count each test by the known-failure rule
"$root/scripts/verdict.sh" "$@"
