REGS_FILES := rtl/bkn_pkg.sv rtl/bkn_regs.sv dv/unit/regs/tb_regs.sv

UNIT_TESTS += regs_random
regs_random_TOP   := tb_regs
regs_random_FILES := $(REGS_FILES)
regs_random_ARGS  := +seed_name=register_walk

UNIT_TESTS += regs_busy
regs_busy_TOP   := tb_regs
regs_busy_FILES := $(REGS_FILES)
regs_busy_ARGS  := +seed_name=busy_events
