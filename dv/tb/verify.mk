# Top-level tests written from the specification: registers and counters, hierarchical Z,
# error aborts by address range and return rule, incremental render variants, store start and
# retire latency.
# The test macro comes from bin.mk, which is read first.

# Reset values, access types, every interrupt source and the counters against the ports
$(eval $(call bin_top_test,top_regs_counters,regs_counters,register_counters))

# Hierarchical Z on and off: occluder, ALWAYS quads in flight, stencil writes
$(eval $(call bin_top_test,top_hiz,hiz,hiz_occluders))

# SLVERR and DECERR on each manager by address range, and two return rule breaks
$(eval $(call bin_top_test,top_abort_bus,abort_bus,error_ranges))

# Pool exhaustion inside a triangle's hits and among record blocks, 1x and 4x, both depth formats
$(eval $(call bin_top_test,top_incremental_hits,incremental_hits,exhaustion_variants))

# Store start with blending on full tiles of one bank, and two tiles finishing on one clock
$(eval $(call bin_top_test,top_retire_store_busy,retire_store_busy,busy_bank_stores))

# Hierarchical Z rejections bounded per pass: each depth function, both depth formats, 1x and 4x
$(eval $(call bin_top_test,top_hiz_bounds,hiz_bounds,hiz_functions))

# Last return to colour write of every quad with no earlier quad pending, early and late
$(eval $(call bin_top_test,top_retire_latency,retire_latency,return_to_tile_buffer))

# Pool exhaustion inside one strip's hits in strip binning, 1x D24S8 and 4x D32F_S8X24
$(eval $(call bin_top_test,top_incremental_strip,incremental_strip,strip_exhaustion))

# Late depth and stencil tests at 4x, discarding and depth-writing shaders, both depth formats
$(eval $(call bin_top_test,top_late_msaa,late_msaa,late_tests_4x))
