// Skid buffer

module bkn_skid #(
    parameter int WIDTH = 32,
    parameter logic [WIDTH-1:0] HELD_MASK = '1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             accept;
  logic             advance;

  // Ready is the skid register's emptiness, gated only by reset
  assign o_ready = i_rst_n & ~skid_valid_r;
  assign o_valid = i_rst_n & out_valid_r;
  assign o_data  = out_data_r;

  assign accept  = i_valid & o_ready;
  assign advance = i_ready | ~out_valid_r;

  // Load the output from the skid register first, else from the input
  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (!advance && accept) begin
      skid_data_r <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r  <= skid_valid_r | accept;
      skid_valid_r <= 1'b0;
    end else if (accept) begin
      skid_valid_r <= 1'b1;
    end
  end

`ifdef BKN_ASSERT
  logic input_stall;
  logic output_stall;
  assign input_stall  = i_valid & ~o_ready;
  assign output_stall = o_valid & ~i_ready;

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_stall |=> i_valid)
  else $error("bkn_skid: input withdrawn while not ready");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_stall |=> $stable(i_data & HELD_MASK))
  else $error("bkn_skid: input data changed while not ready");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stall |=> o_valid)
  else $error("bkn_skid: output withdrawn while not taken");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stall |=> $stable(o_data))
  else $error("bkn_skid: output data changed while not taken");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("bkn_skid: skid register full with an empty output");
`endif

endmodule
