// Resolve and store types

package bkn_resolve_store_pkg;

  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;

  // Clocks from a captured word to its floating-point average
  localparam int unsigned RESOLVE_LATENCY = 6;

  // Beats of the longest store burst: longer rows are split
  localparam int unsigned STORE_BURST_BEATS = 4;

  // How the words of a surface become memory pixels
  typedef enum logic [1:0] {
    STORE_NARROW = 2'd0,
    STORE_WIDE   = 2'd1,
    STORE_D32F   = 2'd2
  } store_kind_e;

  // Shape of a row burst, as the read and capture sides need it. An unresolved burst carries one
  // sample of each pixel, as the scratch area of an incremental render holds it
  typedef struct packed {
    store_kind_e   kind;
    logic          depth;
    logic          unresolved;
    logic [1:0]    sample;
    color_format_e format;
    logic [1:0]    samples_log2;
    logic [2:0]    tile_width_log2;
    logic [2:0]    tile_height_log2;
    logic          blocked;
    logic [4:0]    row;
    logic [5:0]    rows;
    logic [5:0]    width;
    logic [2:0]    first_beat;
    logic [2:0]    beats_m1;
    color_addr_t   color_base;
    depth_addr_t   depth_base;
    stencil_addr_t stencil_base;
  } shape_t;

  // One row burst of one surface of a slot
  typedef struct packed {
    shape_t                       shape;
    copy_t                        copy;
    logic [PIXEL_COORD_WIDTH-1:0] row_abs;
    logic [23:0]                  pitch;
    addr_t                        offset;
  } burst_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read steps per beat and lane, from the kind and sample count of the shape
  function automatic logic [1:0] steps_of(shape_t shape);
    case (shape.kind)
      STORE_NARROW: return (shape.samples_log2 == 2'd0) ? 2'd1 : 2'd2;
      STORE_WIDE: return (shape.samples_log2 == 2'd2) ? 2'd2 : 2'd1;
      default: return 2'd1;
    endcase
  endfunction

  // Tile row and row beat of a burst beat. A row beat holds eight pixels of a 32-bit format and
  // four of a 64-bit one. A blocked burst is one granule: four rows of a 16-pixel block column
  // of a 32-bit format, or two rows of a 64-bit one
  typedef struct packed {
    logic [4:0] row;
    logic [2:0] column;
  } beat_place_t;

  function automatic beat_place_t beat_place(shape_t shape, logic [2:0] beat);
    beat_place_t place;
    place.row = shape.row;
    place.column = shape.first_beat + beat;
    if (shape.blocked && (shape.kind == STORE_NARROW)) begin
      place.row = shape.row + 5'(beat[2:1]);
      place.column = shape.first_beat + 3'(beat[0]);
    end else if (shape.blocked) begin
      place.row = shape.row + 5'(beat[2]);
      place.column = shape.first_beat + 3'(beat[1:0]);
    end
    return place;
  endfunction

  // Layout and pixel width of a surface of a pass
  function automatic logic surface_blocked(pass_t pass, logic [2:0] surface);
    if (surface == 3'(SURFACE_DEPTH)) return pass.desc.depth_layout == LAYOUT_BLOCKED;
    return pass.desc.target[surface[1:0]].layout == LAYOUT_BLOCKED;
  endfunction

  function automatic logic surface_narrow(pass_t pass, logic [2:0] surface);
    if (surface == 3'(SURFACE_DEPTH)) return pass.desc.depth_format != DEPTH_D32F_S8;
    return !is_wide(pass.desc.target[surface[1:0]].format);
  endfunction

  // Offset of a blocked granule from its surface base, without the rows of whole blocks above
  // it, which come from the pitch: block column, then rows inside the block
  function automatic addr_t blocked_offset(logic [PIXEL_COORD_WIDTH-1:0] block_column,
                                           logic [4:0] row, logic [1:0] bytes_log2);
    return (addr_t'(block_column) << (4'd8 + 4'(bytes_log2)))
        + (addr_t'(row[3:0]) << (4'd4 + 4'(bytes_log2)));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Word slot that holds beat pixel p for a lane's step: the row pixels of the lane's quads
  typedef struct packed {
    logic       valid;
    logic [2:0] first;
  } pixel_source_t;

  function automatic pixel_source_t pixel_source(store_kind_e kind, logic [1:0] samples_log2,
                                                 logic row, logic beat_low, logic lane, logic step,
                                                 logic [2:0] pixel);
    pixel_source_t source;
    source = '0;
    case (kind)
      // Eight pixels per beat: pixel 4h + 2 * lane + c comes from quad half h
      STORE_NARROW: begin
        if (pixel[1] == lane) begin
          case (samples_log2)
            2'd0: begin
              source.valid = 1'b1;
              source.first = {pixel[2], row, pixel[0]};
            end
            2'd1: begin
              source.valid = (pixel[2] == step);
              source.first = {row, pixel[0], 1'b0};
            end
            default: begin
              source.valid = (pixel[2] == step);
              source.first = {pixel[0], 2'b00};
            end
          endcase
        end
      end
      // Four pixels per beat: pixel 2 * lane + c comes from the lane's one quad
      STORE_WIDE: begin
        if ((pixel[2] == 1'b0) && (pixel[1] == lane)) begin
          case (samples_log2)
            2'd0: begin
              source.valid = 1'b1;
              source.first = {1'b0, row, pixel[0]};
            end
            2'd1: begin
              source.valid = 1'b1;
              source.first = {1'b0, pixel[0], 1'b0};
            end
            default: begin
              source.valid = (pixel[0] == step);
              source.first = '0;
            end
          endcase
        end
      end
      // D32F: four pixels per beat from 32-bit depth slots
      default: begin
        if ((pixel[2] == 1'b0) && (pixel[1] == lane)) begin
          source.valid = 1'b1;
          case (samples_log2)
            2'd0: source.first = {beat_low, row, pixel[0]};
            2'd1: source.first = {row, pixel[0], 1'b0};
            default: source.first = {pixel[0], 2'b00};
          endcase
        end
      end
    endcase
    return source;
  endfunction

  // Tag of a store burst: bit 0 the pass copy, bit 1 set for scratch
  localparam int unsigned TAG_SCRATCH = 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // Scratch area of a tile: the tile's raster index times the stride, which is a multiple of 256
  // bytes below 128 KB, so the product fits one stage
  function automatic logic [23:0] scratch_units(tile_index_t tile, logic [31:0] stride);
    return 24'(tile) * 24'(stride[16:8]);
  endfunction

  // Byte offset of a surface inside a tile's scratch area: targets in order, then depth. A target
  // starts at its base in lane words times four lanes of 32 bytes
  function automatic logic [16:0] scratch_surface(logic depth, logic [9:0] target_base,
                                                  logic [16:0] color_footprint);
    return depth ? color_footprint : (17'(target_base) << 7);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Raster index of a lane's quad from its column and row among the lane's quads
  function automatic logic [5:0] lane_index(logic [2:0] tile_width_log2, logic [2:0] column,
                                            logic [2:0] row);
    return (tile_width_log2 == 3'd4) ? {1'b0, row, column[1:0]} : {row, column};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Lane word of a beat's step: the lane's quad in the beat's row and column, then the word of
  // the quad that holds the row
  function automatic logic [8:0] word_offset(shape_t shape, beat_place_t place, logic step);
    logic [2:0] column;
    logic [5:0] quad;
    case (shape.kind)
      STORE_NARROW:
      column = (shape.samples_log2 == 2'd0) ? {place.column[1:0], 1'b0} : {place.column[1:0], step};
      default: column = place.column;
    endcase
    quad = lane_index(shape.tile_width_log2, column, 3'(place.row >> 2));
    case ({
      shape.kind == STORE_WIDE, shape.samples_log2
    })
      3'b0_00: return 9'(quad >> 1);
      3'b0_01: return 9'(quad);
      3'b0_10: return {2'b00, quad, place.row[0]};
      3'b1_00: return 9'(quad);
      3'b1_01: return {2'b00, quad, place.row[0]};
      default: return {1'b0, quad, place.row[0], step};
    endcase
  endfunction

  // Stencil byte of a D32F_S8X24 beat's first pixel in its lane
  function automatic logic [8:0] stencil_offset(shape_t shape, beat_place_t place);
    logic [5:0] quad;
    quad = lane_index(shape.tile_width_log2, place.column, 3'(place.row >> 2));
    return 9'(({3'd0, quad} << (2 + shape.samples_log2))
        + (9'({place.row[0], 1'b0}) << shape.samples_log2));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
