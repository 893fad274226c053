MEM_PORT_FILES := rtl/bkn_pkg.sv dv/tb/bkn_tb_pkg.sv rtl/common/bkn_ram_1r1w.sv rtl/common/bkn_fifo.sv rtl/common/bkn_skid.sv rtl/common/bkn_abort_stage.sv \
	rtl/common/bkn_arb_rr.sv rtl/common/bkn_arb_age.sv dv/unit/mem_port/tb_mem_pkg.sv \
	rtl/bkn_mem_port_read.sv rtl/bkn_mem_port_write.sv rtl/bkn_mem_port.sv \
	dv/unit/mem_port/tb_axi_mem.sv dv/unit/mem_port/tb_mem_port.sv

UNIT_TESTS += mem_port_random
mem_port_random_TOP   := tb_mem_port
mem_port_random_FILES := $(MEM_PORT_FILES)
mem_port_random_ARGS  := +seed_name=mixed_traffic +mode=random

UNIT_TESTS += mem_port_errors
mem_port_errors_TOP   := tb_mem_port
mem_port_errors_FILES := $(MEM_PORT_FILES)
mem_port_errors_ARGS  := +seed_name=error_storm +mode=errors

UNIT_TESTS += mem_port_qos
mem_port_qos_TOP   := tb_mem_port
mem_port_qos_FILES := $(MEM_PORT_FILES)
mem_port_qos_ARGS  := +seed_name=three_way_contention +mode=qos +cycles=60000

UNIT_TESTS += mem_port_throughput
mem_port_throughput_TOP   := tb_mem_port
mem_port_throughput_FILES := $(MEM_PORT_FILES)
mem_port_throughput_ARGS  := +seed_name=long_latency +mode=throughput

UNIT_TESTS += mem_port_strip_places
mem_port_strip_places_TOP   := tb_mem_port
mem_port_strip_places_FILES := $(MEM_PORT_FILES)
mem_port_strip_places_ARGS  := +seed_name=stores_beside_flush +mode=random +strip_binning=1

UNIT_TESTS += mem_port_strip_passes
mem_port_strip_passes_TOP   := tb_mem_port
mem_port_strip_passes_FILES := $(MEM_PORT_FILES)
mem_port_strip_passes_ARGS  := +seed_name=strip_passes_after_stores +mode=strip_passes
