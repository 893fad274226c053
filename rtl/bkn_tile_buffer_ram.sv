// Tile buffer word RAM with group write enables

module bkn_tile_buffer_ram
  import bkn_pkg::*;
#(
    parameter  int unsigned GROUPS      = 8,
    parameter  int unsigned DEPTH       = 512,
    localparam int unsigned GROUP_WIDTH = RAM_WORD_WIDTH / GROUPS,
    localparam int unsigned ADDR_WIDTH  = $clog2(DEPTH)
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

  // Split the word into RAMs, because the wrapper has no write mask
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    bkn_ram_1r1w #(
        .WIDTH(GROUP_WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data[GROUP_WIDTH*group+:GROUP_WIDTH]),
        .i_wr_en  (i_wr_en && i_wr_groups[group]),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data[GROUP_WIDTH*group+:GROUP_WIDTH])
    );
  end

endmodule
