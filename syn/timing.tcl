# Pre-placement timing of a synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
# Take the netlist linked with the kept modules where the unit has them
if { [file exists $::env(RESULTS_DIR)/1_2_linked.v] } {
  load_design 1_2_linked.v 1_2_yosys.sdc
} else {
  load_design 1_2_yosys.v 1_2_yosys.sdc
}

# Time data pins only, because the reset net is not buffered before placement
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}

# Buffer and size against the library's slew and capacitance limits, as the flow does after
# placement. Without it a register that drives thousands of macro pins gives delays far outside
# the library's tables, and every path behind it reads hundreds of nanoseconds. Nothing is
# placed yet, so buffer trees are built by gain from pin loads alone.
puts "bkn_timing: repairing slew and capacitance"
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

set report [open $::env(REPORTS_DIR)/bkn_timing.txt w]
set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]

# Name the block of a flat instance name by its first part
proc block_of { name } {
  if { [regexp {^([^./]+)[./]} $name -> group] } {
    return $group
  }
  return top
}

source [file join [file dirname [info script]] describe.tcl]

# Count cells, macros and area per block
puts "bkn_timing: counting cells"
set block_count [dict create]
set block_area [dict create]
set macros 0
set total_area 0.0
foreach inst [$block getInsts] {
  set group [block_of [$inst getName]]
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] / $dbu / $dbu }]
  set total_area [expr { $total_area + $area }]
  if { [$master isBlock] } {
    incr macros
  }
  dict incr block_count $group
  if { ![dict exists $block_area $group] } {
    dict set block_area $group 0.0
  }
  dict set block_area $group [expr { [dict get $block_area $group] + $area }]
}

# Ask the timer for the worst endpoints in one search. A Tcl loop over every register pin
# took longer than the synthesis itself on the tile buffer, so no pin is visited here.
puts "bkn_timing: worst paths"
set worst {}
foreach path_end [find_timing_paths -path_delay max -corner WC -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack] {
  lappend worst [describe $path_end]
}

# Find the worst path between registers, which the port delays do not hide
set internal "slack INF depth 0 start none end none"
set registers [all_registers]
if { [llength $registers] > 0 } {
  foreach path_end [find_timing_paths -from $registers -to $registers -path_delay max -corner WC \
    -group_path_count 1] {
    set internal [describe $path_end]
  }
}

# Write the two worst paths out in full
set path_report $::env(REPORTS_DIR)/bkn_worst_paths.txt
if { [catch {
  report_checks -path_delay max -corner WC -fields {slew cap input net fanout} > $path_report
  if { [llength $registers] > 0 } {
    report_checks -from $registers -to $registers -path_delay max -corner WC \
      -fields {slew cap input net fanout} >> $path_report
  }
} message] } {
  puts "bkn_timing: no path report: $message"
}

# Count failing endpoints only after the paths are described, because a new search frees the
# path objects of the previous one
set failing [sta::endpoint_violation_count max]

if { [llength $worst] == 0 } {
  set summary "slack INF depth 0 start none end none"
} else {
  set summary [lindex $worst 0]
}
puts $report [format "design %s cells %d macros %d area %.1f %s" $::env(DESIGN_NAME) \
  [llength [$block getInsts]] $macros $total_area $summary]
puts $report "failing-endpoints $failing"
puts $report "internal $internal"
dict for {group count} $block_count {
  puts $report [format "block %s cells %d area %.1f" $group $count [dict get $block_area $group]]
}
foreach path $worst {
  puts $report "endpoint $path"
}
close $report

# Write a timing model of a module that a larger unit takes as a cell. It holds the module's port
# arcs after the buffering above, and the paths inside the module stay with this report.
if { [info exists ::env(BKN_TIMING_MODEL)] && $::env(BKN_TIMING_MODEL) != "" } {
  puts "bkn_timing: writing the timing model"
  write_timing_model -scene WC -library_name $::env(DESIGN_NAME)_model \
    -cell_name $::env(DESIGN_NAME) $::env(BKN_TIMING_MODEL)
}
puts "bkn_timing: done"
