// Tile buffer word RAM with group write enables

module bkn_tile_buffer_ram
  import bkn_pkg::*;
#(
    parameter  int unsigned GROUPS     = 8,
    parameter  int unsigned DEPTH      = 512,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                       i_clk,
    input  logic                       i_rd_en,
    input  logic      [ADDR_WIDTH-1:0] i_rd_addr,
    output ram_word_t                  o_rd_data,
    input  logic                       i_wr_en,
    input  logic      [ADDR_WIDTH-1:0] i_wr_addr,
    input  ram_word_t                  i_wr_data,
    input  logic      [    GROUPS-1:0] i_wr_groups
);

  bkn_ram_1r1w_mask #(
      .WIDTH (RAM_WORD_WIDTH),
      .DEPTH (DEPTH),
      .GROUPS(GROUPS)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rd_en    (i_rd_en),
      .i_rd_addr  (i_rd_addr),
      .o_rd_data  (o_rd_data),
      .i_wr_en    (i_wr_en),
      .i_wr_addr  (i_wr_addr),
      .i_wr_data  (i_wr_data),
      .i_wr_groups(i_wr_groups)
  );

endmodule
