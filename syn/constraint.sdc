# Baikonur-TBR timing constraints

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Split the period evenly between the two units of a path between units, so that timing each
# unit alone also covers the paths between them. A path from an input straight to an output
# gets no time, so every such path must be registered.
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr $clk_period * 0.50] -clock core_clock $inputs
set_output_delay -max [expr $clk_period * 0.50] -clock core_clock [all_outputs]

# Hold budget at every port. An input may change 1% of the period after the edge, about a
# flop's clock-to-output delay, and an output must hold for that long. The negative minimum
# output delay makes hold repair pad an output that a flop drives too directly, which is what
# the receiving unit's minimum input delay assumes.
set hold_budget [expr $clk_period * 0.01]
set_input_delay -min $hold_budget -clock core_clock $inputs
set_output_delay -min [expr -$hold_budget] -clock core_clock [all_outputs]

# The reset input comes straight from a flop: the integrator's reset synchronizer at the block's
# port, and inside the block one flop per unit. It gets that flop's delay, a tenth of the period,
# instead of half. Inside each unit its net is buffered, and a valid or ready gated with it
# reaches an output port through a few gates.
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_input_delay -max [expr $clk_period * 0.10] -clock core_clock $reset_port
}
