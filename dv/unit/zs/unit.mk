# Depth and stencil

ZS_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_zs_pkg.sv rtl/bkn_zs_word.sv rtl/bkn_zs_lane.sv \
  rtl/bkn_zs.sv dv/unit/zs/tb_zs_pkg.sv dv/unit/zs/tb_zs.sv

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
