// List writer tail table

module bkn_list_writer_tail
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned TILES = MAX_TILES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_ready,
    // Tiles below this count are cleared, all ones once the clear has ended
    output tile_count_t                  o_cleared,
    // Update pipeline, one read and one write per lane in different banks, data on the next clock
    input  logic        [ HIT_LANES-1:0] i_read_valid,
    input  tile_index_t [ HIT_LANES-1:0] i_read_tile,
    output tail_t       [ HIT_LANES-1:0] o_read_data,
    input  logic        [ HIT_LANES-1:0] i_write_valid,
    input  tile_index_t [ HIT_LANES-1:0] i_write_tile,
    input  tail_t       [ HIT_LANES-1:0] i_write_data,
    // Header walk, one tile per bank, data on the next clock
    input  logic                         i_walk_valid,
    input  tile_index_t [TAIL_BANKS-1:0] i_walk_tile,
    output tail_t       [TAIL_BANKS-1:0] o_walk_data,
    // Walked entries that no longer hold a list
    input  logic        [TAIL_BANKS-1:0] i_clear_valid,
    input  tile_index_t [TAIL_BANKS-1:0] i_clear_tile
);

  // Bank by the low tile bits, so that the walk reads four tiles a clock
  localparam int unsigned DEPTH = TILES / TAIL_BANKS;
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned BANK_WIDTH = $clog2(TAIL_BANKS);

  // Consecutive clocks that staged writes may keep the clear out before the update
  // pipeline and the header walk are held for it
  localparam int unsigned CLEAR_WAIT = 8;
  // Once they are held, the walk still finishes its granule and one more picked in the
  // same clock (16 beats of clears), and the last update write is still staged
  localparam int unsigned CLEAR_WAIT_MAX = CLEAR_WAIT + 2 * HALF_BEATS + 2;
  localparam int unsigned WAIT_WIDTH = $clog2(CLEAR_WAIT_MAX + 1);

  typedef logic [ADDR_WIDTH-1:0] tail_addr_t;

  function automatic tail_addr_t address(tile_index_t tile);
    return tail_addr_t'(tile >> BANK_WIDTH);
  endfunction


  // Clear the table after reset in tile order, one address of every bank a clock,
  // because the RAM starts from any value and an abort leaves its tails behind. The
  // clear takes the write ports only in clocks without a staged write.
  logic clearing_r, clear_go, ready_r;
  tail_addr_t clear_addr_r;
  tile_count_t cleared_r;
  logic [WAIT_WIDTH-1:0] clear_wait_r;
  logic [TAIL_BANKS-1:0] stage_busy;

  assign clear_go = clearing_r && stage_busy == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
      cleared_r    <= '0;
      clear_wait_r <= '0;
      ready_r      <= 1'b1;
    end else begin
      if (clear_go) begin
        clear_addr_r <= clear_addr_r + 1'b1;
        cleared_r    <= cleared_r + tile_count_t'(TAIL_BANKS);
        if (clear_addr_r == tail_addr_t'(DEPTH - 1)) begin
          clearing_r <= 1'b0;
          cleared_r  <= '1;
        end
      end
      clear_wait_r <= (clearing_r && !clear_go) ? clear_wait_r + 1'b1 : '0;

      // Hold the table's users while the clear has waited too long
      ready_r <= !(clearing_r && !clear_go && 32'(clear_wait_r) + 1 >= CLEAR_WAIT);
    end
  end

  assign o_ready   = ready_r;
  assign o_cleared = cleared_r;

  logic  [HIT_LANES-1:0][BANK_WIDTH-1:0] read_bank_r;
  tail_t [TAIL_BANKS-1:0]                 bank_data;

  for (genvar b = 0; b < TAIL_BANKS; b++) begin : g_bank
    logic       rd_en;
    tail_addr_t rd_addr;
    logic       wr_en;
    tail_addr_t wr_addr;
    tail_t      wr_data;
    logic [HIT_LANES-1:0] rd_lane, wr_lane;
    logic       stage_en_r;
    tail_addr_t stage_addr_r;
    tail_t      stage_data_r;
    logic       forward_r;
    tail_t      forward_data_r;
    tail_t      ram_data;

    always_comb begin
      for (int k = 0; k < HIT_LANES; k++) begin
        rd_lane[k] = i_read_valid[k] && i_read_tile[k][BANK_WIDTH-1:0] == BANK_WIDTH'(b);
        wr_lane[k] = i_write_valid[k] && i_write_tile[k][BANK_WIDTH-1:0] == BANK_WIDTH'(b);
      end

      // No read while reset is held, when the requesters' state is not yet known
      rd_en = i_rst_n && (i_walk_valid || rd_lane != '0);
      if (i_walk_valid) rd_addr = address(i_walk_tile[b]);
      else if (rd_lane[1]) rd_addr = address(i_read_tile[1]);
      else rd_addr = address(i_read_tile[0]);

      wr_en   = 1'b1;
      wr_data = '0;
      if (i_clear_valid[b]) begin
        wr_addr = address(i_clear_tile[b]);
      end else if (wr_lane[1]) begin
        wr_addr = address(i_write_tile[1]);
        wr_data = i_write_data[1];
      end else begin
        wr_en   = wr_lane[0];
        wr_addr = address(i_write_tile[0]);
        wr_data = i_write_data[0];
      end
    end

    // Write one clock late, so that the update stage's decision does not run on into the
    // RAM's write pins in the same clock. A read of the staged entry takes the staged data,
    // which keeps the table's read-before-write behaviour as seen from the ports.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_en_r <= 1'b0;
        forward_r  <= 1'b0;
      end else begin
        stage_en_r <= wr_en;
        forward_r  <= rd_en && stage_en_r && rd_addr == stage_addr_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_en) begin
        stage_addr_r <= wr_addr;
        stage_data_r <= wr_data;
      end
      forward_data_r <= stage_data_r;
    end

    bkn_ram_1r1w #(
        .WIDTH($bits(tail_t)),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(ram_data),
        .i_wr_en  (stage_en_r || clear_go),
        .i_wr_addr(stage_en_r ? stage_addr_r : clear_addr_r),
        .i_wr_data(stage_en_r ? stage_data_r : '0)
    );

    assign stage_busy[b] = stage_en_r;
    assign bank_data[b]  = forward_r ? forward_data_r : ram_data;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HIT_LANES; k++) begin
      if (i_read_valid[k]) read_bank_r[k] <= i_read_tile[k][BANK_WIDTH-1:0];
    end
  end

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) o_read_data[k] = bank_data[read_bank_r[k]];
  end
  assign o_walk_data = bank_data;

`ifdef BKN_ASSERT
  // The walk owns every read port while it runs
  a_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_walk_valid && i_read_valid != '0));

  // Two lanes never share a bank in one clock
  a_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid == '1 |-> i_read_tile[0][BANK_WIDTH-1:0] != i_read_tile[1][BANK_WIDTH-1:0]);
  a_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid == '1 |-> i_write_tile[0][BANK_WIDTH-1:0] != i_write_tile[1][BANK_WIDTH-1:0]);

  // Each walk tile sits in its own bank
  for (genvar b = 0; b < TAIL_BANKS; b++) begin : g_walk_bank
    a_walk_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid |-> i_walk_tile[b][BANK_WIDTH-1:0] == BANK_WIDTH'(b));
    a_clear_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid[b] |-> i_clear_tile[b][BANK_WIDTH-1:0] == BANK_WIDTH'(b));
    a_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid[b] |-> g_bank[b].wr_lane == '0);
  end

  // Nothing reads or writes an entry that the clear has not reached
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_lane_cleared
    a_read_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[k] |-> tile_count_t'(i_read_tile[k]) < cleared_r);
    a_write_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid[k] |-> tile_count_t'(i_write_tile[k]) < cleared_r);
  end
  for (genvar b = 0; b < TAIL_BANKS; b++) begin : g_bank_cleared
    a_walk_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid |-> tile_count_t'(i_walk_tile[b]) < cleared_r);
    a_clear_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid[b] |-> tile_count_t'(i_clear_tile[b]) < cleared_r);
  end

  // The clear point only rises, by four tiles in each free clock
  a_clear_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> cleared_r >= $past(cleared_r));
  a_clear_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_go |=> cleared_r == $past(cleared_r) + tile_count_t'(TAIL_BANKS) || cleared_r == '1);
  a_clear_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r |-> cleared_r == tile_count_t'(clear_addr_r) * tile_count_t'(TAIL_BANKS));

  // The clear is never kept out for long, so it ends, and stays ended
  logic [$clog2(DEPTH * (CLEAR_WAIT_MAX + 1) + 1)-1:0] clear_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_clocks_r <= '0;
    else if (clearing_r) clear_clocks_r <= clear_clocks_r + 1'b1;
  end

  a_clear_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(clear_wait_r) <= CLEAR_WAIT_MAX);
  a_clear_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r |-> 32'(clear_clocks_r) < DEPTH * (CLEAR_WAIT_MAX + 1));
  a_clear_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clearing_r |=> !clearing_r && cleared_r == '1);

  // Tiles stay in the table
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_range
    a_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid[k] |-> 32'(i_read_tile[k]) < TILES);
    a_write_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid[k] |-> 32'(i_write_tile[k]) < TILES);
  end
`endif

endmodule
