// Depth and stencil unit types

package bkn_zs_pkg;

  import bkn_pkg::*;

  // Samples of one depth word and bytes of one RAM word
  localparam int unsigned WORD_SAMPLES = RAM_WORD_WIDTH / 32;
  localparam int unsigned WORD_BYTES = RAM_WORD_WIDTH / 8;
  localparam int unsigned D24_MASK_BITS = 24;
  localparam logic [31:0] D24_MAX = 32'h00FF_FFFF;

  // Late-Z pending counts, one per quad position of a lane
  localparam int unsigned POSITION_WIDTH = $clog2(DEPTH_LANE_WORDS) + 1;
  localparam int unsigned POSITIONS = 1 << POSITION_WIDTH;
  localparam int unsigned PENDING_WIDTH = TAG_WIDTH + 1;

  typedef logic [WORD_BYTES-1:0] byte_mask_t;
  typedef logic [POSITION_WIDTH-1:0] position_t;
  typedef logic [PENDING_WIDTH-1:0] pending_t;

  // Write port contents, also merged into reads of the same word
  typedef struct packed {
    logic       valid;
    logic [7:0] addr;
    ram_word_t  data;
    byte_mask_t mask;
  } write_t;

  function automatic ram_word_t merge(ram_word_t word, logic [7:0] addr, write_t write);
    ram_word_t result;
    result = word;
    if (write.valid && write.addr == addr) begin
      for (int index = 0; index < WORD_BYTES; index++) begin
        if (write.mask[index]) result[8*index+:8] = write.data[8*index+:8];
      end
    end
    return result;
  endfunction

  // Depth and stencil fields of a state record
  typedef struct packed {
    logic           depth_enable;
    compare_e       depth_func;
    logic           depth_write;
    logic           stencil_enable;
    logic           writes_depth;
    logic           may_discard;
    stencil_state_t front;
    stencil_state_t back;
  } zs_state_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The record arrives whole and only its depth and stencil fields are kept
  function automatic zs_state_t zs_state_of(state_t state);
    zs_state_t result;
    result.depth_enable = state.depth_enable;
    result.depth_func = state.depth_func;
    result.depth_write = state.depth_write;
    result.stencil_enable = state.stencil_enable;
    result.writes_depth = state.writes_depth;
    result.may_discard = state.may_discard;
    result.front = state.front;
    result.back = state.back;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare incoming against stored
  function automatic logic compare(compare_e func, logic [31:0] incoming, logic [31:0] stored);
    case (func)
      FUNC_NEVER: return 1'b0;
      FUNC_LESS: return incoming < stored;
      FUNC_EQUAL: return incoming == stored;
      FUNC_LEQUAL: return incoming <= stored;
      FUNC_GREATER: return incoming > stored;
      FUNC_NOTEQUAL: return incoming != stored;
      FUNC_GEQUAL: return incoming >= stored;
      default: return 1'b1;
    endcase
  endfunction

  // Apply a stencil operation through the write mask
  function automatic logic [7:0] stencil_update(stencil_op_e op, logic [7:0] old,
                                                logic [7:0] reference, logic [7:0] write_mask);
    logic [7:0] result;
    case (op)
      STENCIL_ZERO: result = 8'd0;
      STENCIL_REPLACE: result = reference;
      STENCIL_INCR_SAT: result = (old == 8'hFF) ? old : old + 8'd1;
      STENCIL_DECR_SAT: result = (old == 8'h00) ? old : old - 8'd1;
      STENCIL_INVERT: result = ~old;
      STENCIL_INCR_WRAP: result = old + 8'd1;
      STENCIL_DECR_WRAP: result = old - 8'd1;
      default: result = old;
    endcase
    return (old & ~write_mask) | (result & write_mask);
  endfunction

  // Slots per bank as a shift
  function automatic logic [2:0] slots_log2(logic [4:0] slots_per_bank);
    case (slots_per_bank)
      5'd2: return 3'd1;
      5'd4: return 3'd2;
      5'd8: return 3'd3;
      5'd16: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Raster index of the quad among the lane's positions of its tile, from quad coordinate bits [3:1]
  function automatic logic [5:0] lane_quad_index(tile_size_e tile_size, logic [2:0] column,
                                                 logic [2:0] row);
    case (tile_size)
      TILE_16X16: return {2'b00, row[1:0], column[1:0]};
      TILE_32X16: return {1'b0, row[1:0], column};
      default: return {row, column};
    endcase
  endfunction

  // A quad position is named by its first depth word, and at 1x by the half of that word.
  // Without a depth attachment positions may alias, which only demotes more quads.
  function automatic position_t position_of(bkn_tile_buffer_pkg::layout_t layout, tile_slot_t slot,
                                            quad_coord_t qx, quad_coord_t qy);
    logic [5:0] quad;
    quad = bkn_tile_buffer_pkg::lane_quad_index(layout, qx, qy);
    return {bkn_tile_buffer_pkg::depth_word(layout, slot, quad, 2'd0),
            (layout.samples_log2 == 2'd0) && quad[0]};
  endfunction

  // Clamp an interpolated depth to the attachment's range
  function automatic logic [31:0] sum_clamp(logic int_mode, logic [31:0] value);
    if (!int_mode) return bkn_tile_buffer_pkg::depth_clamp(value);
    return value[31] ? '0 : (value > D24_MAX) ? D24_MAX : value;
  endfunction

  // Convert a shader depth to the attachment's format
  function automatic logic [31:0] shader_depth(logic int_mode, fp32_t value);
    if (int_mode) return {8'd0, bkn_tile_buffer_pkg::depth_to_d24(value)};
    return bkn_tile_buffer_pkg::depth_clamp(value);
  endfunction

endpackage
