// Triangle setup

module bkn_tri_setup
  import bkn_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_pair_valid,
    output logic                           o_pair_ready,
    input  pair_t                          i_pair,
    output logic                           o_setup_valid,
    input  logic                           i_setup_ready,
    output setup_t                         o_setup,
    input  logic         [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t        [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                           i_state_write_valid,
    input  state_write_t                   i_state_write
);

  // Latency of the depth plane, which every pair takes
  localparam int unsigned PLANE_LATENCY = 20;

  // Output buffer holds every pair in flight, so the pipeline never stalls
  localparam int unsigned BUFFER_DEPTH = PLANE_LATENCY + 4;
  localparam int unsigned COUNT_WIDTH = $clog2(BUFFER_DEPTH + 1);

  localparam int unsigned DELTA_WIDTH = COORD_WIDTH + 1;
  localparam int unsigned ORIGIN_WIDTH = 2 * DELTA_WIDTH + 2;

  typedef logic signed [DELTA_WIDTH-1:0] delta_t;
  typedef logic signed [ORIGIN_WIDTH-1:0] origin_t;
  typedef logic signed [PIXEL_COORD_WIDTH+4:0] pixel_t;

  typedef struct packed {
    pair_kind_e kind;
    tile_job_t  job;
    prim_id_t   prim_id;
    state_id_t  state_id;
    logic       front;
    logic       late;
    coord_t     x0;
    coord_t     y0;
    coord_t     x1;
    coord_t     y1;
    coord_t     x2;
    coord_t     y2;
  } side_t;

  typedef struct packed {
    side_t       side;
    edge_t [2:0] edges;
    logic [5:0]  box_x0;
    logic [5:0]  box_y0;
    logic [5:0]  box_x1;
    logic [5:0]  box_y1;
  } geometry_t;

  typedef struct packed {
    fp32_t c;
    fp32_t a;
    fp32_t b;
  } plane_t;

  // Count pairs from acceptance to delivery
  logic [COUNT_WIDTH-1:0] outstanding_r;
  logic                   accept;
  logic                   deliver;

  assign o_pair_ready = i_rst_n && (outstanding_r < COUNT_WIDTH'(BUFFER_DEPTH));
  assign accept = i_pair_valid && o_pair_ready;
  assign deliver = o_setup_valid && i_setup_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if (accept != deliver) begin
      outstanding_r <= accept ? outstanding_r + 1'b1 : outstanding_r - 1'b1;
    end
  end

  // Register the accepted pair. The plane arithmetic starts with a floating-point add, which
  // does not fit in the half period that a pair input has left.
  logic  take_r;
  pair_t pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) take_r <= 1'b0;
    else take_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    if (accept) pair_r <= i_pair;
  end

  // Keep the late flag of every rendering state
  logic [PASS_COPIES-1:0][STATES-1:0] late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else if (i_state_write_valid && !i_state_write.bin_copy) begin
      late_r[i_state_write.copy][i_state_write.index] <=
          i_state_write.state.writes_depth || i_state_write.state.may_discard;
    end
  end

  // Select the pass copy of the incoming pair
  pass_t           pass;
  logic            is_triangle;
  state_id_t       state_index;
  logic      [2:0] tile_width_log2;
  logic      [2:0] tile_height_log2;
  delta_t          tile_origin_x;
  delta_t          tile_origin_y;

  assign pass = i_rnd_pass[pair_r.job.copy];
  assign is_triangle = (pair_r.kind == PAIR_TRIANGLE);
  assign state_index = (7'(pair_r.record.state_id) < pass.desc.state_count)
      ? pair_r.record.state_id : '0;
  assign tile_width_log2 = pass.derived.tile_width_log2;
  assign tile_height_log2 = pass.derived.tile_height_log2;
  assign tile_origin_x = delta_t'({pair_r.job.tile_x, 8'd0}) <<< tile_width_log2;
  assign tile_origin_y = delta_t'({pair_r.job.tile_y, 8'd0}) <<< tile_height_log2;

  // Register the pair with its differences and bounds
  logic         valid_s1_r;
  side_t        side_s1_r;
  delta_t [2:0] edge_dx_s1_r;
  delta_t [2:0] edge_dy_s1_r;
  delta_t [2:0] corner_dx_s1_r;
  delta_t [2:0] corner_dy_s1_r;
  delta_t       tile_origin_x_s1_r;
  delta_t       tile_origin_y_s1_r;
  coord_t       min_x_s1_r;
  coord_t       max_x_s1_r;
  coord_t       min_y_s1_r;
  coord_t       max_y_s1_r;
  logic   [2:0] tile_width_log2_s1_r;
  logic   [2:0] tile_height_log2_s1_r;
  pixel_t       clip_x0_s1_r;
  pixel_t       clip_x1_s1_r;
  pixel_t       clip_y0_s1_r;
  pixel_t       clip_y1_s1_r;

  coord_t       vertex_x              [3];
  coord_t       vertex_y              [3];

  assign vertex_x[0] = pair_r.record.v0.x;
  assign vertex_y[0] = pair_r.record.v0.y;
  assign vertex_x[1] = pair_r.record.v1.x;
  assign vertex_y[1] = pair_r.record.v1.y;
  assign vertex_x[2] = pair_r.record.v2.x;
  assign vertex_y[2] = pair_r.record.v2.y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
    end else begin
      valid_s1_r <= take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    side_s1_r.kind <= pair_r.kind;
    side_s1_r.job <= pair_r.job;
    side_s1_r.prim_id <= pair_r.prim_id;
    side_s1_r.state_id <= pair_r.record.state_id;
    side_s1_r.front <= pair_r.record.front;
    side_s1_r.late <= late_r[pair_r.job.copy][state_index];
    side_s1_r.x0 <= vertex_x[0];
    side_s1_r.y0 <= vertex_y[0];
    side_s1_r.x1 <= vertex_x[1];
    side_s1_r.y1 <= vertex_y[1];
    side_s1_r.x2 <= vertex_x[2];
    side_s1_r.y2 <= vertex_y[2];

    // Edge k runs from vertex k to vertex k+1, sampled at the first pixel centre
    for (int k = 0; k < 3; k++) begin
      edge_dx_s1_r[k]   <= delta_t'(vertex_x[(k+1)%3]) - delta_t'(vertex_x[k]);
      edge_dy_s1_r[k]   <= delta_t'(vertex_y[(k+1)%3]) - delta_t'(vertex_y[k]);
      corner_dx_s1_r[k] <= (tile_origin_x | delta_t'(128)) - delta_t'(vertex_x[k]);
      corner_dy_s1_r[k] <= (tile_origin_y | delta_t'(128)) - delta_t'(vertex_y[k]);
    end
    tile_origin_x_s1_r <= tile_origin_x;
    tile_origin_y_s1_r <= tile_origin_y;

    // Bound the vertices
    min_x_s1_r <= (vertex_x[0] < vertex_x[1])
        ? ((vertex_x[0] < vertex_x[2]) ? vertex_x[0] : vertex_x[2])
        : ((vertex_x[1] < vertex_x[2]) ? vertex_x[1] : vertex_x[2]);
    max_x_s1_r <= (vertex_x[0] > vertex_x[1])
        ? ((vertex_x[0] > vertex_x[2]) ? vertex_x[0] : vertex_x[2])
        : ((vertex_x[1] > vertex_x[2]) ? vertex_x[1] : vertex_x[2]);
    min_y_s1_r <= (vertex_y[0] < vertex_y[1])
        ? ((vertex_y[0] < vertex_y[2]) ? vertex_y[0] : vertex_y[2])
        : ((vertex_y[1] < vertex_y[2]) ? vertex_y[1] : vertex_y[2]);
    max_y_s1_r <= (vertex_y[0] > vertex_y[1])
        ? ((vertex_y[0] > vertex_y[2]) ? vertex_y[0] : vertex_y[2])
        : ((vertex_y[1] > vertex_y[2]) ? vertex_y[1] : vertex_y[2]);

    // Intersect render area and scissor, inclusive
    tile_width_log2_s1_r <= tile_width_log2;
    tile_height_log2_s1_r <= tile_height_log2;
    clip_x0_s1_r <= pixel_t'(pass.desc.scissor_x0);
    clip_y0_s1_r <= pixel_t'(pass.desc.scissor_y0);
    clip_x1_s1_r <= ((pass.desc.scissor_x1 < pass.desc.width)
        ? pixel_t'(pass.desc.scissor_x1) : pixel_t'(pass.desc.width)) - pixel_t'(1);
    clip_y1_s1_r <= ((pass.desc.scissor_y1 < pass.desc.height)
        ? pixel_t'(pass.desc.scissor_y1) : pixel_t'(pass.desc.height)) - pixel_t'(1);

  end

  // Form the edge values at the first pixel centre
  origin_t [2:0] origin_s4;

  for (genvar k = 0; k < 3; k++) begin : g_edge
    bkn_tri_setup_cross #(
        .WIDTH(DELTA_WIDTH)
    ) u_origin (
        .i_clk   (i_clk),
        .i_a     (edge_dx_s1_r[k]),
        .i_b     (corner_dy_s1_r[k]),
        .i_c     (edge_dy_s1_r[k]),
        .i_d     (corner_dx_s1_r[k]),
        .o_result(origin_s4[k])
    );
  end

  // Clip the pixel box to the tile and the clip rectangle. The tile lies
  // inside its strip, so strip binning needs no clip of its own.
  logic         valid_s2_r;
  logic         valid_s3_r;
  logic         valid_s4_r;
  side_t        side_s2_r;
  side_t        side_s3_r;
  side_t        side_s4_r;
  delta_t [2:0] edge_dx_s2_r;
  delta_t [2:0] edge_dy_s2_r;
  delta_t [2:0] edge_dx_s3_r;
  delta_t [2:0] edge_dy_s3_r;
  delta_t [2:0] edge_dx_s4_r;
  delta_t [2:0] edge_dy_s4_r;
  pixel_t       low_x_s2_r;
  pixel_t       high_x_s2_r;
  pixel_t       low_y_s2_r;
  pixel_t       high_y_s2_r;
  pixel_t       tile_x0_s2_r;
  pixel_t       tile_y0_s2_r;
  logic   [5:0] box_x0_s3_r;
  logic   [5:0] box_x1_s3_r;
  logic   [5:0] box_y0_s3_r;
  logic   [5:0] box_y1_s3_r;
  logic   [5:0] box_x0_s4_r;
  logic   [5:0] box_x1_s4_r;
  logic   [5:0] box_y0_s4_r;
  logic   [5:0] box_y1_s4_r;

  pixel_t       pixel_x0;
  pixel_t       pixel_x1;
  pixel_t       pixel_y0;
  pixel_t       pixel_y1;
  pixel_t       tile_x0;
  pixel_t       tile_x1;
  pixel_t       tile_y0;
  pixel_t       tile_y1;
  pixel_t       low_x;
  pixel_t       high_x;
  pixel_t       low_y;
  pixel_t       high_y;

  assign pixel_x0 = pixel_t'(min_x_s1_r >>> COORD_FRAC_BITS);
  assign pixel_x1 = pixel_t'(max_x_s1_r >>> COORD_FRAC_BITS);
  assign pixel_y0 = pixel_t'(min_y_s1_r >>> COORD_FRAC_BITS);
  assign pixel_y1 = pixel_t'(max_y_s1_r >>> COORD_FRAC_BITS);
  assign tile_x0  = pixel_t'(tile_origin_x_s1_r >>> COORD_FRAC_BITS);
  assign tile_y0  = pixel_t'(tile_origin_y_s1_r >>> COORD_FRAC_BITS);
  assign tile_x1  = tile_x0 + (pixel_t'(1) <<< tile_width_log2_s1_r) - pixel_t'(1);
  assign tile_y1  = tile_y0 + (pixel_t'(1) <<< tile_height_log2_s1_r) - pixel_t'(1);

  always_comb begin
    low_x = (pixel_x0 > tile_x0) ? pixel_x0 : tile_x0;
    if (clip_x0_s1_r > low_x) low_x = clip_x0_s1_r;
    high_x = (pixel_x1 < tile_x1) ? pixel_x1 : tile_x1;
    if (clip_x1_s1_r < high_x) high_x = clip_x1_s1_r;
    low_y = (pixel_y0 > tile_y0) ? pixel_y0 : tile_y0;
    if (clip_y0_s1_r > low_y) low_y = clip_y0_s1_r;
    high_y = (pixel_y1 < tile_y1) ? pixel_y1 : tile_y1;
    if (clip_y1_s1_r < high_y) high_y = clip_y1_s1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
    end else begin
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    side_s2_r <= side_s1_r;
    side_s3_r <= side_s2_r;
    side_s4_r <= side_s3_r;
    edge_dx_s2_r <= edge_dx_s1_r;
    edge_dy_s2_r <= edge_dy_s1_r;
    edge_dx_s3_r <= edge_dx_s2_r;
    edge_dy_s3_r <= edge_dy_s2_r;
    edge_dx_s4_r <= edge_dx_s3_r;
    edge_dy_s4_r <= edge_dy_s3_r;
    low_x_s2_r <= low_x;
    high_x_s2_r <= high_x;
    low_y_s2_r <= low_y;
    high_y_s2_r <= high_y;
    tile_x0_s2_r <= tile_x0;
    tile_y0_s2_r <= tile_y0;

    // An empty box reads as a first column past the last one
    if (low_x_s2_r > high_x_s2_r || low_y_s2_r > high_y_s2_r) begin
      box_x0_s3_r <= 6'd1;
      box_x1_s3_r <= 6'd0;
      box_y0_s3_r <= 6'd1;
      box_y1_s3_r <= 6'd0;
    end else begin
      box_x0_s3_r <= 6'(low_x_s2_r - tile_x0_s2_r);
      box_x1_s3_r <= 6'(high_x_s2_r - tile_x0_s2_r);
      box_y0_s3_r <= 6'(low_y_s2_r - tile_y0_s2_r);
      box_y1_s3_r <= 6'(high_y_s2_r - tile_y0_s2_r);
    end
    box_x0_s4_r <= box_x0_s3_r;
    box_x1_s4_r <= box_x1_s3_r;
    box_y0_s4_r <= box_y0_s3_r;
    box_y1_s4_r <= box_y1_s3_r;
  end

  // Queue the geometry until the depth plane follows
  logic      [COUNT_WIDTH-1:0] geometry_count;
  logic      [COUNT_WIDTH-1:0] plane_count;
  geometry_t                   geometry_push;
  geometry_t                   geometry_head;
  logic                        geometry_push_ready;
  logic                        geometry_valid;

  always_comb begin
    geometry_push.side = side_s4_r;
    for (int k = 0; k < 3; k++) begin
      geometry_push.edges[k].origin = 52'(origin_s4[k]);
      geometry_push.edges[k].step_x = -edge_dy_s4_r[k];
      geometry_push.edges[k].step_y = edge_dx_s4_r[k];
      geometry_push.edges[k].top_left = (edge_dy_s4_r[k] < 0)
          || (edge_dy_s4_r[k] == 0 && edge_dx_s4_r[k] > 0);
    end
    geometry_push.box_x0 = box_x0_s4_r;
    geometry_push.box_y0 = box_y0_s4_r;
    geometry_push.box_x1 = box_x1_s4_r;
    geometry_push.box_y1 = box_y1_s4_r;
  end

  bkn_fifo #(
      .WIDTH($bits(geometry_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_geometry (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(valid_s4_r),
      .o_push_ready(geometry_push_ready),
      .i_push_data (geometry_push),
      .o_pop_valid (geometry_valid),
      .i_pop_ready (deliver),
      .o_pop_data  (geometry_head),
      .o_count     (geometry_count)
  );

  // Compute the depth plane
  logic   plane_valid;
  plane_t plane_push;
  plane_t plane_head;
  logic   plane_push_ready;
  logic   plane_head_valid;

  bkn_tri_setup_plane #(
      .LATENCY(PLANE_LATENCY)
  ) u_plane_math (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (take_r),
      .i_triangle(is_triangle),
      .i_v0      (pair_r.record.v0),
      .i_v1      (pair_r.record.v1),
      .i_v2      (pair_r.record.v2),
      .i_tile_x0 (tile_origin_x),
      .i_tile_y0 (tile_origin_y),
      .i_d24     (pass.desc.depth_format == DEPTH_D24S8),
      .o_valid   (plane_valid),
      .o_c       (plane_push.c),
      .o_a       (plane_push.a),
      .o_b       (plane_push.b)
  );

  bkn_fifo #(
      .WIDTH($bits(plane_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_plane (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(plane_valid),
      .o_push_ready(plane_push_ready),
      .i_push_data (plane_push),
      .o_pop_valid (plane_head_valid),
      .i_pop_ready (deliver),
      .o_pop_data  (plane_head),
      .o_count     (plane_count)
  );

  // Join geometry and plane
  assign o_setup_valid = geometry_valid && plane_head_valid;

  always_comb begin
    o_setup = '0;
    o_setup.kind = geometry_head.side.kind;
    o_setup.job = geometry_head.side.job;
    o_setup.edges = geometry_head.edges;
    o_setup.box_x0 = geometry_head.box_x0;
    o_setup.box_y0 = geometry_head.box_y0;
    o_setup.box_x1 = geometry_head.box_x1;
    o_setup.box_y1 = geometry_head.box_y1;
    o_setup.late = geometry_head.side.late;
    o_setup.planes.prim_id = geometry_head.side.prim_id;
    o_setup.planes.state_id = geometry_head.side.state_id;
    o_setup.planes.front = geometry_head.side.front;
    o_setup.planes.copy = geometry_head.side.job.copy;
    o_setup.planes.x0 = geometry_head.side.x0;
    o_setup.planes.y0 = geometry_head.side.y0;
    o_setup.planes.x1 = geometry_head.side.x1;
    o_setup.planes.y1 = geometry_head.side.y1;
    o_setup.planes.x2 = geometry_head.side.x2;
    o_setup.planes.y2 = geometry_head.side.y2;
    o_setup.planes.depth_c = plane_head.c;
    o_setup.planes.depth_a = plane_head.a;
    o_setup.planes.depth_b = plane_head.b;
    o_setup.planes.tile_x = geometry_head.side.job.tile_x;
    o_setup.planes.tile_y = geometry_head.side.job.tile_y;
  end

`ifdef BKN_ASSERT
  // Handshake rules
  a_setup_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_setup_valid && !i_setup_ready |=> o_setup_valid && $stable(
      o_setup
  ));

  // The buffers never overflow, and every plane follows its geometry
  a_geometry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_s4_r |-> geometry_push_ready);
  a_plane_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plane_valid |-> plane_push_ready);
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= COUNT_WIDTH'(BUFFER_DEPTH));
  a_plane_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plane_count <= geometry_count && (!plane_head_valid || geometry_valid));

  // Work names a live pass copy
  a_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_rnd_valid[i_pair.job.copy]);
`endif

endmodule
