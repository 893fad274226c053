#!/usr/bin/env bash
# Elaborate the whole top in Yosys and check the netlist for structural faults
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=$root/build/elab
mkdir -p "$out"
log=$out/yosys.log
export TMPDIR=/tmp

if ! command -v yosys >/dev/null 2>&1; then
  echo "elab: yosys not found"
  echo "elab: FAIL"
  exit 1
fi
if [ ! -f rtl/bkn_top.f ]; then
  echo "elab: rtl/bkn_top.f missing"
  echo "elab: FAIL"
  exit 1
fi

# Each check prints a marker line, so that a missing section is seen as a failure
cat >"$out/elab.ys" <<YS
read_slang -f rtl/bkn_top.f --top bkn_top
hierarchy -check -top bkn_top
proc
log ELAB-SECTION latches
select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$sr t:\$_SR_*
log ELAB-SECTION check
check
log ELAB-SECTION flat-check
flatten
check
opt_clean
write_verilog -noattr $out/netlist.v
log ELAB-SECTION assert
check -assert
log ELAB-SECTION done
YS

echo "elab: yosys on rtl/bkn_top.f (log $log)"
yosys -q -l "$log" -s "$out/elab.ys" >/dev/null 2>&1
rc=$?
status=0

for section in latches check flat-check assert done; do
  if ! grep -q "ELAB-SECTION $section" "$log"; then
    echo "elab: section '$section' missing from the log"
    status=1
  fi
done

latches=$(sed -n '/ELAB-SECTION latches/,/ELAB-SECTION check/p' "$log" | sed -n 's/.*[Ss]elected \([0-9]\+\) objects\..*/\1/p; s/^\s*\([0-9]\+\) objects\..*/\1/p' | head -n 1)
if [ -z "$latches" ]; then
  echo "elab: latch count not found in the log"
  status=1
elif [ "$latches" -ne 0 ]; then
  echo "elab: $latches latches"
  grep -i 'latch inferred' "$log" | head -n 20
  status=1
fi

loops=$(grep -ci 'found logic loop' "$log")
undriven=$(grep -ci 'is used but has no driver' "$log")

# The slang frontend ties an undriven variable to x, so it shows as a whole x assignment in the
# netlist. X inside multiplexers and shifts marks don't-care inputs and is not counted.
if [ -f "$out/netlist.v" ]; then
  undriven_x=$(grep -cE "^\s*assign [^=]+ = [0-9]+'[bh][x_]+;" "$out/netlist.v")
else
  echo "elab: netlist missing"
  undriven_x=0
  status=1
fi
undriven=$((undriven + undriven_x))
multiple=$(grep -ci 'multiple conflicting drivers' "$log")
problems=$(grep -E 'Found and reported [0-9]+ problems' "$log" | sed 's/.*reported \([0-9]\+\) problems.*/\1/' | sort -n | tail -n 1)
echo "elab: latches ${latches:-?}, logic loops $loops, undriven $undriven, multiply driven $multiple, check problems ${problems:-?}"
if [ "$loops" -ne 0 ] || [ "$undriven" -ne 0 ] || [ "$multiple" -ne 0 ]; then
  grep -iE 'found logic loop|has no driver|conflicting drivers' "$log" | head -n 30
  grep -E "[0-9]+'[bh][0-9a-f_]*x" "$out/netlist.v" | head -n 10
  status=1
fi
if [ -z "$problems" ]; then
  echo "elab: no 'check' summary in the log"
  status=1
elif [ "$problems" -ne 0 ]; then
  status=1
fi
if [ $rc -ne 0 ]; then
  grep -iE 'error|assert' "$log" | tail -n 20
  echo "elab: yosys exited with $rc"
  status=1
fi

if [ $status -eq 0 ]; then
  echo "elab: PASS"
else
  echo "elab: FAIL"
fi
exit $status
