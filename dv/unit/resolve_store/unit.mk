# Resolve and store, with tile load, blend and the tile buffer

RESOLVE_STORE_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv \
  rtl/bkn_resolve_store_pkg.sv rtl/bkn_blend_pixel.sv rtl/bkn_blend.sv rtl/bkn_tile_buffer_ram.sv \
  rtl/bkn_tile_buffer_bank.sv rtl/bkn_tile_buffer.sv rtl/bkn_resolve_store_engine.sv rtl/bkn_resolve_store.sv \
  rtl/bkn_tile_load.sv dv/unit/blend/tb_blend_pkg.sv dv/unit/tile_buffer/tb_buffer_pkg.sv \
  dv/unit/resolve_store/tb_resolve_store.sv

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
