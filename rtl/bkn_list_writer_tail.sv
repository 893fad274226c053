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
    // Update pipeline, data on the next clock
    input  logic                         i_read_valid,
    input  tile_index_t                  i_read_tile,
    output tail_t                        o_read_data,
    input  logic                         i_write_valid,
    input  tile_index_t                  i_write_tile,
    input  tail_t                        i_write_data,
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

  typedef logic [ADDR_WIDTH-1:0] tail_addr_t;

  function automatic tail_addr_t address(tile_index_t tile);
    return tail_addr_t'(tile >> BANK_WIDTH);
  endfunction


  // Clear every entry after reset, because the RAM starts from any value
  logic init_r;
  tail_addr_t init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == tail_addr_t'(DEPTH - 1)) init_r <= 1'b0;
    end
  end

  assign o_ready = !init_r;

  logic  [BANK_WIDTH-1:0] read_bank_r;
  tail_t [TAIL_BANKS-1:0] bank_data;

  for (genvar b = 0; b < TAIL_BANKS; b++) begin : g_bank
    logic       rd_en;
    tail_addr_t rd_addr;
    logic       wr_en;
    tail_addr_t wr_addr;
    tail_t      wr_data;

    always_comb begin
      // No read while reset is held, when the requesters' state is not yet known
      rd_en   = i_rst_n && (i_walk_valid || (i_read_valid && i_read_tile[BANK_WIDTH-1:0] == BANK_WIDTH'(b)));
      rd_addr = i_walk_valid ? address(i_walk_tile[b]) : address(i_read_tile);
      wr_en = 1'b1;
      wr_data = '0;
      if (init_r) begin
        wr_addr = init_addr_r;
      end else if (i_clear_valid[b]) begin
        wr_addr = address(i_clear_tile[b]);
      end else begin
        wr_en   = i_write_valid && i_write_tile[BANK_WIDTH-1:0] == BANK_WIDTH'(b);
        wr_addr = address(i_write_tile);
        wr_data = i_write_data;
      end
    end

    bkn_ram_1r1w #(
        .WIDTH($bits(tail_t)),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(bank_data[b]),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) read_bank_r <= i_read_tile[BANK_WIDTH-1:0];
  end

  assign o_read_data = bank_data[read_bank_r];
  assign o_walk_data = bank_data;

`ifdef BKN_ASSERT
  // The walk owns every read port while it runs
  a_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_walk_valid && i_read_valid));

  // Each walk tile sits in its own bank
  for (genvar b = 0; b < TAIL_BANKS; b++) begin : g_walk_bank
    a_walk_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid |-> i_walk_tile[b][BANK_WIDTH-1:0] == BANK_WIDTH'(b));
    a_clear_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid[b] |-> i_clear_tile[b][BANK_WIDTH-1:0] == BANK_WIDTH'(b));
    a_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid[b] |-> !(i_write_valid && i_write_tile[BANK_WIDTH-1:0] == BANK_WIDTH'(b)));
  end

  // Nothing but the initial clear runs until it is done
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_r |-> !i_read_valid && !i_write_valid && !i_walk_valid && i_clear_valid == '0);

  // Tiles stay in the table
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> 32'(i_read_tile) < TILES);
  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> 32'(i_write_tile) < TILES);
`endif

endmodule
