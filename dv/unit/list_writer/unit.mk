# Tile list writer

LIST_WRITER_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv rtl/bkn_list_writer_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_ram_1r1w.sv \
  rtl/bkn_list_writer_alloc.sv rtl/bkn_list_writer_records.sv rtl/bkn_list_writer_image.sv \
  rtl/bkn_list_writer_lines.sv rtl/bkn_list_writer_retire.sv \
  rtl/bkn_list_writer_tail.sv rtl/bkn_list_writer_launch.sv rtl/bkn_list_writer_cache.sv rtl/bkn_list_writer.sv \
  dv/unit/list_writer/tb_list_writer_pkg.sv dv/unit/list_writer/tb_list_writer.sv

UNIT_TESTS += list_writer_frame
list_writer_frame_TOP   := tb_list_writer
list_writer_frame_FILES := $(LIST_WRITER_FILES)
list_writer_frame_ARGS  := +seed_name=frame_mixed_lists +strip=0 +passes=5 +tris=600

UNIT_TESTS += list_writer_strip
list_writer_strip_TOP   := tb_list_writer
list_writer_strip_FILES := $(LIST_WRITER_FILES)
list_writer_strip_ARGS  := +seed_name=strip_early_ends +strip=1 +passes=6 +tris=400 +pool_units=160 +release_max=600

UNIT_TESTS += list_writer_reset
list_writer_reset_TOP   := tb_list_writer
list_writer_reset_FILES := $(LIST_WRITER_FILES)
list_writer_reset_ARGS  := +seed_name=reset_in_traffic +strip=2 +passes=8 +tris=400 +resets=5

UNIT_TESTS += list_writer_long_lists
list_writer_long_lists_TOP   := tb_list_writer
list_writer_long_lists_FILES := $(LIST_WRITER_FILES)
list_writer_long_lists_ARGS  := +seed_name=long_lists_backpressure +strip=2 +passes=4 +tris=1500 +grid_max=4 \
  +max_hits=3 +req_bp=60 +data_bp=60 +lat_max=400

UNIT_TESTS += list_writer_small
list_writer_small_TOP   := tb_list_writer
list_writer_small_FILES := $(LIST_WRITER_FILES)
list_writer_small_ARGS  := +seed_name=few_ways_many_tiles +strip=2 +passes=6 +tris=600 +grid_max=32 +hot=30
list_writer_small_EXTRA := -GWAYS=8 -GLINES=20 -GRETIRE_ENTRIES=4 -GWRITE_TAGS=8 -GTILES=1024 -GDIRTY_CAP=2

UNIT_TESTS += list_writer_exhaust
list_writer_exhaust_TOP   := tb_list_writer
list_writer_exhaust_FILES := $(LIST_WRITER_FILES)
list_writer_exhaust_ARGS  := +seed_name=pool_runs_out +mode=exhaust +strip=0 +passes=6 +tris=600 \
  +pool_units=16 +large_pct=5

UNIT_TESTS += list_writer_exhaust_strip
list_writer_exhaust_strip_TOP   := tb_list_writer
list_writer_exhaust_strip_FILES := $(LIST_WRITER_FILES)
list_writer_exhaust_strip_ARGS  := +seed_name=strip_pool_runs_out +mode=exhaust +strip=1 +passes=6 +tris=600 +tiles_x=8 \
  +tiles_y=8 +strip_rows=4 +pool_units=16 +large_pct=5 +max_hits=12 +hot=20

UNIT_TESTS += list_writer_rate
list_writer_rate_TOP   := tb_list_writer
list_writer_rate_FILES := $(LIST_WRITER_FILES)
list_writer_rate_ARGS  := +seed_name=two_tiles_per_clock +mode=rate +strip=0 +passes=1 +tris=20000 +tiles_x=120 \
  +tiles_y=68 +lat_min=100 +lat_max=100 +req_bp=0 +data_bp=0 +dom_bp=0 +gap=0

UNIT_TESTS += list_writer_strip_latency
list_writer_strip_latency_TOP   := tb_list_writer
list_writer_strip_latency_FILES := $(LIST_WRITER_FILES)
list_writer_strip_latency_ARGS  := +seed_name=strip_flush_bound +mode=latency +strip=1 +passes=2 +tris=3000 \
  +tiles_x=60 +tiles_y=10 +strip_rows=1 +max_hits=2 +hot=0 +large_pct=2 +lat_min=100 +lat_max=100 +req_bp=0 \
  +data_bp=0 +dom_bp=0 +gap=0 +release_max=0 +store_places=12 +first_period=40 +bound=300

UNIT_TESTS += list_writer_hot
list_writer_hot_TOP   := tb_list_writer
list_writer_hot_FILES := $(LIST_WRITER_FILES)
list_writer_hot_ARGS  := +seed_name=hot_tiles_tight_cap +strip=1 +passes=5 +tris=1500 +grid_max=3 +max_hits=4 \
  +data_bp=70 +req_bp=40 +lat_max=300 +large_pct=8
list_writer_hot_EXTRA := -GDIRTY_CAP=0

UNIT_TESTS += list_writer_pool_wait
list_writer_pool_wait_TOP   := tb_list_writer
list_writer_pool_wait_FILES := $(LIST_WRITER_FILES)
list_writer_pool_wait_ARGS  := +seed_name=slow_renderer_small_pool +strip=1 +passes=4 +tris=800 +tiles_x=8 \
  +tiles_y=16 +strip_rows=1 +pool_units=40 +release_max=800

UNIT_TESTS += list_writer_large_entries
list_writer_large_entries_TOP   := tb_list_writer
list_writer_large_entries_FILES := $(LIST_WRITER_FILES)
list_writer_large_entries_ARGS  := +seed_name=large_lists_in_segments +mode=exhaust +strip=2 +passes=6 +tris=600 \
  +tiles_x=8 +tiles_y=8 +strip_rows=2 +pool_units=16 +large_pct=30 +max_hits=12 +hot=20

UNIT_TESTS += list_writer_clear
list_writer_clear_TOP   := tb_list_writer
list_writer_clear_FILES := $(LIST_WRITER_FILES)
list_writer_clear_ARGS  := +seed_name=clear_after_reset +mode=clear +strip=0 +passes=3 +tris=600 +tiles_x=128 \
  +tiles_y=128 +max_hits=2 +large_pct=0 +gap=0 +resets=1 +reset_after=4200

UNIT_TESTS += list_writer_clear_strip
list_writer_clear_strip_TOP   := tb_list_writer
list_writer_clear_strip_FILES := $(LIST_WRITER_FILES)
list_writer_clear_strip_ARGS  := +seed_name=clear_before_strips +mode=clear +strip=1 +passes=3 +tris=400 +tiles_x=60 \
  +tiles_y=20 +strip_rows=1 +max_hits=2 +large_pct=2 +gap=0 +resets=1
