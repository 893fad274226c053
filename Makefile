# Baikonur-TBR build and test entry points

SHELL := /bin/bash
ROOT  := $(CURDIR)
BUILD := $(ROOT)/build

.DEFAULT_GOAL := all

UNIT_TESTS :=
TOP_TESTS  :=
CHECKS     :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(sort $(wildcard dv/tb/*.mk))
-include dv/model/model.mk
-include dv/formal/formal.mk

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)

# Tests that share a simulator wait in make for the first of them to build it, so that no
# test holds a job slot while another one builds its simulator
space := $(subst ,, )
build_key = $(subst =,.,$(subst :,.,$(subst $(space),.,$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_EXTRA)))))
$(foreach test,$(ALL_TESTS),$(if $(builder_$(call build_key,$(test))),,\
  $(eval builder_$(call build_key,$(test)) := $(test))))
$(foreach test,$(ALL_TESTS),$(eval test-$(test): | build-$(builder_$(call build_key,$(test)))))

# The slowest tests start first, so that they end with the others
TEST_ORDER := $(filter $(ALL_TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS),$(ALL_TESTS))
TB_TOP_TESTS := $(foreach test,$(TEST_ORDER),$(if $(filter tb_top,$($(test)_TOP)),$(test)))

.PHONY: all lint elab test coverage coverage-report model model-neg formal mutants synth pnr pnr-report \
  netlist-reset clean list-tests list-proofs

all: lint test elab

list-tests:
	@printf '%s\n' $(ALL_TESTS) $(CHECKS)

list-proofs:
	@printf '%s\n' $(FORMAL_PROOFS)

# Run one simulation test
test-%:
	@VTEST_TIMEOUT=$($*_TIMEOUT) VTEST_PROGRAM_OPT=$($($*_TOP)_PROGRAM_OPT) \
	  scripts/vtest.sh $* "$($*_TOP)" "$($*_FILES)" "$($*_ARGS)" "$($*_EXTRA)"

# Build one test's simulator without running it
build-%: $(BUILD)/model/libbkn_model.a
	@VTEST_BUILD_ONLY=1 VTEST_PROGRAM_OPT=$($($*_TOP)_PROGRAM_OPT) \
	  scripts/vtest.sh $* "$($*_TOP)" "$($*_FILES)" "$($*_ARGS)" "$($*_EXTRA)"

# Run every test and check, each as soon as its simulator is built, and summarize. The other
# tests and checks run beside the build and tests of tb_top at a lower priority, so that they
# take only the cores that tb_top leaves idle, and leave the first build place to tb_top. Their
# builds compile with two jobs each, because several of them run at once.
test:
	@$(if $(KEEP_RESULTS),,rm -rf $(BUILD)/results $(BUILD)/coverage;) mkdir -p $(BUILD)/results
	-@$(MAKE) --no-print-directory $(BUILD)/model/libbkn_model.a
	-@VTEST_BUILD_JOBS=$${VTEST_BUILD_JOBS:-$${JOBS:-4}} $(MAKE) --no-print-directory -k -j$${JOBS:-4} \
	    $(addprefix test-,$(TB_TOP_TESTS)) & \
	  VTEST_BUILD_JOBS=2 VTEST_FIRST_PLACE=2 nice -n 10 $(MAKE) --no-print-directory -k -j$${JOBS:-4} \
	    $(addprefix test-,$(filter-out $(TB_TOP_TESTS),$(TEST_ORDER))) $(addprefix check-,$(CHECKS)); \
	  wait
	@scripts/summarize.sh $(ALL_TESTS) $(CHECKS)

# Run the tests in coverage builds and check the coverage of rtl/ and the cover points. Give
# COVERAGE_TESTS to run only those tests, which reports only the units they reach.
coverage:
ifeq ($(COVERAGE_TESTS),)
	-@VTEST_COVERAGE=1 $(MAKE) --no-print-directory test
	@scripts/coverage.py
else
	@rm -rf $(BUILD)/coverage
	-@VTEST_COVERAGE=1 $(MAKE) --no-print-directory -k -j$${JOBS:-4} $(addprefix test-,$(COVERAGE_TESTS))
	@scripts/coverage.py --partial
endif

# Check the coverage of the last run made with VTEST_COVERAGE=1
coverage-report:
	@scripts/coverage.py

lint:
	@scripts/lint.sh

mutants:
	@dv/mutants/run.sh

model:
	@$(MAKE) --no-print-directory -C dv/murphi

model-neg:
	@$(MAKE) --no-print-directory -C dv/murphi model-neg

elab:
	@scripts/elab.sh

# Lay out units one at a time with the OpenROAD flow (ASAP7), for example
# make pnr PNR_UNITS="bkn_regs bkn_cmdq"
PNR_UNITS ?= bkn_regs bkn_depth_sum bkn_cmdq_abort bkn_cmdq bkn_tile_overlap bkn_bin_setup \
  bkn_tri_setup bkn_hiz bkn_zs_late bkn_zs_lane bkn_raster bkn_tile_sched bkn_tile_load \
  bkn_mem_port bkn_quad_dispatch bkn_quad_order bkn_blend bkn_list_reader bkn_list_writer \
  bkn_resolve_store bkn_tile_buffer bkn_zs

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do syn/pnr.sh $$unit rtl/bkn_top.f finish || status=1; done; \
	syn/pnr_report.sh $(PNR_UNITS) && exit $$status

# Summarize finished layouts
pnr-report:
	@syn/pnr_report.sh $(PNR_UNITS)

# Take a unit's netlist out of reset in Icarus from unknown state, for example
# make netlist-reset NETLIST_UNIT=bkn_cmdq
NETLIST_UNIT ?= bkn_top

netlist-reset:
	@syn/netlist_reset.sh $(NETLIST_UNIT)

# Synthesize the full-size top and time it before placement
synth:
	@syn/synth.sh

clean:
	rm -rf $(BUILD)
