BIN_SETUP_FILES := rtl/bkn_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_abort_stage.sv rtl/bkn_bin_cross.sv rtl/bkn_bin_setup.sv \
  dv/unit/bin_setup/tb_bin_model_pkg.sv dv/unit/bin_setup/tb_bin_setup.sv

UNIT_TESTS += bin_setup_directed
bin_setup_directed_TOP   := tb_bin_setup
bin_setup_directed_FILES := $(BIN_SETUP_FILES)
bin_setup_directed_ARGS  := +seed_name=setup_directed +mode=directed

UNIT_TESTS += bin_setup_wide_boxes
bin_setup_wide_boxes_TOP   := tb_bin_setup
bin_setup_wide_boxes_FILES := $(BIN_SETUP_FILES)
bin_setup_wide_boxes_ARGS  := +seed_name=setup_wide_boxes +mode=wide_boxes

UNIT_TESTS += bin_setup_random
bin_setup_random_TOP   := tb_bin_setup
bin_setup_random_FILES := $(BIN_SETUP_FILES)
bin_setup_random_ARGS  := +seed_name=setup_mixed_passes +mode=random

UNIT_TESTS += bin_setup_random_strips
bin_setup_random_strips_TOP   := tb_bin_setup
bin_setup_random_strips_FILES := $(BIN_SETUP_FILES)
bin_setup_random_strips_ARGS  := +seed_name=setup_strip_storm +mode=random +strip_percent=90

UNIT_TESTS += bin_setup_rate
bin_setup_rate_TOP   := tb_bin_setup
bin_setup_rate_FILES := $(BIN_SETUP_FILES)
bin_setup_rate_ARGS  := +seed_name=setup_full_rate +mode=rate

UNIT_TESTS += bin_setup_stream_rule
bin_setup_stream_rule_TOP   := tb_bin_setup
bin_setup_stream_rule_FILES := $(BIN_SETUP_FILES)
bin_setup_stream_rule_ARGS  := +seed_name=setup_stream_rule +mode=stream

UNIT_TESTS += bin_setup_strip_slots
bin_setup_strip_slots_TOP   := tb_bin_setup
bin_setup_strip_slots_FILES := $(BIN_SETUP_FILES)
bin_setup_strip_slots_ARGS  := +seed_name=setup_slow_renderer +mode=slots +render_min=300 +render_max=700

UNIT_TESTS += bin_setup_perf_abort
bin_setup_perf_abort_TOP   := tb_bin_setup
bin_setup_perf_abort_FILES := $(BIN_SETUP_FILES)
bin_setup_perf_abort_ARGS  := +seed_name=setup_counts_through_aborts +mode=perf
