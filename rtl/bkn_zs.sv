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
    input  logic                            i_prim_valid,
    input  logic                            i_prim_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and depth plane of the side channel and the position of a retire are used
    input  prim_planes_t                    i_prim,
    input  logic          [      LANES-1:0] i_retire_valid,
    input  retire_t       [      LANES-1:0] i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [      LANES-1:0] i_retire_beat_valid,
    input  retire_beat_t  [      LANES-1:0] i_retire_beat,
    output quad_mask_t    [      LANES-1:0] o_survivors,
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
    output byte_mask_t    [      LANES-1:0] o_zs_stencil_wr_mask,
    output logic          [      LANES-1:0] o_hiz_update_valid,
    output bkn_hiz_pkg::update_t [LANES-1:0] o_hiz_update,
    output logic          [      LANES-1:0] o_hiz_release_valid,
    output bkn_hiz_pkg::block_t [LANES-1:0] o_hiz_release_block,
    output logic          [      LANES-1:0] o_hiz_raise_valid,
    output bkn_hiz_pkg::block_t [LANES-1:0] o_hiz_raise_block,
    output logic          [      LANES-1:0] o_hiz_lower_valid,
    output bkn_hiz_pkg::block_t [LANES-1:0] o_hiz_lower_block,
    // Depth-stencil slots whose tile has ended on every lane and has no late quad pending
    output logic                            o_zs_end_valid,
    output tile_slot_t                      o_zs_end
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

  // Keep the placement of each rendering copy
  bkn_tile_buffer_pkg::layout_t [PASS_COPIES-1:0] layout_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= bkn_tile_buffer_pkg::layout_of(i_rnd_pass[copy]);
    end
  end

  // Watch the side channel for the depth plane of each primitive slot
  logic plane_wr_en;

  assign plane_wr_en = i_rst_n && i_prim_valid && i_prim_ready;

  logic       [LANES-1:0]                 end_valid;
  tile_slot_t [LANES-1:0]                 end_slot;
  logic       [LANES-1:0][TILE_SLOTS-1:0] late_idle;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tile_slot_t [TILE_SLOTS-1:0] zs_slot_map;
    logic          early_depth_rd_en;
    logic          early_depth_wr_en;
    depth_addr_t   early_depth_rd_addr;
    depth_addr_t   early_depth_wr_addr;
    ram_word_t     early_depth_wr_data;
    byte_mask_t    early_depth_wr_mask;
    logic          early_stencil_rd_en;
    logic          early_stencil_wr_en;
    stencil_addr_t early_stencil_rd_addr;
    stencil_addr_t early_stencil_wr_addr;
    ram_word_t     early_stencil_wr_data;
    byte_mask_t    early_stencil_wr_mask;
    logic          late_depth_rd_en;
    logic          late_stencil_rd_en;
    logic          late_depth_wr_en;
    depth_addr_t   late_depth_rd_addr;
    depth_addr_t   late_depth_wr_addr;
    ram_word_t     late_depth_wr_data;
    byte_mask_t    late_depth_wr_mask;
    logic          late_stencil_wr_en;
    stencil_addr_t late_stencil_rd_addr;
    stencil_addr_t late_stencil_wr_addr;
    ram_word_t     late_stencil_wr_data;
    byte_mask_t    late_stencil_wr_mask;
    logic          hold;
    logic          late_update_valid;
    logic          early_update_valid;
    bkn_hiz_pkg::update_t late_update;
    bkn_hiz_pkg::update_t early_update;

    bkn_zs_late #(
        .STATE_DEPTH(STATE_DEPTH)
    ) u_late (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_layout           (layout_r),
        .i_zs_slot_map      (zs_slot_map),
        .i_state_wr_en      (state_wr_en),
        .i_state_wr_addr    (state_wr_addr),
        .i_state_wr_data    (state_wr_data),
        .i_plane_wr_en      (plane_wr_en),
        .i_plane_wr_slot    (i_prim.slot),
        .i_plane_wr_data    ({i_prim.depth_b, i_prim.depth_a, i_prim.depth_c}),
        .i_retire_beat_valid(i_retire_beat_valid[lane]),
        .i_retire_beat      (i_retire_beat[lane]),
        .o_survivors        (o_survivors[lane]),
        .o_hold             (hold),
        .o_depth_rd_en      (late_depth_rd_en),
        .o_depth_rd_addr    (late_depth_rd_addr),
        .i_depth_rd_data    (i_zs_depth_rd_data[lane]),
        .o_depth_wr_en      (late_depth_wr_en),
        .o_depth_wr_addr    (late_depth_wr_addr),
        .o_depth_wr_data    (late_depth_wr_data),
        .o_depth_wr_mask    (late_depth_wr_mask),
        .o_stencil_rd_en    (late_stencil_rd_en),
        .o_stencil_rd_addr  (late_stencil_rd_addr),
        .i_stencil_rd_data  (i_zs_stencil_rd_data[lane]),
        .o_stencil_wr_en    (late_stencil_wr_en),
        .o_stencil_wr_addr  (late_stencil_wr_addr),
        .o_stencil_wr_data  (late_stencil_wr_data),
        .o_stencil_wr_mask  (late_stencil_wr_mask),
        .o_hiz_update_valid (late_update_valid),
        .o_hiz_update       (late_update)
    );

    // Share the lane's ports, the late test first
    assign o_zs_depth_rd_en[lane] = late_depth_rd_en || early_depth_rd_en;
    assign o_zs_depth_rd_addr[lane] = late_depth_rd_en ? late_depth_rd_addr : early_depth_rd_addr;
    assign o_zs_depth_wr_en[lane] = late_depth_wr_en || early_depth_wr_en;
    assign o_zs_depth_wr_addr[lane] = late_depth_wr_en ? late_depth_wr_addr : early_depth_wr_addr;
    assign o_zs_depth_wr_data[lane] = late_depth_wr_en ? late_depth_wr_data : early_depth_wr_data;
    assign o_zs_depth_wr_mask[lane] = late_depth_wr_en ? late_depth_wr_mask : early_depth_wr_mask;
    assign o_zs_stencil_rd_en[lane] = late_stencil_rd_en || early_stencil_rd_en;
    assign o_zs_stencil_rd_addr[lane] = late_stencil_rd_en ? late_stencil_rd_addr
        : early_stencil_rd_addr;
    assign o_zs_stencil_wr_en[lane] = late_stencil_wr_en || early_stencil_wr_en;
    assign o_zs_stencil_wr_addr[lane] = late_stencil_wr_en ? late_stencil_wr_addr : early_stencil_wr_addr;
    assign o_zs_stencil_wr_data[lane] = late_stencil_wr_en ? late_stencil_wr_data : early_stencil_wr_data;
    assign o_zs_stencil_wr_mask[lane] = late_stencil_wr_en ? late_stencil_wr_mask : early_stencil_wr_mask;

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
        .i_layout             (layout_r),
        .i_retire_valid       (i_retire_valid[lane]),
        .i_retire             (i_retire[lane]),
        .i_hold               (hold),
        .i_state_wr_en        (state_wr_en),
        .i_state_wr_addr      (state_wr_addr),
        .i_state_wr_data      (state_wr_data),
        .i_slot_ready         (i_slot_ready),
        .o_zs_depth_rd_en     (early_depth_rd_en),
        .i_zs_depth_rd_grant  (i_zs_depth_rd_grant[lane] && !hold),
        .o_zs_depth_rd_addr   (early_depth_rd_addr),
        .i_zs_depth_rd_data   (i_zs_depth_rd_data[lane]),
        .o_zs_depth_wr_en     (early_depth_wr_en),
        .o_zs_depth_wr_addr   (early_depth_wr_addr),
        .o_zs_depth_wr_data   (early_depth_wr_data),
        .o_zs_depth_wr_mask   (early_depth_wr_mask),
        .o_zs_stencil_rd_en   (early_stencil_rd_en),
        .i_zs_stencil_rd_grant(i_zs_stencil_rd_grant[lane] && !hold),
        .o_zs_stencil_rd_addr (early_stencil_rd_addr),
        .i_zs_stencil_rd_data (i_zs_stencil_rd_data[lane]),
        .o_zs_stencil_wr_en   (early_stencil_wr_en),
        .o_zs_stencil_wr_addr (early_stencil_wr_addr),
        .o_zs_stencil_wr_data (early_stencil_wr_data),
        .o_zs_stencil_wr_mask (early_stencil_wr_mask),
        .o_hiz_update_valid   (early_update_valid),
        .o_hiz_update         (early_update),
        .o_hiz_release_valid  (o_hiz_release_valid[lane]),
        .o_hiz_release_block  (o_hiz_release_block[lane]),
        .o_hiz_raise_valid    (o_hiz_raise_valid[lane]),
        .o_hiz_raise_block    (o_hiz_raise_block[lane]),
        .o_hiz_lower_valid    (o_hiz_lower_valid[lane]),
        .o_hiz_lower_block    (o_hiz_lower_block[lane]),
        .o_zs_slot_map        (zs_slot_map),
        .o_late_idle          (late_idle[lane]),
        .o_end_valid          (end_valid[lane]),
        .o_end_slot           (end_slot[lane])
    );

    // Depth written by either test, never both in one clock because they share the write port
    assign o_hiz_update_valid[lane] = late_update_valid || early_update_valid;
    assign o_hiz_update[lane] = late_update_valid ? late_update : early_update;

`ifdef BKN_ASSERT
    // Late and early writes never meet, and late reads are never refused
    a_one_depth_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(late_depth_wr_en && early_depth_wr_en));
    a_one_stencil_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(late_stencil_wr_en && early_stencil_wr_en));
    a_one_hiz_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(late_update_valid && early_update_valid));
    a_late_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        late_depth_rd_en |-> i_zs_depth_rd_grant[lane]);
`endif
  end

  // Gather the tile ends of the lanes per depth-stencil slot, and report one finished slot a clock
  logic [TILE_SLOTS-1:0][LANES-1:0] ended_r;
  logic [TILE_SLOTS-1:0]            finished;
  tile_slot_t                       finished_slot;

  always_comb begin
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      finished[slot] = (ended_r[slot] == '1);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!late_idle[lane][slot]) finished[slot] = 1'b0;
      end
    end
    finished_slot = lowest_slot(finished);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r        <= '0;
      o_zs_end_valid <= 1'b0;
    end else begin
      for (int slot = 0; slot < TILE_SLOTS; slot++) begin
        if ((finished != '0) && (finished_slot == tile_slot_t'(slot))) ended_r[slot] <= '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (end_valid[lane] && (end_slot[lane] == tile_slot_t'(slot))) ended_r[slot][lane] <= 1'b1;
        end
      end
      o_zs_end_valid <= (finished != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_zs_end <= finished_slot;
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
