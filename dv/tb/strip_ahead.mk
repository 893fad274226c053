# Top-level tests of strips binned far ahead of rendering
# The test macro comes from bin.mk, which is read first.

# Strip latency of 64 strips of 60 tiles with three one-tile triangles each, all sent at once,
# so that later strips end long before the renderer takes them. RGBA8 stored, no depth.
$(eval $(call bin_top_test,top_strip_far_ahead,strip_far_ahead,strips_ahead_of_render))

# The same with six triangles per strip and RGBA8 and D24S8 stored
$(eval $(call bin_top_test,top_strip_far_ahead_depth,strip_far_ahead_depth,strips_ahead_with_depth))
