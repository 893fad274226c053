REGS_FILES := rtl/bkn_pkg.sv rtl/bkn_regs.sv dv/unit/regs/tb_regs.sv dv/unit/regs/regs_header.c

UNIT_TESTS += regs_random
regs_random_TOP   := tb_regs
regs_random_FILES := $(REGS_FILES)
regs_random_ARGS  := +seed_name=register_walk

UNIT_TESTS += regs_busy
regs_busy_TOP   := tb_regs
regs_busy_FILES := $(REGS_FILES)
regs_busy_ARGS  := +seed_name=busy_events

# Name the header's checksum in the build, because the build cache does not follow C includes
REGS_HEADER_SUM := $(firstword $(shell cksum sw/include/bkn_regs.h))
regs_random_EXTRA := -CFLAGS -DBKN_HEADER_SUM=$(REGS_HEADER_SUM)
regs_busy_EXTRA := -CFLAGS -DBKN_HEADER_SUM=$(REGS_HEADER_SUM)
