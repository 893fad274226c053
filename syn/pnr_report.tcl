# Layout figures of one unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set out [open $::env(BKN_SUMMARY) w]

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  puts $out "parasitics spef"
} else {
  puts $out "parasitics missing"
}

# Count cells and their area
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $out "cells $cells"
puts $out [format "area %.1f" $area]
puts $out [format "utilization %.1f" [expr { 100.0 * $area / $core_area }]]

# Count signal nets that need a route and those that have one
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $out "nets $nets"
puts $out "routed $routed"

# Take the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    puts $out [format "%s_%s %.1f" $check $corner $slack]
  }
}

# Name the worst setup and hold paths
foreach {check min_max} {setup max hold min} {
  set path [lindex [find_timing_paths -path_delay $min_max -sort_by_slack] 0]
  if { $path ne "" } {
    puts $out "${check}_from [get_full_name [[[$path path] start_path] pin]]"
    puts $out "${check}_to [get_full_name [$path pin]]"
  }
}

close $out
