// Tile buffer layout

package bkn_tile_buffer_pkg;

  import bkn_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  // Sizes and constants shared by the tile buffer units, each using a subset

  // Words of one lane RAM bank
  localparam int unsigned WORD_BYTES = RAM_WORD_WIDTH / 8;
  localparam int unsigned COLOR_BANK_WORDS = COLOR_LANE_WORDS / BANKS;
  localparam int unsigned DEPTH_BANK_WORDS = DEPTH_LANE_WORDS / BANKS;
  localparam int unsigned STENCIL_BANK_WORDS = STENCIL_LANE_WORDS / BANKS;
  localparam int unsigned COLOR_BANK_BITS = $clog2(COLOR_BANK_WORDS);
  localparam int unsigned DEPTH_BANK_BITS = $clog2(DEPTH_BANK_WORDS);
  localparam int unsigned STENCIL_BANK_BITS = $clog2(STENCIL_BANK_WORDS);
  localparam int unsigned BANK_SLOTS = TILE_SLOTS / BANKS;
  localparam int unsigned BANK_SLOT_WIDTH = $clog2(BANK_SLOTS);

  // Colour slots of a 32-bit word and of a 64-bit word
  localparam int unsigned NARROW_SLOTS = RAM_WORD_WIDTH / 32;
  localparam int unsigned WIDE_SLOTS = RAM_WORD_WIDTH / 64;

  // Surfaces of a store or load: the targets, then depth
  localparam int unsigned SURFACES = MAX_TARGETS + 1;
  localparam int unsigned SURFACE_DEPTH = MAX_TARGETS;

  localparam fp16_t F16_ZERO = 16'h0000;
  localparam fp16_t F16_ONE = 16'h3C00;
  localparam fp16_t F16_NAN = 16'h7E00;
  localparam fp32_t F32_ONE = 32'h3F80_0000;
  localparam fp32_t F32_NAN = 32'h7FC0_0000;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [WORD_BYTES-1:0] word_mask_t;
  typedef logic [COLOR_BANK_BITS:0] region_t;

  // Placement of one pass copy in the tile buffer
  typedef struct packed {
    logic [1:0]                      samples_log2;
    logic [2:0]                      quads_log2;
    logic [2:0]                      slots_log2;
    logic [2:0]                      zs_slots_log2;
    logic [1:0]                      targets_m1;
    color_format_e [MAX_TARGETS-1:0] format;
    region_t [MAX_TARGETS-1:0]       target_base;
    logic [MAX_TARGETS-1:0][2:0]     quad_bytes_log2;
    depth_format_e                   depth_format;
    logic [2:0]                      tile_width_log2;
    logic [2:0]                      tile_height_log2;
  } layout_t;

  // Word and byte of a quad inside a region
  typedef struct packed {
    logic [COLOR_BANK_BITS-1:0] word;
    logic [4:0]                 byte_offset;
  } quad_place_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The helpers take whole structures and coordinates and use only some of their bits
  function automatic logic [2:0] slots_log2_of(logic [4:0] slots_per_bank);
    case (slots_per_bank)
      5'd2: return 3'd1;
      5'd4: return 3'd2;
      5'd8: return 3'd3;
      5'd16: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [1:0] bytes_log2_of(color_format_e format);
    return (format == FORMAT_RGBA16F) ? 2'd3 : 2'd2;
  endfunction

  function automatic logic is_wide(color_format_e format);
    return format == FORMAT_RGBA16F;
  endfunction

  function automatic logic is_unorm(color_format_e format);
    return (format == FORMAT_RGBA8) || (format == FORMAT_RGB10A2);
  endfunction

  // Derive the placement from the pass
  function automatic layout_t layout_of(pass_t pass);
    layout_t    layout;
    region_t    base;
    logic [3:0] region_log2;
    layout.samples_log2 = pass.desc.samples;
    layout.tile_width_log2 = (pass.desc.tile_size == TILE_16X16) ? 3'd4 : 3'd5;
    layout.tile_height_log2 = (pass.desc.tile_size == TILE_32X32) ? 3'd5 : 3'd4;
    layout.quads_log2 = layout.tile_width_log2 + layout.tile_height_log2 - 3'd4;
    layout.slots_log2 = slots_log2_of(pass.derived.slots_per_bank);
    layout.zs_slots_log2 = slots_log2_of(pass.derived.zs_slots_per_bank);
    layout.targets_m1 = pass.desc.targets_m1;
    layout.depth_format = pass.desc.depth_format;
    base = '0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      layout.format[t] = pass.desc.target[t].format;
      layout.quad_bytes_log2[t] = 3'd2 + 3'(pass.desc.samples) +
          3'(bytes_log2_of(pass.desc.target[t].format));
      layout.target_base[t] = base;
      region_log2 = 4'(layout.quads_log2) + 4'(layout.quad_bytes_log2[t]) - 4'd5;
      if (2'(t) <= pass.desc.targets_m1) base = base + (region_t'(1) << region_log2);
      else base = region_t'(COLOR_BANK_WORDS);
    end
    return layout;
  endfunction

  // Raster index of a quad among the lane's positions of its tile
  function automatic logic [5:0] lane_quad_index(layout_t layout, quad_coord_t qx, quad_coord_t qy);
    logic [2:0] column;
    logic [2:0] row;
    column = (layout.tile_width_log2 == 3'd4) ? {1'b0, qx[2:1]} : qx[3:1];
    row = (layout.tile_height_log2 == 3'd4) ? {1'b0, qy[2:1]} : qy[3:1];
    return (layout.tile_width_log2 == 3'd4) ? {1'b0, row, column[1:0]} : {row, column};
  endfunction

  // A quad of 2^n bytes starts at byte q * 2^n of its region
  function automatic quad_place_t quad_place(logic [5:0] quad, logic [2:0] quad_bytes_log2);
    quad_place_t place;
    logic [12:0] byte_position;
    byte_position = 13'(quad) << quad_bytes_log2;
    place.word = COLOR_BANK_BITS'(byte_position >> 5);
    place.byte_offset = byte_position[4:0];
    return place;
  endfunction

  // First word of a slot inside its bank
  function automatic logic [COLOR_BANK_BITS-1:0] slot_base(tile_slot_t slot, logic [2:0] slots_log2,
                                                           int unsigned bank_bits);
    logic [COLOR_BANK_BITS-1:0] index;
    index = COLOR_BANK_BITS'(slot[BANK_SLOT_WIDTH-1:0]);
    return COLOR_BANK_BITS'(index << (bank_bits - 32'(slots_log2)));
  endfunction

  // Colour word of quad q, target t and word w of the quad
  function automatic color_addr_t color_word(layout_t layout, tile_slot_t slot, logic [1:0] target,
                                             logic [5:0] quad, logic [1:0] word);
    quad_place_t                       place;
    logic        [COLOR_BANK_BITS-1:0] offset;
    place = quad_place(quad, layout.quad_bytes_log2[target]);
    offset = slot_base(slot, layout.slots_log2, COLOR_BANK_BITS) +
        COLOR_BANK_BITS'(layout.target_base[target]) + place.word + COLOR_BANK_BITS'(word);
    return {slot[TILE_SLOT_WIDTH-1], offset};
  endfunction

  // Depth word of a depth-stencil slot: four bytes per sample
  function automatic depth_addr_t depth_word(layout_t layout, tile_slot_t slot, logic [5:0] quad,
                                             logic [1:0] word);
    quad_place_t                       place;
    logic        [DEPTH_BANK_BITS-1:0] offset;
    place = quad_place(quad, 3'd4 + 3'(layout.samples_log2));
    offset = DEPTH_BANK_BITS'(slot_base(slot, layout.zs_slots_log2, DEPTH_BANK_BITS)) +
        DEPTH_BANK_BITS'(place.word) + DEPTH_BANK_BITS'(word);
    return {slot[TILE_SLOT_WIDTH-1], offset};
  endfunction

  // Stencil word of D32F_S8X24: one byte per sample
  function automatic stencil_addr_t stencil_word(layout_t layout, tile_slot_t slot,
                                                 logic [5:0] quad);
    quad_place_t                         place;
    logic        [STENCIL_BANK_BITS-1:0] offset;
    place = quad_place(quad, 3'd2 + 3'(layout.samples_log2));
    offset = STENCIL_BANK_BITS'(slot_base(slot, layout.zs_slots_log2, STENCIL_BANK_BITS)) +
        STENCIL_BANK_BITS'(place.word);
    return {slot[TILE_SLOT_WIDTH-1], offset};
  endfunction

  // Item (pixel * samples + sample) held at a byte of a quad's words, or -1 outside the quad
  function automatic int item_at(int unsigned word, int unsigned byte_index,
                                 int unsigned quad_offset, int unsigned bytes_log2,
                                 int unsigned samples_log2);
    int position;
    position = int'(32 * word + byte_index) - int'(quad_offset);
    if (position < 0) return -1;
    if ((position >> bytes_log2) >= (4 << samples_log2)) return -1;
    return position >> bytes_log2;
  endfunction

  // Clear values are converted like a shader depth
  function automatic fp32_t depth_clamp(fp32_t value);
    if ((value[30:23] == 8'hFF) && (value[22:0] != '0)) return '0;
    if (value[31]) return '0;
    if (value > F32_ONE) return F32_ONE;
    return value;
  endfunction

  function automatic logic [23:0] depth_to_d24(fp32_t value);
    fp32_t              clamped;
    logic        [63:0] product;
    logic        [63:0] kept;
    logic        [63:0] rest;
    logic        [63:0] half;
    int unsigned        shift;
    clamped = depth_clamp(value);
    // Below 2^-25 the scaled value rounds to zero
    if (clamped[30:23] < 8'd102) return '0;
    // Scale the significand by 2^24 - 1 exactly, then round to an integer
    product = ({40'd0, 1'b1, clamped[22:0]} << 24) - {40'd0, 1'b1, clamped[22:0]};
    shift = 150 - 32'(clamped[30:23]);
    kept = product >> shift;
    rest = product & ((64'd1 << shift) - 64'd1);
    half = 64'd1 << (shift - 1);
    if ((rest > half) || ((rest == half) && kept[0])) kept = kept + 64'd1;
    return kept[23:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
