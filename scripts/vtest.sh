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
log=$root/build/results/$name.log
mkdir -p "$root/build/results"
rm -f "$root/build/results/$name.result"

# Derive a numeric seed from the seed name
seed_name=$(printf '%s\n' $args | sed -n 's/^+seed_name=//p' | head -n 1)
[ -n "$seed_name" ] || seed_name=$name
seed=$(printf '%s' "$seed_name" | cksum | cut -d' ' -f1)
seed=$((seed % 2147483647 + 1))

# Every source file of a build, so that tests with the same sources share one build
sources() {
  local expect_list=0
  local token
  for token in $files $extra; do
    if [ $expect_list -eq 1 ]; then
      grep -v '^\s*\(#\|//\|$\)' "$token" | grep -v '^\s*[-+]'
      expect_list=0
      continue
    fi
    case $token in
      -f) expect_list=1 ;;
      -I*) ls "${token#-I}"/*.svh 2>/dev/null ;;
      -*) ;;
      *) echo "$token" ;;
    esac
  done
}

cd "$root"
key=$(printf '%s|%s|%s' "$top" "$files" "$extra" | cksum | cut -d' ' -f1)
out=$root/build/test/shared/$key
mkdir -p "$out"
# shellcheck disable=SC2046
digest=$({ printf '%s|%s|%s\n' "$top" "$files" "$extra"; cat $(sources) 2>&1; } | cksum | cut -d' ' -f1)

# One test builds while the others with the same sources wait for it, and a build
# that failed is not tried again for the same sources
exec 9>"$out/lock"
if [ -n "${VTEST_BUILD_ONLY:-}" ]; then
  # Leave a build that another test has started to that test
  flock -n 9 || exit 0
else
  flock 9
fi
if [ "$(cat "$out/failed" 2>/dev/null)" = "$digest" ]; then
  echo "[$name] build of these sources already failed (see $out/build.log)"
elif [ "$(cat "$out/digest" 2>/dev/null)" != "$digest" ] || [ ! -x "$out/Vsim" ]; then
  echo "[$name] building (top $top)"
  rm -f "$out/digest" "$out/failed"
  # Hold one of a few build places, one per 5 GB of memory, because a top-level build
  # takes about 2 GB to verilate and over 1 GB per compile job
  # Set VTEST_PLACE_DIR to one folder for every work tree of a machine to share the places
  places=${VTEST_BUILD_PLACES:-$(awk '/MemTotal/ { n = int($2 / 5242880); print (n < 1) ? 1 : n }' /proc/meminfo)}
  place_dir=${VTEST_PLACE_DIR:-$root/build/test}
  mkdir -p "$place_dir"
  while true; do
    for place in $(seq 1 "$places"); do
      exec 8>"$place_dir/place.$place"
      flock -n 8 && break 2
    done
    sleep 2
  done
  # Verilate first and compile in a second step, so that Verilator's memory is
  # freed before the C++ jobs start
  # shellcheck disable=SC2086
  if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      +define+BKN_ASSERT -x-initial unique -x-assign unique \
      -CFLAGS "-O1" -O2 --top-module "$top" -Mdir "$out" -o Vsim \
      $files $extra >"$out/build.log" 2>&1 &&
      make -C "$out" -f "V$top.mk" -j "${VTEST_BUILD_JOBS:-4}" >>"$out/build.log" 2>&1; then
    echo "$digest" >"$out/digest"
  else
    echo "$digest" >"$out/failed"
  fi
  exec 8>&-
else
  echo "[$name] sharing the build of top $top"
fi
flock -u 9
exec 9>&-
[ -z "${VTEST_BUILD_ONLY:-}" ] || exit 0

if [ "$(cat "$out/digest" 2>/dev/null)" != "$digest" ]; then
  tail -n 40 "$out/build.log"
  echo "TEST FAILED: build error" >"$log"
  echo "FAIL" >"$root/build/results/$name.result"
  echo "[$name] FAIL (build error, see $out/build.log)"
  exit 1
fi

echo "[$name] running (seed $seed_name = $seed)"
limit=${VTEST_TIMEOUT:-600}
# shellcheck disable=SC2086
timeout "$limit" "$out/Vsim" +verilator+rand+reset+2 +verilator+seed+$seed $args >"$log" 2>&1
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
