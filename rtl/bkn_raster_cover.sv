// Rasterizer sample coverage

module bkn_raster_cover
  import bkn_pkg::*;
  import bkn_raster_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_window_valid,
    input  window_t                 i_window,
    output logic                    o_valid,
    output logic        [LANES-1:0] o_lane_push,
    output lane_entry_t [LANES-1:0] o_lane_entry,
    output logic                    o_token_push,
    output prim_token_t             o_token
);

  // Test every sample point of the window against the three edges
  logic [WINDOW_COLUMNS-1:0][ROW_TERMS-1:0] covered;

  always_comb begin
    for (int i = 0; i < WINDOW_COLUMNS; i++) begin
      for (int rs = 0; rs < ROW_TERMS; rs++) begin
        logic hit;
        hit = i_window.column_mask[i] &&
            i_window.row_mask[term_row(i_window.info.samples, 4'(rs))] && (i_window.reject == '0);
        for (int k = 0; k < EDGES; k++) begin
          narrow_t value;
          value = i_window.row_value[k][rs] +
              (step_multiple(i_window.column_multiple[k], 4'(i)) <<< 8);
          hit = hit && (i_window.accept[k] || value >= 0);
        end
        covered[i][rs] = hit;
      end
    end
  end

  // Register the coverage
  logic                                           valid_r;
  pair_info_t                                     info_r;
  logic                                           first_r;
  logic       [               3:0]                quad_x_r;
  logic       [               3:0]                quad_y_r;
  logic       [WINDOW_COLUMNS-1:0][ROW_TERMS-1:0] covered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_window_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_valid) begin
      info_r <= i_window.info;
      first_r <= i_window.first;
      quad_x_r <= i_window.window_x[4:1];
      quad_y_r <= i_window.window_y[4:1];
      covered_r <= covered;
    end
  end

  // Deal the quads out to the lanes by position class. Lane bit
  // n * 4 * samples + pixel * samples + sample belongs to slot n.
  logic [LANES-1:0][LANE_BITS-1:0] lane_coverage;
  logic [LANES-1:0]                column_odd;
  logic [LANES-1:0]                row_odd;
  logic [LANES-1:0]                lane_nonempty;
  logic [      3:0]                quad_x;
  logic [      3:0]                quad_y;

  assign quad_x = quad_x_r;
  assign quad_y = quad_y_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      column_odd[lane] = lane[0] ^ quad_x[0];
      row_odd[lane] = lane[1] ^ quad_y[0];
      lane_coverage[lane] = '0;
      for (int n = 0; n < LANE_SLOTS; n++) begin
        for (int p = 0; p < 4; p++) begin
          int column;
          int row;
          column = 2 * (int'(column_odd[lane]) + 2 * (n % 4)) + (p % 2);
          row = 2 * (int'(row_odd[lane]) + 2 * (n / 4)) + (p / 2);
          case (info_r.samples)
            SAMPLES_2: begin
              for (int s = 0; s < 2; s++) begin
                if (n < 8 && row < 8) begin
                  lane_coverage[lane][8*n+2*p+s] = covered_r[column][2*row+s];
                end
              end
            end
            SAMPLES_4: begin
              for (int s = 0; s < 4; s++) begin
                if (n < 4 && row < 4) begin
                  lane_coverage[lane][16*n+4*p+s] = covered_r[column][4*row+s];
                end
              end
            end
            default: begin
              if (row < 16) lane_coverage[lane][4*n+p] = covered_r[column][row];
            end
          endcase
        end
      end
      lane_nonempty[lane] = (lane_coverage[lane] != '0);
    end
  end

  // Number the pairs that produce quads
  logic       triangle;
  logic       any_quad;
  logic       need_token;
  logic       tokened_r;
  logic [7:0] sequence_r;
  logic [7:0] pair_sequence_r;
  logic [7:0] stamp;

  assign triangle = (info_r.kind == PAIR_TRIANGLE);
  assign any_quad = triangle && (lane_nonempty != '0);
  assign need_token = any_quad && (first_r || !tokened_r);
  assign stamp = need_token ? sequence_r : pair_sequence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokened_r <= 1'b0;
      sequence_r <= '0;
      pair_sequence_r <= '0;
    end else if (valid_r && triangle) begin
      tokened_r <= first_r ? any_quad : (tokened_r || any_quad);
      if (need_token) begin
        sequence_r <= sequence_r + 8'd1;
        pair_sequence_r <= sequence_r;
      end
    end
  end

  // Mark idle lanes. A lane whose last item is stamped MARKER_SPAN below a new
  // token, and that gets no quad with it, receives a marker stamped with that
  // token, so dispatch can close the older tokens on the lane.
  logic [LANES-1:0]      item_push;
  logic [LANES-1:0]      marker_push;
  logic [LANES-1:0][7:0] lane_sequence_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      item_push[lane] = valid_r && (!triangle || lane_nonempty[lane]);
      marker_push[lane] = valid_r && need_token && !item_push[lane]
          && (8'(sequence_r - lane_sequence_r[lane]) >= 8'(MARKER_SPAN));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_sequence_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (item_push[lane] || marker_push[lane]) lane_sequence_r[lane] <= stamp;
      end
    end
  end

  // Push lane entries and the primitive token
  always_comb begin
    o_valid = valid_r;
    for (int lane = 0; lane < LANES; lane++) begin
      o_lane_push[lane] = item_push[lane] || marker_push[lane];
      o_lane_entry[lane].kind = marker_push[lane] ? PAIR_MARKER : info_r.kind;
      o_lane_entry[lane].job = info_r.job;
      o_lane_entry[lane].base_qx = 5'(quad_x) + 5'(column_odd[lane]);
      o_lane_entry[lane].base_qy = 5'(quad_y) + 5'(row_odd[lane]);
      o_lane_entry[lane].coverage = lane_coverage[lane];
      o_lane_entry[lane].samples = info_r.samples;
      o_lane_entry[lane].depth_format = info_r.depth_format;
      o_lane_entry[lane].tile_size = info_r.tile_size;
      o_lane_entry[lane].depth_c = info_r.planes.depth_c;
      o_lane_entry[lane].depth_a = info_r.planes.depth_a;
      o_lane_entry[lane].depth_b = info_r.planes.depth_b;
      o_lane_entry[lane].prim_sequence = stamp;
      o_lane_entry[lane].state_id = info_r.planes.state_id;
      o_lane_entry[lane].front = info_r.planes.front;
      o_lane_entry[lane].late = info_r.late;
    end
    o_token_push = valid_r && need_token;
    o_token.prim_sequence = sequence_r;
    o_token.planes = info_r.planes;
  end

`ifdef BKN_ASSERT
  // Primitive tokens come only from triangles
  a_token_triangle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token_push |-> triangle);

  // No lane falls more than MARKER_SPAN tokens behind
  for (genvar lane = 0; lane < LANES; lane++) begin : g_span
    a_marker_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        8'(sequence_r - lane_sequence_r[lane]) <= 8'(MARKER_SPAN));
  end
`endif

endmodule
