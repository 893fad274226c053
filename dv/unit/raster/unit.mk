# Triangle setup and rasterizer

RASTER_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv rtl/bkn_raster_pkg.sv dv/unit/raster/raster_model_pkg.sv \
  $(shell cat rtl/common.f) rtl/bkn_tri_setup_delay.sv rtl/bkn_tri_setup_cross.sv rtl/bkn_tri_setup_plane.sv \
  rtl/bkn_tri_setup.sv rtl/bkn_raster_walk.sv rtl/bkn_raster_cover.sv rtl/bkn_raster_lane.sv \
  rtl/bkn_raster.sv dv/unit/raster/tb_raster.sv

UNIT_TESTS += raster_directed
raster_directed_TOP   := tb_raster
raster_directed_FILES := $(RASTER_FILES)
raster_directed_ARGS  := +seed_name=shared_edges_and_fans +scene=directed

UNIT_TESTS += raster_random_mixed
raster_random_mixed_TOP   := tb_raster
raster_random_mixed_FILES := $(RASTER_FILES)
raster_random_mixed_ARGS  := +seed_name=mixed_copies +scene=random +pairs=4000

UNIT_TESTS += raster_random_4x
raster_random_4x_TOP   := tb_raster
raster_random_4x_FILES := $(RASTER_FILES)
raster_random_4x_ARGS  := +seed_name=four_samples_wide_tiles +scene=random +pairs=2500 +samples=2 +tile=2

UNIT_TESTS += raster_reset
raster_reset_TOP   := tb_raster
raster_reset_FILES := $(RASTER_FILES)
raster_reset_ARGS  := +seed_name=reset_in_traffic +scene=reset

UNIT_TESTS += raster_perf_1x
raster_perf_1x_TOP   := tb_raster
raster_perf_1x_FILES := $(RASTER_FILES)
raster_perf_1x_ARGS  := +seed_name=rate_one_sample +scene=perf +samples=0

UNIT_TESTS += raster_perf_2x
raster_perf_2x_TOP   := tb_raster
raster_perf_2x_FILES := $(RASTER_FILES)
raster_perf_2x_ARGS  := +seed_name=rate_two_samples +scene=perf +samples=1

UNIT_TESTS += raster_perf_4x
raster_perf_4x_TOP   := tb_raster
raster_perf_4x_FILES := $(RASTER_FILES)
raster_perf_4x_ARGS  := +seed_name=rate_four_samples +scene=perf +samples=2

UNIT_TESTS += tri_setup_planes
tri_setup_planes_TOP   := tb_raster
tri_setup_planes_FILES := $(RASTER_FILES)
tri_setup_planes_ARGS  := +seed_name=plane_corners +scene=planes +pairs=4000

UNIT_TESTS += raster_idle_lanes
raster_idle_lanes_TOP   := tb_raster
raster_idle_lanes_FILES := $(RASTER_FILES)
raster_idle_lanes_ARGS  := +seed_name=idle_lanes +scene=idle +pairs=300

UNIT_TESTS += raster_hiz_reject
raster_hiz_reject_TOP   := tb_raster
raster_hiz_reject_FILES := $(RASTER_FILES)
raster_hiz_reject_ARGS  := +seed_name=hiz_blocks_rejected +scene=random +pairs=3000 +hiz_reject=30

UNIT_TESTS += raster_perf_1x_32x32
raster_perf_1x_32x32_TOP   := tb_raster
raster_perf_1x_32x32_FILES := $(RASTER_FILES)
raster_perf_1x_32x32_ARGS  := +seed_name=rate_one_sample_wide_tiles +scene=perf +samples=0 +tile=2
