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

  // Store position of one engine inside a slot: surface, then the engine's rows
  typedef struct packed {
    logic       done;
    logic [2:0] surface;
    logic [1:0] sample;
    logic [3:0] row;
    logic       half;
  } position_t;

  // A read word on its way to the beat assembly
  typedef struct packed {
    shape_t     shape;
    logic       first;
    logic       half;
    logic       final_beat;
    logic [2:0] beat;
    logic [2:0] burst_beat;
    logic [1:0] step;
  } capture_t;

  // First tile row of the k-th burst row of an engine. Linear rows alternate between the engines
  // in pairs, and blocked granule rows one by one, so a granule is read by one engine alone
  function automatic logic [6:0] row_of(logic [3:0] index, logic engine, logic blocked,
                                        logic narrow);
    if (!blocked) return {2'b00, index[3:1], engine, index[0]};
    if (narrow) return {index, engine, 2'b00};
    return {1'b0, index, engine, 1'b0};
  endfunction

  // Lowest surface of a set at or after a given one, or SURFACES when there is none
  function automatic logic [2:0] first_surface(logic [SURFACES-1:0] surfaces, logic [2:0] after);
    for (int surface = 0; surface < SURFACES; surface++) begin
      if (surfaces[surface] && (3'(surface) >= after)) return 3'(surface);
    end
    return 3'(SURFACES);
  endfunction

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Row burst of one surface of a tile, as a store or a load makes it: a linear tile row, a row
  // of one sample in the tile's scratch area, or a blocked granule in one block column. A linear
  // row is one burst here, however many beats it has.
  function automatic burst_t surface_burst(pass_t pass, layout_t layout, tile_job_t job,
                                           logic [2:0] surface, logic [4:0] row,
                                           logic [1:0] sample, logic column, logic blocked,
                                           logic unresolved, addr_t scratch_area,
                                           logic [5:0] rows);
    burst_t                         burst;
    logic                           depth;
    color_format_e                  format;
    logic [1:0]                     bytes_log2;
    logic [12:0]                    columns_left;
    logic [5:0]                     columns;
    logic [5:0]                     width;
    logic [PIXEL_COORD_WIDTH-1:0] block_column;
    depth = (surface == 3'(SURFACE_DEPTH));
    format = pass.desc.target[surface[1:0]].format;
    columns = 6'd1 << layout.tile_width_log2;
    columns_left = pass.desc.width - (13'(job.tile_x) << layout.tile_width_log2);
    width = (columns_left < 13'(columns)) ? 6'(columns_left) : columns;
    if (depth) begin
      bytes_log2 = (pass.desc.depth_format == DEPTH_D32F_S8) ? 2'd3 : 2'd2;
      burst.shape.kind = (pass.desc.depth_format == DEPTH_D32F_S8) ? STORE_D32F : STORE_NARROW;
      burst.pitch = pass.desc.depth_pitch;
      burst.offset = pass.desc.depth_base;
    end else begin
      bytes_log2 = bytes_log2_of(format);
      burst.shape.kind = is_wide(format) ? STORE_WIDE : STORE_NARROW;
      burst.pitch = pass.desc.target[surface[1:0]].pitch;
      burst.offset = pass.desc.target[surface[1:0]].base;
    end
    burst.offset = burst.offset + (addr_t'(job.tile_x) << (4'(layout.tile_width_log2) + 4'(bytes_log2)));
    burst.copy = job.copy;
    burst.row_abs = PIXEL_COORD_WIDTH'((13'(job.tile_y) << layout.tile_height_log2) + 13'(row));
    burst.shape.unresolved = unresolved;
    burst.shape.sample = sample;

    // Place a scratch row by its sample, inside the tile's scratch area
    if (unresolved) begin
      burst.offset = scratch_area
          + addr_t'(scratch_surface(depth, layout.target_base[surface[1:0]], pass.derived.color_footprint));
      burst.pitch = 24'(1) << (4'(layout.tile_width_log2) + 4'(bytes_log2));
      burst.row_abs = (PIXEL_COORD_WIDTH'(sample) << layout.tile_height_log2) + PIXEL_COORD_WIDTH'(row);
    end
    burst.shape.depth = depth;
    burst.shape.format = format;
    burst.shape.samples_log2 = layout.samples_log2;
    burst.shape.tile_width_log2 = layout.tile_width_log2;
    burst.shape.tile_height_log2 = layout.tile_height_log2;
    burst.shape.row = row;
    burst.shape.width = width;
    burst.shape.first_beat = '0;
    burst.shape.beats_m1 = 3'(((9'(width) << bytes_log2) - 9'd1) >> 5);
    burst.shape.blocked = blocked;
    burst.shape.rows = rows;

    // Address a granule from its block column and the rows above it in the block
    if (blocked) begin
      block_column = PIXEL_COORD_WIDTH'((13'(job.tile_x) << (layout.tile_width_log2 - 3'd4))
          + 13'(column));
      burst.shape.beats_m1 = 3'd7;
      burst.shape.first_beat = 3'(column) << (bytes_log2 - 2'd1);
      burst.offset = (depth ? pass.desc.depth_base : pass.desc.target[surface[1:0]].base)
          + blocked_offset(block_column, row, bytes_log2);
      burst.row_abs = PIXEL_COORD_WIDTH'((13'(job.tile_y) << layout.tile_height_log2) + 13'({row[4], 4'd0}));
    end
    burst.shape.color_base = color_word(layout, job.slot, surface[1:0], 6'd0, 2'd0);
    burst.shape.depth_base = depth_word(layout, job.zs_slot, 6'd0, 2'd0);
    burst.shape.stencil_base = stencil_word(layout, job.zs_slot, 6'd0);
    return burst;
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
