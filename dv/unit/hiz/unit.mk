# Hierarchical Z

HIZ_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv rtl/bkn_raster_pkg.sv \
  rtl/bkn_zs_pkg.sv rtl/bkn_hiz_pkg.sv rtl/bkn_hiz_lane.sv rtl/bkn_hiz.sv dv/unit/zs/tb_zs_pkg.sv \
  dv/unit/hiz/tb_hiz.sv
HIZ_EXTRA = -Idv/model $(BUILD)/model/libbkn_model.a

UNIT_TESTS += hiz_d24_1x
hiz_d24_1x_TOP   := tb_hiz
hiz_d24_1x_FILES := $(HIZ_FILES)
hiz_d24_1x_ARGS  := +seed_name=hiz_d24_one_sample +format=1 +samples=0 +size=2 +tiles=24
hiz_d24_1x_EXTRA = $(HIZ_EXTRA)
test-hiz_d24_1x: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += hiz_d32f_2x
hiz_d32f_2x_TOP   := tb_hiz
hiz_d32f_2x_FILES := $(HIZ_FILES)
hiz_d32f_2x_ARGS  := +seed_name=hiz_d32f_two_samples +format=2 +samples=1 +size=1 +tiles=24
hiz_d32f_2x_EXTRA = $(HIZ_EXTRA)
test-hiz_d32f_2x: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += hiz_d24_4x
hiz_d24_4x_TOP   := tb_hiz
hiz_d24_4x_FILES := $(HIZ_FILES)
hiz_d24_4x_ARGS  := +seed_name=hiz_d24_four_samples +format=1 +samples=2 +size=0 +tiles=24
hiz_d24_4x_EXTRA = $(HIZ_EXTRA)
test-hiz_d24_4x: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += hiz_off
hiz_off_TOP   := tb_hiz
hiz_off_FILES := $(HIZ_FILES)
hiz_off_ARGS  := +seed_name=hiz_turned_off +format=2 +samples=0 +size=0 +tiles=8 +hiz_off
hiz_off_EXTRA = $(HIZ_EXTRA)
test-hiz_off: $(BUILD)/model/libbkn_model.a

UNIT_TESTS += hiz_reset
hiz_reset_TOP   := tb_hiz
hiz_reset_FILES := $(HIZ_FILES)
hiz_reset_ARGS  := +seed_name=hiz_reset_traffic +format=1 +samples=0 +size=2 +tiles=16 +reset
hiz_reset_EXTRA = $(HIZ_EXTRA)
test-hiz_reset: $(BUILD)/model/libbkn_model.a
