# Depth and stencil

ZS_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv rtl/bkn_raster_pkg.sv rtl/bkn_zs_pkg.sv rtl/bkn_hiz_pkg.sv \
  rtl/bkn_zs_word.sv rtl/bkn_zs_write.sv rtl/bkn_zs_lane.sv rtl/bkn_zs_late.sv rtl/bkn_zs.sv dv/unit/zs/tb_zs_pkg.sv dv/unit/zs/tb_zs.sv

UNIT_TESTS += zs_random
zs_random_TOP   := tb_zs
zs_random_FILES := $(ZS_FILES)
zs_random_ARGS  := +seed_name=zs_mixed_formats +mode=random +tiles=60

UNIT_TESTS += zs_back_to_back
zs_back_to_back_TOP   := tb_zs
zs_back_to_back_FILES := $(ZS_FILES)
zs_back_to_back_ARGS  := +seed_name=zs_one_word +mode=random +tiles=80 +positions=2 +grant_percent=100 \
  +ready_percent=100 +raster_percent=100

UNIT_TESTS += zs_slow_grants
zs_slow_grants_TOP   := tb_zs
zs_slow_grants_FILES := $(ZS_FILES)
zs_slow_grants_ARGS  := +seed_name=zs_busy_buffer +mode=random +tiles=40 +positions=4 +grant_percent=25 \
  +ready_percent=50

UNIT_TESTS += zs_reset
zs_reset_TOP   := tb_zs
zs_reset_FILES := $(ZS_FILES)
zs_reset_ARGS  := +seed_name=zs_reset_traffic +mode=reset +tiles=20

UNIT_TESTS += zs_rate
zs_rate_TOP   := tb_zs
zs_rate_FILES := $(ZS_FILES)
zs_rate_ARGS  := +seed_name=zs_full_rate +mode=random +tiles=40 +positions=64 +grant_percent=100 \
  +ready_percent=100 +raster_percent=100

# Tiles of up to 250 primitives with a run of 200 that fail every early test, so that failed
# quads go on as markers
UNIT_TESTS += zs_markers
zs_markers_TOP   := tb_zs
zs_markers_FILES := $(ZS_FILES)
zs_markers_ARGS  := +seed_name=zs_long_tiles +mode=random +tiles=12 +positions=2 +prims_max=250 \
  +fail_run=200 +expect_markers=4

ZS_LATE_FILES := $(ZS_FILES:dv/unit/zs/tb_zs.sv=dv/tb/bkn_tb_pkg.sv dv/unit/zs/tb_zs_late.sv)
ZS_LATE_EXTRA = -Idv/model $(BUILD)/model/libbkn_model.a

UNIT_TESTS += zs_late_random
zs_late_random_TOP   := tb_zs_late
zs_late_random_FILES := $(ZS_LATE_FILES)
zs_late_random_ARGS  := +seed_name=zs_late_every_format +mode=random +quads=2000
zs_late_random_EXTRA = $(ZS_LATE_EXTRA)
test-zs_late_random: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += zs_late_disjoint
zs_late_disjoint_TOP   := tb_zs_late
zs_late_disjoint_FILES := $(ZS_LATE_FILES)
zs_late_disjoint_ARGS  := +seed_name=zs_late_disjoint_back_to_back +mode=disjoint +quads=1500
zs_late_disjoint_EXTRA = $(ZS_LATE_EXTRA)
test-zs_late_disjoint: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += zs_late_two_targets
zs_late_two_targets_TOP   := tb_zs_late
zs_late_two_targets_FILES := $(ZS_LATE_FILES)
zs_late_two_targets_ARGS  := +seed_name=zs_late_stencil_incr +mode=two_targets
zs_late_two_targets_EXTRA = $(ZS_LATE_EXTRA)
test-zs_late_two_targets: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += zs_demotion
zs_demotion_TOP   := tb_zs_late
zs_demotion_FILES := $(ZS_LATE_FILES)
zs_demotion_ARGS  := +seed_name=zs_pending_position +mode=demotion
zs_demotion_EXTRA = $(ZS_LATE_EXTRA)
test-zs_demotion: $(BUILD)/model/libbkn_model.a
