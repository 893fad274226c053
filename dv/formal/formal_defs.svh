// Formal check macros

`ifndef FORMAL_DEFS_SVH
`define FORMAL_DEFS_SVH

// Formal checks are immediate in proofs, so that induction sees them in the
// same step, and sampled at the clock edge outside reset in simulation.
// verilog_format: off
`ifdef FORMAL
`define FORMAL_ASSERT(name, expr) always_comb begin name : assert (expr); end
`define FORMAL_ASSUME(name, expr) always_comb begin name : assume (expr); end
`define FORMAL_COVER(name, expr) always_comb begin name : cover (expr); end
`else
`define FORMAL_ASSERT(name, expr) always @(posedge i_clk) if (i_rst_n) begin name : assert (expr); end
`define FORMAL_ASSUME(name, expr) always @(posedge i_clk) if (i_rst_n) begin name : assume (expr); end
`define FORMAL_COVER(name, expr) always @(posedge i_clk) if (i_rst_n) begin name : cover (expr); end
`endif
// verilog_format: on

`endif
