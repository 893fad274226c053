# Top-level tests of open tiles, layouts in incremental render, and reset release
# The test macro comes from bin.mk, which is read first.

# One tile with a list far longer than its neighbours', 16x16 1x D24S8 and 32x32 2x D32F_S8X24
$(eval $(call bin_top_test,top_open_long_list,open_long_list,long_tile_list))

# Four RGBA16F targets at 4x on 32x16 tiles with D32F_S8X24, both footprints full, then loads
$(eval $(call bin_top_test,top_open_footprint,open_footprint,largest_footprint))

# Large primitives between small triangles, so tile lists and the large list interleave
$(eval $(call bin_top_test,top_open_large,open_large,large_among_small))

# Strip binning with a long-list tile and large primitives, one and two tile rows per strip
$(eval $(call bin_top_test,top_open_strip,open_strip,strip_long_tile))

# Blocked loads in an incremental render: RGBA16F, R32F, RGB10A2 and D24S8 at 1x, UNORM at 4x
$(eval $(call bin_top_test,top_layout_incremental_formats,layout_incremental_formats,layouts_incremental_formats))
top_layout_incremental_formats_TIMEOUT := 2700

# CTRL.ABORT while a tile stores and quads of the next tile are at the shader array
$(eval $(call bin_top_test,top_open_abort,open_abort,abort_open_tiles))

# A pass of a new layout and modes starting while the tiles of the previous pass finish
$(eval $(call bin_top_test,top_open_layout_change,open_layout_change,layout_change))

# A pass that loads the target that the previous pass stores
$(eval $(call bin_top_test,top_open_load_wait,open_load_wait,load_after_store))

# Reset in four traffic states, with an APB access and a stream beat in the first cycle after
$(eval $(call bin_top_test,top_reset_first_cycle,reset_first_cycle,reset_first_cycle))

# Store start of a depth-only pass whose late quads return depth from the shader
$(eval $(call bin_top_test,top_store_start_depth_write,store_start_depth_write,depth_only_store_written))
