# Path description shared by the timing scripts

# Describe one path end as slack, logic depth, start and end
proc describe { path_end } {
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
