# SymbiYosys proofs and their concurrent assertions in simulation

FORMAL_DIR := dv/formal

# Proof tasks, longest first, so that two at a time finish close together. Task <name> runs
# <folder>:<task> of <folder>/<folder>.sby within its limit in seconds and writes
# build/results/formal_<name>.result.
FORMAL_PROOFS := order_lane quad_order order_lane_cover order_lane_independent \
  list_writer_segments quad_order_cover_tags quad_order_cover list_writer_lists_cover quad_order_cover_beats \
  list_writer_lists_bmc order_lane_bound list_writer_segments_cover list_writer_pool list_writer_pool_cover
formal_order_lane_SBY                 := order_lane:prove
formal_order_lane_LIMIT               := 900
formal_order_lane_bound_SBY           := order_lane:park_bound
formal_order_lane_bound_LIMIT         := 300
formal_order_lane_cover_SBY           := order_lane:cover
formal_order_lane_cover_LIMIT         := 900
formal_order_lane_independent_SBY     := order_lane:independent
formal_order_lane_independent_LIMIT   := 600
formal_quad_order_SBY                 := quad_order:bmc
formal_quad_order_LIMIT               := 900
formal_quad_order_cover_SBY           := quad_order:cover
formal_quad_order_cover_LIMIT         := 900
formal_quad_order_cover_tags_SBY      := quad_order:cover_tags
formal_quad_order_cover_tags_LIMIT    := 900
formal_quad_order_cover_beats_SBY     := quad_order:cover_beats
formal_quad_order_cover_beats_LIMIT   := 900
formal_list_writer_pool_SBY           := list_writer:pool
formal_list_writer_pool_LIMIT         := 200
formal_list_writer_pool_cover_SBY     := list_writer:pool_cover
formal_list_writer_pool_cover_LIMIT   := 100
formal_list_writer_lists_bmc_SBY      := list_writer:bmc
formal_list_writer_lists_bmc_LIMIT    := 400
formal_list_writer_lists_cover_SBY    := list_writer:cover
formal_list_writer_lists_cover_LIMIT  := 400
formal_list_writer_segments_SBY       := list_writer:segments
formal_list_writer_segments_LIMIT     := 600
formal_list_writer_segments_cover_SBY := list_writer:segments_cover
formal_list_writer_segments_cover_LIMIT := 400

# Two tasks at a time, because each solver can take gigabytes
formal:
	@rm -f $(addprefix $(BUILD)/results/formal_,$(addsuffix .result,$(FORMAL_PROOFS)))
	@echo "[formal] $(words $(FORMAL_PROOFS)) tasks, $${JOBS:-2} at a time"
	-@$(MAKE) --no-print-directory -k -j$${JOBS:-2} $(addprefix formal-,$(FORMAL_PROOFS))
	@scripts/summarize.sh $(addprefix formal_,$(FORMAL_PROOFS))

# FORMAL_TIMEOUT overrides every task's limit
formal-%:
	@FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-$(formal_$*_LIMIT)} $(FORMAL_DIR)/run_proof.sh $* $(formal_$*_SBY)

# Concurrent assertions of the proofs, run in Verilator with random legal stimulus
FORMAL_QUAD_ORDER_FILES := -I$(FORMAL_DIR) rtl/bkn_pkg.sv rtl/common/bkn_ram_1r1w.sv rtl/common/bkn_arb_rr.sv rtl/common/bkn_skid.sv rtl/common/bkn_abort_stage.sv \
  rtl/bkn_quad_dispatch_pkg.sv rtl/bkn_quad_dispatch_lane.sv rtl/bkn_quad_dispatch.sv rtl/bkn_quad_order_pkg.sv \
  rtl/bkn_quad_order_park.sv rtl/bkn_quad_order_link.sv rtl/bkn_quad_order_lane.sv rtl/bkn_quad_order.sv $(FORMAL_DIR)/formal_ram_probe.sv $(FORMAL_DIR)/quad_order/formal_quad_order.sv \
  $(FORMAL_DIR)/quad_order/formal_quad_order_sva.sv $(FORMAL_DIR)/quad_order/tb_formal_quad_order.sv

UNIT_TESTS += formal_sva_quad_order
formal_sva_quad_order_TOP   := tb_formal_quad_order
formal_sva_quad_order_FILES := $(FORMAL_QUAD_ORDER_FILES)
formal_sva_quad_order_ARGS  := +seed_name=proof_size_mixed +tiles=400

UNIT_TESTS += formal_sva_quad_order_busy
formal_sva_quad_order_busy_TOP   := tb_formal_quad_order
formal_sva_quad_order_busy_FILES := $(FORMAL_QUAD_ORDER_FILES)
formal_sva_quad_order_busy_ARGS  := +seed_name=proof_size_full_rate +tiles=400 +return_percent=100 +ready_percent=100

FORMAL_LIST_WRITER_FILES := -I$(FORMAL_DIR) rtl/bkn_pkg.sv rtl/bkn_list_writer_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_ram_1r1w.sv \
  rtl/bkn_list_writer_alloc.sv rtl/bkn_list_writer_records.sv rtl/bkn_list_writer_image.sv rtl/bkn_list_writer_lines.sv \
  rtl/bkn_list_writer_retire.sv rtl/bkn_list_writer_tail.sv rtl/bkn_list_writer_launch.sv rtl/bkn_list_writer_cache.sv \
  rtl/bkn_list_writer.sv $(FORMAL_DIR)/list_writer/formal_list_writer.sv \
  $(FORMAL_DIR)/list_writer/formal_list_writer_sva.sv $(FORMAL_DIR)/list_writer/tb_formal_list_writer.sv

UNIT_TESTS += formal_sva_list_writer_frame
formal_sva_list_writer_frame_TOP   := tb_formal_list_writer
formal_sva_list_writer_frame_FILES := $(FORMAL_LIST_WRITER_FILES)
formal_sva_list_writer_frame_ARGS  := +seed_name=frame_short_lists +strip=0 +tris=18

UNIT_TESTS += formal_sva_list_writer_strip
formal_sva_list_writer_strip_TOP   := tb_formal_list_writer
formal_sva_list_writer_strip_FILES := $(FORMAL_LIST_WRITER_FILES)
formal_sva_list_writer_strip_ARGS  := +seed_name=strip_long_lists +strip=1 +tris=40 +wide_percent=70 +release_percent=40
formal_sva_list_writer_strip_EXTRA := -GPOOL_UNITS=16

UNIT_TESTS += formal_sva_list_writer_chain
formal_sva_list_writer_chain_TOP   := tb_formal_list_writer
formal_sva_list_writer_chain_FILES := $(FORMAL_LIST_WRITER_FILES)
formal_sva_list_writer_chain_ARGS  := +seed_name=strip_second_chunk +strip=1 +tris=40 +wide_percent=90 \
  +release_percent=40 +second_chunk
formal_sva_list_writer_chain_EXTRA := -GPOOL_UNITS=16

UNIT_TESTS += formal_sva_list_writer_segments
formal_sva_list_writer_segments_TOP   := tb_formal_list_writer
formal_sva_list_writer_segments_FILES := $(FORMAL_LIST_WRITER_FILES)
formal_sva_list_writer_segments_ARGS  := +seed_name=frame_small_pool +strip=0 +tris=40 +wide_percent=50 \
  +release_percent=40
formal_sva_list_writer_segments_EXTRA := -GPOOL_UNITS=4 -DFORMAL_SEGMENTS
