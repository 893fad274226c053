# Top-level testbench and its component self-tests

TB_DIR := dv/tb
TB_MODEL_LIBRARY := $(BUILD)/model/libbkn_model.a
TB_MODEL_EXTRA := -Idv/model $(TB_MODEL_LIBRARY)

TB_COMPONENTS := $(TB_DIR)/bkn_tb_pkg.sv $(TB_DIR)/bkn_tb_watchdog.sv

# Compile the test program of tb_top at -O0, because gcc takes over ten minutes on its one large
# coroutine at -O1. The RTL model keeps -O1.
tb_top_PROGRAM_OPT := -O0

# Tests that make test starts first, slowest first
SLOW_TESTS := top_incremental_4x top_incremental_4x_records top_incremental_hits_4x \
  top_incremental top_incremental_strip top_incremental_split \
  top_strip_sizes_32x32 top_raster_random_16x16 tile_load_scratch top_strip_retire_end \
  top_strip_sizes_32x16 top_raster_rate_16x16 top_strip_sizes_16x16

TB_TOP_FILES := -f rtl/bkn_top.f -I$(TB_DIR) $(TB_COMPONENTS) $(TB_DIR)/bkn_tb_model_pkg.sv \
  $(TB_DIR)/bkn_tb_scene_pkg.sv $(TB_DIR)/bkn_tb_scoreboard_pkg.sv $(TB_DIR)/bkn_tb_pass_pkg.sv \
  $(TB_DIR)/bkn_tb_axi_mem.sv \
  $(TB_DIR)/bkn_tb_vertex.sv $(TB_DIR)/bkn_tb_shader.sv $(TB_DIR)/bkn_tb_order_monitor.sv \
  $(TB_DIR)/bkn_tb_retire_monitor.sv \
  $(TB_DIR)/bkn_tb_apb.sv \
  $(TB_DIR)/bkn_tb_reset_check.sv $(TB_DIR)/bkn_tb_cover.sv $(TB_DIR)/tb_top.sv

# Memory model against an AXI manager driver
TOP_TESTS += tb_axi_mem
tb_axi_mem_TOP := tb_axi_mem_selftest
tb_axi_mem_FILES := rtl/bkn_pkg.sv $(TB_COMPONENTS) $(TB_DIR)/bkn_tb_axi_mem.sv \
  $(TB_DIR)/bkn_tb_axi_driver.sv $(TB_DIR)/tb_axi_mem_selftest.sv
tb_axi_mem_ARGS := +seed_name=axi_mem_mix

# Shader array model against a dispatch driver and the model's shader function
TOP_TESTS += tb_shader
tb_shader_TOP := tb_shader_selftest
tb_shader_FILES := rtl/bkn_pkg.sv $(TB_COMPONENTS) $(TB_DIR)/bkn_tb_model_pkg.sv \
  $(TB_DIR)/bkn_tb_shader.sv $(TB_DIR)/tb_shader_selftest.sv
tb_shader_ARGS := +seed_name=shader_mix
tb_shader_EXTRA = $(TB_MODEL_EXTRA)
test-tb_shader: $(TB_MODEL_LIBRARY)

# Vertex stage and APB driver against small receivers
TOP_TESTS += tb_stream_apb
tb_stream_apb_TOP := tb_stream_apb_selftest
tb_stream_apb_FILES := rtl/bkn_pkg.sv $(TB_COMPONENTS) $(TB_DIR)/bkn_tb_vertex.sv \
  $(TB_DIR)/bkn_tb_apb.sv $(TB_DIR)/tb_stream_apb_selftest.sv
tb_stream_apb_ARGS := +seed_name=stream_apb

# List walker and image comparison against images built from the model's lists
TOP_TESTS += tb_scoreboard
tb_scoreboard_TOP := tb_scoreboard_selftest
tb_scoreboard_FILES := rtl/bkn_pkg.sv $(TB_COMPONENTS) $(TB_DIR)/bkn_tb_model_pkg.sv \
  $(TB_DIR)/bkn_tb_scene_pkg.sv $(TB_DIR)/bkn_tb_scoreboard_pkg.sv $(TB_DIR)/bkn_tb_pass_pkg.sv \
  $(TB_DIR)/tb_scoreboard_selftest.sv
tb_scoreboard_ARGS := +seed_name=scoreboard_lists
tb_scoreboard_EXTRA = $(TB_MODEL_EXTRA)
test-tb_scoreboard: $(TB_MODEL_LIBRARY)

# Registers: reset values, access types, PSLVERR, W1C, idle abort
TOP_TESTS += top_regs
top_regs_TOP := tb_top
top_regs_FILES := $(TB_TOP_FILES)
top_regs_ARGS := +test=regs +seed_name=regs_reset_values
top_regs_EXTRA = $(TB_MODEL_EXTRA)
test-top_regs: $(TB_MODEL_LIBRARY)

# Reset in mid-traffic, accesses in the first cycle after reset
TOP_TESTS += top_reset_traffic
top_reset_traffic_TOP := tb_top
top_reset_traffic_FILES := $(TB_TOP_FILES)
top_reset_traffic_ARGS := +test=reset_traffic +seed_name=reset_mid_pass
top_reset_traffic_EXTRA = $(TB_MODEL_EXTRA)
test-top_reset_traffic: $(TB_MODEL_LIBRARY)

# Binning: coordinate limits covering every tile
TOP_TESTS += top_bin_limits
top_bin_limits_TOP := tb_top
top_bin_limits_FILES := $(TB_TOP_FILES)
top_bin_limits_ARGS := +test=bin_limits +seed_name=coordinate_limits
top_bin_limits_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_limits: $(TB_MODEL_LIBRARY)

# Binning: slivers and fans on tile boundaries
TOP_TESTS += top_bin_edges
top_bin_edges_TOP := tb_top
top_bin_edges_FILES := $(TB_TOP_FILES)
top_bin_edges_ARGS := +test=bin_edges +seed_name=tile_edges
top_bin_edges_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_edges: $(TB_MODEL_LIBRARY)

# Binning: large primitives around the threshold
TOP_TESTS += top_bin_large
top_bin_large_TOP := tb_top
top_bin_large_FILES := $(TB_TOP_FILES)
top_bin_large_ARGS := +test=bin_large +seed_name=large_primitive
top_bin_large_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_large: $(TB_MODEL_LIBRARY)

# Binning: random triangles, culls and scissor
TOP_TESTS += top_bin_random
top_bin_random_TOP := tb_top
top_bin_random_FILES := $(TB_TOP_FILES)
top_bin_random_ARGS := +test=bin_random +seed_name=random_bins
top_bin_random_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_random: $(TB_MODEL_LIBRARY)

# Binning rate of scattered triangles, with the write bound of the model's lists
TOP_TESTS += top_bin_rate
top_bin_rate_TOP := tb_top
top_bin_rate_FILES := $(TB_TOP_FILES)
top_bin_rate_ARGS := +test=bin_rate +seed_name=two_tile_triangles
top_bin_rate_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_rate: $(TB_MODEL_LIBRARY)

# Binning rate with triangles in mesh order
TOP_TESTS += top_bin_rate_mesh
top_bin_rate_mesh_TOP := tb_top
top_bin_rate_mesh_FILES := $(TB_TOP_FILES)
top_bin_rate_mesh_ARGS := +test=bin_rate_mesh +seed_name=mesh_walk
top_bin_rate_mesh_EXTRA = $(TB_MODEL_EXTRA)
test-top_bin_rate_mesh: $(TB_MODEL_LIBRARY)

# Full pass: directed scene and a mesh on tile boundaries
TOP_TESTS += top_pass_directed
top_pass_directed_TOP := tb_top
top_pass_directed_FILES := $(TB_TOP_FILES)
top_pass_directed_ARGS := +test=pass_directed +seed_name=directed_pass
top_pass_directed_EXTRA = $(TB_MODEL_EXTRA)
test-top_pass_directed: $(TB_MODEL_LIBRARY)

# Full pass: random scene with depth and stencil
TOP_TESTS += top_pass_random
top_pass_random_TOP := tb_top
top_pass_random_FILES := $(TB_TOP_FILES)
top_pass_random_ARGS := +test=pass_random +seed_name=random_pass
top_pass_random_EXTRA = $(TB_MODEL_EXTRA)
test-top_pass_random: $(TB_MODEL_LIBRARY)

# Full pass: every blend factor and equation
TOP_TESTS += top_pass_blend
top_pass_blend_TOP := tb_top
top_pass_blend_FILES := $(TB_TOP_FILES)
top_pass_blend_ARGS := +test=pass_blend +seed_name=blend_factors
top_pass_blend_EXTRA = $(TB_MODEL_EXTRA)
test-top_pass_blend: $(TB_MODEL_LIBRARY)

# Full pass: a tile whose every fragment is discarded
TOP_TESTS += top_pass_discard
top_pass_discard_TOP := tb_top
top_pass_discard_FILES := $(TB_TOP_FILES)
top_pass_discard_ARGS := +test=pass_discard +seed_name=discard_tile
top_pass_discard_EXTRA = $(TB_MODEL_EXTRA)
test-top_pass_discard: $(TB_MODEL_LIBRARY)

# Raster throughput with the shader model at 64 to 256 cycles
TOP_TESTS += top_raster_rate
top_raster_rate_TOP := tb_top
top_raster_rate_FILES := $(TB_TOP_FILES)
top_raster_rate_ARGS := +test=raster_rate +seed_name=raster_throughput
top_raster_rate_EXTRA = $(TB_MODEL_EXTRA)
test-top_raster_rate: $(TB_MODEL_LIBRARY)

# Last return to store start per tile
TOP_TESTS += top_retire_store
top_retire_store_TOP := tb_top
top_retire_store_FILES := $(TB_TOP_FILES)
top_retire_store_ARGS := +test=retire_store +seed_name=retire_and_store
top_retire_store_EXTRA = $(TB_MODEL_EXTRA)
test-top_retire_store: $(TB_MODEL_LIBRARY)

TOP_TESTS += top_retire_store_depth
top_retire_store_depth_TOP := tb_top
top_retire_store_depth_FILES := $(TB_TOP_FILES)
top_retire_store_depth_ARGS := +test=retire_store_depth +seed_name=depth_only_stores
top_retire_store_depth_EXTRA = $(TB_MODEL_EXTRA)
test-top_retire_store_depth: $(TB_MODEL_LIBRARY)
