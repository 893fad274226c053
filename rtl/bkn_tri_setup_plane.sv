// Triangle setup depth plane

module bkn_tri_setup_plane
  import bkn_pkg::*;
#(
    parameter int unsigned LATENCY = 20
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_triangle,
    input  vertex_t                     i_v0,
    input  vertex_t                     i_v1,
    input  vertex_t                     i_v2,
    input  logic signed [COORD_WIDTH:0] i_tile_x0,
    input  logic signed [COORD_WIDTH:0] i_tile_y0,
    input  logic                        i_d24,
    output logic                        o_valid,
    output fp32_t                       o_c,
    output fp32_t                       o_a,
    output fp32_t                       o_b
);

  // Latencies of the shared arithmetic
  localparam int unsigned ADD_LATENCY = 2;
  localparam int unsigned MUL_LATENCY = 2;
  localparam int unsigned SUM_LATENCY = 3;
  localparam int unsigned RECIP_LATENCY = 8;

  // Clock in which each result is valid, counted from the accepting clock
  localparam int unsigned DIFF_STAGE = ADD_LATENCY;
  localparam int unsigned CROSS_STAGE = 4;
  localparam int unsigned NORMAL_STAGE = DIFF_STAGE + SUM_LATENCY;
  localparam int unsigned AREA_STAGE = CROSS_STAGE + 1;
  localparam int unsigned RECIP_STAGE = AREA_STAGE + RECIP_LATENCY;
  localparam int unsigned GRADIENT_STAGE = (NORMAL_STAGE > RECIP_STAGE) ? NORMAL_STAGE : RECIP_STAGE;
  localparam int unsigned SLOPE_STAGE = GRADIENT_STAGE + MUL_LATENCY;
  localparam int unsigned SCALE_STAGE = SLOPE_STAGE + MUL_LATENCY;
  localparam int unsigned PLANE_STAGE = SCALE_STAGE + SUM_LATENCY;

  localparam logic [31:0] D24_SCALE = 32'h4B7F_FFFF;
  localparam int unsigned DELTA_WIDTH = COORD_WIDTH + 1;
  localparam int unsigned AREA_WIDTH = 2 * DELTA_WIDTH + 2;
  localparam int unsigned OFFSET_WIDTH = 26;
  localparam int unsigned CARRY_WIDTH = 32 + 2 * OFFSET_WIDTH + 1;

  typedef logic signed [DELTA_WIDTH-1:0] delta_t;
  typedef logic signed [AREA_WIDTH-1:0] area_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;

  if (LATENCY != PLANE_STAGE) begin : g_latency_check
    $error("bkn_tri_setup_plane: LATENCY must be %0d", PLANE_STAGE);
  end

  // Count the clocks since acceptance
  logic [PLANE_STAGE:1] valid_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_chain_r <= '0;
    end else begin
      valid_chain_r <= {valid_chain_r[PLANE_STAGE-1:1], i_valid};
    end
  end

  // Register the vertex differences and the tile corner offsets
  delta_t  dx10_r;
  delta_t  dy10_r;
  delta_t  dx20_r;
  delta_t  dy20_r;
  delta_t  dy01_r;
  delta_t  dx02_r;
  offset_t plane_dx_r;
  offset_t plane_dy_r;
  fp32_t   z0_r;
  logic    d24_r;
  logic    triangle_r;

  always_ff @(posedge i_clk) begin
    dx10_r <= delta_t'(i_v1.x) - delta_t'(i_v0.x);
    dy10_r <= delta_t'(i_v1.y) - delta_t'(i_v0.y);
    dx20_r <= delta_t'(i_v2.x) - delta_t'(i_v0.x);
    dy20_r <= delta_t'(i_v2.y) - delta_t'(i_v0.y);
    dy01_r <= delta_t'(i_v0.y) - delta_t'(i_v1.y);
    dx02_r <= delta_t'(i_v0.x) - delta_t'(i_v2.x);
    plane_dx_r <= offset_t'(i_tile_x0) - offset_t'(i_v0.x);
    plane_dy_r <= offset_t'(i_tile_y0) - offset_t'(i_v0.y);
    z0_r <= i_triangle ? i_v0.z : '0;
    d24_r <= i_d24;
    triangle_r <= i_triangle;
  end

  // Subtract the vertex depths. Tile tokens get depths of 0 and an area of
  // 1, because the shared arithmetic takes finite, in-range operands only.
  logic  diff_valid;
  logic  diff_twin_valid;
  fp32_t d1;
  fp32_t d2;

  bkn_f32_add u_d1 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_a     (i_triangle ? i_v1.z : '0),
      .i_b     (i_triangle ? i_v0.z : '0),
      .i_sub   (1'b1),
      .o_valid (diff_valid),
      .o_result(d1)
  );

  bkn_f32_add u_d2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_a     (i_triangle ? i_v2.z : '0),
      .i_b     (i_triangle ? i_v0.z : '0),
      .i_sub   (1'b1),
      .o_valid (diff_twin_valid),
      .o_result(d2)
  );

  // Form nx = d1*(Y2-Y0) - d2*(Y1-Y0) and ny = d2*(X1-X0) - d1*(X2-X0)
  delta_t dx10_diff_r;
  delta_t dy20_diff_r;
  delta_t dy01_diff_r;
  delta_t dx02_diff_r;
  logic   normal_valid;
  logic   normal_twin_valid;
  fp32_t  normal_x;
  fp32_t  normal_y;

  always_ff @(posedge i_clk) begin
    dx10_diff_r <= dx10_r;
    dy20_diff_r <= dy20_r;
    dy01_diff_r <= dy01_r;
    dx02_diff_r <= dx02_r;
  end

  bkn_depth_sum #(
      .OFFSET_WIDTH(OFFSET_WIDTH)
  ) u_normal_x (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (diff_valid),
      .i_c       ('0),
      .i_a       (d1),
      .i_b       (d2),
      .i_dx      (offset_t'(dy20_diff_r)),
      .i_dy      (offset_t'(dy01_diff_r)),
      .i_int_mode(1'b0),
      .o_valid   (normal_valid),
      .o_result  (normal_x)
  );

  bkn_depth_sum #(
      .OFFSET_WIDTH(OFFSET_WIDTH)
  ) u_normal_y (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (diff_valid),
      .i_c       ('0),
      .i_a       (d2),
      .i_b       (d1),
      .i_dx      (offset_t'(dx10_diff_r)),
      .i_dy      (offset_t'(dx02_diff_r)),
      .i_int_mode(1'b0),
      .o_valid   (normal_twin_valid),
      .o_result  (normal_y)
  );

  // Form the double area
  area_t area;
  logic  triangle_cross;

  bkn_tri_setup_cross #(
      .WIDTH(DELTA_WIDTH)
  ) u_area (
      .i_clk   (i_clk),
      .i_a     (dx10_r),
      .i_b     (dy20_r),
      .i_c     (dx20_r),
      .i_d     (dy10_r),
      .o_result(area)
  );

  bkn_tri_setup_delay #(
      .WIDTH (1),
      .STAGES(CROSS_STAGE - 1)
  ) u_triangle_delay (
      .i_clk (i_clk),
      .i_data(triangle_r),
      .o_data(triangle_cross)
  );

  // Take the reciprocal of the double area
  fp32_t area_float;
  fp32_t area_float_r;
  logic  recip_valid;
  fp32_t recip;

  bkn_i64_to_f32 u_area_float (
      .i_value (51'(triangle_cross ? area : area_t'(1))),
      .o_result(area_float)
  );

  always_ff @(posedge i_clk) begin
    area_float_r <= area_float;
  end

  bkn_f32_recip u_recip (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_chain_r[AREA_STAGE]),
      .i_x     (area_float_r),
      .o_valid (recip_valid),
      .o_result(recip)
  );

  // Align the normal with the reciprocal
  logic  [63:0] normal_aligned;
  fp32_t        recip_aligned;

  bkn_tri_setup_delay #(
      .WIDTH (64),
      .STAGES(GRADIENT_STAGE - NORMAL_STAGE)
  ) u_normal_delay (
      .i_clk (i_clk),
      .i_data({normal_x, normal_y}),
      .o_data(normal_aligned)
  );

  bkn_tri_setup_delay #(
      .WIDTH (32),
      .STAGES(GRADIENT_STAGE - RECIP_STAGE)
  ) u_recip_delay (
      .i_clk (i_clk),
      .i_data(recip),
      .o_data(recip_aligned)
  );

  // Multiply out a = nx * r and b = ny * r
  logic  slope_valid;
  logic  slope_twin_valid;
  fp32_t slope_a;
  fp32_t slope_b;

  bkn_f32_mul u_slope_a (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_chain_r[GRADIENT_STAGE]),
      .i_a     (normal_aligned[63:32]),
      .i_b     (recip_aligned),
      .o_valid (slope_valid),
      .o_result(slope_a)
  );

  bkn_f32_mul u_slope_b (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_chain_r[GRADIENT_STAGE]),
      .i_a     (normal_aligned[31:0]),
      .i_b     (recip_aligned),
      .o_valid (slope_twin_valid),
      .o_result(slope_b)
  );

  // Carry z0, the tile corner offsets and the format to the scaling stage
  logic  [CARRY_WIDTH-1:0] carry_slope;
  fp32_t                   z0_slope;

  bkn_tri_setup_delay #(
      .WIDTH (CARRY_WIDTH),
      .STAGES(SLOPE_STAGE - 1)
  ) u_carry_delay (
      .i_clk (i_clk),
      .i_data({z0_r, plane_dx_r, plane_dy_r, d24_r}),
      .o_data(carry_slope)
  );

  assign z0_slope = carry_slope[CARRY_WIDTH-1-:32];

  // Scale to D24 units
  logic        scale_valid;
  logic  [1:0] scale_twin_valid;
  fp32_t       scaled_z0;
  fp32_t       scaled_a;
  fp32_t       scaled_b;

  bkn_f32_mul u_scale_z0 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (slope_valid),
      .i_a     (z0_slope),
      .i_b     (D24_SCALE),
      .o_valid (scale_valid),
      .o_result(scaled_z0)
  );

  bkn_f32_mul u_scale_a (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (slope_valid),
      .i_a     (slope_a),
      .i_b     (D24_SCALE),
      .o_valid (scale_twin_valid[0]),
      .o_result(scaled_a)
  );

  bkn_f32_mul u_scale_b (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (slope_valid),
      .i_a     (slope_b),
      .i_b     (D24_SCALE),
      .o_valid (scale_twin_valid[1]),
      .o_result(scaled_b)
  );

  logic    [CARRY_WIDTH+63:0] carry_scale;
  fp32_t                      z0_scale;
  fp32_t                      slope_a_scale;
  fp32_t                      slope_b_scale;
  offset_t                    plane_dx_scale;
  offset_t                    plane_dy_scale;
  logic                       d24_scale;

  bkn_tri_setup_delay #(
      .WIDTH (CARRY_WIDTH + 64),
      .STAGES(MUL_LATENCY)
  ) u_scale_delay (
      .i_clk (i_clk),
      .i_data({carry_slope, slope_a, slope_b}),
      .o_data(carry_scale)
  );

  assign {z0_scale, plane_dx_scale, plane_dy_scale, d24_scale, slope_a_scale, slope_b_scale} =
      carry_scale;

  // Sum the plane value at the tile corner
  fp32_t plane_a;
  fp32_t plane_b;

  assign plane_a = d24_scale ? scaled_a : slope_a_scale;
  assign plane_b = d24_scale ? scaled_b : slope_b_scale;

  bkn_depth_sum #(
      .OFFSET_WIDTH(OFFSET_WIDTH)
  ) u_plane_c (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (scale_valid),
      .i_c       (d24_scale ? scaled_z0 : z0_scale),
      .i_a       (plane_a),
      .i_b       (plane_b),
      .i_dx      (plane_dx_scale),
      .i_dy      (plane_dy_scale),
      .i_int_mode(1'b0),
      .o_valid   (o_valid),
      .o_result  (o_c)
  );

  bkn_tri_setup_delay #(
      .WIDTH (64),
      .STAGES(SUM_LATENCY)
  ) u_gradient_delay (
      .i_clk (i_clk),
      .i_data({plane_a, plane_b}),
      .o_data({o_a, o_b})
  );

`ifdef BKN_ASSERT
  // Fixed latencies line up
  a_diff_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      diff_valid == valid_chain_r[DIFF_STAGE] && diff_twin_valid == diff_valid);
  a_normal_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      normal_valid == valid_chain_r[NORMAL_STAGE] && normal_twin_valid == normal_valid);
  a_recip_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recip_valid == valid_chain_r[RECIP_STAGE]);
  a_slope_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slope_valid == valid_chain_r[SLOPE_STAGE] && slope_twin_valid == slope_valid);
  a_scale_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_valid == valid_chain_r[SCALE_STAGE] && scale_twin_valid == {2{scale_valid}});
  a_plane_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_chain_r[PLANE_STAGE]);

  // Records hold vertices of positive double area
  a_area_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_chain_r[CROSS_STAGE] && triangle_cross |-> area > 0);
`endif

endmodule
