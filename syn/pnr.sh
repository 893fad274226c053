#!/usr/bin/env bash
# Lay out one module with the OpenROAD flow
# usage: syn/pnr.sh TOP FILELIST [make target, default finish]
set -eu
top=$1
filelist=$2
target=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr/$top
mkdir -p "$work"
[ -n "${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
files=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/^+/d' "$root/$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
echo "pnr: $top from $filelist into $work ($target)"
cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  BKN_ROOT="$root" DESIGN_NAME="$top" VERILOG_FILES="$files" \
  NUM_CORES="${NUM_CORES:-3}" WORK_HOME="$work" "$target" 2>&1 | tee "$work/flow.log" | grep -E '^\[|Error|error:' || true
test "${PIPESTATUS[0]}" -eq 0
