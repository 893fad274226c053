# List reader

LIST_READER_FILES := rtl/bkn_pkg.sv rtl/bkn_tile_sched_pkg.sv rtl/bkn_list_reader_pkg.sv rtl/common/bkn_fifo.sv \
  rtl/common/bkn_ram_1r1w.sv rtl/common/bkn_arb_rr.sv rtl/bkn_bin_cross.sv rtl/bkn_list_reader_domains.sv rtl/bkn_list_reader_chain.sv \
  rtl/bkn_list_reader_merge.sv rtl/bkn_list_reader_out.sv rtl/bkn_list_reader.sv \
  dv/tb/bkn_tb_pkg.sv dv/unit/list_reader/tb_list_reader_pkg.sv dv/unit/list_reader/tb_list_reader.sv

UNIT_TESTS += list_reader_random
list_reader_random_TOP   := tb_list_reader
list_reader_random_FILES := $(LIST_READER_FILES)
list_reader_random_ARGS  := +seed_name=mixed_lists +passes=10

UNIT_TESTS += list_reader_strip_wrap
list_reader_strip_wrap_TOP   := tb_list_reader
list_reader_strip_wrap_FILES := $(LIST_READER_FILES)
list_reader_strip_wrap_ARGS  := +seed_name=strip_pool_wrap +strip=1 +pool_units=24 +passes=10

UNIT_TESTS += list_reader_segments
list_reader_segments_TOP   := tb_list_reader
list_reader_segments_FILES := $(LIST_READER_FILES)
list_reader_segments_ARGS  := +seed_name=frame_segments +strip=0 +segments=4 +passes=6

UNIT_TESTS += list_reader_large
list_reader_large_TOP   := tb_list_reader
list_reader_large_FILES := $(LIST_READER_FILES)
list_reader_large_ARGS  := +seed_name=many_large +large_pm=300 +passes=6

UNIT_TESTS += list_reader_reset
list_reader_reset_TOP   := tb_list_reader
list_reader_reset_FILES := $(LIST_READER_FILES)
list_reader_reset_ARGS  := +seed_name=reset_in_traffic +resets=6 +reset_gap=4000 +passes=10

UNIT_TESTS += list_reader_slow_memory
list_reader_slow_memory_TOP   := tb_list_reader
list_reader_slow_memory_FILES := $(LIST_READER_FILES)
list_reader_slow_memory_ARGS  := +seed_name=slow_memory_backpressure +lat_min=50 +lat_max=400 +req_bp=60 \
  +data_gap=50 +pair_bp=60 +job_gap=50 +dom_gap=60 +passes=5 +outstanding=16

UNIT_TESTS += list_reader_small
list_reader_small_TOP   := tb_list_reader
list_reader_small_FILES := $(LIST_READER_FILES)
list_reader_small_ARGS  := +seed_name=tight_everything +passes=6 +large_pm=200
list_reader_small_EXTRA := -GTILE_CONTEXTS=2 -GDOMAINS=2 -GSEGMENTS=4 -GLARGE_SEGMENTS=4 -GSEGMENT_CAP=2 \
  -GLARGE_SEGMENT_CAP=1 -GGROUPS=2 -GRECORD_BEATS=16 -GID_BEATS=2 -GPAIR_QUEUE=4 -GOPEN_TILES=2 -GOPEN_GROUPS=2

UNIT_TESTS += list_reader_rate
list_reader_rate_TOP   := tb_list_reader
list_reader_rate_FILES := $(LIST_READER_FILES)
list_reader_rate_ARGS  := +seed_name=long_lists_rate +mode=rate +passes=2 +tris_max=6000 +locality=90 +max_hits=2 \
  +large_pm=1 +pool_units=65536 +lat_min=100 +lat_max=100 +req_bp=0 +data_gap=0 +pair_bp=0 +job_gap=0 +dom_gap=0 \
  +manager_outstanding=32 +rate_need=850

UNIT_TESTS += list_reader_long_tile
list_reader_long_tile_TOP   := tb_list_reader
list_reader_long_tile_FILES := $(LIST_READER_FILES)
list_reader_long_tile_ARGS  := +seed_name=one_long_tile +long_pm=700 +passes=8 +tris_min=150 +tris_max=500 \
  +tiles_max=6 +large_pm=30

UNIT_TESTS += list_reader_largest_footprint
list_reader_largest_footprint_TOP   := tb_list_reader
list_reader_largest_footprint_FILES := $(LIST_READER_FILES)
list_reader_largest_footprint_ARGS  := +seed_name=one_slot_per_bank +slots=2 +passes=8 +store_max=200

UNIT_TESTS += list_reader_large_open
list_reader_large_open_TOP   := tb_list_reader
list_reader_large_open_FILES := $(LIST_READER_FILES)
list_reader_large_open_ARGS  := +seed_name=large_across_open_tiles +large_pm=400 +passes=6 +pair_bp=0 +job_gap=0 \
  +prep_max=10 +tiles_max=8

UNIT_TESTS += list_reader_strip_open
list_reader_strip_open_TOP   := tb_list_reader
list_reader_strip_open_FILES := $(LIST_READER_FILES)
list_reader_strip_open_ARGS  := +seed_name=strips_interleaved +strip=1 +passes=8 +long_pm=300 +tiles_max=8

UNIT_TESTS += list_reader_segments_open
list_reader_segments_open_TOP   := tb_list_reader
list_reader_segments_open_FILES := $(LIST_READER_FILES)
list_reader_segments_open_ARGS  := +seed_name=segments_interleaved +strip=0 +segments=5 +passes=6 \
  +load_wait_pm=300

UNIT_TESTS += list_reader_abort_open
list_reader_abort_open_TOP   := tb_list_reader
list_reader_abort_open_FILES := $(LIST_READER_FILES)
list_reader_abort_open_ARGS  := +seed_name=abort_with_open_tiles +resets=8 +reset_gap=3000 +passes=12 +prep_max=5 \
  +pair_bp=0

UNIT_TESTS += list_reader_load_wait
list_reader_load_wait_TOP   := tb_list_reader
list_reader_load_wait_FILES := $(LIST_READER_FILES)
list_reader_load_wait_ARGS  := +seed_name=slot_waits_for_load +load_wait_pm=500 +passes=8 +prep_max=80

UNIT_TESTS += list_reader_rate_random
list_reader_rate_random_TOP   := tb_list_reader
list_reader_rate_random_FILES := $(LIST_READER_FILES)
list_reader_rate_random_ARGS  := +seed_name=scattered_lists_rate +mode=rate +passes=2 +tris_max=6000 +locality=1 \
  +max_hits=2 +large_pm=1 +pool_units=65536 +lat_min=100 +lat_max=100 +req_bp=0 +data_gap=0 +pair_bp=0 +job_gap=0 \
  +dom_gap=0 +rate_tiles=16 +manager_outstanding=32 +rate_need=850
