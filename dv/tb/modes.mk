# Top-level tests of MSAA, formats, targets, tile sizes and tile orders
# Included before top.mk, so the file lists are expanded late

# Modes: random passes at 2x
TOP_TESTS += top_msaa_2x
top_msaa_2x_TOP := tb_top
top_msaa_2x_FILES = $(TB_TOP_FILES)
top_msaa_2x_ARGS := +test=msaa_2x +seed_name=msaa_2x_random
top_msaa_2x_EXTRA = $(TB_MODEL_EXTRA)
test-top_msaa_2x: $(BUILD)/model/libbkn_model.a

# Modes: random passes at 4x
TOP_TESTS += top_msaa_4x
top_msaa_4x_TOP := tb_top
top_msaa_4x_FILES = $(TB_TOP_FILES)
top_msaa_4x_ARGS := +test=msaa_4x +seed_name=msaa_4x_random
top_msaa_4x_EXTRA = $(TB_MODEL_EXTRA)
test-top_msaa_4x: $(BUILD)/model/libbkn_model.a

# Modes: each colour format at 1x and 4x
TOP_TESTS += top_formats_color
top_formats_color_TOP := tb_top
top_formats_color_FILES = $(TB_TOP_FILES)
top_formats_color_ARGS := +test=formats_color +seed_name=color_formats
top_formats_color_EXTRA = $(TB_MODEL_EXTRA)
test-top_formats_color: $(BUILD)/model/libbkn_model.a

# Modes: four targets of mixed formats
TOP_TESTS += top_targets_four
top_targets_four_TOP := tb_top
top_targets_four_FILES = $(TB_TOP_FILES)
top_targets_four_ARGS := +test=targets_four +seed_name=four_targets
top_targets_four_EXTRA = $(TB_MODEL_EXTRA)
test-top_targets_four: $(BUILD)/model/libbkn_model.a

# Modes: D32F_S8X24 at every sample count
TOP_TESTS += top_depth_d32f
top_depth_d32f_TOP := tb_top
top_depth_d32f_FILES = $(TB_TOP_FILES)
top_depth_d32f_ARGS := +test=depth_d32f +seed_name=depth_d32f_stencil
top_depth_d32f_EXTRA = $(TB_MODEL_EXTRA)
test-top_depth_d32f: $(BUILD)/model/libbkn_model.a

# Modes: each tile size
TOP_TESTS += top_tile_sizes
top_tile_sizes_TOP := tb_top
top_tile_sizes_FILES = $(TB_TOP_FILES)
top_tile_sizes_ARGS := +test=tile_sizes +seed_name=tile_sizes
top_tile_sizes_EXTRA = $(TB_MODEL_EXTRA)
test-top_tile_sizes: $(BUILD)/model/libbkn_model.a

# Modes: raster, strip and Morton tile orders
TOP_TESTS += top_tile_orders
top_tile_orders_TOP := tb_top
top_tile_orders_FILES = $(TB_TOP_FILES)
top_tile_orders_ARGS := +test=tile_orders +seed_name=tile_orders
top_tile_orders_EXTRA = $(TB_MODEL_EXTRA)
test-top_tile_orders: $(BUILD)/model/libbkn_model.a

# Modes: coordinate limits at each tile size and sample count
TOP_TESTS += top_limits_images
top_limits_images_TOP := tb_top
top_limits_images_FILES = $(TB_TOP_FILES)
top_limits_images_ARGS := +test=limits_images +seed_name=limits_every_tile
top_limits_images_EXTRA = $(TB_MODEL_EXTRA)
test-top_limits_images: $(BUILD)/model/libbkn_model.a

# Modes: slivers, fans and a tile mesh at 2x and 4x, additive
TOP_TESTS += top_msaa_edges
top_msaa_edges_TOP := tb_top
top_msaa_edges_FILES = $(TB_TOP_FILES)
top_msaa_edges_ARGS := +test=msaa_edges +seed_name=msaa_shared_edges
top_msaa_edges_EXTRA = $(TB_MODEL_EXTRA)
test-top_msaa_edges: $(BUILD)/model/libbkn_model.a

# Modes: raster throughput at 2x
TOP_TESTS += top_raster_rate_2x
top_raster_rate_2x_TOP := tb_top
top_raster_rate_2x_FILES = $(TB_TOP_FILES)
top_raster_rate_2x_ARGS := +test=raster_rate_2x +seed_name=raster_throughput_2x
top_raster_rate_2x_EXTRA = $(TB_MODEL_EXTRA)
test-top_raster_rate_2x: $(BUILD)/model/libbkn_model.a

# Modes: raster throughput at 4x
TOP_TESTS += top_raster_rate_4x
top_raster_rate_4x_TOP := tb_top
top_raster_rate_4x_FILES = $(TB_TOP_FILES)
top_raster_rate_4x_ARGS := +test=raster_rate_4x +seed_name=raster_throughput_4x
top_raster_rate_4x_EXTRA = $(TB_MODEL_EXTRA)
test-top_raster_rate_4x: $(BUILD)/model/libbkn_model.a

# Modes: resolve rate per format at 2x and 4x
TOP_TESTS += top_resolve_rate
top_resolve_rate_TOP := tb_top
top_resolve_rate_FILES = $(TB_TOP_FILES)
top_resolve_rate_ARGS := +test=resolve_rate +seed_name=resolve_per_format
top_resolve_rate_EXTRA = $(TB_MODEL_EXTRA)
test-top_resolve_rate: $(BUILD)/model/libbkn_model.a

# Modes: two tiles finishing on one clock
TOP_TESTS += top_store_together
top_store_together_TOP := tb_top
top_store_together_FILES = $(TB_TOP_FILES)
top_store_together_ARGS := +test=store_together +seed_name=two_tiles_one_clock
top_store_together_EXTRA = $(TB_MODEL_EXTRA)
test-top_store_together: $(BUILD)/model/libbkn_model.a

# Modes: 2x D32F_S8X24 with a discarding shader
TOP_TESTS += top_discard_d32f
top_discard_d32f_TOP := tb_top
top_discard_d32f_FILES = $(TB_TOP_FILES)
top_discard_d32f_ARGS := +test=discard_d32f +seed_name=discard_d32f_2x
top_discard_d32f_EXTRA = $(TB_MODEL_EXTRA)
test-top_discard_d32f: $(BUILD)/model/libbkn_model.a

# Modes: a pass with new modes while quads of the previous one are in flight
TOP_TESTS += top_pass_change
top_pass_change_TOP := tb_top
top_pass_change_FILES = $(TB_TOP_FILES)
top_pass_change_ARGS := +test=pass_change +seed_name=pass_change_intervals
top_pass_change_EXTRA = $(TB_MODEL_EXTRA)
test-top_pass_change: $(BUILD)/model/libbkn_model.a

# Modes: new modes while the previous pass stores, hierarchical Z on or off in each pass
TOP_TESTS += top_hiz_pass_change
top_hiz_pass_change_TOP := tb_top
top_hiz_pass_change_FILES = $(TB_TOP_FILES)
top_hiz_pass_change_ARGS := +test=hiz_pass_change +seed_name=hiz_mode_change
top_hiz_pass_change_EXTRA = $(TB_MODEL_EXTRA)
test-top_hiz_pass_change: $(BUILD)/model/libbkn_model.a

# Modes: triangles that fail the early test on every lane for more tokens than dispatch keeps open
TOP_TESTS += top_failed_lanes
top_failed_lanes_TOP := tb_top
top_failed_lanes_FILES = $(TB_TOP_FILES)
top_failed_lanes_ARGS := +test=failed_lanes +seed_name=failed_lanes_near_clear
top_failed_lanes_EXTRA = $(TB_MODEL_EXTRA)
test-top_failed_lanes: $(BUILD)/model/libbkn_model.a
