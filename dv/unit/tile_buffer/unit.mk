# Tile buffer

TILE_BUFFER_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv rtl/bkn_tile_buffer_ram.sv \
  rtl/bkn_tile_buffer_bank.sv rtl/bkn_tile_buffer.sv dv/unit/blend/tb_blend_pkg.sv dv/unit/tile_buffer/tb_buffer_pkg.sv \
  dv/unit/tile_buffer/tb_tile_buffer.sv

UNIT_TESTS += tile_buffer_ports
tile_buffer_ports_TOP   := tb_tile_buffer
tile_buffer_ports_FILES := $(TILE_BUFFER_FILES)
tile_buffer_ports_ARGS  := +seed_name=tile_buffer_busy_ports +cycles=20000

UNIT_TESTS += tile_buffer_layouts
tile_buffer_layouts_TOP   := tb_tile_buffer
tile_buffer_layouts_FILES := $(TILE_BUFFER_FILES)
tile_buffer_layouts_ARGS  := +seed_name=tile_buffer_other_layouts +cycles=12000

UNIT_TESTS += tile_buffer_disjoint
tile_buffer_disjoint_TOP   := tb_tile_buffer
tile_buffer_disjoint_FILES := $(TILE_BUFFER_FILES)
tile_buffer_disjoint_ARGS  := +seed_name=tile_buffer_disjoint_writes +cycles=12000 +disjoint
