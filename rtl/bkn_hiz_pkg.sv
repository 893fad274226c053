// Hierarchical Z types

package bkn_hiz_pkg;

  import bkn_pkg::*;

  // Answer latency of a query, in clocks
  localparam int unsigned HIZ_LATENCY = 6;

  // Blocks of both banks: a bank holds at most 64 blocks of 8x8 pixels while a depth attachment exists
  localparam int unsigned BLOCK_WIDTH = 7;
  localparam int unsigned BLOCK_COUNT = 1 << BLOCK_WIDTH;
  localparam int unsigned BANK_BLOCK_BITS = BLOCK_WIDTH - 1;

  // Block storage per lane is split four ways by block column and row parity
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_ADDR_WIDTH = BLOCK_WIDTH - 2;
  localparam int unsigned CLASS_DEPTH = 1 << CLASS_ADDR_WIDTH;

  // Quads in flight per lane and block
  localparam int unsigned BUSY_WIDTH = 10;

  // Clocks from an update at the depth unit to its range write
  localparam int unsigned UPDATE_LATENCY = 4;

  // Depth bounds of the full range, as unsigned bit patterns. Loaded D32F depth is not clamped.
  localparam logic [31:0] D24_FULL = 32'h00FF_FFFF;
  localparam logic [31:0] D32F_FULL = 32'hFFFF_FFFF;

  typedef logic [BLOCK_WIDTH-1:0] block_t;
  typedef logic [CLASS_ADDR_WIDTH-1:0] class_addr_t;
  typedef logic [BUSY_WIDTH-1:0] busy_t;

  typedef struct packed {
    logic [31:0] low;
    logic [31:0] high;
  } range_t;

  // Range of every quad of one lane in one block
  typedef range_t [3:0] quad_ranges_t;

  // Depth written to one quad by the early or the late test
  typedef struct packed {
    tile_slot_t                        slot;
    block_t                            block;
    logic [1:0]                        quad;
    logic                              full;
    logic                              narrow;
    quad_mask_t                        written;
    logic [QUAD_MASK_WIDTH-1:0][31:0] depth;
  } update_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The helpers take whole structures and coordinates and use only some of their bits
  // First block of a depth-stencil slot within its bank
  function automatic logic [BANK_BLOCK_BITS-1:0] slot_first_block(
      bkn_tile_buffer_pkg::layout_t layout, tile_slot_t slot);
    return BANK_BLOCK_BITS'(slot[3:0]) << (3'(BANK_BLOCK_BITS) - layout.zs_slots_log2);
  endfunction

  // Block of a tile slot. Slots divide their bank's blocks as they divide its depth RAM, so
  // slots of two layouts that share a bank never share a block.
  function automatic block_t tile_block(bkn_tile_buffer_pkg::layout_t layout, tile_slot_t slot,
                                        logic [1:0] block_x, logic [1:0] block_y);
    logic [3:0] in_tile;
    logic [5:0] in_bank;
    in_tile = (layout.tile_width_log2 == 3'd4) ? {1'b0, block_y, block_x[0]} : {block_y, block_x};
    in_bank = slot_first_block(layout, slot) + 6'(in_tile);
    return {slot[TILE_SLOT_WIDTH-1], in_bank};
  endfunction

  // Block of a quad at render-target quad coordinates
  function automatic block_t quad_block(bkn_tile_buffer_pkg::layout_t layout, tile_slot_t slot,
                                        quad_coord_t qx, quad_coord_t qy);
    logic [1:0] block_x;
    logic [1:0] block_y;
    block_x = (layout.tile_width_log2 == 3'd4) ? {1'b0, qx[2]} : qx[3:2];
    block_y = (layout.tile_height_log2 == 3'd4) ? {1'b0, qy[2]} : qy[3:2];
    return tile_block(layout, slot, block_x, block_y);
  endfunction

  // A lane holds four quads of each block
  function automatic logic [1:0] quad_in_block(quad_coord_t qx, quad_coord_t qy);
    return {qy[1], qx[1]};
  endfunction

  // Parity class of a block and its address in that class
  function automatic logic [1:0] class_of(logic narrow, block_t block);
    return narrow ? block[1:0] : {block[2], block[0]};
  endfunction

  function automatic class_addr_t class_addr(logic narrow, block_t block);
    return narrow ? {block[6], block[5:2]} : {block[6], block[5:3], block[1]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Samples that a full write of a quad covers
  function automatic quad_mask_t full_mask(samples_e samples);
    case (samples)
      SAMPLES_2: return 16'h3333;
      SAMPLES_4: return 16'hFFFF;
      default:   return 16'h1111;
    endcase
  endfunction

  // Range of a prepared slot: the clear value, or every value after a load
  function automatic range_t start_range(logic loaded, depth_format_e format, logic [31:0] clear);
    range_t range;
    if (loaded) begin
      range.low  = '0;
      range.high = (format == DEPTH_D24S8) ? D24_FULL : D32F_FULL;
    end else begin
      range.low  = clear;
      range.high = clear;
    end
    return range;
  endfunction

  function automatic range_t range_union(range_t a, range_t b);
    range_t result;
    result.low  = (b.low < a.low) ? b.low : a.low;
    result.high = (b.high > a.high) ? b.high : a.high;
    return result;
  endfunction

endpackage
