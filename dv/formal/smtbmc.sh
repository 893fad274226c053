#!/usr/bin/env bash
# yosys-smtbmc with witness traces only
# Drop the Verilog testbench and constraint dump of each trace, because on the
# larger models each takes minutes per trace. SymbiYosys needs the Yosys witness
# of every reached cover point, so that one is kept.
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --dump-vlogtb | --dump-smtc) shift 2 ;;
    *)
      args+=("$1")
      shift
      ;;
  esac
done
exec yosys-smtbmc "${args[@]}"
