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

# Compile the test program at its own optimization level, where the top's tests set one. It is
# the longest coroutine of the top module's initial blocks and not on the simulation's hot path.
# No precompiled header is made at its level, so it reads the plain header.
program_rules() {
  local sources=()
  local file
  make_rules=()
  [ -n "$program_opt" ] || return 0
  for file in "$out/V${top}___024root__"[0-9]*.cpp; do
    case $file in *__Slow.cpp) ;; *) sources+=("$file") ;; esac
  done
  [ ${#sources[@]} -ne 0 ] || return 0
  file=$(awk '/^VlCoroutine .*___eval_initial__TOP__Vtiming.*\{$/ { start = FNR }
      /^}$/ && start { if (FNR - start > longest) { longest = FNR - start; name = FILENAME } start = 0 }
      END { print name }' "${sources[@]}")
  [ -n "$file" ] || return 0
  file=$(basename "$file" .cpp)
  make_rules=("--eval=$file.o: override CPPFLAGS += $program_opt"
    "--eval=$file.o: override VK_PCH_I_FAST = -include V${top}__pch.h")
  echo "[$name] compiling the test program ($file.cpp) at $program_opt"
}

cd "$root"
coverage=${VTEST_COVERAGE:-}
key=$(printf '%s|%s|%s|%s' "$top" "$files" "$extra" "$coverage" | cksum | cut -d' ' -f1)
out=$root/build/test/shared/$key
mkdir -p "$out"
verilator_options=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style
  +define+BKN_ASSERT -x-initial unique -x-assign unique -O2)
[ -z "$coverage" ] || verilator_options+=(--coverage-line --coverage-user dv/coverage_scope.vlt)
program_opt=${VTEST_PROGRAM_OPT:-}

# Compile the model at -O1 and the code that runs once (constructors, static init) at -O0.
# The levels go in OPT_FAST and OPT_SLOW, because verilated.mk puts CFLAGS after them.
compile_levels=("OPT_FAST=-O1" "OPT_GLOBAL=-O1" "OPT_SLOW=-O0")
TIMEFORMAT='%U %S'
# shellcheck disable=SC2046
digest=$({ printf '%s|%s|%s|%s|%s|%s\n' "$top" "$files" "$extra" "${verilator_options[*]}" "$program_opt" \
  "${compile_levels[*]}"
  cat $(sources) ${coverage:+dv/coverage_scope.vlt} 2>&1; } | cksum | cut -d' ' -f1)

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
  # A build with VTEST_FIRST_PLACE=2 leaves the first place to the top-level build of make test
  places=${VTEST_BUILD_PLACES:-$(awk '/MemTotal/ { n = int($2 / 5242880); print (n < 1) ? 1 : n }' /proc/meminfo)}
  first_place=${VTEST_FIRST_PLACE:-1}
  [ "$first_place" -le "$places" ] || first_place=$places
  place_dir=${VTEST_PLACE_DIR:-$root/build/test}
  mkdir -p "$place_dir"
  while true; do
    for place in $(seq "$first_place" "$places"); do
      exec 8>"$place_dir/place.$place"
      flock -n 8 && break 2
    done
    sleep 2
  done
  # Drop the objects when the options have changed, because make sees only file times
  flags="${verilator_options[*]}|$program_opt|${compile_levels[*]}"
  if [ "$(cat "$out/flags" 2>/dev/null)" != "$flags" ]; then
    rm -f "$out"/*.o "$out"/*.a "$out"/*.gch "$out/Vsim"
    echo "$flags" >"$out/flags"
  fi

  # Verilate first and compile in a second step, so that Verilator's memory is
  # freed before the C++ jobs start
  build_start=$(date +%s)
  # shellcheck disable=SC2086
  if { time verilator "${verilator_options[@]}" --top-module "$top" -Mdir "$out" -o Vsim \
      $files $extra >"$out/build.log" 2>&1; } 2>"$out/verilate.cpu" &&
      verilated=$(date +%s) &&
      program_rules &&
      { time make -C "$out" -f "V$top.mk" -j "${VTEST_BUILD_JOBS:-4}" "${compile_levels[@]}" \
        "${make_rules[@]}" >>"$out/build.log" 2>&1; } 2>"$out/compile.cpu"; then
    echo "$digest" >"$out/digest"
    verilate_cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$out/verilate.cpu")
    compile_cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$out/compile.cpu")
    echo "[$name] built top $top in $(($(date +%s) - build_start)) s" \
      "(verilated in $((verilated - build_start)) s, ${VTEST_BUILD_JOBS:-4} compile jobs," \
      "CPU $verilate_cpu s to verilate and $compile_cpu s to compile)"
    echo "$top $((verilate_cpu + compile_cpu))" >"$root/build/results/build.$key.cpu"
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

# Give each test its own coverage file, merged by make coverage
run_options=()
if [ -n "$coverage" ]; then
  mkdir -p "$root/build/coverage"
  rm -f "$root/build/coverage/$name.dat"
  run_options+=("+verilator+coverage+file+$root/build/coverage/$name.dat")
fi

echo "[$name] running (seed $seed_name = $seed)"
# The cycle watchdog of each testbench finds a hang. The wall-clock limit is only a safety net.
limit=${VTEST_TIMEOUT:-1800}
# Give coverage builds twice the limit, because their counters slow the model severalfold
[ -z "$coverage" ] || limit=$((limit * 2))
start=$(date +%s)
# shellcheck disable=SC2086
{ time timeout "$limit" "$out/Vsim" +verilator+rand+reset+2 +verilator+seed+$seed "${run_options[@]}" \
  $args >"$log" 2>&1; } 2>"$root/build/results/$name.cpu"
rc=$?
seconds=$(($(date +%s) - start))
cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$root/build/results/$name.cpu")
echo "$seconds $limit $cpu" >"$root/build/results/$name.time"
[ $rc -eq 124 ] && echo "TEST FAILED: wall-clock time-out after ${limit}s" >>"$log"
verdict=$(scripts/verdict.sh --log "$log" "$rc")
case $verdict in
  PASS)
    echo "PASS" >"$root/build/results/$name.result"
    echo "[$name] PASS in $seconds s, $cpu s of CPU (limit $limit s)"
    exit 0
    ;;
  MISS*)
    grep 'TARGET MISSED' "$log" | tail -n 20
    echo "MISS" >"$root/build/results/$name.result"
    echo "[$name] MISS (targets missed: ${verdict#MISS }) in $seconds s, $cpu s of CPU (limit $limit s)"
    exit 1
    ;;
esac
tail -n 20 "$log"
echo "FAIL" >"$root/build/results/$name.result"
echo "[$name] FAIL (rc $rc) in $seconds s, $cpu s of CPU (limit $limit s)"
exit 1
