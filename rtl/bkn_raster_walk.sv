// Rasterizer window walk

module bkn_raster_walk
  import bkn_pkg::*;
  import bkn_raster_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_setup_valid,
    output logic                      o_setup_ready,
    input  setup_t                    i_setup,
    input  pass_t   [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                      i_issue_allow,
    output logic                      o_window_valid,
    output window_t                   o_window
);

  localparam int unsigned OFFSET_PRODUCT_WIDTH = 31;
  localparam int unsigned SAMPLE_PRODUCT_WIDTH = 33;
  localparam int unsigned BOUND_PRODUCT_WIDTH = 38;

  typedef logic signed [OFFSET_PRODUCT_WIDTH-1:0] offset_product_t;
  typedef logic signed [SAMPLE_PRODUCT_WIDTH-1:0] sample_product_t;
  typedef logic signed [BOUND_PRODUCT_WIDTH-1:0] bound_product_t;

  // Products formed in the first stage, per edge
  typedef struct packed {
    wide_t                         origin;
    step_t                         step_x;
    step_t                         step_y;
    multiple_t [ODD_MULTIPLES-1:0] column_multiple;
    multiple_t [ODD_MULTIPLES-1:0] row_multiple;
    offset_product_t               offset_x;
    offset_product_t               offset_y;
    sample_product_t [3:0]         sample_x;
    sample_product_t [3:0]         sample_y;
    bound_product_t                high_x;
    bound_product_t                low_x;
    bound_product_t                high_y;
    bound_product_t                low_y;
  } edge_product_t;

  typedef struct packed {
    pair_info_t info;
    logic [5:0] box_x0;
    logic [5:0] box_y0;
    logic [5:0] box_x1;
    logic [5:0] box_y1;
  } pair_box_t;

  // Stage handshakes
  logic product_valid_r;
  logic constant_valid_r;
  logic walk_valid_r;
  logic product_ready;
  logic constant_ready;
  logic take;

  assign constant_ready = !constant_valid_r || take;
  assign product_ready  = !product_valid_r || constant_ready;
  assign o_setup_ready  = i_rst_n && product_ready;

  // Collect the pair fields and the modes of its pass copy
  samples_e       samples;
  depth_format_e  depth_format;
  tile_size_e     tile_size;
  pair_box_t      pair_in;
  bound_product_t row_extent;

  assign samples = i_rnd_pass[i_setup.job.copy].desc.samples;
  assign depth_format = i_rnd_pass[i_setup.job.copy].desc.depth_format;
  assign tile_size = i_rnd_pass[i_setup.job.copy].desc.tile_size;

  always_comb begin
    pair_in.info.kind = i_setup.kind;
    pair_in.info.job = i_setup.job;
    pair_in.info.samples = samples;
    pair_in.info.depth_format = depth_format;
    pair_in.info.tile_size = tile_size;
    pair_in.info.late = i_setup.late;
    pair_in.info.planes = i_setup.planes;
    pair_in.box_x0 = i_setup.box_x0;
    pair_in.box_y0 = i_setup.box_y0;
    pair_in.box_x1 = i_setup.box_x1;
    pair_in.box_y1 = i_setup.box_y1;
  end

  // Sample points of a window reach from -96 to (rows - 1) * 256 + 96
  always_comb begin
    case (samples)
      SAMPLES_2: row_extent = 38'sd1888;
      SAMPLES_4: row_extent = 38'sd864;
      default:   row_extent = 38'sd3936;
    endcase
  end

  // Form the per-edge products
  pair_box_t                 product_pair_r;
  edge_product_t [EDGES-1:0] product_r;
  edge_product_t [EDGES-1:0] product_in;

  always_comb begin
    for (int k = 0; k < EDGES; k++) begin
      step_t x;
      step_t y;
      x = i_setup.edges[k].step_x;
      y = i_setup.edges[k].step_y;
      product_in[k].origin = i_setup.edges[k].origin - (i_setup.edges[k].top_left ? 52'sd0 : 52'sd1);
      product_in[k].step_x = x;
      product_in[k].step_y = y;
      for (int m = 0; m < ODD_MULTIPLES; m++) begin
        product_in[k].column_multiple[m] = multiple_t'(x) * multiple_t'(2 * m + 1);
        product_in[k].row_multiple[m] = multiple_t'(y) * multiple_t'(2 * m + 1);
      end
      product_in[k].offset_x = offset_product_t'(x) * offset_product_t'(window_start_x(i_setup.box_x0));
      product_in[k].offset_y = offset_product_t'(y) *
          offset_product_t'(window_start_y(samples, i_setup.box_y0));
      for (int s = 0; s < 4; s++) begin
        product_in[k].sample_x[s] = sample_product_t'(x) *
            sample_product_t'(sample_offset_x(samples, 2'(s)));
        product_in[k].sample_y[s] = sample_product_t'(y) *
            sample_product_t'(sample_offset_y(samples, 2'(s)));
      end
      if (x >= 0) begin
        product_in[k].high_x = bound_product_t'(x) * 38'sd3936;
        product_in[k].low_x  = bound_product_t'(x) * -38'sd96;
      end else begin
        product_in[k].high_x = bound_product_t'(x) * -38'sd96;
        product_in[k].low_x  = bound_product_t'(x) * 38'sd3936;
      end
      if (y >= 0) begin
        product_in[k].high_y = bound_product_t'(y) * row_extent;
        product_in[k].low_y  = bound_product_t'(y) * -38'sd96;
      end else begin
        product_in[k].high_y = bound_product_t'(y) * -38'sd96;
        product_in[k].low_y  = bound_product_t'(y) * row_extent;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else if (product_ready) begin
      product_valid_r <= i_setup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_ready && i_setup_valid) begin
      product_pair_r <= pair_in;
      product_r <= product_in;
    end
  end

  // Sum the products into walk constants
  pair_box_t              constant_pair_r;
  edge_walk_t [EDGES-1:0] constant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      constant_valid_r <= 1'b0;
    end else if (constant_ready) begin
      constant_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (constant_ready && product_valid_r) begin
      constant_pair_r <= product_pair_r;
      for (int k = 0; k < EDGES; k++) begin
        constant_r[k].origin <= product_r[k].origin
            + (wide_t'(product_r[k].offset_x) <<< 8) + (wide_t'(product_r[k].offset_y) <<< 8);
        constant_r[k].step_x <= product_r[k].step_x;
        constant_r[k].step_y <= product_r[k].step_y;
        constant_r[k].column_multiple <= product_r[k].column_multiple;
        constant_r[k].row_multiple <= product_r[k].row_multiple;
        for (int s = 0; s < 4; s++) begin
          constant_r[k].sample_term[s] <= narrow_t'(product_r[k].sample_x[s])
              + narrow_t'(product_r[k].sample_y[s]);
        end
        constant_r[k].bound_high <= wide_t'(product_r[k].high_x) + wide_t'(product_r[k].high_y);
        constant_r[k].bound_low  <= wide_t'(product_r[k].low_x) + wide_t'(product_r[k].low_y);
      end
    end
  end

  // Walk the windows of the current pair
  pair_box_t              walk_pair_r;
  edge_walk_t [EDGES-1:0] walk_r;
  wide_t      [EDGES-1:0] window_value_r;
  wide_t      [EDGES-1:0] row_value_r;
  logic       [      4:0] window_x_r;
  logic       [      4:0] window_y_r;
  logic                   first_r;

  logic                   issue;
  logic                   last_column;
  logic                   last_row;
  logic                   empty;
  logic                   last_window;
  logic       [      2:0] rows_log2;
  logic       [      5:0] rows;

  assign rows_log2 = window_rows_log2(walk_pair_r.info.samples);
  assign rows = 6'd1 << rows_log2;
  assign last_column = (6'(window_x_r) + 6'd16) > walk_pair_r.box_x1;
  assign last_row = (6'(window_y_r) + rows) > walk_pair_r.box_y1;
  assign empty = (walk_pair_r.box_x0 > walk_pair_r.box_x1)
      || (walk_pair_r.box_y0 > walk_pair_r.box_y1);
  assign last_window = (walk_pair_r.info.kind != PAIR_TRIANGLE) || empty
      || (last_column && last_row);
  assign issue = walk_valid_r && i_issue_allow;
  assign take = !walk_valid_r || (issue && last_window);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (take) begin
      walk_valid_r <= constant_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      if (constant_valid_r) begin
        walk_pair_r <= constant_pair_r;
        walk_r <= constant_r;
        for (int k = 0; k < EDGES; k++) begin
          window_value_r[k] <= constant_r[k].origin;
          row_value_r[k] <= constant_r[k].origin;
        end
        window_x_r <= window_start_x(constant_pair_r.box_x0);
        window_y_r <= window_start_y(constant_pair_r.info.samples, constant_pair_r.box_y0);
        first_r <= 1'b1;
      end
    end else if (issue) begin
      first_r <= 1'b0;
      if (!last_column) begin
        window_x_r <= window_x_r + 5'd16;
        for (int k = 0; k < EDGES; k++) begin
          window_value_r[k] <= window_value_r[k] + (wide_t'(walk_r[k].step_x) <<< 12);
        end
      end else begin
        window_x_r <= window_start_x(walk_pair_r.box_x0);
        window_y_r <= window_y_r + 5'(rows);
        for (int k = 0; k < EDGES; k++) begin
          wide_t next_row;
          next_row = row_value_r[k] + ((wide_t'(walk_r[k].step_y) <<< 8) <<< rows_log2);
          row_value_r[k] <= next_row;
          window_value_r[k] <= next_row;
        end
      end
    end
  end

  // Test the issued window against each edge and form its row values. Row
  // values keep 40 bits: they are used only where no edge accepts or rejects
  // the whole window, and there every sample value lies within 2^37 of zero.
  window_t window;

  always_comb begin
    window.info = walk_pair_r.info;
    window.first = first_r;
    window.window_x = window_x_r;
    window.window_y = window_y_r;
    for (int i = 0; i < WINDOW_COLUMNS; i++) begin
      logic [5:0] column;
      column = 6'(window_x_r) + 6'(i);
      window.column_mask[i] = (column >= walk_pair_r.box_x0) && (column <= walk_pair_r.box_x1)
          && (walk_pair_r.info.kind == PAIR_TRIANGLE);
    end
    for (int j = 0; j < ROW_TERMS; j++) begin
      logic [5:0] row;
      row = 6'(window_y_r) + 6'(j);
      window.row_mask[j] = (row >= walk_pair_r.box_y0) && (row <= walk_pair_r.box_y1)
          && (6'(j) < rows);
    end
    for (int k = 0; k < EDGES; k++) begin
      wide_t high;
      wide_t low;
      high = window_value_r[k] + walk_r[k].bound_high;
      low = window_value_r[k] + walk_r[k].bound_low;
      window.reject[k] = high < 0;
      window.accept[k] = low >= 0;
      window.column_multiple[k] = walk_r[k].column_multiple;
      for (int rs = 0; rs < ROW_TERMS; rs++) begin
        window.row_value[k][rs] = narrow_t'(window_value_r[k]) +
            (step_multiple(walk_r[k].row_multiple, term_row(walk_pair_r.info.samples, 4'(rs))) <<<
             8) + walk_r[k].sample_term[term_sample(walk_pair_r.info.samples, 2'(rs))];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_window_valid <= 1'b0;
    end else begin
      o_window_valid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_window <= window;
    end
  end

`ifdef BKN_ASSERT
  // Handshake rules
  a_setup_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_setup_ready);

  // Windows stay inside the pair's box
  a_window_in_box :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && walk_pair_r.info.kind == PAIR_TRIANGLE && !empty
      |-> 6'(window_x_r) <= walk_pair_r.box_x1 && 6'(window_y_r) <= walk_pair_r.box_y1);
`endif

endmodule
