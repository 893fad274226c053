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

# Pool exhaustion inside a triangle's hits and among record blocks, 1x and 4x, both depth formats:
# inside a triangle at 1x (step 0) and at 4x (step 1), among record blocks (steps 2 and 3). Each
# part draws the scenes of a full run, so they share one seed.
$(eval $(call bin_top_test,top_incremental_hits,incremental_hits,exhaustion_variants))
top_incremental_hits_ARGS += +last_step=0
$(eval $(call bin_top_test,top_incremental_hits_4x,incremental_hits,exhaustion_variants))
top_incremental_hits_4x_ARGS += +first_step=1 +last_step=1
top_incremental_hits_4x_TIMEOUT := 2700
$(eval $(call bin_top_test,top_incremental_hits_records,incremental_hits,exhaustion_variants))
top_incremental_hits_records_ARGS += +first_step=2

# Store start with blending on full tiles of one bank, and two tiles finishing on one clock
$(eval $(call bin_top_test,top_retire_store_busy,retire_store_busy,busy_bank_stores))

# Hierarchical Z rejections bounded per pass: each depth function, both depth formats, 1x and 4x
$(eval $(call bin_top_test,top_hiz_bounds,hiz_bounds,hiz_functions))

# Last return to colour write of every quad with no earlier quad pending, early and late
$(eval $(call bin_top_test,top_retire_latency,retire_latency,return_to_tile_buffer))

# Pool exhaustion inside one strip's hits in strip binning, 1x D24S8 and 4x D32F_S8X24
$(eval $(call bin_top_test,top_incremental_strip,incremental_strip,strip_exhaustion))
top_incremental_strip_TIMEOUT := 2700

# Late depth and stencil tests at 4x, discarding and depth-writing shaders, both depth formats
$(eval $(call bin_top_test,top_late_msaa,late_msaa,late_tests_4x))

# Linear layouts: every colour format as target 0 beside a second format, both depth formats,
# loads and stores, 1x to 4x
$(eval $(call bin_top_test,top_layout_linear,layout_linear,layouts_linear))

# The same passes with blocked targets and depth, target 1 linear on odd steps
$(eval $(call bin_top_test,top_layout_blocked,layout_blocked,layouts_blocked))

# Incremental render with blocked and with linear targets and depth, loads from both layouts
$(eval $(call bin_top_test,top_layout_incremental,layout_incremental,layouts_incremental))
$(eval $(call bin_top_test,top_layout_incremental_linear,layout_incremental_linear,layouts_incremental))

# Raster rate scenes: blocked colour stored, depth discarded, shader 64 to 256 cycles, memory 100
$(eval $(call bin_top_test,top_raster_mesh_16x16,raster_mesh_16x16,raster_mesh_16x16))
$(eval $(call bin_top_test,top_raster_mesh_32x32,raster_mesh_32x32,raster_mesh_32x32))
$(eval $(call bin_top_test,top_raster_random_16x16,raster_random_16x16,raster_random_16x16))
$(eval $(call bin_top_test,top_raster_random_32x32,raster_random_32x32,raster_random_32x32))
$(eval $(call bin_top_test,top_raster_mixed,raster_mixed,raster_throughput))
$(eval $(call bin_top_test,top_raster_mixed_2x,raster_mixed_2x,raster_throughput_2x))
$(eval $(call bin_top_test,top_raster_mixed_4x,raster_mixed_4x,raster_throughput_4x))

# 60-tile strips of one to four tile rows at each tile size, 100-clock memory, loads and stores
$(eval $(call bin_top_test,top_strip_sizes_16x16,strip_sizes_16x16,strip_sizes_16x16))
$(eval $(call bin_top_test,top_strip_sizes_32x16,strip_sizes_32x16,strip_sizes_32x16))
$(eval $(call bin_top_test,top_strip_sizes_32x32,strip_sizes_32x32,strip_sizes_32x32))

# Every tile of a strip ends with a partly filled chunk, alone and behind a full chunk
$(eval $(call bin_top_test,top_strip_partial,strip_partial,strip_partial_chunks))

# A strip end held until a manager has 12 store bursts outstanding; store start beside it
$(eval $(call bin_top_test,top_strip_store_flush,strip_store_flush,strip_end_under_stores))

# A strip end and a tile's last retire on one clock, strip latency and store start in one run
$(eval $(call bin_top_test,top_strip_retire_end,strip_retire_end,strip_end_at_retire))

# Store start of a depth-only pass with late quads in the other slots of the bank
$(eval $(call bin_top_test,top_store_start_depth,store_start_depth,depth_only_store))

# PERF_HITS over passes with large primitives: the directed scene, random frame passes at each
# tile size and a strip pass
$(eval $(call bin_top_test,top_perf_hits_large,perf_hits_large,large_list_hits))

# STATUS.ABORTING in the clock after each abort trigger: CTRL.ABORT while idle, fetching and
# binning, SLVERR and DECERR on reads and writes of both managers, and return rule breaks
$(eval $(call bin_top_test,top_aborting_status,aborting_status,abort_triggers))

# Store places from the first to the last list write of a strip pass submitted behind a pass
# whose stores fill the write places, writes answered after 300 clocks
$(eval $(call bin_top_test,top_strip_store_places,strip_store_places,strip_behind_stores))

# Strip latency of the first strip pass after the power-up reset and of the one after an abort,
# and the first list write of a frame pass after a reset and after an abort
$(eval $(call bin_top_test,top_strip_latency_restart,strip_latency_restart,strip_restart))

# A return beat in its quad's dispatch clock, in the first pass after a reset and in the pass
# after the abort that follows, twice over on four lanes in an order and at dispatches drawn from
# the seed, with two seeds
$(eval $(call bin_top_test,top_return_dispatch_clock,return_dispatch_clock,return_in_dispatch))
$(eval $(call bin_top_test,top_return_dispatch_clock_b,return_dispatch_clock,return_in_dispatch_b))
