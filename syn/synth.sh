#!/usr/bin/env bash
# Synthesize every unit of the top on ASAP7 and time it before placement
# usage: syn/synth.sh [unit module ...], by default every unit that bkn_top instantiates
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth
export TMPDIR=/tmp

fail() {
  echo "synth: $1"
  echo "synth: FAIL"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$root/rtl/bkn_top.f" ] || fail "rtl/bkn_top.f missing"
mkdir -p "$work"
files=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/^+/d' "$root/rtl/bkn_top.f" | sed "s|^|$root/|" | tr '\n' ' ')

# List the units
if [ $# -gt 0 ]; then
  units="$*"
else
  # Start with the smallest units, so that a long unit does not hold back the others
  units=$(sed -n 's/^\s*\(bkn_[a-z0-9_]*\)\s\+u_[a-z0-9_]*\s*(.*/\1/p' "$root/rtl/bkn_top.sv" | sort -u |
    while read -r unit; do echo "$(cat "$root"/rtl/"$unit"*.sv | wc -c) $unit"; done | sort -n | cut -d' ' -f2 | tr '\n' ' ')
fi
[ -n "$units" ] || fail "no unit found in rtl/bkn_top.sv"

# Name the modules that a unit takes as separately synthesized netlists, each listed after the
# modules that it keeps itself. Flattened, the 32 depth interpolators of bkn_raster gave ABC
# about a million gates and did not finish in the time limit. bkn_zs did not finish with only
# its interpolators kept, nor with its early lanes kept as well, so it keeps its early and late
# lanes, each with the interpolators inside. The eight pixel datapaths of bkn_blend took Yosys past the memory limit. Flattened,
# bkn_hiz ran out of memory in ABC, so it keeps its four interpolators and its four lanes. Every instance of a
# kept module has its default parameters, so one netlist serves them all.
kept_modules() {
  case $1 in
    bkn_raster) echo bkn_depth_sum bkn_raster_lane ;;
    bkn_hiz) echo bkn_depth_sum bkn_hiz_lane ;;
    bkn_zs) echo bkn_zs_lane bkn_zs_late ;;
    bkn_zs_late) echo bkn_depth_sum ;;
    bkn_raster_lane) echo bkn_depth_sum ;;
    bkn_blend) echo bkn_blend_pixel bkn_blend_f32 ;;
  esac
}

# Name the units that take their kept modules as timing models instead of netlists. Linked flat,
# bkn_zs came to 1.1 million instances, and its buffering did not finish in 40 minutes.
modelled() {
  case $1 in
    bkn_zs) return 0 ;;
  esac
  return 1
}

# Name the modelled unit that takes a module as a timing model
model_user() {
  local user
  for user in bkn_zs; do
    case " $(kept_modules $user) " in
      *" $1 "*) echo "$user" ;;
    esac
  done
}

# Synthesize and time one unit in its own flow directory
run_unit() {
  local unit=$1
  local dir=$work/$unit
  local kept
  kept=$(kept_modules "$unit")
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" BKN_ROOT="$root"
    DESIGN_NAME="$unit" VERILOG_FILES="$files" NUM_CORES=1 WORK_HOME="$dir" SYNTH_BLACKBOXES="$kept")
  local report=$dir/reports/asap7/$unit/base/bkn_timing.txt
  local results=$dir/results/asap7/$unit/base

  # Write a timing model of a module that a modelled unit keeps
  local model=
  if [ -n "$(model_user "$unit")" ]; then
    model=$results/${unit}_model.lib
  fi

  # Bring the netlists, or the timing models, of the kept modules up to date first
  local module
  local kept_netlists=()
  local models=()
  for module in $kept; do
    if modelled "$unit"; then
      models+=("$work/$module/results/asap7/$module/base/${module}_model.lib")
    fi
    if ! (run_unit "$module"); then
      echo "failed 0" >"$work/$module/status"
      return 1
    fi
    echo "done $(cat "$work/$module/seconds")" >"$work/$module/status"
    kept_netlists+=("$work/$module/results/asap7/$module/base/1_2_yosys.v")
  done
  mkdir -p "$dir"
  cd "$dir" || return 1

  # Keep a report, or a netlist, that is newer than its sources
  local netlist=$results/1_2_yosys.v
  local sources=("$root"/rtl/"$unit"*.sv "$root"/rtl/*pkg.sv "$root"/rtl/common/*.sv "$root"/syn/config.mk
    "$root"/syn/constraint.sdc "$root"/syn/blackbox.tcl)
  if [ -s "$report" ] && { [ -z "$model" ] || [ -s "$model" ]; } &&
      [ -z "$(find "${sources[@]}" "${kept_netlists[@]}" "${models[@]}" "$root"/syn/timing.tcl \
        "$root"/syn/compose.tcl "$root"/syn/describe.tcl -newer "$report" 2>/dev/null |
        head -n 1)" ]; then
    echo "synth: $unit is up to date"
    return 0
  fi
  local start=$SECONDS
  if [ -s "$netlist" ] && [ -z "$(find "${sources[@]}" -newer "$netlist" 2>/dev/null | head -n 1)" ]; then
    echo "synth: $unit netlist is up to date, timing again"
  else
    rm -rf "$dir/results" "$dir/logs" "$dir/reports" "$dir/objects"
    echo "synth: $unit started"
    # Stop at the netlist, because the flow's database step finds no LEF for a kept module
    if ! "${flow[@]}" "$netlist" >"$dir/synth.log" 2>&1; then
      echo "synth: $unit synthesis failed (log $dir/synth.log)"
      return 1
    fi
  fi
  rm -f "$report" "$results/1_2_linked.v"

  # Time a modelled unit in OpenSTA against the models of its kept modules
  if modelled "$unit"; then
    local libs
    libs=$("${flow[@]}" print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
    mkdir -p "$(dirname "$report")"
    if ! BKN_LIBS="$libs ${models[*]}" BKN_MODEL_CELLS="$kept" BKN_NETLIST=$netlist \
        BKN_SDC="$root/syn/constraint.sdc" BKN_REPORT=$report \
        BKN_PATH_REPORT=$(dirname "$report")/bkn_worst_paths.txt DESIGN_NAME=$unit \
        sta -no_init -no_splash -exit "$root/syn/compose.tcl" >"$dir/timing.log" 2>&1; then
      echo "synth: $unit timing failed (log $dir/timing.log)"
      return 1
    fi
    echo $((SECONDS - start)) >"$dir/seconds"
    echo "synth: $unit done"
    return 0
  fi

  # Time the unit together with the netlists of its kept modules
  if [ -n "$kept" ]; then
    cat "$netlist" "${kept_netlists[@]}" >"$results/1_2_linked.v"
  fi
  if ! BKN_TIMING_MODEL=$model "${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=bkn_timing \
      >"$dir/timing.log" 2>&1; then
    echo "synth: $unit timing failed (log $dir/timing.log)"
    return 1
  fi
  echo $((SECONDS - start)) >"$dir/seconds"
  echo "synth: $unit done"
}
export -f run_unit kept_modules modelled model_user
export root work files FLOW_HOME TMPDIR

# Bound every unit in time and address space, so that a unit that cannot finish fails
# instead of stalling the run or the machine
limit_unit() {
  local unit=$1
  local dir=$work/$unit
  mkdir -p "$dir"
  rm -f "$dir/status"
  local start=$SECONDS
  timeout --kill-after=30 "$SYNTH_TIMEOUT" prlimit --as="$SYNTH_MEMORY" bash -c "run_unit $unit"
  local code=$?
  local spent=$((SECONDS - start))
  case $code in
    0) echo "done $spent" >"$dir/status" ;;
    124 | 137) echo "timeout $spent" >"$dir/status"
      echo "synth: $unit stopped after ${spent} s (limit ${SYNTH_TIMEOUT} s)" ;;
    *) echo "failed $spent" >"$dir/status" ;;
  esac
}
export -f limit_unit
export SYNTH_TIMEOUT=${SYNTH_TIMEOUT:-1500}
export SYNTH_MEMORY=${SYNTH_MEMORY:-$((6 * 1024 * 1024 * 1024))}

# Run one unit at a time unless told otherwise, because memory is shared
echo "synth: units $units"
echo "synth: logs and reports under $work, ${SYNTH_TIMEOUT} s and $((SYNTH_MEMORY >> 30)) GB per unit"
# Print only the summary of the last runs when asked
if [ -z "${SYNTH_SUMMARY:-}" ]; then
  printf '%s\n' $units | xargs -P "${SYNTH_JOBS:-1}" -I{} bash -c 'limit_unit {}'
fi

# Print what was measured, and fail where a unit has no report
status=0
echo "synth: clock 3125 ps, corner WC, before placement, reset paths not timed"
printf '%-18s %9s %6s %11s %9s %6s %8s %7s  %s\n' unit cells macros area_um2 slack_ps depth failing \
  seconds "worst path"
listed=$(for unit in $units; do kept_modules "$unit"; echo "$unit"; done | awk '!seen[$0]++' | tr '\n' ' ')
for unit in $listed; do
  report=$work/$unit/reports/asap7/$unit/base/bkn_timing.txt
  read -r outcome spent <"$work/$unit/status" 2>/dev/null || outcome=missing
  if [ "$outcome" != done ] || [ ! -s "$report" ] || ! grep -q '^design ' "$report"; then
    printf '%-18s  FAILED: %s after %s s, no timing report\n' "$unit" "$outcome" "${spent:-0}"
    status=1
    continue
  fi
  spent=$(cat "$work/$unit/seconds" 2>/dev/null || echo "$spent")
  awk -v unit="$unit" -v spent="$spent" '
    $1 == "design" { cells = $4; macros = $6; area = $8; slack = $10; depth = $12; path = $14 " -> " $16 }
    $1 == "failing-endpoints" { failing = $2 }
    $1 == "internal" { internal = $3; internal_depth = $5; internal_path = $7 " -> " $9 }
    END {
      printf "%-18s %9s %6s %11s %9s %6s %8s %7s  %s\n", unit, cells, macros, area, slack, depth, failing,
        spent, path
      printf "%-18s %9s %6s %11s %9s %6s %8s %7s  %s\n", "  between flops", "", "", "", internal,
        internal_depth, "", "", internal_path
    }' "$report"
done
echo "synth: per-block worst paths in $work/<unit>/reports/asap7/<unit>/base/bkn_timing.txt"
[ $status -eq 0 ] || fail "some units did not finish"
echo "synth: done"
