// Tile visit order

module bkn_tile_sched_walk
  import bkn_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Domain rectangle: every column, rows [i_row_first, i_row_end)
    input  logic                               i_start,
    input  tile_order_e                        i_order,
    input  logic        [  TILE_COORD_WIDTH:0] i_width,
    input  logic        [  TILE_COORD_WIDTH:0] i_row_first,
    input  logic        [  TILE_COORD_WIDTH:0] i_row_end,
    input  logic        [                 7:0] i_strip_rows,
    input  logic        [  TILE_INDEX_WIDTH:0] i_tiles,
    output logic                               o_busy,
    output logic        [  TILE_INDEX_WIDTH:0] o_left,
    // Tiles in visit order
    output logic                               o_tile_valid,
    input  logic                               i_tile_ready,
    output logic        [TILE_COORD_WIDTH-1:0] o_tile_x,
    output logic        [TILE_COORD_WIDTH-1:0] o_tile_y,
    output logic                               o_tile_last
);

  localparam int unsigned CODE_WIDTH = 2 * TILE_COORD_WIDTH;
  localparam int unsigned LEVELS = TILE_COORD_WIDTH;

  typedef logic [TILE_COORD_WIDTH:0] row_t;
  typedef logic [TILE_COORD_WIDTH-1:0] coord_t;
  typedef logic [CODE_WIDTH-1:0] code_t;

  // Morton code: x in the even bits, y in the odd bits
  function automatic coord_t code_x(code_t code);
    coord_t x;
    for (int i = 0; i < TILE_COORD_WIDTH; i++) x[i] = code[2*i];
    return x;
  endfunction

  function automatic coord_t code_y(code_t code);
    coord_t y;
    for (int i = 0; i < TILE_COORD_WIDTH; i++) y[i] = code[2*i+1];
    return y;
  endfunction

  function automatic code_t code_of_row(row_t row);
    code_t code;
    code = '0;
    for (int i = 0; i < TILE_COORD_WIDTH; i++) code[2*i+1] = row[i];
    return code;
  endfunction

  logic active_r;
  tile_order_e order_r;
  row_t width_r, row_first_r, row_end_r;
  logic [8:0] strip_rows_r;
  logic [TILE_INDEX_WIDTH:0] left_r;
  coord_t x_r, y_r;
  row_t strip_first_r, strip_end_r;
  code_t code_r;
  logic [3:0] done_r;

  logic fire;
  assign fire = o_tile_valid && i_tile_ready;

  // Morton group of four codes: members inside the rectangle and not yet sent
  coord_t group_x, group_y;
  logic [3:0] member_in, remaining, pick;

  assign group_x = code_x(code_r);
  assign group_y = code_y(code_r);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      row_t member_x, member_y;
      member_x = row_t'(group_x) + row_t'(i[0]);
      member_y = row_t'(group_y) + row_t'(i[1]);
      member_in[i] = member_x < width_r && member_y >= row_first_r && member_y < row_end_r;
    end
    remaining = member_in & ~done_r;
    pick      = remaining & (~remaining + 4'd1);
  end

  // Largest aligned block at the code that lies wholly outside the rectangle
  code_t skip;

  always_comb begin
    skip = code_t'(4);
    for (int k = 1; k <= LEVELS; k++) begin
      logic aligned, outside;
      logic [TILE_COORD_WIDTH+1:0] block_end;
      aligned = (code_r & ((code_t'(1) << (2 * k)) - code_t'(1))) == '0;
      block_end = (TILE_COORD_WIDTH + 2)'(group_y) + ((TILE_COORD_WIDTH + 2)'(1) << k);
      outside   = row_t'(group_x) >= width_r || row_t'(group_y) >= row_end_r ||
          block_end <= (TILE_COORD_WIDTH + 2)'(row_first_r);
      if (aligned && outside) skip = code_t'(1) << (2 * k);
    end
  end

  // Tile on offer
  always_comb begin
    o_tile_valid = 1'b0;
    o_tile_x     = x_r;
    o_tile_y     = y_r;
    if (active_r) begin
      if (order_r == ORDER_MORTON) begin
        o_tile_valid = remaining != '0;
        o_tile_x     = group_x | {{(TILE_COORD_WIDTH - 1) {1'b0}}, pick[1] | pick[3]};
        o_tile_y     = group_y | {{(TILE_COORD_WIDTH - 1) {1'b0}}, pick[2] | pick[3]};
      end else begin
        o_tile_valid = 1'b1;
      end
    end
  end

  assign o_tile_last = left_r == (TILE_INDEX_WIDTH + 1)'(1);
  assign o_busy = active_r;
  assign o_left = active_r ? left_r : '0;

  // Step raster and strip positions
  coord_t x_step, y_step;
  row_t strip_first_step, strip_end_step;

  always_comb begin
    logic [8:0] next_end;
    x_step           = x_r;
    y_step           = y_r;
    strip_first_step = strip_first_r;
    strip_end_step   = strip_end_r;
    next_end         = 9'(strip_end_r) + strip_rows_r;
    if (order_r == ORDER_STRIP) begin
      if (row_t'(y_r) + 1'b1 < strip_end_r) begin
        y_step = y_r + 1'b1;
      end else if (row_t'(x_r) + 1'b1 < width_r) begin
        x_step = x_r + 1'b1;
        y_step = coord_t'(strip_first_r);
      end else begin
        x_step           = '0;
        y_step           = coord_t'(strip_end_r);
        strip_first_step = strip_end_r;
        strip_end_step   = (next_end < 9'(row_end_r)) ? row_t'(next_end) : row_end_r;
      end
    end else if (row_t'(x_r) + 1'b1 < width_r) begin
      x_step = x_r + 1'b1;
    end else begin
      x_step = '0;
      y_step = y_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r   <= '0;
    end else if (i_start) begin
      active_r <= i_tiles != '0;
      done_r   <= '0;
    end else if (active_r) begin
      if (fire && o_tile_last) active_r <= 1'b0;
      // Members of the group already sent, until the walk moves to the next group
      if (order_r == ORDER_MORTON && fire)
        done_r <= ((remaining & ~pick) != '0) ? done_r | pick : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic [8:0] first_end;
      order_r      <= i_order;
      width_r      <= i_width;
      row_first_r  <= i_row_first;
      row_end_r    <= i_row_end;
      left_r       <= i_tiles;
      x_r          <= '0;
      y_r          <= coord_t'(i_row_first);
      // A strip height of 0 stands for the whole rectangle
      strip_rows_r <= (i_strip_rows == '0) ? 9'(i_row_end) : 9'(i_strip_rows);
      first_end = 9'(i_row_first) + ((i_strip_rows == '0) ? 9'(i_row_end) : 9'(i_strip_rows));
      strip_first_r <= i_row_first;
      strip_end_r   <= (first_end < 9'(i_row_end)) ? row_t'(first_end) : i_row_end;
      code_r        <= code_of_row(i_row_first) & ~code_t'(3);
    end else if (active_r) begin
      if (fire) left_r <= left_r - 1'b1;
      if (order_r == ORDER_MORTON) begin
        if (remaining == '0) code_r <= code_r + skip;
        else if (fire && (remaining & ~pick) == '0) code_r <= code_r + code_t'(4);
      end else if (fire) begin
        x_r           <= x_step;
        y_r           <= y_step;
        strip_first_r <= strip_first_step;
        strip_end_r   <= strip_end_step;
      end
    end
  end

`ifdef BKN_ASSERT
  // A tile on offer stays until taken
  a_tile_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tile_valid && !i_tile_ready |=> o_tile_valid && $stable(
      {o_tile_x, o_tile_y, o_tile_last}
  ));

  // Every tile sent lies inside the rectangle
  a_tile_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tile_valid |-> row_t'(o_tile_x) < width_r && row_t'(o_tile_y) >= row_first_r && row_t'(o_tile_y) < row_end_r);

  // The Morton walk never runs past the last code while tiles remain
  a_code_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && order_r == ORDER_MORTON && remaining == '0 |-> 32'(code_r) + 32'(skip) <= 32'(1 << CODE_WIDTH));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
`endif

endmodule
