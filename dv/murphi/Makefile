# Murphi models of the quad ordering protocol

MODEL_BUILD ?= $(abspath ../../build/murphi)
export MODEL_BUILD

CASES := $(sort $(wildcard ../tests/cases/order/*.txt))
SAME_QUAD_CASES := $(filter %/same_quad_park.txt %/same_quad_park_two_targets.txt,$(CASES))
RUN := ./run_model.sh

.PHONY: model model-neg tools cases

model: tools
	$(RUN) message order_message.m pass
	$(RUN) pipeline order_pipeline.m pass DRAIN_CHECK=1
	$(RUN) pipeline_exact_drain order_pipeline.m pass FRAME=16 ABSTRACT_FRAME=0 DRAIN_CHECK=1
	$(RUN) pipeline_cheaper order_pipeline.m pass GAP_RULE=0 no-liveness
	$(MAKE) --no-print-directory cases

# Replay every case file and compare its retire lines with the model
cases: tools
	@test -n "$(CASES)" || { echo "cases: FAILED, no case files"; exit 1; }
	@for case in $(CASES); do \
	  python3 order_case.py check $$case --work $(MODEL_BUILD)/cases/$$(basename $$case .txt) || exit 1; \
	done

# Variants that must fail, each on its own check
model-neg: tools
	$(RUN) message_same_quad order_message.m \
	  "beat retires ahead of an earlier beat of its quad" SAME_QUAD_CHECK=0
	$(RUN) pipeline_same_quad order_pipeline.m \
	  "beat retires ahead of an earlier beat of its quad" SAME_QUAD_CHECK=0 ABSTRACT_FRAME=0 \
	  no-liveness
	$(RUN) pipeline_short_window order_pipeline.m \
	  "parked beat waits past its bound" RESERVED=3 ABSTRACT_FRAME=0 no-liveness
	@test -n "$(SAME_QUAD_CASES)" || { echo "model-neg: FAILED, no same-quad cases"; exit 1; }
	@for case in $(SAME_QUAD_CASES); do \
	  python3 order_case.py check $$case --work $(MODEL_BUILD)/neg/$$(basename $$case .txt) \
	    --set SAME_QUAD_CHECK=0 \
	    --expect-failure "beat retires ahead of an earlier beat of its quad" || exit 1; \
	done

tools:
	@command -v rumur > /dev/null || { echo "model: FAILED, rumur not found (apt-get install rumur)"; exit 1; }
	@command -v cc > /dev/null || { echo "model: FAILED, no C compiler (cc)"; exit 1; }
	@command -v python3 > /dev/null || { echo "model: FAILED, python3 not found"; exit 1; }
