# Quad dispatch and order

QUAD_ORDER_TESTS_BEFORE := $(UNIT_TESTS)

QUAD_ORDER_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_quad_dispatch_pkg.sv \
  rtl/bkn_quad_dispatch_lane.sv rtl/bkn_quad_dispatch.sv rtl/bkn_quad_order_pkg.sv \
  rtl/bkn_quad_order_park.sv rtl/bkn_quad_order_lane.sv rtl/bkn_quad_order.sv \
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

# Ordering model cases replayed against the order unit, one test per case file
QUAD_ORDER_CASE_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_quad_order_pkg.sv \
  rtl/bkn_quad_order_park.sv rtl/bkn_quad_order_lane.sv rtl/bkn_quad_order.sv \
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
