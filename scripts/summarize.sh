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

# Sum the CPU time of the tests and of the builds apart
test_files=()
for name in "$@"; do
  [ -f "$root/build/results/$name.cpu" ] && test_files+=("$root/build/results/$name.cpu")
done
build_files=()
for file in "$root"/build/results/build.*.cpu; do
  [ -f "$file" ] && build_files+=("$file")
done
test_cpu=$(cat /dev/null "${test_files[@]}" | awk '{ sum += $1 + $2 } END { printf "%.0f", sum }')
build_cpu=$(cat /dev/null "${build_files[@]}" | awk '{ sum += $2 } END { printf "%.0f", sum }')
echo "cpu: ${#test_files[@]} tests used $test_cpu s, ${#build_files[@]} builds $build_cpu s"

# Count each test by the known-failure rule
"$root/scripts/verdict.sh" "$@"
