// Register file macro array

module bkn_ram_regfile #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [     WIDTH-1:0] i_wr_mask
);

  // Macro shapes of the platform, area in thousandths of a square micron
  localparam int KINDS = 3;
  localparam int MAX_FOLD_LOG2 = 3;

  function automatic int macro_depth(int kind);
    return (kind == 0) ? 32 : (kind == 1) ? 64 : 128;
  endfunction

  function automatic int macro_width(int kind);
    return (kind == 0) ? 46 : 64;
  endfunction

  function automatic longint macro_area(int kind);
    return (kind == 0) ? 82_413 : (kind == 1) ? 229_324 : 275_188;
  endfunction

  function automatic longint tiling_area(int kind, int fold_log2);
    int rows;
    int depth_tiles;
    int width_tiles;
    rows = (DEPTH + (1 << fold_log2) - 1) >> fold_log2;
    depth_tiles = (rows + macro_depth(kind) - 1) / macro_depth(kind);
    width_tiles = ((WIDTH << fold_log2) + macro_width(kind) - 1) / macro_width(kind);
    return longint'(depth_tiles * width_tiles) * macro_area(kind);
  endfunction

  // Pick the smallest area, preferring fewer words per row on a tie
  function automatic int best_shape();
    longint best_area;
    longint area;
    int     best;
    best_area = -1;
    best = 0;
    for (int fold_log2 = 0; fold_log2 <= MAX_FOLD_LOG2; fold_log2++) begin
      if ((1 << fold_log2) <= DEPTH) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          area = tiling_area(kind, fold_log2);
          if (best_area < 0 || area < best_area) begin
            best_area = area;
            best = kind * (MAX_FOLD_LOG2 + 1) + fold_log2;
          end
        end
      end
    end
    return best;
  endfunction

  localparam int SHAPE = best_shape();
  localparam int KIND = SHAPE / (MAX_FOLD_LOG2 + 1);
  localparam int FOLD_LOG2 = SHAPE % (MAX_FOLD_LOG2 + 1);
  localparam int FOLD = 1 << FOLD_LOG2;
  localparam int MACRO_DEPTH = macro_depth(KIND);
  localparam int MACRO_WIDTH = macro_width(KIND);
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + FOLD - 1) / FOLD;
  localparam int DEPTH_TILES = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = FOLD * WIDTH;
  localparam int WIDTH_TILES = (ROW_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_WIDTH = WIDTH_TILES * MACRO_WIDTH;
  localparam int TILE_WIDTH = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
  localparam int SLOT_WIDTH = (FOLD > 1) ? FOLD_LOG2 : 1;

  typedef logic [MACRO_ADDR_WIDTH-1:0] macro_addr_t;
  typedef logic [TILE_WIDTH-1:0] tile_t;
  typedef logic [SLOT_WIDTH-1:0] slot_t;

  // Split an address into its macro row, tile and word slot
  function automatic macro_addr_t row_of(logic [ADDR_WIDTH-1:0] addr);
    return macro_addr_t'(addr >> FOLD_LOG2);
  endfunction

  function automatic tile_t tile_of(logic [ADDR_WIDTH-1:0] addr);
    return tile_t'((addr >> FOLD_LOG2) >> MACRO_ADDR_WIDTH);
  endfunction

  function automatic slot_t slot_of(logic [ADDR_WIDTH-1:0] addr);
    return (FOLD > 1) ? slot_t'(addr) : '0;
  endfunction

  // Place the word in every slot and enable only the addressed slot's bits
  logic [PADDED_WIDTH-1:0] write_row;
  logic [PADDED_WIDTH-1:0] write_mask;
  slot_t                   write_slot;
  tile_t                   write_tile;
  macro_addr_t             write_addr;

  assign write_slot = slot_of(i_wr_addr);
  assign write_tile = tile_of(i_wr_addr);
  assign write_addr = row_of(i_wr_addr);

  always_comb begin
    write_row  = '0;
    write_mask = '0;
    for (int slot = 0; slot < FOLD; slot++) begin
      write_row[slot*WIDTH+:WIDTH] = i_wr_data;
      if (slot_t'(slot) == write_slot) begin
        write_mask[slot*WIDTH+:WIDTH] = i_wr_mask;
      end
    end
  end

  tile_t       read_tile;
  macro_addr_t read_addr;

  assign read_tile = tile_of(i_rd_addr);
  assign read_addr = row_of(i_rd_addr);

  // Tile the macros, enabling only the addressed row of tiles
  logic [DEPTH_TILES-1:0][PADDED_WIDTH-1:0] tile_data;

  for (genvar tile = 0; tile < DEPTH_TILES; tile++) begin : g_tile
    logic read;
    logic write;
    assign read  = i_rd_en && read_tile == tile_t'(tile);
    assign write = i_wr_en && write_tile == tile_t'(tile);

    for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
      localparam int LOW = column * MACRO_WIDTH;

      if (KIND == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rdata_out(tile_data[tile][LOW+:MACRO_WIDTH]),
            .raddr_in (read_addr),
            .ren_in   (read),
            .wdata_in (write_row[LOW+:MACRO_WIDTH]),
            .waddr_in (write_addr),
            .wen_in   (write),
            .wmask_in (write_mask[LOW+:MACRO_WIDTH]),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rdata_out(tile_data[tile][LOW+:MACRO_WIDTH]),
            .raddr_in (read_addr),
            .ren_in   (read),
            .wdata_in (write_row[LOW+:MACRO_WIDTH]),
            .waddr_in (write_addr),
            .wen_in   (write),
            .wmask_in (write_mask[LOW+:MACRO_WIDTH]),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rdata_out(tile_data[tile][LOW+:MACRO_WIDTH]),
            .raddr_in (read_addr),
            .ren_in   (read),
            .wdata_in (write_row[LOW+:MACRO_WIDTH]),
            .waddr_in (write_addr),
            .wen_in   (write),
            .wmask_in (write_mask[LOW+:MACRO_WIDTH]),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end
    end
  end

  // Remember which tile and slot the read addressed
  logic  read_done_r;
  tile_t read_tile_r;
  slot_t read_slot_r;

  always_ff @(posedge i_clk) begin
    read_done_r <= i_rd_en;
    if (i_rd_en) begin
      read_tile_r <= read_tile;
      read_slot_r <= slot_of(i_rd_addr);
    end
  end

  // Select the word, and hold it because the macro output is unknown without a read
  logic [PADDED_WIDTH-1:0] read_row;
  logic [       WIDTH-1:0] held_r;

  assign read_row  = tile_data[read_tile_r];
  assign o_rd_data = read_done_r ? read_row[read_slot_r*WIDTH+:WIDTH] : held_r;

  always_ff @(posedge i_clk) begin
    held_r <= o_rd_data;
  end

endmodule
