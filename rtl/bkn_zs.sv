// Depth and stencil unit

module bkn_zs
  import bkn_pkg::*;
  import bkn_zs_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 6
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [      LANES-1:0] i_raster_quad_valid,
    output logic          [      LANES-1:0] o_raster_quad_ready,
    input  raster_quad_t  [      LANES-1:0] i_raster_quad,
    output logic          [      LANES-1:0] o_zs_quad_valid,
    input  logic          [      LANES-1:0] i_zs_quad_ready,
    output zs_quad_t      [      LANES-1:0] o_zs_quad,
    input  logic          [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t         [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                            i_state_write_valid,
    input  state_write_t                    i_state_write,
    input  logic          [ TILE_SLOTS-1:0] i_slot_ready,
    output logic          [      LANES-1:0] o_zs_depth_rd_en,
    input  logic          [      LANES-1:0] i_zs_depth_rd_grant,
    output depth_addr_t   [      LANES-1:0] o_zs_depth_rd_addr,
    input  ram_word_t     [      LANES-1:0] i_zs_depth_rd_data,
    output logic          [      LANES-1:0] o_zs_depth_wr_en,
    output depth_addr_t   [      LANES-1:0] o_zs_depth_wr_addr,
    output ram_word_t     [      LANES-1:0] o_zs_depth_wr_data,
    output byte_mask_t    [      LANES-1:0] o_zs_depth_wr_mask,
    output logic          [      LANES-1:0] o_zs_stencil_rd_en,
    input  logic          [      LANES-1:0] i_zs_stencil_rd_grant,
    output stencil_addr_t [      LANES-1:0] o_zs_stencil_rd_addr,
    input  ram_word_t     [      LANES-1:0] i_zs_stencil_rd_data,
    output logic          [      LANES-1:0] o_zs_stencil_wr_en,
    output stencil_addr_t [      LANES-1:0] o_zs_stencil_wr_addr,
    output ram_word_t     [      LANES-1:0] o_zs_stencil_wr_data,
    output byte_mask_t    [      LANES-1:0] o_zs_stencil_wr_mask
);

  localparam int unsigned STATE_DEPTH = PASS_COPIES * STATES;
  localparam int unsigned STATE_ADDR_WIDTH = $clog2(STATE_DEPTH);

  // Keep the depth and stencil fields of each rendering copy's states
  logic                             state_wr_en;
  logic      [STATE_ADDR_WIDTH-1:0] state_wr_addr;
  zs_state_t                        state_wr_data;

  assign state_wr_en   = i_rst_n && i_state_write_valid && !i_state_write.bin_copy;
  assign state_wr_addr = STATE_ADDR_WIDTH'({i_state_write.copy, i_state_write.index});
  assign state_wr_data = zs_state_of(i_state_write.state);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bkn_zs_lane #(
        .OUT_DEPTH  (OUT_DEPTH),
        .STATE_DEPTH(STATE_DEPTH)
    ) u_lane (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_raster_quad_valid  (i_raster_quad_valid[lane]),
        .o_raster_quad_ready  (o_raster_quad_ready[lane]),
        .i_raster_quad        (i_raster_quad[lane]),
        .o_zs_quad_valid      (o_zs_quad_valid[lane]),
        .i_zs_quad_ready      (i_zs_quad_ready[lane]),
        .o_zs_quad            (o_zs_quad[lane]),
        .i_rnd_pass           (i_rnd_pass),
        .i_state_wr_en        (state_wr_en),
        .i_state_wr_addr      (state_wr_addr),
        .i_state_wr_data      (state_wr_data),
        .i_slot_ready         (i_slot_ready),
        .o_zs_depth_rd_en     (o_zs_depth_rd_en[lane]),
        .i_zs_depth_rd_grant  (i_zs_depth_rd_grant[lane]),
        .o_zs_depth_rd_addr   (o_zs_depth_rd_addr[lane]),
        .i_zs_depth_rd_data   (i_zs_depth_rd_data[lane]),
        .o_zs_depth_wr_en     (o_zs_depth_wr_en[lane]),
        .o_zs_depth_wr_addr   (o_zs_depth_wr_addr[lane]),
        .o_zs_depth_wr_data   (o_zs_depth_wr_data[lane]),
        .o_zs_depth_wr_mask   (o_zs_depth_wr_mask[lane]),
        .o_zs_stencil_rd_en   (o_zs_stencil_rd_en[lane]),
        .i_zs_stencil_rd_grant(i_zs_stencil_rd_grant[lane]),
        .o_zs_stencil_rd_addr (o_zs_stencil_rd_addr[lane]),
        .i_zs_stencil_rd_data (i_zs_stencil_rd_data[lane]),
        .o_zs_stencil_wr_en   (o_zs_stencil_wr_en[lane]),
        .o_zs_stencil_wr_addr (o_zs_stencil_wr_addr[lane]),
        .o_zs_stencil_wr_data (o_zs_stencil_wr_data[lane]),
        .o_zs_stencil_wr_mask (o_zs_stencil_wr_mask[lane])
    );
  end

`ifdef BKN_ASSERT
  // Work names a live pass copy
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_copy_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_raster_quad_valid[lane] && o_raster_quad_ready[lane]
        |-> i_rnd_valid[i_raster_quad[lane].job.copy]);
  end
`endif

endmodule
