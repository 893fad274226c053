# Strip binning, incremental render, overlapping passes, abort and reset at the top level

# One test of tb_top: make name, +test name, seed name. This fragment is read ahead of
# top.mk, so the file lists are expanded late.
define bin_top_test
TOP_TESTS += $(1)
$(1)_TOP := tb_top
$(1)_FILES = $$(TB_TOP_FILES)
$(1)_ARGS := +test=$(2) +seed_name=$(3)
$(1)_EXTRA = $$(TB_MODEL_EXTRA)
test-$(1): $$(BUILD)/model/libbkn_model.a
endef

# Strip binning at every tile size, empty strips, an early TLAST and the tile orders
$(eval $(call bin_top_test,top_strip_bin,strip_bin,strip_groups))

# Strip end to every list entry acknowledged, 60-tile strips, 100-cycle memory
$(eval $(call bin_top_test,top_strip_latency,strip_latency,strip_flush))
top_strip_latency_ARGS += +last_step=0

# The same at 32x16 and 32x32 tiles, and with a partial chunk in every tile at the strip end
$(eval $(call bin_top_test,top_strip_latency_cases,strip_latency,strip_flush_cases))
top_strip_latency_cases_ARGS += +first_step=1
top_strip_latency_cases_TIMEOUT := 1800

# Binning rate in strip binning with triangles in mesh order
$(eval $(call bin_top_test,top_strip_rate_mesh,strip_rate_mesh,strip_mesh_walk))

# Incremental render on pool exhaustion, for chunks and records, at 1x (steps 0 and 1) and at
# 4x (steps 2 and 3, one test each because each stores and loads the area many times)
$(eval $(call bin_top_test,top_incremental,incremental,pool_exhaustion))
top_incremental_ARGS += +last_step=1
top_incremental_TIMEOUT := 2700
$(eval $(call bin_top_test,top_incremental_4x,incremental,pool_exhaustion_4x))
top_incremental_4x_ARGS += +first_step=2 +last_step=2
top_incremental_4x_TIMEOUT := 3600
$(eval $(call bin_top_test,top_incremental_4x_records,incremental,pool_exhaustion_4x_records))
top_incremental_4x_records_ARGS += +first_step=3
top_incremental_4x_records_TIMEOUT := 3600

# Incremental render with the pool running out inside the hits of listed triangles over many
# tiles, at 1x D24S8, 4x D32F_S8X24 with a large primitive, and 1x D32F_S8X24
$(eval $(call bin_top_test,top_incremental_split,incremental_split,pool_exhaustion_in_hits))

# Passes with new modes submitted while the previous one renders and stores
$(eval $(call bin_top_test,top_pass_modes,pass_modes,mode_changes))

# Two passes on one target, the second clearing tiles next to the first's slow last tile
$(eval $(call bin_top_test,top_pass_overlap,pass_overlap,cleared_last_tile))

# Abort by CTRL.ABORT in each phase and by error responses, then a clean pass
$(eval $(call bin_top_test,top_abort,abort,abort_rounds))

# Reset in mid-traffic in strip binning, incremental render, abort and overlapping passes
$(eval $(call bin_top_test,top_reset_modes,reset_modes,reset_each_mode))
