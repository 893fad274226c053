CMDQ_FILES := rtl/bkn_pkg.sv rtl/bkn_cmdq_pkg.sv rtl/bkn_cmdq_abort.sv rtl/bkn_cmdq.sv dv/unit/cmdq/tb_cmdq.sv

UNIT_TESTS += cmdq_random
cmdq_random_TOP   := tb_cmdq
cmdq_random_FILES := $(CMDQ_FILES)
cmdq_random_ARGS  := +seed_name=ring_of_passes

UNIT_TESTS += cmdq_quick_passes
cmdq_quick_passes_TOP   := tb_cmdq
cmdq_quick_passes_FILES := $(CMDQ_FILES)
cmdq_quick_passes_ARGS  := +seed_name=quick_memory +latency=20 +bin_latency=40 +render_latency=300

UNIT_TESTS += cmdq_slow_render
cmdq_slow_render_TOP   := tb_cmdq
cmdq_slow_render_FILES := $(CMDQ_FILES)
cmdq_slow_render_ARGS  := +seed_name=slow_render +render_latency=5000 +descriptors=60
