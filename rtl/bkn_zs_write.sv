// Depth or stencil write register

module bkn_zs_write
  import bkn_pkg::*;
  import bkn_zs_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  logic [7:0] i_addr,
    input  ram_word_t  i_data,
    input  byte_mask_t i_mask,
    output write_t     o_write,
    output write_t     o_last
);

  // Keep the write of this clock and the one before, for merging into later reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write.valid <= 1'b0;
      o_last.valid  <= 1'b0;
    end else begin
      o_write.valid <= i_valid;
      o_last.valid  <= o_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_write.addr <= i_addr;
    o_write.data <= i_data;
    o_write.mask <= i_mask;
    o_last.addr  <= o_write.addr;
    o_last.data  <= o_write.data;
    o_last.mask  <= o_write.mask;
  end

endmodule
