[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_ram_probe.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
cover: read_slang -D FORMAL -D FORMAL_ONE_LANE bkn_pkg.sv bkn_ram_1r1w.sv bkn_arb_rr.sv bkn_skid.sv bkn_abort_stage.sv bkn_quad_dispatch_pkg.sv bkn_quad_dispatch_lane.sv bkn_quad_dispatch.sv bkn_quad_order_pkg.sv bkn_quad_order_park.sv bkn_quad_order_link.sv bkn_quad_order_lane.sv bkn_quad_order.sv formal_ram_probe.sv formal_quad_order.sv --top formal_quad_order -G TILE_SLOT_COUNT=2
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
../formal_ram_probe.sv
../formal_defs.svh
formal_quad_order.sv
