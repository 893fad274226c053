# Timing of a unit whose kept modules are timing models

# Read the cell, macro and model libraries, then the unit's own netlist
foreach lib $::env(BKN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BKN_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(BKN_SDC)

# Time data pins only, because the reset net is not buffered before placement
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}

source [file join [file dirname [info script]] describe.tcl]

# Count cells and area, and the macros and model cells among them
puts "bkn_compose: counting cells"
set cells 0
set models 0
set area 0.0
foreach inst [get_cells *] {
  incr cells
  set cell [get_lib_cells -of_objects $inst]
  set cell_area [get_property $cell area]
  if { $cell_area != "" } {
    set area [expr { $area + $cell_area }]
  }
  set name [get_property $cell name]
  if { [lsearch -exact $::env(BKN_MODEL_CELLS) $name] >= 0 || [string match fake* $name] } {
    incr models
  }
}

# Ask for the worst endpoints
puts "bkn_compose: worst paths"
set worst {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack] {
  lappend worst [describe $path_end]
}
report_checks -path_delay max -fields {slew cap input net fanout} > $::env(BKN_PATH_REPORT)
set failing [sta::endpoint_violation_count max]

# Drop the port delays and search again for the worst path between registers. The clock-to-output
# and setup arcs of a model stand for registers inside it.
set clk_port [get_ports i_clk]
unset_input_delay -clock core_clock [delete_from_list [all_inputs] $clk_port]
unset_output_delay -clock core_clock [all_outputs]
set internal {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] {
  set internal [describe $path_end]
}
report_checks -path_delay max -fields {slew cap input net fanout} >> $::env(BKN_PATH_REPORT)

set report [open $::env(BKN_REPORT) w]
if { [llength $worst] == 0 } {
  set head "slack INF depth 0 start none end none"
} else {
  set head [lindex $worst 0]
}
if { [llength $internal] == 0 } {
  set internal_text "slack INF depth 0 start none end none"
} else {
  set internal_text $internal
}
puts $report [format "design %s cells %d macros %d area %.1f %s" $::env(DESIGN_NAME) $cells $models \
  $area $head]
puts $report "failing-endpoints $failing"
puts $report "internal $internal_text"
foreach path $worst {
  puts $report "endpoint $path"
}
close $report
puts "bkn_compose: done"
