// Rasterizer sample coverage

module bkn_raster_cover
  import bkn_pkg::*;
  import bkn_raster_pkg::*;
#(
    parameter int unsigned HIZ_LATENCY = 2,
    localparam int unsigned HELD_WIDTH = $clog2(HIZ_LATENCY + 2)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_window_valid,
    input  window_t                 i_window,
    output logic [  HELD_WIDTH-1:0] o_held,
    output logic                    o_hiz_query_valid,
    output hiz_query_t              o_hiz_query,
    input  hiz_blocks_t             i_hiz_reject,
    output logic        [LANES-1:0] o_hiz_deal_valid,
    output hiz_deal_t   [LANES-1:0] o_hiz_deal,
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

  // Ask hierarchical Z which blocks of the tile reject each triangle window
  always_comb begin
    o_hiz_query_valid = i_window_valid && (i_window.info.kind == PAIR_TRIANGLE);
    o_hiz_query.job = i_window.info.job;
    o_hiz_query.first = i_window.first;
    o_hiz_query.covered = '0;
    for (int i = 0; i < WINDOW_COLUMNS; i++) begin
      for (int rs = 0; rs < ROW_TERMS; rs++) begin
        logic [1:0] block_x;
        logic [1:0] block_y;
        block_x = 2'((5'(i_window.window_x) + 5'(i)) >> 3);
        block_y = 2'((5'(i_window.window_y) + 5'(term_row(i_window.info.samples, 4'(rs)))) >> 3);
        if (covered[i][rs]) o_hiz_query.covered[{block_y, block_x}] = 1'b1;
      end
    end
    o_hiz_query.window_x = i_window.window_x;
    o_hiz_query.window_y = i_window.window_y;
    o_hiz_query.samples = i_window.info.samples;
    o_hiz_query.state_id = i_window.info.planes.state_id;
    o_hiz_query.front = i_window.info.planes.front;
    o_hiz_query.depth_c = i_window.info.planes.depth_c;
    o_hiz_query.depth_a = i_window.info.planes.depth_a;
    o_hiz_query.depth_b = i_window.info.planes.depth_b;
  end

  // Hold the coverage until the answer arrives
  typedef struct packed {
    pair_info_t                               info;
    logic                                     first;
    logic [4:0]                               window_x;
    logic [4:0]                               window_y;
    logic [WINDOW_COLUMNS-1:0][ROW_TERMS-1:0] covered;
  } held_t;

  logic  [HIZ_LATENCY-1:0] held_valid_r;
  held_t                   held_r       [HIZ_LATENCY];
  held_t                   held_in;

  always_comb begin
    held_in.info = i_window.info;
    held_in.first = i_window.first;
    held_in.window_x = i_window.window_x;
    held_in.window_y = i_window.window_y;
    held_in.covered = covered;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= '0;
    end else begin
      held_valid_r[0] <= i_window_valid;
      for (int s = 1; s < HIZ_LATENCY; s++) held_valid_r[s] <= held_valid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_valid) held_r[0] <= held_in;
    for (int s = 1; s < HIZ_LATENCY; s++) begin
      if (held_valid_r[s-1]) held_r[s] <= held_r[s-1];
    end
  end

  // Register the answer with its window, so that no logic lies between the reject input and the deal
  logic        answer_valid_r;
  held_t       answered_r;
  hiz_blocks_t reject_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
      reject_r <= '0;
    end else begin
      answer_valid_r <= held_valid_r[HIZ_LATENCY-1];
      reject_r <= held_valid_r[HIZ_LATENCY-1] ? i_hiz_reject : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_valid_r[HIZ_LATENCY-1]) answered_r <= held_r[HIZ_LATENCY-1];
  end

  assign o_held = HELD_WIDTH'($countones(held_valid_r)) + HELD_WIDTH'(answer_valid_r);

  // Deal the quads out to the lanes by position class. Lane bit
  // n * 4 * samples + pixel * samples + sample belongs to slot n.
  pair_info_t                                  answer_info;
  logic                                        answer_first;
  logic       [LANES-1:0][LANE_BITS-1:0]       lane_covered;
  logic       [LANES-1:0][LANE_BITS-1:0]       lane_coverage;
  logic       [LANES-1:0]                      column_odd;
  logic       [LANES-1:0]                      row_odd;
  logic       [LANES-1:0]                      lane_nonempty;
  logic       [LANES-1:0][LANE_SLOTS-1:0]      slot_kept;
  logic       [LANES-1:0][LANE_SLOTS-1:0][1:0] slot_block_x;
  logic       [LANES-1:0][LANE_SLOTS-1:0][1:0] slot_block_y;
  logic       [      3:0]                      quad_x;
  logic       [      3:0]                      quad_y;

  assign answer_info = answered_r.info;
  assign answer_first = answered_r.first;
  assign quad_x = answered_r.window_x[4:1];
  assign quad_y = answered_r.window_y[4:1];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      column_odd[lane] = lane[0] ^ quad_x[0];
      row_odd[lane] = lane[1] ^ quad_y[0];
      lane_covered[lane] = '0;
      for (int n = 0; n < LANE_SLOTS; n++) begin
        for (int p = 0; p < 4; p++) begin
          int column;
          int row;
          column = 2 * (int'(column_odd[lane]) + 2 * (n % 4)) + (p % 2);
          row = 2 * (int'(row_odd[lane]) + 2 * (n / 4)) + (p / 2);
          case (answer_info.samples)
            SAMPLES_2: begin
              for (int s = 0; s < 2; s++) begin
                if (n < 8 && row < 8) begin
                  lane_covered[lane][8*n+2*p+s] = answered_r.covered[column][2*row+s];
                end
              end
            end
            SAMPLES_4: begin
              for (int s = 0; s < 4; s++) begin
                if (n < 4 && row < 4) begin
                  lane_covered[lane][16*n+4*p+s] = answered_r.covered[column][4*row+s];
                end
              end
            end
            default: begin
              if (row < 16) lane_covered[lane][4*n+p] = answered_r.covered[column][row];
            end
          endcase
        end
      end
    end
  end

  // Drop the quads of rejected blocks. A quad lies in one block, so a slot is kept or dropped whole.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int n = 0; n < LANE_SLOTS; n++) begin
        slot_block_x[lane][n] = 2'((4'(quad_x) + 4'(column_odd[lane]) + 4'(2 * (n % 4))) >> 2);
        slot_block_y[lane][n] = 2'((4'(quad_y) + 4'(row_odd[lane]) + 4'(2 * (n / 4))) >> 2);
        slot_kept[lane][n] = !reject_r[{slot_block_y[lane][n], slot_block_x[lane][n]}];
      end
      for (int b = 0; b < LANE_BITS; b++) begin
        logic [3:0] slot;
        case (answer_info.samples)
          SAMPLES_2: slot = 4'(b / 8);
          SAMPLES_4: slot = 4'(b / 16);
          default:   slot = 4'(b / 4);
        endcase
        lane_coverage[lane][b] = lane_covered[lane][b] && slot_kept[lane][slot];
      end
    end
  end

  // Find the quads that each lane takes
  logic [LANES-1:0][LANE_SLOTS-1:0] slot_covered;
  logic [LANES-1:0][LANE_SLOTS-1:0] slot_taken;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int n = 0; n < LANE_SLOTS; n++) begin
        case (answer_info.samples)
          SAMPLES_2: slot_covered[lane][n] = (n < 8) && (lane_covered[lane][8*(n%8)+:8] != '0);
          SAMPLES_4: slot_covered[lane][n] = (n < 4) && (lane_covered[lane][16*(n%4)+:16] != '0);
          default:   slot_covered[lane][n] = (lane_covered[lane][4*n+:4] != '0);
        endcase
      end
      slot_taken[lane] = slot_covered[lane] & slot_kept[lane];
      lane_nonempty[lane] = (slot_taken[lane] != '0);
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

  assign triangle = (answer_info.kind == PAIR_TRIANGLE);
  assign any_quad = triangle && (lane_nonempty != '0);
  assign need_token = any_quad && (answer_first || !tokened_r);
  assign stamp = need_token ? sequence_r : pair_sequence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokened_r <= 1'b0;
      sequence_r <= '0;
      pair_sequence_r <= '0;
    end else if (answer_valid_r && triangle) begin
      tokened_r <= answer_first ? any_quad : (tokened_r || any_quad);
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
      item_push[lane] = answer_valid_r && (!triangle || lane_nonempty[lane]);
      marker_push[lane] = answer_valid_r && need_token && !item_push[lane]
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

  // Count each lane's quads per block for hierarchical Z
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_hiz_deal_valid[lane] = item_push[lane] && triangle;
      o_hiz_deal[lane].copy = answer_info.job.copy;
      o_hiz_deal[lane].slot = answer_info.job.zs_slot;
      for (int block = 0; block < HIZ_BLOCKS; block++) begin
        logic [HIZ_DEAL_WIDTH-1:0] count;
        count = '0;
        for (int n = 0; n < LANE_SLOTS; n++) begin
          if (slot_taken[lane][n] && ({slot_block_y[lane][n], slot_block_x[lane][n]} == 4'(block))) begin
            count = count + 1'b1;
          end
        end
        o_hiz_deal[lane].quads[block] = count;
      end
    end
  end

  // Push lane entries and the primitive token
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_lane_push[lane] = item_push[lane] || marker_push[lane];
      o_lane_entry[lane].kind = marker_push[lane] ? PAIR_MARKER : answer_info.kind;
      o_lane_entry[lane].job = answer_info.job;
      o_lane_entry[lane].base_qx = 5'(quad_x) + 5'(column_odd[lane]);
      o_lane_entry[lane].base_qy = 5'(quad_y) + 5'(row_odd[lane]);
      o_lane_entry[lane].coverage = lane_coverage[lane];
      o_lane_entry[lane].samples = answer_info.samples;
      o_lane_entry[lane].depth_format = answer_info.depth_format;
      o_lane_entry[lane].tile_size = answer_info.tile_size;
      o_lane_entry[lane].depth_c = answer_info.planes.depth_c;
      o_lane_entry[lane].depth_a = answer_info.planes.depth_a;
      o_lane_entry[lane].depth_b = answer_info.planes.depth_b;
      o_lane_entry[lane].prim_sequence = stamp;
      o_lane_entry[lane].state_id = answer_info.planes.state_id;
      o_lane_entry[lane].front = answer_info.planes.front;
      o_lane_entry[lane].late = answer_info.late;
    end
    o_token_push = answer_valid_r && need_token;
    o_token.prim_sequence = sequence_r;
    o_token.planes = answer_info.planes;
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
