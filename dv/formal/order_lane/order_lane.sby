[tasks]
prove
park_bound
cover
independent

[options]
prove: mode prove
prove: depth 1
park_bound: mode prove
park_bound: depth 1
cover: mode cover
cover: depth 24
cover: vcd off
independent: mode bmc
independent: depth 16

[engines]
prove: smtbmc bitwuzla
park_bound: smtbmc bitwuzla
cover: smtbmc bitwuzla
independent: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FORMAL_GROUP -D FORMAL_PROTOCOL -D FORMAL_RETIRE -D FORMAL_BEATS -D FORMAL_BOUND bkn_pkg.sv bkn_ram_1r1w.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv formal_ram_probe.sv formal_order_lane.sv --top formal_order_lane -G TILE_SLOT_COUNT=2
park_bound: read_slang -D FORMAL -D FORMAL_GROUP -D FORMAL_PARK_BOUND -D FORMAL_ASSUME_HELPERS bkn_pkg.sv bkn_ram_1r1w.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv formal_ram_probe.sv formal_order_lane.sv --top formal_order_lane -G TILE_SLOT_COUNT=2
cover: read_slang -D FORMAL -D FORMAL_GROUP -D FORMAL_NO_HELPERS -D FORMAL_INDEPENDENT bkn_pkg.sv bkn_ram_1r1w.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv formal_ram_probe.sv formal_order_lane.sv --top formal_order_lane -G TILE_SLOT_COUNT=2
independent: read_slang -D FORMAL -D FORMAL_GROUP -D FORMAL_NO_HELPERS -D FORMAL_INDEPENDENT -D FORMAL_PROTOCOL -D FORMAL_RETIRE -D FORMAL_BEATS -D FORMAL_BOUND bkn_pkg.sv bkn_ram_1r1w.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv formal_ram_probe.sv formal_order_lane.sv --top formal_order_lane -G TILE_SLOT_COUNT=2
prep -top formal_order_lane

[files]
../../../rtl/bkn_pkg.sv
../../../rtl/common/bkn_ram_1r1w.sv
../../../rtl/bkn_quad_order_pkg.sv
../../../rtl/bkn_quad_order_park.sv
../../../rtl/bkn_quad_order_link.sv
../../../rtl/bkn_quad_order_lane.sv
../formal_ram_probe.sv
../formal_defs.svh
formal_order_lane.sv
