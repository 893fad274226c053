`verilator_config

// Count code coverage in rtl/ only, because testbench blocks at every clock slow the runs
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
coverage_on -file "*dv/tb/bkn_tb_cover.sv"
