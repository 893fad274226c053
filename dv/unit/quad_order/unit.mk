# Quad dispatch and order

QUAD_ORDER_TESTS_BEFORE := $(UNIT_TESTS)

QUAD_ORDER_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv $(shell cat rtl/common.f) rtl/bkn_quad_dispatch_pkg.sv \
  rtl/bkn_quad_dispatch_lane.sv rtl/bkn_quad_dispatch.sv rtl/bkn_quad_order_pkg.sv \
  rtl/bkn_quad_order_park.sv rtl/bkn_quad_order_link.sv rtl/bkn_quad_order_lane.sv rtl/bkn_quad_order.sv \
  dv/unit/quad_order/tb_quad_order_pkg.sv dv/unit/quad_order/tb_quad_order.sv

UNIT_TESTS += quad_order_random
quad_order_random_TOP   := tb_quad_order
quad_order_random_FILES := $(QUAD_ORDER_FILES)
quad_order_random_ARGS  := +seed_name=order_mixed_passes +mode=random +tiles=300

UNIT_TESTS += quad_order_short_latency
quad_order_short_latency_TOP   := tb_quad_order
quad_order_short_latency_FILES := $(QUAD_ORDER_FILES)
quad_order_short_latency_ARGS  := +seed_name=order_short_latency +mode=random +tiles=400 +latency_min=0 \
  +latency_max=12 +return_percent=90 +quad_ready_percent=60

UNIT_TESTS += quad_order_few_tags
quad_order_few_tags_TOP   := tb_quad_order
quad_order_few_tags_FILES := $(QUAD_ORDER_FILES)
quad_order_few_tags_ARGS  := +seed_name=order_few_tags +mode=random +tiles=150 +slots=8
quad_order_few_tags_EXTRA := -GTB_TAGS=16

UNIT_TESTS += quad_order_rate
quad_order_rate_TOP   := tb_quad_order
quad_order_rate_FILES := $(QUAD_ORDER_FILES)
quad_order_rate_ARGS  := +seed_name=order_full_rate +mode=rate +tiles=160 +latency_min=20 +latency_max=40 \
  +lane_percent=100 +token_percent=100 +quad_ready_percent=100 +prim_ready_percent=100 +return_percent=100

UNIT_TESTS += quad_order_position
quad_order_position_TOP   := tb_quad_order
quad_order_position_FILES := $(QUAD_ORDER_FILES)
quad_order_position_ARGS  := +seed_name=order_one_position +mode=position

UNIT_TESTS += quad_order_protocol
quad_order_protocol_TOP   := tb_quad_order
quad_order_protocol_FILES := $(QUAD_ORDER_FILES)
quad_order_protocol_ARGS  := +seed_name=order_protocol +mode=protocol

UNIT_TESTS += quad_order_reset
quad_order_reset_TOP   := tb_quad_order
quad_order_reset_FILES := $(QUAD_ORDER_FILES)
quad_order_reset_ARGS  := +seed_name=order_reset_traffic +mode=reset +tiles=30

UNIT_TESTS += quad_order_idle_lane
quad_order_idle_lane_TOP   := tb_quad_order
quad_order_idle_lane_FILES := $(QUAD_ORDER_FILES)
quad_order_idle_lane_ARGS  := +seed_name=order_idle_lane +mode=idle_lane +max_cycles=200000

# An idle lane with markers as far apart as the early test can leave them
UNIT_TESTS += quad_order_idle_lane_wide
quad_order_idle_lane_wide_TOP   := tb_quad_order
quad_order_idle_lane_wide_FILES := $(QUAD_ORDER_FILES)
quad_order_idle_lane_wide_ARGS  := +seed_name=order_idle_lane_wide +mode=idle_lane +marker_span=127 \
  +max_cycles=200000

UNIT_TESTS += quad_order_reverse_one
quad_order_reverse_one_TOP   := tb_quad_order
quad_order_reverse_one_FILES := $(QUAD_ORDER_FILES)
quad_order_reverse_one_ARGS  := +seed_name=order_reverse_one_target +mode=reverse +targets=1 +copy=0 \
  +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100

UNIT_TESTS += quad_order_reverse_four
quad_order_reverse_four_TOP   := tb_quad_order
quad_order_reverse_four_FILES := $(QUAD_ORDER_FILES)
quad_order_reverse_four_ARGS  := +seed_name=order_reverse_four_targets +mode=reverse +targets=4 +copy=0 \
  +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100

UNIT_TESTS += quad_order_reverse_four_4x
quad_order_reverse_four_4x_TOP   := tb_quad_order
quad_order_reverse_four_4x_FILES := $(QUAD_ORDER_FILES)
quad_order_reverse_four_4x_ARGS  := +seed_name=order_reverse_four_targets_4x +mode=reverse +targets=4 +copy=1 \
  +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100

UNIT_TESTS += quad_order_credits
quad_order_credits_TOP   := tb_quad_order
quad_order_credits_FILES := $(QUAD_ORDER_FILES)
quad_order_credits_ARGS  := +seed_name=order_credit_exhaustion +mode=credits +targets=4 +tiles=12 +slots=4 \
  +prims_max=200 +quads_max=4 +latency_min=300 +latency_max=600

UNIT_TESTS += quad_order_heavy
quad_order_heavy_TOP   := tb_quad_order
quad_order_heavy_FILES := $(QUAD_ORDER_FILES)
quad_order_heavy_ARGS  := +seed_name=order_heavy_reordering +mode=random +targets=4 +tiles=150 +prims_max=40 \
  +quads_max=6 +latency_min=20 +latency_max=400 +return_percent=100

UNIT_TESTS += quad_order_abort
quad_order_abort_TOP   := tb_quad_order
quad_order_abort_FILES := $(QUAD_ORDER_FILES)
quad_order_abort_ARGS  := +seed_name=order_abort_traffic +mode=abort +tiles=30 +latency_min=20 +latency_max=400 \
  +targets=2

# A return beat in its quad's dispatch handshake clock, on every lane after reset and after aborts
UNIT_TESTS += quad_order_issue_clock
quad_order_issue_clock_TOP   := tb_quad_order
quad_order_issue_clock_FILES := $(QUAD_ORDER_FILES)
quad_order_issue_clock_ARGS  := +seed_name=order_issue_clock +mode=issue_clock +tiles=20 +latency_min=150 \
  +latency_max=250

# Quads of disjoint samples at one position, returned newest first
UNIT_TESTS += quad_order_independent_pair
quad_order_independent_pair_TOP   := tb_quad_order
quad_order_independent_pair_FILES := $(QUAD_ORDER_FILES)
quad_order_independent_pair_ARGS  := +seed_name=order_independent_pair +mode=reverse +prims=2 +masks=disjoint \
  +targets=1 +copy=0 +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100 \
  +expect_independent=1 +expect_parked_max=0

UNIT_TESTS += quad_order_independent_run_4x
quad_order_independent_run_4x_TOP   := tb_quad_order
quad_order_independent_run_4x_FILES := $(QUAD_ORDER_FILES)
quad_order_independent_run_4x_ARGS  := +seed_name=order_independent_run_4x +mode=reverse +prims=16 +masks=disjoint \
  +targets=1 +copy=1 +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100 \
  +expect_independent=15 +expect_parked_max=0

UNIT_TESTS += quad_order_reverse_disjoint_4x
quad_order_reverse_disjoint_4x_TOP   := tb_quad_order
quad_order_reverse_disjoint_4x_FILES := $(QUAD_ORDER_FILES)
quad_order_reverse_disjoint_4x_ARGS  := +seed_name=order_reverse_disjoint_4x +mode=reverse +prims=64 +masks=disjoint \
  +targets=2 +copy=1 +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100 \
  +expect_independent=15 +expect_parked_min=48

UNIT_TESTS += quad_order_reverse_overlap_4x
quad_order_reverse_overlap_4x_TOP   := tb_quad_order
quad_order_reverse_overlap_4x_FILES := $(QUAD_ORDER_FILES)
quad_order_reverse_overlap_4x_ARGS  := +seed_name=order_reverse_overlap_4x +mode=reverse +prims=64 +masks=random \
  +targets=1 +copy=1 +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100

# The review's cases: a dependent quad behind an independent one that retires early (R3-1), and
# eight positions whose retire tickets pass seven early retires each in one clock (R3-5)
UNIT_TESTS += quad_order_r3_1
quad_order_r3_1_TOP   := tb_quad_order
quad_order_r3_1_FILES := $(QUAD_ORDER_FILES)
quad_order_r3_1_ARGS  := +seed_name=order_r3_1 +mode=reverse +prims=3 +masks=r3_1 +targets=1 +copy=0 \
  +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100 +expect_independent=1 \
  +expect_parked_min=1 +expect_parked_max=1

UNIT_TESTS += quad_order_r3_5
quad_order_r3_5_TOP   := tb_quad_order
quad_order_r3_5_FILES := $(QUAD_ORDER_FILES)
quad_order_r3_5_ARGS  := +seed_name=order_r3_5 +mode=reverse +prims=9 +positions=8 +masks=disjoint +samples=2 \
  +targets=1 +copy=1 +latency_min=0 +latency_max=0 +return_percent=100 +quad_ready_percent=100 \
  +expect_independent=56 +expect_parked_min=8 +expect_parked_max=8

# Random traffic where about half the quads cover one sample
UNIT_TESTS += quad_order_mixed
quad_order_mixed_TOP   := tb_quad_order
quad_order_mixed_FILES := $(QUAD_ORDER_FILES)
quad_order_mixed_ARGS  := +seed_name=order_mixed_masks +mode=random +tiles=300 +masks=mixed +expect_independent=500

UNIT_TESTS += quad_order_mixed_heavy
quad_order_mixed_heavy_TOP   := tb_quad_order
quad_order_mixed_heavy_FILES := $(QUAD_ORDER_FILES)
quad_order_mixed_heavy_ARGS  := +seed_name=order_mixed_heavy +mode=random +targets=2 +tiles=150 +prims_max=40 \
  +quads_max=6 +latency_min=0 +latency_max=300 +return_percent=100 +masks=mixed +expect_independent=500

# Ordering model cases replayed against the order unit, one test per case file
QUAD_ORDER_CASE_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_quad_order_pkg.sv \
  rtl/bkn_quad_order_park.sv rtl/bkn_quad_order_link.sv rtl/bkn_quad_order_lane.sv rtl/bkn_quad_order.sv \
  dv/unit/quad_order/tb_quad_order_case.sv
QUAD_ORDER_CASES := $(basename $(notdir $(wildcard dv/tests/cases/order/*.txt)))

define quad_order_case
UNIT_TESTS += quad_order_case_$(1)
quad_order_case_$(1)_TOP   := tb_quad_order_case
quad_order_case_$(1)_FILES := $(QUAD_ORDER_CASE_FILES)
quad_order_case_$(1)_ARGS  := +seed_name=order_case_$(1) +case=dv/tests/cases/order/$(1).txt
endef
$(foreach case,$(QUAD_ORDER_CASES),$(eval $(call quad_order_case,$(case))))

# Compile without C++ optimization, because the testbench's test program becomes one
# coroutine that takes gcc minutes at -O1 and seconds at -O0
$(foreach test,$(filter-out $(QUAD_ORDER_TESTS_BEFORE),$(UNIT_TESTS)),$(eval $(test)_EXTRA += -CFLAGS -O0))
