# Murphi models of the quad ordering protocol

MODEL_BUILD ?= $(abspath ../../build/murphi)
export MODEL_BUILD

CASES := $(sort $(wildcard ../tests/cases/order/*.txt))
SAME_QUAD_CASES := $(filter %/same_quad_park.txt %/same_quad_park_two_targets.txt,$(CASES))
GIVE_BACK_CASE := ../tests/cases/order/give_back_landing.txt
RUN_CASE := ../tests/cases/order/retire_run_advance.txt
RUN := ./run_model.sh

.PHONY: model model-neg tools cases

# Covers that a cut-down run cannot reach, each reached by another run
FULL_MASKS := SAMPLES=1 MASKS=2 WINDOW=0 \
  "drop-cover=independent quad retires ahead of an earlier quad" \
  "drop-cover=retire ticket advances over a retired quad" \
  "drop-cover=independent quad dispatched behind a pending quad" \
  "drop-cover=disjoint quad outside the window is dependent"
ONE_POSITION := POSITIONS=1 MAX_INTERVAL=2 \
  "drop-cover=parked beat starts behind a parked arrival" \
  "drop-cover=parked beat retires after a missed window"

model: tools
	$(RUN) message order_message.m pass
	$(RUN) pipeline order_pipeline.m pass $(FULL_MASKS) no-liveness
	$(RUN) pipeline_disjoint order_pipeline.m pass $(ONE_POSITION) DRAIN_CHECK=1
	$(RUN) pipeline_exact_drain order_pipeline.m pass $(ONE_POSITION) FRAME=8 ABSTRACT_FRAME=0 DRAIN_CHECK=1
	$(RUN) pipeline_cheaper order_pipeline.m pass $(FULL_MASKS) GAP_RULE=0 no-liveness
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
	  "parked beat waits past its bound" RESERVED=3 ABSTRACT_FRAME=0 SAMPLES=1 MASKS=2 WINDOW=0 POSITIONS=1 \
	  no-liveness
	$(RUN) message_give_back_predecessor order_message.m \
	  "beat must park but its quad holds no credit" GIVE_BACK_RULE=0
	$(RUN) pipeline_give_back_predecessor order_pipeline.m \
	  "beat must park but its quad holds no credit" GIVE_BACK_RULE=0 POSITIONS=1 \
	  ABSTRACT_FRAME=0 no-liveness
	$(RUN) message_walk order_message.m \
	  "parked beat is ready once its earlier quads have retired" WALK=1
	$(RUN) pipeline_walk order_pipeline.m \
	  "parked beat is ready once its earlier quads have retired" WALK=1 POSITIONS=1 \
	  ABSTRACT_FRAME=0 no-liveness
	@test -n "$(SAME_QUAD_CASES)" || { echo "model-neg: FAILED, no same-quad cases"; exit 1; }
	@for case in $(SAME_QUAD_CASES); do \
	  python3 order_case.py check $$case --work $(MODEL_BUILD)/neg/$$(basename $$case .txt) \
	    --set SAME_QUAD_CHECK=0 \
	    --expect-failure "beat retires ahead of an earlier beat of its quad" || exit 1; \
	done
	python3 order_case.py check $(GIVE_BACK_CASE) --work $(MODEL_BUILD)/neg/give_back_landing \
	  --set GIVE_BACK_RULE=0 --expect-failure "beat must park but its quad holds no credit"
	python3 order_case.py check $(RUN_CASE) --work $(MODEL_BUILD)/neg/retire_run_advance \
	  --set WALK=1 --expect-failure "parked beat is ready once its earlier quads have retired"

tools:
	@command -v rumur > /dev/null || { echo "model: FAILED, rumur not found (apt-get install rumur)"; exit 1; }
	@command -v cc > /dev/null || { echo "model: FAILED, no C compiler (cc)"; exit 1; }
	@command -v python3 > /dev/null || { echo "model: FAILED, python3 not found"; exit 1; }
