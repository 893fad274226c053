#!/usr/bin/env bash
# Build and run one Verilator test
# usage: vtest.sh NAME TOP "FILES" "ARGS" [CFLAGS_FILES]
set -u
name=$1
top=$2
files=$3
args=$4
extra=${5:-}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/test/$name
log=$root/build/results/$name.log
mkdir -p "$out" "$root/build/results"
rm -f "$root/build/results/$name.result"

# Derive a numeric seed from the seed name
seed_name=$(printf '%s\n' $args | sed -n 's/^+seed_name=//p' | head -n 1)
[ -n "$seed_name" ] || seed_name=$name
seed=$(printf '%s' "$seed_name" | cksum | cut -d' ' -f1)
seed=$((seed % 2147483647 + 1))

echo "[$name] building (top $top)"
cd "$root"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    +define+BKN_ASSERT -x-initial unique -x-assign unique \
    -CFLAGS "-O1" -O2 --top-module "$top" -Mdir "$out" -o "V$name" \
    $files $extra >"$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "TEST FAILED: build error" >"$log"
  echo "FAIL" >"$root/build/results/$name.result"
  echo "[$name] FAIL (build error, see $out/build.log)"
  exit 1
fi

echo "[$name] running (seed $seed_name = $seed)"
limit=${VTEST_TIMEOUT:-600}
# shellcheck disable=SC2086
timeout "$limit" "$out/V$name" +verilator+rand+reset+2 +verilator+seed+$seed $args >"$log" 2>&1
rc=$?
last=$(grep -E '^(TEST PASSED|TEST FAILED)' "$log" | tail -n 1)
if [ $rc -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
  echo "PASS" >"$root/build/results/$name.result"
  echo "[$name] PASS"
  exit 0
fi
[ $rc -eq 124 ] && echo "TEST FAILED: wall-clock time-out after ${limit}s" >>"$log"
tail -n 20 "$log"
echo "FAIL" >"$root/build/results/$name.result"
echo "[$name] FAIL (rc $rc)"
exit 1
