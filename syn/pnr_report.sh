#!/usr/bin/env bash
# Layout summary per unit
# usage: syn/pnr_report.sh UNIT ...   (PNR_DIR names the layout folder, default build/pnr)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
pnr_dir=${PNR_DIR:-$root/build/pnr}
status=0

[ -n "${FLOW_HOME:-}" ] || { echo "pnr_report: FLOW_HOME is not set"; echo "pnr_report: FAIL"; exit 1; }
[ $# -gt 0 ] || { echo "usage: syn/pnr_report.sh UNIT ..."; exit 1; }

# Take one figure from a summary file
figure() {
  sed -n "s/^$1 //p" "$2" | head -1
}

# Check that a figure is a number
numeric() {
  [[ $1 =~ ^[-+]?[0-9]+(\.[0-9]+)?$ ]]
}

printf '%-18s %8s %10s %6s %15s %5s %9s %9s %9s %9s  %s\n' \
  Unit Cells "Area um2" Util "Routed nets" DRC "Setup WC" "Hold WC" "Setup BC" "Hold BC" Result

for unit in "$@"; do
  work=$pnr_dir/$unit
  results=$work/results/asap7/$unit/base
  logs=$work/logs/asap7/$unit/base
  summary=$work/reports/asap7/$unit/base/bkn_pnr_summary.txt
  problems=()

  # Read the finished layout
  if [ ! -f "$results/6_final.odb" ]; then
    printf '%-18s %s\n' "$unit" "FAIL (no finished layout in $results)"
    status=1
    continue
  fi
  echo "pnr_report: reading $unit" >&2
  rm -f "$summary"
  (cd "$work" && TMPDIR=/tmp BKN_SUMMARY="$summary" make -s -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" BKN_ROOT="$root" DESIGN_NAME="$unit" WORK_HOME="$work" \
    RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=bkn_pnr_report run) >/dev/null 2>&1
  if [ ! -s "$summary" ]; then
    printf '%-18s %s\n' "$unit" "FAIL (OpenROAD wrote no summary, see $logs/bkn_pnr_report.log)"
    status=1
    continue
  fi

  # Take the router's count after its last iteration
  drc=
  if [ -f "$logs/5_2_route.log" ]; then
    drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -1)
    grep -q 'Complete detail routing' "$logs/5_2_route.log" || problems+=("detailed routing did not complete")
  fi

  cells=$(figure cells "$summary")
  area=$(figure area "$summary")
  util=$(figure utilization "$summary")
  nets=$(figure nets "$summary")
  routed=$(figure routed "$summary")
  setup_wc=$(figure setup_WC "$summary")
  hold_wc=$(figure hold_WC "$summary")
  setup_bc=$(figure setup_BC "$summary")
  hold_bc=$(figure hold_BC "$summary")

  # Check every figure
  for name in cells area util nets routed drc setup_wc hold_wc setup_bc hold_bc; do
    numeric "${!name}" || problems+=("$name not found")
  done
  [ "$(figure parasitics "$summary")" = spef ] || problems+=("no extracted parasitics")
  if numeric "$routed" && numeric "$nets" && [ "$routed" -ne "$nets" ]; then
    problems+=("$((nets - routed)) nets unrouted")
  fi
  if numeric "$drc" && [ "$drc" -ne 0 ]; then
    problems+=("$drc router DRC violations")
  fi
  for name in setup_wc hold_wc setup_bc hold_bc; do
    if numeric "${!name}" && awk -v slack="${!name}" 'BEGIN { exit !(slack < 0) }'; then
      problems+=("negative $name")
    fi
  done

  if [ ${#problems[@]} -eq 0 ]; then
    result=PASS
  else
    result="FAIL ($(IFS=,; echo "${problems[*]}" | sed 's/,/, /g'))"
    status=1
  fi
  printf '%-18s %8s %10s %5s%% %15s %5s %9s %9s %9s %9s  %s\n' "$unit" "$cells" "$area" "$util" \
    "$routed/$nets" "${drc:-?}" "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$result"
  for check in setup hold; do
    from=$(figure "${check}_from" "$summary")
    to=$(figure "${check}_to" "$summary")
    [ -z "$from" ] || printf '%-18s worst %s path %s to %s\n' "" "$check" "$from" "$to"
  done
done

if [ $status -eq 0 ]; then
  echo "pnr_report: PASS"
else
  echo "pnr_report: FAIL"
fi
exit $status
