# Tile scheduler

TILE_SCHED_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv rtl/bkn_tile_sched_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_skid.sv rtl/common/bkn_ram_1r1w.sv \
  rtl/bkn_tile_sched_walk.sv rtl/bkn_tile_sched_scan.sv rtl/bkn_tile_sched_slots.sv rtl/bkn_tile_sched_hold.sv rtl/bkn_tile_sched.sv dv/unit/tile_sched/tb_tile_sched.sv

UNIT_TESTS += tile_sched_random
tile_sched_random_TOP   := tb_tile_sched
tile_sched_random_FILES := $(TILE_SCHED_FILES)
tile_sched_random_ARGS  := +seed_name=mixed_passes +passes=16

UNIT_TESTS += tile_sched_layouts
tile_sched_layouts_TOP   := tb_tile_sched
tile_sched_layouts_FILES := $(TILE_SCHED_FILES)
tile_sched_layouts_ARGS  := +seed_name=layout_switches +passes=30 +width_max=128 +height_max=128 +store_min=50 \
  +store_max=400 +min_layout_changes=10

UNIT_TESTS += tile_sched_reset
tile_sched_reset_TOP   := tb_tile_sched
tile_sched_reset_FILES := $(TILE_SCHED_FILES)
tile_sched_reset_ARGS  := +seed_name=reset_in_traffic +passes=16 +resets=6 +reset_gap=3000

UNIT_TESTS += tile_sched_segments
tile_sched_segments_TOP   := tb_tile_sched
tile_sched_segments_FILES := $(TILE_SCHED_FILES)
tile_sched_segments_ARGS  := +seed_name=segment_scans +passes=12 +binning=frame +segments_max=8 \
  +width_max=1024 +height_max=768

UNIT_TESTS += tile_sched_largest
tile_sched_largest_TOP   := tb_tile_sched
tile_sched_largest_FILES := $(TILE_SCHED_FILES)
tile_sched_largest_ARGS  := +seed_name=one_slot_per_bank +largest +passes=10 +width_max=300 +height_max=300 \
  +store_min=1 +store_max=300

UNIT_TESTS += tile_sched_small
tile_sched_small_TOP   := tb_tile_sched
tile_sched_small_FILES := $(TILE_SCHED_FILES)
tile_sched_small_ARGS  := +seed_name=few_slots +passes=12 +width_max=200 +height_max=200
tile_sched_small_EXTRA := -GTILE_SLOT_COUNT=4

UNIT_TESTS += tile_sched_rate_raster
tile_sched_rate_raster_TOP   := tb_tile_sched
tile_sched_rate_raster_FILES := $(TILE_SCHED_FILES)
tile_sched_rate_raster_ARGS  := +seed_name=rate_raster +mode=rate +order=raster +binning=frame +passes=2 \
  +store_min=1 +store_max=8 +job_bp=0 +prep_bp=0 +store_bp=0 +reader_bp=0 +domain_gap=0

UNIT_TESTS += tile_sched_rate_morton
tile_sched_rate_morton_TOP   := tb_tile_sched
tile_sched_rate_morton_FILES := $(TILE_SCHED_FILES)
tile_sched_rate_morton_ARGS  := +seed_name=rate_morton +mode=rate +order=morton +binning=frame +passes=2 \
  +store_min=1 +store_max=8 +job_bp=0 +prep_bp=0 +store_bp=0 +reader_bp=0 +domain_gap=0

UNIT_TESTS += tile_sched_rate_morton_strips
tile_sched_rate_morton_strips_TOP   := tb_tile_sched
tile_sched_rate_morton_strips_FILES := $(TILE_SCHED_FILES)
tile_sched_rate_morton_strips_ARGS  := +seed_name=rate_morton_strips +mode=rate +order=morton +binning=strip \
  +passes=2 +store_min=1 +store_max=8 +job_bp=0 +prep_bp=0 +store_bp=0 +reader_bp=0 +domain_gap=0

UNIT_TESTS += tile_sched_rate_strip
tile_sched_rate_strip_TOP   := tb_tile_sched
tile_sched_rate_strip_FILES := $(TILE_SCHED_FILES)
tile_sched_rate_strip_ARGS  := +seed_name=rate_strip +mode=rate +order=strip +binning=strip +passes=2 \
  +store_min=1 +store_max=8 +job_bp=0 +prep_bp=0 +store_bp=0 +reader_bp=0 +domain_gap=0
