# Top-level tests of tiles read ahead of their slots, strip ends and resolve rate
# The test macro comes from bin.mk, which is read first.

# Incremental render with every tile of the later segments loading colour and depth, 16x16 1x
# D24S8 and 32x32 2x D32F_S8X24
$(eval $(call bin_top_test,top_readahead_incremental,readahead_incremental,every_tile_loads))

# A pass of 288 tiles that loads the target and depth that the previous pass stores
$(eval $(call bin_top_test,top_readahead_load_wait,readahead_load_wait,loads_behind_stores))

# CTRL.ABORT with the returns held and later tiles queued, then a pass checked in full
$(eval $(call bin_top_test,top_readahead_abort,readahead_abort,abort_tiles_queued))

# A pass of new modes that bins and starts while the list reader still reads the previous pass
$(eval $(call bin_top_test,top_readahead_pass_change,readahead_pass_change,change_while_reading))

# Strip latency when the last 32 tiles of a strip are empty and the next strip ends late
$(eval $(call bin_top_test,top_strip_empty_tail,strip_empty_tail,empty_tail_late_next))

# Strip latency with wide triangles right before every end_of_strip
$(eval $(call bin_top_test,top_strip_held_end,strip_held_end,wide_before_end))

# Strip latency of 60-tile strips at every tile size, each end held until 12 store places are held
$(eval $(call bin_top_test,top_strip_largest,strip_largest,largest_strips_full_places))

# Strip latency with a strip end aimed at the clock of a tile's last retire
$(eval $(call bin_top_test,top_strip_retire_clock,strip_retire_clock,end_at_last_retire))

# Resolve and store rate of tiles only cleared, 16x16, every format at 2x and 4x
$(eval $(call bin_top_test,top_resolve_rate_cleared,resolve_rate_cleared,cleared_tiles_store))

# Resolve and store rate at 32x32, every format at 2x and 4x, drawn and only cleared
$(eval $(call bin_top_test,top_resolve_rate_32x32,resolve_rate_32x32,large_tiles_store))

# Strip binning rate on a mesh with every tile discarded and with colour and depth stored
$(eval $(call bin_top_test,top_strip_rate_mesh_stores,strip_rate_mesh_stores,mesh_walk_stores))
