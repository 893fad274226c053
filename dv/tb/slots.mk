# Top-level tests of tile slots with many open tiles, and linear loads in incremental render

# RGBA8 and D24S8 on 16x16 tiles with a late triangle last in every tile: 2x depth stored, 2x
# depth discarded, 1x depth loaded and stored, 2x with hierarchical Z rejecting blocks
$(eval $(call bin_top_test,top_slots_small,slots_small,small_slots_late_ends))

# The same footprint through incremental-render segments, depth loaded and stored at 2x
$(eval $(call bin_top_test,top_slots_incremental,slots_incremental,slots_segments))
top_slots_incremental_TIMEOUT := 2700

# Two small-footprint passes back to back, the second rendering while the first stores
$(eval $(call bin_top_test,top_slots_pass_change,slots_pass_change,slots_pass_change))

# Linear loads of RGBA16F, R32F, RGB10A2 and D24S8 in an incremental render
$(eval $(call bin_top_test,top_layout_incremental_linear_formats,layout_incremental_linear_formats,layouts_incremental_linear_formats))
top_layout_incremental_linear_formats_TIMEOUT := 2700

# Raster rate at 2x on 16x16 tiles, RGBA8 blocked and stored, D24S8 discarded, meshes of 64- and
# 256-pixel triangles
$(eval $(call bin_top_test,top_slots_rate_2x,slots_rate_2x,slots_mesh_2x))
