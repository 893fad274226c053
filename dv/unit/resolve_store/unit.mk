# Resolve and store, with tile load, blend and the tile buffer

RESOLVE_STORE_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv \
  rtl/bkn_resolve_store_pkg.sv rtl/bkn_blend_pixel.sv rtl/bkn_blend_f32.sv rtl/bkn_blend.sv rtl/bkn_tile_buffer_ram.sv \
  rtl/bkn_tile_buffer_bank.sv rtl/bkn_tile_buffer.sv rtl/bkn_resolve_store_average.sv \
  rtl/bkn_resolve_store_beats.sv rtl/bkn_resolve_store_assembly.sv rtl/bkn_resolve_store_engine.sv \
  rtl/bkn_resolve_store_burst.sv rtl/bkn_resolve_store_ports.sv rtl/bkn_resolve_store.sv \
  rtl/bkn_tile_load.sv dv/unit/blend/tb_blend_pkg.sv dv/unit/tile_buffer/tb_buffer_pkg.sv \
  dv/tb/bkn_tb_model_pkg.sv dv/unit/resolve_store/tb_resolve_store.sv

# Floating-point averages are checked against the reference model over DPI-C
RESOLVE_STORE_EXTRA = -Idv/model $(BUILD)/model/libbkn_model.a
RESOLVE_STORE_TESTS := resolve_store_landing resolve_store_together resolve_store_reset tile_load_mixed \
  resolve_store_together_4x tile_load_landing resolve_store_fp resolve_store_together_fp resolve_store_segments \
  resolve_store_d32f_contended tile_load_scratch resolve_store_held_acks \
  resolve_store_blocked resolve_store_blocked_mixed

UNIT_TESTS += resolve_store_landing
resolve_store_landing_TOP   := tb_resolve_store
resolve_store_landing_FILES := $(RESOLVE_STORE_FILES)
resolve_store_landing_ARGS  := +seed_name=store_rgba8_d24s8 +mode=landing +passes=4

UNIT_TESTS += resolve_store_together
resolve_store_together_TOP   := tb_resolve_store
resolve_store_together_FILES := $(RESOLVE_STORE_FILES)
resolve_store_together_ARGS  := +seed_name=store_eight_tiles_together +mode=burst +passes=2

UNIT_TESTS += resolve_store_reset
resolve_store_reset_TOP   := tb_resolve_store
resolve_store_reset_FILES := $(RESOLVE_STORE_FILES)
resolve_store_reset_ARGS  := +seed_name=store_reset_in_traffic +mode=reset +passes=3

UNIT_TESTS += tile_load_mixed
tile_load_mixed_TOP   := tb_resolve_store
tile_load_mixed_FILES := $(RESOLVE_STORE_FILES)
tile_load_mixed_ARGS  := +seed_name=load_every_format +mode=mixed +passes=8

UNIT_TESTS += resolve_store_together_4x
resolve_store_together_4x_TOP   := tb_resolve_store
resolve_store_together_4x_FILES := $(RESOLVE_STORE_FILES)
resolve_store_together_4x_ARGS  := +seed_name=store_resolve_four_samples +mode=burst +passes=2 +samples_log2=2

UNIT_TESTS += tile_load_landing
tile_load_landing_TOP   := tb_resolve_store
tile_load_landing_FILES := $(RESOLVE_STORE_FILES)
tile_load_landing_ARGS  := +seed_name=load_rgba8_d24s8 +mode=landing +passes=6 +load_percent=100

UNIT_TESTS += resolve_store_fp
resolve_store_fp_TOP   := tb_resolve_store
resolve_store_fp_FILES := $(RESOLVE_STORE_FILES)
resolve_store_fp_ARGS  := +seed_name=store_fp_resolve_every_format +mode=mixed +passes=10 +fp_samples

UNIT_TESTS += resolve_store_together_fp
resolve_store_together_fp_TOP   := tb_resolve_store
resolve_store_together_fp_FILES := $(RESOLVE_STORE_FILES)
resolve_store_together_fp_ARGS  := +seed_name=store_rgba16f_four_samples +mode=burst +passes=2 +samples_log2=2 \
  +fp_samples

UNIT_TESTS += resolve_store_segments
resolve_store_segments_TOP   := tb_resolve_store
resolve_store_segments_FILES := $(RESOLVE_STORE_FILES)
resolve_store_segments_ARGS  := +seed_name=scratch_store_then_load +mode=mixed +passes=8 +segments +fp_samples

UNIT_TESTS += resolve_store_d32f_contended
resolve_store_d32f_contended_TOP   := tb_resolve_store
resolve_store_d32f_contended_FILES := $(RESOLVE_STORE_FILES)
resolve_store_d32f_contended_ARGS  := +seed_name=store_depth_stencil_split_grants +mode=mixed +passes=10 \
  +zs_read_percent=50

# Scratch store and load over many slot layouts, with depth tests contending for the depth and
# stencil RAMs
UNIT_TESTS += tile_load_scratch
tile_load_scratch_TOP   := tb_resolve_store
tile_load_scratch_FILES := $(RESOLVE_STORE_FILES)
tile_load_scratch_ARGS  := +seed_name=scratch_every_layout +mode=mixed +passes=24 +segments +fp_samples \
  +zs_read_percent=50

# Responses held back for 3,000 clocks, so that each copy offers far more store bursts than a
# 7-bit count holds while none is acknowledged
UNIT_TESTS += resolve_store_held_acks
resolve_store_held_acks_TOP   := tb_resolve_store
resolve_store_held_acks_FILES := $(RESOLVE_STORE_FILES)
resolve_store_held_acks_ARGS  := +seed_name=store_acks_held_back +mode=burst +passes=2 +ack_delay_min=3000

# Blocked targets and depth buffers in every format, stored and loaded in whole granules
UNIT_TESTS += resolve_store_blocked
resolve_store_blocked_TOP   := tb_resolve_store
resolve_store_blocked_FILES := $(RESOLVE_STORE_FILES)
resolve_store_blocked_ARGS  := +seed_name=blocked_every_format +mode=mixed +passes=16 +fp_samples \
  +blocked_percent=100 +blocked_every_format

# Linear and blocked surfaces in one pass, with depth tests contending for the depth RAMs
UNIT_TESTS += resolve_store_blocked_mixed
resolve_store_blocked_mixed_TOP   := tb_resolve_store
resolve_store_blocked_mixed_FILES := $(RESOLVE_STORE_FILES)
resolve_store_blocked_mixed_ARGS  := +seed_name=blocked_beside_linear +mode=mixed +passes=12 +fp_samples \
  +blocked_percent=50 +zs_read_percent=50

$(foreach test,$(RESOLVE_STORE_TESTS),$(eval $(test)_EXTRA = $$(RESOLVE_STORE_EXTRA)))
$(addprefix test-,$(RESOLVE_STORE_TESTS)): $(BUILD)/model/libbkn_model.a
