#!/usr/bin/env bash
# Reset check of a synthesized netlist in Icarus
# usage: syn/netlist_reset.sh UNIT [NETLIST]   (default: the unit's layout netlist, else its synthesis netlist)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?usage: syn/netlist_reset.sh UNIT [NETLIST]}
base=${PNR_DIR:-$root/build/pnr}/$unit/results/asap7/$unit/base
work=$root/build/netlist_reset/$unit
reset_clocks=${NETLIST_RESET_CLOCKS:-16}
checked_clocks=4

fail() {
  echo "netlist_reset: $unit: $1"
  echo "netlist_reset: FAIL"
  exit 1
}

# Pick the netlist
netlist=${2:-}
if [ -z "$netlist" ]; then
  for name in 6_final.v 1_2_yosys.v; do
    if [ -f "$base/$name" ]; then
      netlist=$base/$name
      break
    fi
  done
fi
[ -n "$netlist" ] && [ -f "$netlist" ] || fail "no netlist in $base"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
command -v iverilog >/dev/null || fail "iverilog not found"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"
echo "netlist_reset: $unit from $netlist"

# List the ports of the netlist's top module as direction, width and name
awk -v top="$unit" '
  $0 ~ "^module[ \t]+" top "[ \t(]" { inside = 1; next }
  inside && $1 == "endmodule" { exit }
  inside && ($1 == "input" || $1 == "output") {
    sub(/;.*/, "")
    width = 1
    if ($2 ~ /^\[/) {
      split(substr($2, 2), range, /[:\]]/)
      width = range[1] - range[2] + 1
      name = $3
    } else {
      name = $2
    }
    print $1, width, name
  }
' "$netlist" >"$work/ports.txt"
[ -s "$work/ports.txt" ] || fail "no ports of module $unit found in $netlist"
grep -q '^input 1 i_clk$' "$work/ports.txt" || fail "no i_clk input"
grep -q '^input 1 i_rst_n$' "$work/ports.txt" || fail "no i_rst_n input"

# Check one-bit outputs and every output named as a handshake, event or status
awk '$1 == "output" && ($2 == 1 || $3 ~ /(valid|ready|last|done|irq|err|status|events|cancelled|abort)$/)' \
  "$work/ports.txt" >"$work/control.txt"
[ -s "$work/control.txt" ] || fail "no control output found"

# Write the testbench around the netlist
tb=$work/bkn_netlist_reset_tb.v
{
  echo '`timescale 1ns/10ps'
  echo 'module bkn_netlist_reset_tb;'
  echo '  reg i_clk = 1'"'"'b0;'
  echo '  reg i_rst_n = 1'"'"'b0;'
  while read -r direction width name; do
    case $name in i_clk | i_rst_n) continue ;; esac
    if [ "$direction" = input ]; then
      echo "  reg [$((width - 1)):0] $name = '0;"
    else
      echo "  wire [$((width - 1)):0] $name;"
    fi
  done <"$work/ports.txt"
  echo "  integer unknown = 0;"
  echo "  integer clock;"
  echo
  echo "  $unit u_dut ("
  sed 's/^[a-z]* [0-9]* \(.*\)$/    .\1(\1),/' "$work/ports.txt" | sed '$ s/,$//'
  echo "  );"
  echo
  echo "  always #1.5625 i_clk = ~i_clk;"
  echo
  echo "  initial begin"
  echo "    repeat ($reset_clocks) @(posedge i_clk);"
  echo "    #0.5 i_rst_n = 1'b1;"
  echo "    for (clock = 0; clock < $checked_clocks; clock = clock + 1) begin"
  echo "      @(negedge i_clk);"
  while read -r _ _ name; do
    echo "      if (^$name === 1'bx) begin"
    echo "        \$display(\"netlist_reset: clock %0d after reset, $name = %b\", clock, $name);"
    echo "        unknown = unknown + 1;"
    echo "      end"
  done <"$work/control.txt"
  echo "    end"
  echo "    if (unknown == 0) \$display(\"netlist_reset: PASS\");"
  echo "    else \$display(\"netlist_reset: FAIL (%0d unknown samples)\", unknown);"
  echo "    \$finish;"
  echo "  end"
  echo "endmodule"
} >"$tb"

# Compile against the cell and macro models
models=$(ls "$cells"/*RVT*.v "$cells/empty.v")
macros=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$root/rtl/macros/asap7_macros.f" | sed "s|^|$root/|")
echo "netlist_reset: compiling $(wc -l <"$work/ports.txt") ports, $(wc -l <"$work/control.txt") checked"
# shellcheck disable=SC2086
iverilog -g2012 -o "$work/sim.vvp" -s bkn_netlist_reset_tb "$tb" "$netlist" $models $macros \
  >"$work/compile.log" 2>&1 || { tail -20 "$work/compile.log"; fail "iverilog failed, see $work/compile.log"; }

# Run and take the verdict of the testbench
echo "netlist_reset: running $reset_clocks clocks in reset and $checked_clocks after"
vvp -n "$work/sim.vvp" >"$work/sim.log" 2>&1
grep '^netlist_reset:' "$work/sim.log" | head -40
grep -q '^netlist_reset: PASS$' "$work/sim.log" || fail "unknown control outputs after reset, see $work/sim.log"
echo "netlist_reset: $unit PASS"
