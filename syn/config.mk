# OpenROAD flow configuration
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(BKN_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
# The SAT-based share pass ran for over ten minutes on bkn_blend without finishing. It only
# merges operators for area, so it is left out.
export SYNTH_ARGS = -noabc -noshare
# SYNTH_ARGS only drops the generic abc pass. The cell mapping always runs abc, and its speed
# script repeats five rounds of restructuring over the flattened unit, which kept bkn_raster in
# abc for over an hour. The area script maps once and still sizes gates against the clock.
export ABC_AREA = 1
export VERILOG_DEFINES = -D SYNTHESIS -D BKN_MACROS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60

# Spread units whose ports do not fit the die edge at the default utilization
ifeq ($(DESIGN_NAME),bkn_cmdq)
export CORE_UTILIZATION = 25
endif
ifeq ($(DESIGN_NAME),bkn_tile_load)
export CORE_UTILIZATION = 10
endif
export SKIP_LAST_GASP = 1

# Register file macros of the RAM wrappers
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Infer no memories. Every RAM over 4,096 bits is already a macro instance in its wrapper, and
# an array written per entry in a loop became a memory with a write port per entry, which took
# bkn_quad_order past the memory limit in memory_map. The arrays are flops either way.
export SYNTH_SLANG_ARGS = --no-implicit-memories
export SYNTH_CANONICALIZE_TCL = $(BKN_ROOT)/syn/blackbox.tcl
