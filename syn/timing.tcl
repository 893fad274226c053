# Pre-placement timing of a synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# Time data pins only, because the reset net is not buffered before placement
set_false_path -from [get_ports i_rst_n]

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

# Describe the worst path to one endpoint, or the worst of the given paths
proc describe { ends } {
  if { [llength $ends] == 0 } {
    return "no-path"
  }
  set path_end [lindex $ends 0]
  set path [$path_end path]
  set pins [$path pins]
  set start_pin [[$path start_path] pin]
  set end_pin [lindex $pins 0]

  # Count the cells between the launching and the capturing cell
  set stages [dict create]
  foreach pin $pins {
    if { ![$pin is_top_level_port] } {
      dict set stages [get_full_name [$pin instance]] 1
    }
  }
  foreach pin [list $start_pin $end_pin] {
    if { ![$pin is_top_level_port] } {
      dict unset stages [get_full_name [$pin instance]]
    }
  }
  return [format "slack %.1f depth %d start %s end %s" [expr { [$path_end slack] * 1e12 }] \
    [dict size $stages] [get_full_name $start_pin] [get_full_name $end_pin]]
}

proc worst_to { args } {
  return [describe [find_timing_paths {*}$args -path_delay max -group_path_count 1 \
    -endpoint_path_count 1 -corner WC]]
}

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
  if { [string match fakeregfile_* [$master getName]] } {
    incr macros
  }
  dict incr block_count $group
  if { ![dict exists $block_area $group] } {
    dict set block_area $group 0.0
  }
  dict set block_area $group [expr { [dict get $block_area $group] + $area }]
}

# Find the worst endpoint of each block and of the output ports
puts "bkn_timing: endpoint slacks"
set endpoints [concat [all_registers -data_pins] [get_pins -quiet {*/wen_in */ren_in */raddr_in* \
  */waddr_in* */wdata_in* */wmask_in*}]]
set worst_pin [dict create]
set worst_slack [dict create]
set failing 0
foreach pin [concat $endpoints [all_outputs]] {
  set slack [get_property $pin slack_max]
  if { $slack eq "INF" || $slack eq "" } {
    continue
  }
  if { [$pin is_top_level_port] } {
    set group outputs
  } else {
    set group [block_of [get_full_name $pin]]
  }
  if { $slack < 0 } {
    incr failing
  }
  if { ![dict exists $worst_slack $group] || $slack < [dict get $worst_slack $group] } {
    dict set worst_slack $group $slack
    dict set worst_pin $group $pin
  }
}

# Describe the worst path to each of those endpoints
puts "bkn_timing: worst paths"
puts $report [format "design %s cells %d macros %d area %.1f %s" $::env(DESIGN_NAME) \
  [llength [$block getInsts]] $macros $total_area [worst_to]]
puts $report "failing-endpoints $failing"
dict set block_count outputs 0
dict set block_area outputs 0.0
dict for {group count} $block_count {
  if { [dict exists $worst_pin $group] } {
    set path [worst_to -to [dict get $worst_pin $group]]
  } else {
    set path "no-path"
  }
  puts $report [format "block %s cells %d area %.1f %s" $group $count \
    [dict get $block_area $group] $path]
}
close $report
puts "bkn_timing: done"
