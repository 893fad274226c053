# Resets of one to four clocks in mid-traffic, and power-up resets of one and two edges
# The test macro comes from bin.mk, which is read first.

# Power-up reset of one edge from two random states, and of two edges
$(eval $(call bin_top_test,top_reset_power_up,reset_power_up,power_up_one_edge))
top_reset_power_up_ARGS += +power_up_edges=1
$(eval $(call bin_top_test,top_reset_power_up_other_state,reset_power_up,power_up_other_state))
top_reset_power_up_other_state_ARGS += +power_up_edges=1
$(eval $(call bin_top_test,top_reset_power_up_two_edges,reset_power_up,power_up_two_edges))
top_reset_power_up_two_edges_ARGS += +power_up_edges=2

# A reset of each length in binning, in rendering with list reads, loads and stores in flight,
# with AWREADY and ARREADY held low for 150 clocks before it, and four times each at 2x and at 4x
# with a W burst part-way and load beats arriving. Each is followed by 400 clocks without an APB
# access in which no request, quad or planes may leave the block, the reset values, and a pass
# checked against the model.
$(eval $(call bin_top_test,top_reset_one_edge,reset_one_edge,reset_one_edge_traffic))
$(eval $(call bin_top_test,top_reset_two_clocks,reset_two_clocks,reset_two_clocks_traffic))
$(eval $(call bin_top_test,top_reset_three_clocks,reset_three_clocks,reset_three_clocks_traffic))
$(eval $(call bin_top_test,top_reset_four_clocks,reset_four_clocks,reset_four_clocks_traffic))
