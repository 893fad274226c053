# Keep arrays outside the RAM wrappers in flops

# Register FIFOs and delay lines are flops by design, so map them here and leave the
# flow's memory size check to judge only the arrays inside the bkn_ram_* wrappers.
yosys proc
memory_collect
set arrays {}
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $path ne "" && ![string match {bkn_ram_*} $path] } {
    lappend arrays $path
  }
}
puts "syn: [llength $arrays] arrays outside the RAM wrappers kept in flops"
if { [llength $arrays] > 0 } {
  memory_map {*}$arrays
}
