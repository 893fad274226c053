# Reference model builds and self-checks

MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_CC := cc
MODEL_CFLAGS := -O2 -std=c11 -ffp-contract=off -fno-fast-math -Wall -Wextra
MODEL_SOURCES := $(MODEL_DIR)/bkn_arith.c $(MODEL_DIR)/bkn_pixel.c $(MODEL_DIR)/bkn_model.c
MODEL_HEADERS := $(MODEL_DIR)/bkn_arith.h $(MODEL_DIR)/bkn_model.h
MODEL_DPI_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
MODEL_LIBRARY := $(MODEL_OUT)/libbkn_model.a

CHECKS += model_softfloat model_selftest

.PHONY: model-library check-model_softfloat check-model_selftest

# Archive with the DPI-C wrapper, linked into the Verilator testbench
model-library: $(MODEL_LIBRARY)

$(MODEL_LIBRARY): $(MODEL_SOURCES) $(MODEL_DIR)/bkn_model_dpi.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_OUT)/obj
	@for source in $(MODEL_SOURCES) $(MODEL_DIR)/bkn_model_dpi.c; do \
	  $(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DPI_INCLUDE) -c $$source \
	    -o $(MODEL_OUT)/obj/$$(basename $$source .c).o || exit 1; \
	done
	@rm -f $@
	@ar rcs $@ $(MODEL_OUT)/obj/*.o
	@echo "[model] built $@"

# Model arithmetic against softfloatpy and exact fractions
check-model_softfloat:
	@mkdir -p $(BUILD)/results $(MODEL_OUT)
	@log=$(BUILD)/results/model_softfloat.log; \
	echo "[model_softfloat] building and running"; \
	if $(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -o $(MODEL_OUT)/libbkn_model.so $(MODEL_SOURCES) -lm >$$log 2>&1 \
	  && python3 $(MODEL_DIR)/check_softfloat.py --library $(MODEL_OUT)/libbkn_model.so >>$$log 2>&1 \
	  && [ "$$(tail -n 1 $$log)" = "TEST PASSED" ]; then \
	  echo PASS >$(BUILD)/results/model_softfloat.result; \
	  echo "[model_softfloat] PASS"; \
	else \
	  echo FAIL >$(BUILD)/results/model_softfloat.result; \
	  tail -n 20 $$log; \
	  echo "[model_softfloat] FAIL"; \
	  exit 1; \
	fi

# Directed cases worked by hand
check-model_selftest:
	@mkdir -p $(BUILD)/results $(MODEL_OUT)
	@log=$(BUILD)/results/model_selftest.log; \
	echo "[model_selftest] building and running"; \
	if $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_OUT)/model_selftest $(MODEL_DIR)/model_selftest.c \
	    $(MODEL_SOURCES) -lm >$$log 2>&1 \
	  && timeout 600 $(MODEL_OUT)/model_selftest >>$$log 2>&1 \
	  && [ "$$(tail -n 1 $$log)" = "TEST PASSED" ]; then \
	  echo PASS >$(BUILD)/results/model_selftest.result; \
	  echo "[model_selftest] PASS"; \
	else \
	  echo FAIL >$(BUILD)/results/model_selftest.result; \
	  tail -n 20 $$log; \
	  echo "[model_selftest] FAIL"; \
	  exit 1; \
	fi

# DPI-C entry points called from Verilator
UNIT_TESTS += model_dpi
model_dpi_TOP := tb_model_dpi
model_dpi_FILES := $(MODEL_DIR)/tb_model_dpi.sv
model_dpi_ARGS := +seed_name=model_dpi
model_dpi_EXTRA := -I$(MODEL_DIR) $(MODEL_LIBRARY)

test-model_dpi: $(MODEL_LIBRARY)
