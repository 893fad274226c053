# Common wrappers and shared arithmetic

COMMON_RTL := $(shell cat rtl/common.f)

# Arithmetic vectors come from SoftFloat and exact rationals. Restore the default goal
# afterwards, because this fragment is read before the top-level targets.
common_default_goal := $(.DEFAULT_GOAL)
build/vectors/common/.stamp: dv/unit/common/gen_vectors.py
	python3 dv/unit/common/gen_vectors.py --out build/vectors/common
	touch $@

UNIT_TESTS += common_fp
common_fp_TOP   := tb_common_fp
common_fp_FILES := $(COMMON_RTL) dv/unit/common/tb_common_fp.sv
common_fp_ARGS  := +seed_name=fp_vectors +vector_dir=build/vectors/common
test-common_fp: build/vectors/common/.stamp

UNIT_TESTS += common_depth
common_depth_TOP   := tb_common_depth
common_depth_FILES := $(COMMON_RTL) dv/unit/common/tb_common_depth.sv
common_depth_ARGS  := +seed_name=depth_vectors +vector_dir=build/vectors/common
test-common_depth: build/vectors/common/.stamp

UNIT_TESTS += common_fifo
common_fifo_TOP   := tb_common_fifo
common_fifo_FILES := $(COMMON_RTL) dv/unit/common/tb_fifo_bench.sv dv/unit/common/tb_common_fifo.sv
common_fifo_ARGS  := +seed_name=fifo_backpressure

UNIT_TESTS += common_skid
common_skid_TOP   := tb_common_skid
common_skid_FILES := $(COMMON_RTL) dv/unit/common/tb_common_skid.sv
common_skid_ARGS  := +seed_name=skid_backpressure

UNIT_TESTS += common_arb
common_arb_TOP   := tb_common_arb
common_arb_FILES := $(COMMON_RTL) dv/unit/common/tb_arb_bench.sv dv/unit/common/tb_common_arb.sv
common_arb_ARGS  := +seed_name=arb_fairness

UNIT_TESTS += common_ram
common_ram_TOP   := tb_common_ram
common_ram_FILES := $(COMMON_RTL) dv/unit/common/tb_common_ram.sv
common_ram_ARGS  := +seed_name=ram_collisions

UNIT_TESTS += common_ram_macros
common_ram_macros_TOP   := tb_common_ram_macros
common_ram_macros_FILES := $(COMMON_RTL) -f rtl/macros/asap7_macros.f dv/unit/common/tb_ram_macro_case.sv \
  dv/unit/common/tb_common_ram_macros.sv
common_ram_macros_ARGS  := +seed_name=macro_shapes

.DEFAULT_GOAL := $(common_default_goal)
