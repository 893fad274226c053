# Black box instances without parameters

# A kept module is linked as one netlist of its default parameters, and the netlist reader of
# OpenROAD takes no parameter on an instance. The front end also gives these instances
# parameters that the module does not have, so every parameter is dropped here.
if { [info exists ::env(SYNTH_BLACKBOXES)] } {
  foreach module $::env(SYNTH_BLACKBOXES) {
    set text [tee -q -s result.string dump t:$module]
    foreach {match name} [regexp -all -inline -line {^\s*parameter\s+\\(\S+)\s} $text] {
      setparam -unset $name t:$module
    }
    puts "syn: parameters dropped from the $module instances"
  }
}
