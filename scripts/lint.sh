#!/usr/bin/env bash
# Lint every shipped file list with Verilator and slang
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=$root/build/lint
mkdir -p "$out"
status=0

# Every tool and the two shipped builds must exist
for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "lint: $tool not found"
    status=1
  fi
done
for list in rtl/bkn_top.f rtl/common.f; do
  if [ ! -f "$list" ]; then
    echo "lint: file list $list missing"
    status=1
  fi
done
[ $status -eq 0 ] || { echo "lint: FAIL"; exit 1; }

# Modules of a list that no other module of it instantiates are its tops
tops_of() {
  local list=$1
  local files
  files=$(grep -v '^\s*\(#\|//\|$\)' "$list" | grep -v '^\s*[-+]')
  # shellcheck disable=SC2086
  local modules
  modules=$(sed -n 's/^\s*module\s\+\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $files | sort -u)
  for module in $modules; do
    # shellcheck disable=SC2086
    if ! cat $files | sed 's://.*::' | grep -qE "^\s*$module(\s+#|\s+[A-Za-z_][A-Za-z0-9_]*\s*\(|\s*#\s*\()"; then
      echo "$module"
    fi
  done
}

for list in rtl/*.f; do
  name=$(basename "$list" .f)
  tops=$(tops_of "$list")
  if [ -z "$tops" ]; then
    echo "lint: $list has no module"
    status=1
    continue
  fi
  for top in $tops; do
    echo "lint: $list, top $top"
    log=$out/$name.$top.verilator.log
    if ! verilator --lint-only -Wall +define+BKN_ASSERT --top-module "$top" -f "$list" >"$log" 2>&1 ||
        grep -q '^%Warning' "$log"; then
      grep -E '^%(Warning|Error)' "$log" | head -n 30
      echo "lint: verilator reports $(grep -c '^%Warning' "$log") warnings and $(grep -c '^%Error' "$log") errors on $list ($top)"
      status=1
    fi
    log=$out/$name.$top.slang.log
    if ! slang -D BKN_ASSERT --top "$top" -f "$list" >"$log" 2>&1 || grep -qE 'warning:|error:' "$log"; then
      grep -E 'warning:|error:' "$log" | head -n 30
      echo "lint: slang reports $(grep -c 'warning:' "$log") warnings and $(grep -c 'error:' "$log") errors on $list ($top)"
      status=1
    fi
  done
done

if [ $status -eq 0 ]; then
  echo "lint: PASS"
else
  echo "lint: FAIL"
fi
exit $status
