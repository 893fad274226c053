# Quad ordering, parking, late test and raster rate per triangle size

# 64 quads at one position returned newest first, one and four targets, early and late
TOP_TESTS += top_order_reverse
top_order_reverse_TOP := tb_top
top_order_reverse_FILES = $(TB_TOP_FILES)
top_order_reverse_ARGS := +test=order_reverse +seed_name=reverse_64
top_order_reverse_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_reverse: $(BUILD)/model/libbkn_model.a

# A tile discarded in full with two and four targets, stencil and shader depth
TOP_TESTS += top_order_discard
top_order_discard_TOP := tb_top
top_order_discard_FILES = $(TB_TOP_FILES)
top_order_discard_ARGS := +test=order_discard +seed_name=discard_targets
top_order_discard_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_discard: $(BUILD)/model/libbkn_model.a

# Random passes with discard, shader depth, stencil and heavy reordering
TOP_TESTS += top_order_random
top_order_random_TOP := tb_top
top_order_random_FILES = $(TB_TOP_FILES)
top_order_random_ARGS := +test=order_random +seed_name=random_order
top_order_random_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_random: $(BUILD)/model/libbkn_model.a

# Parking credit exhaustion at few positions
TOP_TESTS += top_order_credits
top_order_credits_TOP := tb_top
top_order_credits_FILES = $(TB_TOP_FILES)
top_order_credits_ARGS := +test=order_credits +seed_name=credit_exhaustion
top_order_credits_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_credits: $(BUILD)/model/libbkn_model.a

# Parked quads against the bound from their predecessor's retire
TOP_TESTS += top_order_parked_bound
top_order_parked_bound_TOP := tb_top
top_order_parked_bound_FILES = $(TB_TOP_FILES)
top_order_parked_bound_ARGS := +test=order_parked_bound +seed_name=parked_bound
top_order_parked_bound_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_parked_bound: $(BUILD)/model/libbkn_model.a

# Unparked late quads from return to retire
TOP_TESTS += top_order_late_retire
top_order_late_retire_TOP := tb_top
top_order_late_retire_FILES = $(TB_TOP_FILES)
top_order_late_retire_ARGS := +test=order_late_retire +seed_name=late_retire
top_order_late_retire_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_late_retire: $(BUILD)/model/libbkn_model.a

# Two-target late quads with stencil increments
TOP_TESTS += top_order_two_target_stencil
top_order_two_target_stencil_TOP := tb_top
top_order_two_target_stencil_FILES = $(TB_TOP_FILES)
top_order_two_target_stencil_ARGS := +test=order_two_target_stencil +seed_name=two_target_stencil
top_order_two_target_stencil_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_two_target_stencil: $(BUILD)/model/libbkn_model.a

# A woken parked quad ahead of a dense run of unparked beats
TOP_TESTS += top_order_wake_run
top_order_wake_run_TOP := tb_top
top_order_wake_run_FILES = $(TB_TOP_FILES)
top_order_wake_run_ARGS := +test=order_wake_run +seed_name=wake_run
top_order_wake_run_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_wake_run: $(BUILD)/model/libbkn_model.a

# A woken parked interval-2 quad among interval-1 beats
TOP_TESTS += top_order_wake_interval
top_order_wake_interval_TOP := tb_top
top_order_wake_interval_FILES = $(TB_TOP_FILES)
top_order_wake_interval_ARGS := +test=order_wake_interval +seed_name=wake_interval
top_order_wake_interval_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_wake_interval: $(BUILD)/model/libbkn_model.a

# A multi-target quad with its first beat parked
TOP_TESTS += top_order_beat_parked
top_order_beat_parked_TOP := tb_top
top_order_beat_parked_FILES = $(TB_TOP_FILES)
top_order_beat_parked_ARGS := +test=order_beat_parked +seed_name=beat_parked
top_order_beat_parked_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_beat_parked: $(BUILD)/model/libbkn_model.a

# Quads of disjoint coverage at one and two positions, a run of 16 at 4x, the give-back case
TOP_TESTS += top_order_disjoint
top_order_disjoint_TOP := tb_top
top_order_disjoint_FILES = $(TB_TOP_FILES)
top_order_disjoint_ARGS := +test=order_disjoint +seed_name=disjoint_runs
top_order_disjoint_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_disjoint: $(BUILD)/model/libbkn_model.a

# 64 quads at one position returned newest first, overlapping and with masks in turn
TOP_TESTS += top_order_reverse_masks
top_order_reverse_masks_TOP := tb_top
top_order_reverse_masks_FILES = $(TB_TOP_FILES)
top_order_reverse_masks_ARGS := +test=order_reverse_masks +seed_name=reverse_masks
top_order_reverse_masks_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_reverse_masks: $(BUILD)/model/libbkn_model.a

# Dependent and independent quads mixed, late tests, discard, stencil, four targets
TOP_TESTS += top_order_mixed
top_order_mixed_TOP := tb_top
top_order_mixed_FILES = $(TB_TOP_FILES)
top_order_mixed_ARGS := +test=order_mixed +seed_name=mixed_coverage
top_order_mixed_EXTRA = $(TB_MODEL_EXTRA)
test-top_order_mixed: $(BUILD)/model/libbkn_model.a

# Raster throughput per triangle size, 16x16 tiles
TOP_TESTS += top_raster_rate_16x16
top_raster_rate_16x16_TOP := tb_top
top_raster_rate_16x16_FILES = $(TB_TOP_FILES)
top_raster_rate_16x16_ARGS := +test=raster_rate_16x16 +seed_name=raster_16x16
top_raster_rate_16x16_EXTRA = $(TB_MODEL_EXTRA)
test-top_raster_rate_16x16: $(BUILD)/model/libbkn_model.a

# Raster throughput per triangle size, 32x32 tiles
TOP_TESTS += top_raster_rate_32x32
top_raster_rate_32x32_TOP := tb_top
top_raster_rate_32x32_FILES = $(TB_TOP_FILES)
top_raster_rate_32x32_ARGS := +test=raster_rate_32x32 +seed_name=raster_32x32
top_raster_rate_32x32_EXTRA = $(TB_MODEL_EXTRA)
test-top_raster_rate_32x32: $(BUILD)/model/libbkn_model.a
