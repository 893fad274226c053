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

.PHONY: all lint elab test model model-neg formal mutants synth pnr clean list-tests

all: lint test elab

list-tests:
	@printf '%s\n' $(ALL_TESTS) $(CHECKS)

# Run one simulation test
test-%:
	@VTEST_TIMEOUT=$($*_TIMEOUT) scripts/vtest.sh $* "$($*_TOP)" "$($*_FILES)" "$($*_ARGS)" "$($*_EXTRA)"

# Build one test's simulator without running it
build-%: $(BUILD)/model/libbkn_model.a
	@VTEST_BUILD_ONLY=1 scripts/vtest.sh $* "$($*_TOP)" "$($*_FILES)" "$($*_ARGS)" "$($*_EXTRA)"

# Build every simulator first, so that tests waiting for a shared build hold no job slot,
# then run every test and check, and summarize
test:
	@rm -rf $(BUILD)/results; mkdir -p $(BUILD)/results
	-@$(MAKE) --no-print-directory -k -j$${JOBS:-4} $(addprefix build-,$(ALL_TESTS))
	-@$(MAKE) --no-print-directory -k -j$${JOBS:-4} $(addprefix test-,$(ALL_TESTS)) $(addprefix check-,$(CHECKS))
	@scripts/summarize.sh $(ALL_TESTS) $(CHECKS)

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

# Lay out one unit with the OpenROAD flow (ASAP7), for example
# make pnr PNR_TOP=bkn_depth_sum PNR_LIST=rtl/common.f
PNR_TOP  ?= bkn_depth_sum
PNR_LIST ?= rtl/common.f

pnr:
	@syn/pnr.sh $(PNR_TOP) $(PNR_LIST) finish

# Synthesize the full-size top and time it before placement
synth:
	@syn/synth.sh

clean:
	rm -rf $(BUILD)
