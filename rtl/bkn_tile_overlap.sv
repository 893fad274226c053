// Tile overlap

module bkn_tile_overlap
  import bkn_pkg::*;
#(
    parameter int unsigned SETUP_DEPTH = 7,
    parameter int unsigned OUT_DEPTH   = 2
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Binning pass
    input  logic      i_bin_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tile size and render width are read
    input  pass_t     i_bin_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    // Triangles and tokens from bin setup
    input  logic      i_bin_tri_valid,
    output logic      o_bin_tri_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The double area is not needed for the tile test
    input  bin_tri_t  i_bin_tri,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tile hits to the list writer
    output logic      o_bin_hits_valid,
    input  logic      i_bin_hits_ready,
    output bin_hits_t o_bin_hits
);

  localparam int unsigned DIFF_WIDTH = COORD_WIDTH + 1;
  localparam int unsigned TRIPLE_WIDTH = DIFF_WIDTH + 2;
  localparam int unsigned EDGE_WIDTH = 52;
  localparam int unsigned EDGES = 3;
  localparam int unsigned BLOCK = 4;
  localparam int unsigned BLOCK_TILES = BLOCK * BLOCK;
  localparam int unsigned HITS = 4;
  localparam int unsigned POSITION_WIDTH = $clog2(BLOCK_TILES);
  localparam int unsigned HIT_COUNT_WIDTH = POSITION_WIDTH + 1;
  localparam int unsigned CREDIT_WIDTH = $clog2(SETUP_DEPTH + 1);
  localparam int unsigned PIXEL_SHIFT = COORD_FRAC_BITS + 4;

  typedef logic [EDGE_WIDTH-1:0] edge_value_t;
  typedef logic signed [DIFF_WIDTH-1:0] diff_t;
  typedef logic [TRIPLE_WIDTH-1:0] triple_t;
  typedef logic [TILE_COORD_WIDTH:0] tile_step_t;

  // Fields carried unchanged
  typedef struct packed {
    bin_kind_e   kind;
    logic        large_prim;
    tile_coord_t tile_x0;
    tile_coord_t tile_y0;
    tile_coord_t tile_x1;
    tile_coord_t tile_y1;
    prim_id_t    prim_id;
    record_t     record;
  } carry_t;

  // Edge value at the first tile's maximizing corner, and the steps
  typedef struct packed {
    edge_value_t corner;
    triple_t     dx;
    triple_t     dy;
    triple_t     dx3;
    triple_t     dy3;
  } edge_walk_t;

  typedef struct packed {
    carry_t                 carry;
    tile_index_t            base;
    edge_walk_t [EDGES-1:0] edges;
  } walk_t;

  typedef struct packed {
    bin_kind_e               kind;
    logic                    large_prim;
    logic                    last_block;
    logic [BLOCK-1:0]        col_inside;
    logic [BLOCK-1:0]        row_inside;
    tile_index_t             base;
    tile_coord_t [3:0]       large_box;
    edge_value_t [EDGES-1:0] corner;
    triple_t [EDGES-1:0]     dx;
    triple_t [EDGES-1:0]     dy;
    triple_t [EDGES-1:0]     dx3;
    triple_t [EDGES-1:0]     dy3;
    prim_id_t                prim_id;
    record_t                 record;
  } block_t;

  typedef struct packed {
    bin_kind_e                          kind;
    logic                               large_prim;
    logic                               last_block;
    logic [BLOCK_TILES-1:0]             in_box;
    tile_index_t [BLOCK-1:0]            row_base;
    edge_value_t [EDGES-1:0][BLOCK-1:0] row_value;
    triple_t [EDGES-1:0]                dy;
    triple_t [EDGES-1:0]                dy3;
    prim_id_t                           prim_id;
    record_t                            record;
  } rows_t;

  typedef struct packed {
    bin_kind_e               kind;
    logic                    large_prim;
    logic                    last_block;
    logic [BLOCK_TILES-1:0]  hit;
    tile_index_t [BLOCK-1:0] row_base;
    prim_id_t                prim_id;
    record_t                 record;
  } tested_t;

  typedef struct packed {
    bin_kind_e                                  kind;
    logic                                       large_prim;
    logic                                       last_block;
    logic [BLOCK_TILES-1:0]                     hit;
    logic [BLOCK_TILES-1:0][POSITION_WIDTH-1:0] position;
    logic [HIT_COUNT_WIDTH-1:0]                 count;
    tile_index_t [BLOCK_TILES-1:0]              tile;
    prim_id_t                                   prim_id;
    record_t                                    record;
  } packed_hits_t;

  // Scale a step by one, two or four tiles
  function automatic edge_value_t scaled(triple_t value, logic wide, int unsigned extra);
    edge_value_t wide_value;
    wide_value = EDGE_WIDTH'($signed(value));
    return wide ? (wide_value << (PIXEL_SHIFT + 1 + extra)) : (wide_value << (PIXEL_SHIFT + extra));
  endfunction

  function automatic logic [HIT_COUNT_WIDTH-1:0] count_ones(logic [BLOCK_TILES-1:0] bits);
    logic [HIT_COUNT_WIDTH-1:0] total;
    total = '0;
    for (int k = 0; k < BLOCK_TILES; k++) total = total + HIT_COUNT_WIDTH'(bits[k]);
    return total;
  endfunction

  // Register the pass geometry
  logic tile_wide_r, tile_tall_r;
  tile_step_t tiles_x_r;
  tile_index_t tiles_x2_r, tiles_x3_r, tiles_x4_r;
  logic [PIXEL_COORD_WIDTH+1:0] width_round;

  assign width_round = (i_bin_pass.desc.tile_size == TILE_16X16) ?
      ((PIXEL_COORD_WIDTH + 2)'(i_bin_pass.desc.width) + (PIXEL_COORD_WIDTH + 2)'(15)) >> 4 :
      ((PIXEL_COORD_WIDTH + 2)'(i_bin_pass.desc.width) + (PIXEL_COORD_WIDTH + 2)'(31)) >> 5;

  // Register the pass freely, because it holds while its triangles are here
  always_ff @(posedge i_clk) begin
    tile_wide_r <= i_bin_pass.desc.tile_size != TILE_16X16;
    tile_tall_r <= i_bin_pass.desc.tile_size == TILE_32X32;
    tiles_x_r   <= tile_step_t'(width_round);
    tiles_x2_r  <= TILE_INDEX_WIDTH'(width_round) << 1;
    tiles_x3_r  <= TILE_INDEX_WIDTH'(width_round) + (TILE_INDEX_WIDTH'(width_round) << 1);
    tiles_x4_r  <= TILE_INDEX_WIDTH'(width_round) << 2;
  end

  // Setup stage 1: take a triangle against credits
  logic [CREDIT_WIDTH-1:0] credit_r;
  logic active_r, in_take, head_pop;
  carry_t in_carry, setup1_r;
  logic setup1_valid_r;

  // Take nothing until reset has ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= 1'b1;
  end

  assign o_bin_tri_ready = active_r && (credit_r < CREDIT_WIDTH'(SETUP_DEPTH));
  assign in_take = i_bin_tri_valid && o_bin_tri_ready;
  assign in_carry = '{
          kind: i_bin_tri.kind,
          large_prim: i_bin_tri.large_prim,
          tile_x0: i_bin_tri.tile_x0,
          tile_y0: i_bin_tri.tile_y0,
          tile_x1: i_bin_tri.tile_x1,
          tile_y1: i_bin_tri.tile_y1,
          prim_id: i_bin_tri.prim_id,
          record: i_bin_tri.record
      };

  always_ff @(posedge i_clk) begin
    if (in_take) setup1_r <= in_carry;
  end

  // Setup stage 2: find the edge deltas and the first tile's corner
  carry_t setup2_r;
  logic   setup2_valid_r;
  diff_t [EDGES-1:0] dx_nxt, dy_nxt, offset_x_nxt, offset_y_nxt;
  diff_t [EDGES-1:0] dx_r, dy_r, offset_x_r, offset_y_r;
  tile_index_t base_r;
  vertex_t [EDGES-1:0] vertex;

  assign vertex = {setup1_r.record.v2, setup1_r.record.v1, setup1_r.record.v0};

  // Pick the corner per edge. Edge e runs from vertex e to vertex e+1, and its
  // value grows to the right when dy < 0 and downwards when dx > 0.
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      logic [TILE_COORD_WIDTH:0] corner_x, corner_y;
      logic [DIFF_WIDTH-1:0] pixel_x, pixel_y;
      dx_nxt[e] = DIFF_WIDTH'(vertex[(e+1)%EDGES].x) - DIFF_WIDTH'(vertex[e].x);
      dy_nxt[e] = DIFF_WIDTH'(vertex[(e+1)%EDGES].y) - DIFF_WIDTH'(vertex[e].y);
      corner_x = (TILE_COORD_WIDTH + 1)'(setup1_r.tile_x0) + (TILE_COORD_WIDTH + 1)'(dy_nxt[e] < 0);
      corner_y = (TILE_COORD_WIDTH + 1)'(setup1_r.tile_y0) + (TILE_COORD_WIDTH + 1)'(dx_nxt[e] > 0);
      pixel_x = tile_wide_r ? DIFF_WIDTH'(corner_x) << (PIXEL_SHIFT + 1) :
          DIFF_WIDTH'(corner_x) << PIXEL_SHIFT;
      pixel_y = tile_tall_r ? DIFF_WIDTH'(corner_y) << (PIXEL_SHIFT + 1) :
          DIFF_WIDTH'(corner_y) << PIXEL_SHIFT;
      offset_x_nxt[e] = pixel_x - DIFF_WIDTH'(vertex[e].x);
      offset_y_nxt[e] = pixel_y - DIFF_WIDTH'(vertex[e].y);
    end
  end

  always_ff @(posedge i_clk) begin
    setup2_r <= setup1_r;
    dx_r <= dx_nxt;
    dy_r <= dy_nxt;
    offset_x_r <= offset_x_nxt;
    offset_y_r <= offset_y_nxt;
    base_r     <= TILE_INDEX_WIDTH'(setup1_r.tile_y0) * TILE_INDEX_WIDTH'(tiles_x_r) +
        TILE_INDEX_WIDTH'(setup1_r.tile_x0);
  end

  // Evaluate each edge exactly over stages 3 to 5
  logic signed [EDGE_WIDTH-1:0] corner_value[EDGES];

  for (genvar e = 0; e < EDGES; e++) begin : g_edge
    bkn_bin_cross #(
        .IN_WIDTH (DIFF_WIDTH),
        .OUT_WIDTH(EDGE_WIDTH)
    ) u_corner (
        .i_clk   (i_clk),
        .i_a     (dx_r[e]),
        .i_b     (offset_y_r[e]),
        .i_c     (dy_r[e]),
        .i_d     (offset_x_r[e]),
        .o_result(corner_value[e])
    );
  end

  // Setup stages 3 to 5: triple the steps, wait for the products
  carry_t setup3_r, setup4_r, setup5_r;
  logic setup3_valid_r, setup4_valid_r, setup5_valid_r;
  tile_index_t base3_r, base4_r, base5_r;
  triple_t [EDGES-1:0] dx3_r, dy3_r, dx4_r, dy4_r, dx5_r, dy5_r;
  triple_t [EDGES-1:0] triple_x3_r, triple_y3_r, triple_x4_r, triple_y4_r, triple_x5_r, triple_y5_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < EDGES; e++) begin
      dx3_r[e] <= TRIPLE_WIDTH'(dx_r[e]);
      dy3_r[e] <= TRIPLE_WIDTH'(dy_r[e]);
      triple_x3_r[e] <= TRIPLE_WIDTH'(dx_r[e]) + (TRIPLE_WIDTH'(dx_r[e]) << 1);
      triple_y3_r[e] <= TRIPLE_WIDTH'(dy_r[e]) + (TRIPLE_WIDTH'(dy_r[e]) << 1);
    end
    setup3_r <= setup2_r;
    base3_r <= base_r;
    setup4_r <= setup3_r;
    base4_r <= base3_r;
    dx4_r <= dx3_r;
    dy4_r <= dy3_r;
    triple_x4_r <= triple_x3_r;
    triple_y4_r <= triple_y3_r;
    setup5_r <= setup4_r;
    base5_r <= base4_r;
    dx5_r <= dx4_r;
    dy5_r <= dy4_r;
    triple_x5_r <= triple_x4_r;
    triple_y5_r <= triple_y4_r;
  end

  // Advance the setup valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup1_valid_r <= 1'b0;
      setup2_valid_r <= 1'b0;
      setup3_valid_r <= 1'b0;
      setup4_valid_r <= 1'b0;
      setup5_valid_r <= 1'b0;
      credit_r <= '0;
    end else begin
      setup1_valid_r <= in_take;
      setup2_valid_r <= setup1_valid_r;
      setup3_valid_r <= setup2_valid_r;
      setup4_valid_r <= setup3_valid_r;
      setup5_valid_r <= setup4_valid_r;
      credit_r <= credit_r + CREDIT_WIDTH'(in_take) - CREDIT_WIDTH'(head_pop);
    end
  end

  // Buffer triangles for the walk. Setup takes triangles only against credits, so
  // it never stalls. A triangle holds its credit for six clocks, and seven entries
  // keep this buffer in registers rather than in a RAM with its longer latency.
  walk_t walk_nxt, head;
  logic walk_push_ready, head_valid;
  logic [$clog2(SETUP_DEPTH+1)-1:0] walk_count;

  always_comb begin
    walk_nxt.carry = setup5_r;
    walk_nxt.base  = base5_r;
    for (int e = 0; e < EDGES; e++) begin
      walk_nxt.edges[e].corner = corner_value[e];
      walk_nxt.edges[e].dx     = dx5_r[e];
      walk_nxt.edges[e].dy     = dy5_r[e];
      walk_nxt.edges[e].dx3    = triple_x5_r[e];
      walk_nxt.edges[e].dy3    = triple_y5_r[e];
    end
  end

  bkn_fifo #(
      .WIDTH($bits(walk_t)),
      .DEPTH(SETUP_DEPTH)
  ) u_walk_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(setup5_valid_r),
      .o_push_ready(walk_push_ready),
      .i_push_data (walk_nxt),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      .o_count     (walk_count)
  );

  // Walk 4x4-tile blocks from the tile box origin, one per clock
  logic walk_busy_r, walk_tri, more_x, more_y, last_block, advance;
  logic h1_take, h2_take, h3_take, h4_take;
  tile_step_t block_x_r, block_y_r, block_x, block_y, next_x, next_y;
  edge_value_t [EDGES-1:0] block_corner_r, row_corner_r, block_corner, row_corner;
  tile_index_t block_base_r, row_base_r, block_base, row_base;
  block_t block_nxt;

  assign block_x    = walk_busy_r ? block_x_r : tile_step_t'(head.carry.tile_x0);
  assign block_y    = walk_busy_r ? block_y_r : tile_step_t'(head.carry.tile_y0);
  assign block_base = walk_busy_r ? block_base_r : head.base;
  assign row_base   = walk_busy_r ? row_base_r : head.base;
  assign next_x     = block_x + tile_step_t'(BLOCK);
  assign next_y     = block_y + tile_step_t'(BLOCK);
  assign walk_tri   = head.carry.kind == BIN_TRIANGLE && !head.carry.large_prim;
  assign more_x     = walk_tri && (next_x <= tile_step_t'(head.carry.tile_x1));
  assign more_y     = walk_tri && (next_y <= tile_step_t'(head.carry.tile_y1));
  assign last_block = !more_x && !more_y;
  assign advance    = head_valid && h1_take;
  assign head_pop   = advance && last_block;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      block_corner[e] = walk_busy_r ? block_corner_r[e] : head.edges[e].corner;
      row_corner[e]   = walk_busy_r ? row_corner_r[e] : head.edges[e].corner;
    end
  end

  always_comb begin
    block_nxt.kind       = head.carry.kind;
    block_nxt.large_prim = head.carry.large_prim;
    block_nxt.last_block = last_block;
    block_nxt.base       = block_base;
    block_nxt.large_box  = {head.carry.tile_y1, head.carry.tile_x1, head.carry.tile_y0, head.carry.tile_x0};
    block_nxt.prim_id    = head.carry.prim_id;
    block_nxt.record     = head.carry.record;
    for (int k = 0; k < BLOCK; k++) begin
      block_nxt.col_inside[k] = walk_tri &&
          (block_x + tile_step_t'(k) <= tile_step_t'(head.carry.tile_x1));
      block_nxt.row_inside[k] = walk_tri &&
          (block_y + tile_step_t'(k) <= tile_step_t'(head.carry.tile_y1));
    end
    for (int e = 0; e < EDGES; e++) begin
      block_nxt.corner[e] = block_corner[e];
      block_nxt.dx[e]     = head.edges[e].dx;
      block_nxt.dy[e]     = head.edges[e].dy;
      block_nxt.dx3[e]    = head.edges[e].dx3;
      block_nxt.dy3[e]    = head.edges[e].dy3;
    end
  end

  // Step along the block row, or down to the next one
  always_ff @(posedge i_clk) begin
    if (advance && !last_block) begin
      if (more_x) begin
        block_x_r    <= next_x;
        block_y_r    <= block_y;
        block_base_r <= block_base + TILE_INDEX_WIDTH'(BLOCK);
        row_base_r   <= row_base;
        for (int e = 0; e < EDGES; e++) begin
          block_corner_r[e] <= block_corner[e] - scaled(head.edges[e].dy, tile_wide_r, 2);
          row_corner_r[e]   <= row_corner[e];
        end
      end else begin
        block_x_r    <= tile_step_t'(head.carry.tile_x0);
        block_y_r    <= next_y;
        block_base_r <= row_base + tiles_x4_r;
        row_base_r   <= row_base + tiles_x4_r;
        for (int e = 0; e < EDGES; e++) begin
          block_corner_r[e] <= row_corner[e] + scaled(head.edges[e].dx, tile_tall_r, 2);
          row_corner_r[e]   <= row_corner[e] + scaled(head.edges[e].dx, tile_tall_r, 2);
        end
      end
    end
  end

  // Hit stage 1: register the block
  block_t h1_r;
  logic   h1_valid_r;

  assign h1_take = !h1_valid_r || h2_take;

  always_ff @(posedge i_clk) begin
    if (advance) h1_r <= block_nxt;
  end

  // Hit stage 2: step the edges to the tile rows
  rows_t h2_nxt, h2_r;
  logic h2_valid_r;

  assign h2_take = !h2_valid_r || h3_take;

  always_comb begin
    h2_nxt.kind        = h1_r.kind;
    h2_nxt.large_prim  = h1_r.large_prim;
    h2_nxt.last_block  = h1_r.last_block;
    h2_nxt.prim_id     = h1_r.prim_id;
    h2_nxt.record      = h1_r.record;
    h2_nxt.row_base[0] = h1_r.base;
    h2_nxt.row_base[1] = h1_r.base + TILE_INDEX_WIDTH'(tiles_x_r);
    h2_nxt.row_base[2] = h1_r.base + tiles_x2_r;
    h2_nxt.row_base[3] = h1_r.base + tiles_x3_r;

    // Carry a large primitive's tile box to its beat in place of the row bases
    if (h1_r.large_prim) begin
      for (int k = 0; k < BLOCK; k++) h2_nxt.row_base[k] = tile_index_t'(h1_r.large_box[k]);
    end
    for (int row = 0; row < BLOCK; row++) begin
      for (int col = 0; col < BLOCK; col++) begin
        h2_nxt.in_box[row*BLOCK+col] = h1_r.row_inside[row] && h1_r.col_inside[col];
      end
    end
    for (int e = 0; e < EDGES; e++) begin
      h2_nxt.row_value[e][0] = h1_r.corner[e];
      h2_nxt.row_value[e][1] = h1_r.corner[e] + scaled(h1_r.dx[e], tile_tall_r, 0);
      h2_nxt.row_value[e][2] = h1_r.corner[e] + scaled(h1_r.dx[e], tile_tall_r, 1);
      h2_nxt.row_value[e][3] = h1_r.corner[e] + scaled(h1_r.dx3[e], tile_tall_r, 0);
      h2_nxt.dy[e]           = h1_r.dy[e];
      h2_nxt.dy3[e]          = h1_r.dy3[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (h1_valid_r && h2_take) h2_r <= h2_nxt;
  end

  // Hit stage 3: test each tile at its maximizing corner
  tested_t h3_nxt, h3_r;
  logic h3_valid_r;

  assign h3_take = !h3_valid_r || h4_take;

  always_comb begin
    edge_value_t [BLOCK-1:0] column_step;
    edge_value_t value;
    h3_nxt.kind       = h2_r.kind;
    h3_nxt.large_prim = h2_r.large_prim;
    h3_nxt.last_block = h2_r.last_block;
    h3_nxt.row_base   = h2_r.row_base;
    h3_nxt.prim_id    = h2_r.prim_id;
    h3_nxt.record     = h2_r.record;
    h3_nxt.hit        = h2_r.in_box;
    for (int e = 0; e < EDGES; e++) begin
      column_step[0] = '0;
      column_step[1] = scaled(h2_r.dy[e], tile_wide_r, 0);
      column_step[2] = scaled(h2_r.dy[e], tile_wide_r, 1);
      column_step[3] = scaled(h2_r.dy3[e], tile_wide_r, 0);
      for (int row = 0; row < BLOCK; row++) begin
        for (int col = 0; col < BLOCK; col++) begin
          value = h2_r.row_value[e][row] - column_step[col];
          if (value[EDGE_WIDTH-1]) h3_nxt.hit[row*BLOCK+col] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (h2_valid_r && h3_take) h3_r <= h3_nxt;
  end

  // Hit stage 4: number the hits, emit up to four per clock
  packed_hits_t h4_nxt, h4_r;
  logic h4_valid_r, h4_walked, h4_done, final_beat, emit_valid, emit_fire;
  logic [1:0] beat_r;
  logic [2:0] beats;
  logic emitted_r, out_push_ready;
  bin_hits_t emit_hits;
  // The output buffer is filled against its ready, so its count is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    h4_nxt.kind       = h3_r.kind;
    h4_nxt.large_prim = h3_r.large_prim;
    h4_nxt.last_block = h3_r.last_block;
    h4_nxt.hit        = h3_r.hit;
    h4_nxt.prim_id    = h3_r.prim_id;
    h4_nxt.record     = h3_r.record;
    h4_nxt.count      = count_ones(h3_r.hit);
    for (int k = 0; k < BLOCK_TILES; k++) begin
      h4_nxt.position[k] =
          POSITION_WIDTH'(count_ones(h3_r.hit & (((BLOCK_TILES)'(1) << k) - 1'b1)));
      h4_nxt.tile[k] = h3_r.row_base[k/BLOCK] + TILE_INDEX_WIDTH'(k % BLOCK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (h3_valid_r && h4_take) h4_r <= h4_nxt;
  end

  // Close a triangle whose last block has no hit with an empty beat
  assign h4_walked = h4_r.kind == BIN_TRIANGLE && !h4_r.large_prim;
  always_comb begin
    if (!h4_walked) beats = 3'd1;
    else if (h4_r.count == '0) beats = (h4_r.last_block && emitted_r) ? 3'd1 : 3'd0;
    else beats = 3'((h4_r.count + HIT_COUNT_WIDTH'(3)) >> 2);
  end

  assign final_beat = 3'(beat_r) == beats - 1'b1;
  assign emit_valid = h4_valid_r && beats != '0;
  assign emit_fire = emit_valid && out_push_ready;
  assign h4_done = h4_valid_r && ((beats == '0) || (emit_fire && final_beat));
  assign h4_take = !h4_valid_r || h4_done;

  always_comb begin
    emit_hits            = '0;
    emit_hits.kind       = h4_r.kind;
    emit_hits.large_prim = h4_r.large_prim;
    emit_hits.first      = h4_walked ? !emitted_r : 1'b1;
    emit_hits.last       = h4_walked ? (h4_r.last_block && final_beat) : 1'b1;
    emit_hits.prim_id    = h4_r.prim_id;
    emit_hits.record     = h4_r.record;
    if (h4_r.large_prim) begin
      for (int k = 0; k < HITS; k++) emit_hits.hit_tile[k] = h4_r.tile[k*BLOCK];
    end
    for (int slot = 0; slot < HITS; slot++) begin
      for (int k = 0; k < BLOCK_TILES; k++) begin
        if (h4_r.hit[k] && h4_r.position[k] == {beat_r, 2'(slot)}) begin
          emit_hits.hit_valid[slot] = 1'b1;
          emit_hits.hit_tile[slot]  = emit_hits.hit_tile[slot] | h4_r.tile[k];
        end
      end
    end
  end

  bkn_fifo #(
      .WIDTH($bits(bin_hits_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(emit_valid),
      .o_push_ready(out_push_ready),
      .i_push_data (emit_hits),
      .o_pop_valid (o_bin_hits_valid),
      .i_pop_ready (i_bin_hits_ready),
      .o_pop_data  (o_bin_hits),
      .o_count     (out_count)
  );

  // Advance the walker and hit stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
      h1_valid_r  <= 1'b0;
      h2_valid_r  <= 1'b0;
      h3_valid_r  <= 1'b0;
      h4_valid_r  <= 1'b0;
      beat_r      <= '0;
      emitted_r   <= 1'b0;
    end else begin
      if (advance) walk_busy_r <= !last_block;
      if (h1_take) h1_valid_r <= advance;
      if (h2_take) h2_valid_r <= h1_valid_r;
      if (h3_take) h3_valid_r <= h2_valid_r;
      if (h4_take) h4_valid_r <= h3_valid_r;
      if (emit_fire) begin
        beat_r <= final_beat ? '0 : beat_r + 1'b1;
        if (h4_walked) emitted_r <= !(h4_r.last_block && final_beat);
      end
    end
  end

`ifdef BKN_ASSERT
  // Check the output handshake
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bin_hits_valid && !i_bin_hits_ready |=> o_bin_hits_valid && $stable(
      o_bin_hits
  ));

  // Check the credits
  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(credit_r) == 32'(setup1_valid_r) + 32'(setup2_valid_r) + 32'(setup3_valid_r) +
      32'(setup4_valid_r) + 32'(setup5_valid_r) + 32'(walk_count));
  a_walk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup5_valid_r |-> walk_push_ready);

  // Check the input triangles
  a_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_tri_valid |-> i_bin_valid);
  a_in_box :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bin_tri_valid && i_bin_tri.kind == BIN_TRIANGLE |->
      i_bin_tri.tile_x0 <= i_bin_tri.tile_x1 && i_bin_tri.tile_y0 <= i_bin_tri.tile_y1);

  // Check the hit slots
  a_hits_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bin_hits_valid |-> o_bin_hits.hit_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_hits_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bin_hits_valid && (o_bin_hits.kind != BIN_TRIANGLE || o_bin_hits.large_prim) |->
      o_bin_hits.hit_valid == '0 && o_bin_hits.first && o_bin_hits.last);
  a_beat_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h4_valid_r |-> 3'(beat_r) < beats || beats == '0);
`endif

endmodule
