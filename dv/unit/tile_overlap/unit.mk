TILE_OVERLAP_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv rtl/common/bkn_fifo.sv rtl/bkn_bin_cross.sv rtl/bkn_tile_overlap.sv \
  dv/unit/bin_setup/tb_bin_model_pkg.sv dv/unit/tile_overlap/tb_tile_overlap.sv

UNIT_TESTS += tile_overlap_directed
tile_overlap_directed_TOP   := tb_tile_overlap
tile_overlap_directed_FILES := $(TILE_OVERLAP_FILES)
tile_overlap_directed_ARGS  := +seed_name=overlap_directed +mode=directed

UNIT_TESTS += tile_overlap_random
tile_overlap_random_TOP   := tb_tile_overlap
tile_overlap_random_FILES := $(TILE_OVERLAP_FILES)
tile_overlap_random_ARGS  := +seed_name=overlap_mixed_passes +mode=random

UNIT_TESTS += tile_overlap_rate
tile_overlap_rate_TOP   := tb_tile_overlap
tile_overlap_rate_FILES := $(TILE_OVERLAP_FILES)
tile_overlap_rate_ARGS  := +seed_name=overlap_small_triangles +mode=rate

UNIT_TESTS += tile_overlap_chain
tile_overlap_chain_TOP   := tb_bin_chain
tile_overlap_chain_FILES := rtl/bkn_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_abort_stage.sv rtl/bkn_bin_cross.sv rtl/bkn_bin_setup.sv \
  rtl/bkn_tile_overlap.sv dv/unit/bin_setup/tb_bin_model_pkg.sv dv/unit/tile_overlap/tb_bin_chain.sv
tile_overlap_chain_ARGS  := +seed_name=chain_frames_and_strips
