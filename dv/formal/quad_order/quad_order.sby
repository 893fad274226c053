[tasks]
bmc
cover
cover_tags
cover_beats

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 20
cover_tags: mode cover
cover_tags: depth 24
cover_beats: mode cover
cover_beats: depth 24
cover: vcd off
cover_tags: vcd off
cover_beats: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_tags: smtbmc bitwuzla
cover_beats: smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
cover: read_slang -D FORMAL -D FORMAL_ONE_LANE bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
cover_tags: read_slang -D FORMAL -D FORMAL_ONE_LANE -D FORMAL_COVER_TAGS bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
cover_beats: read_slang -D FORMAL -D FORMAL_ONE_LANE -D FORMAL_COVER_BEATS bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
prep -top formal_quad_order

[files]
../../../rtl/bkn_pkg.sv
../../../rtl/common/bkn_ram_1r1w.sv
../../../rtl/common/bkn_arb_rr.sv
../../../rtl/common/bkn_skid.sv
../../../rtl/common/bkn_abort_stage.sv
../../../rtl/bkn_quad_dispatch_pkg.sv
../../../rtl/bkn_quad_dispatch_lane.sv
../../../rtl/bkn_quad_dispatch.sv
../../../rtl/bkn_quad_order_pkg.sv
../../../rtl/bkn_quad_order_park.sv
../../../rtl/bkn_quad_order_link.sv
../../../rtl/bkn_quad_order_lane.sv
../../../rtl/bkn_quad_order.sv
../formal_defs.svh
formal_quad_order.sv
