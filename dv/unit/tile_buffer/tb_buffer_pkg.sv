// Tile buffer testbench helpers

package tb_buffer_pkg;

  import bkn_pkg::*;

  // Placement of a pass copy, written from the tile buffer description
  typedef struct {
    int            samples;
    int            tile_width;
    int            tile_height;
    int            targets;
    color_format_e format[4];
    int            quad_bytes[4];
    int            region_base[4];
    int            slots;
    int            slot_words;
    depth_format_e depth_format;
  } layout_t;

  function automatic int bytes_of(color_format_e format);
    return (format == FORMAT_RGBA16F) ? 8 : 4;
  endfunction

  function automatic layout_t layout_of(pass_t pass);
    layout_t layout;
    int      base;
    layout.samples = 1 << pass.desc.samples;
    layout.tile_width = (pass.desc.tile_size == TILE_16X16) ? 16 : 32;
    layout.tile_height = (pass.desc.tile_size == TILE_32X32) ? 32 : 16;
    layout.targets = int'(pass.desc.targets_m1) + 1;
    layout.slots = int'(pass.derived.slots_per_bank);
    layout.slot_words = 512 / layout.slots;
    layout.depth_format = pass.desc.depth_format;
    base = 0;
    for (int target = 0; target < 4; target++) begin
      layout.format[target] = pass.desc.target[target].format;
      layout.quad_bytes[target] = 4 * layout.samples * bytes_of(layout.format[target]);
      layout.region_base[target] = base;
      if (target < layout.targets)
        base += layout.tile_width * layout.tile_height / 16 * layout.quad_bytes[target] / 32;
      else base = 512;
    end
    return layout;
  endfunction

  // Slots per bank as the scheduler chooses them
  function automatic int slots_for(pass_t pass);
    int footprint;
    int depth_footprint;
    int pixels;
    int slots;
    pixels = ((pass.desc.tile_size == TILE_16X16) ? 16 : 32) * ((pass.desc.tile_size == TILE_32X32) ? 32 : 16)
        * (1 << pass.desc.samples);
    footprint = 0;
    for (int target = 0; target <= int'(pass.desc.targets_m1); target++) begin
      footprint += pixels * bytes_of(pass.desc.target[target].format);
    end
    case (pass.desc.depth_format)
      DEPTH_D24S8: depth_footprint = pixels * 4;
      DEPTH_D32F_S8: depth_footprint = pixels * 8;
      default: depth_footprint = 0;
    endcase
    slots = 16;
    while ((slots * footprint > 65536) || (slots * depth_footprint > 16384)) slots = slots / 2;
    return slots;
  endfunction

  function automatic int color_footprint(pass_t pass);
    int pixels;
    int footprint;
    pixels = ((pass.desc.tile_size == TILE_16X16) ? 16 : 32) * ((pass.desc.tile_size == TILE_32X32) ? 32 : 16)
        * (1 << pass.desc.samples);
    footprint = 0;
    for (int target = 0; target <= int'(pass.desc.targets_m1); target++) begin
      footprint += pixels * bytes_of(pass.desc.target[target].format);
    end
    return footprint;
  endfunction

  function automatic int depth_footprint(pass_t pass);
    int pixels;
    pixels = ((pass.desc.tile_size == TILE_16X16) ? 16 : 32) * ((pass.desc.tile_size == TILE_32X32) ? 32 : 16)
        * (1 << pass.desc.samples);
    case (pass.desc.depth_format)
      DEPTH_D24S8: return pixels * 4;
      DEPTH_D32F_S8: return pixels * 8;
      default: return 0;
    endcase
  endfunction

  // Depth clear converted like a shader depth
  function automatic logic [31:0] clamp_depth(logic [31:0] value);
    if ((value[30:23] == 8'hFF) && (value[22:0] != 0)) return 0;
    if (value[31]) return 0;
    if (value > 32'h3F80_0000) return 32'h3F80_0000;
    return value;
  endfunction

  function automatic logic [23:0] depth_d24(logic [31:0] value);
    logic   [31:0] clamped;
    real           magnitude;
    real           scaled;
    real           fraction;
    longint        integral;
    clamped = clamp_depth(value);
    if (clamped[30:23] == 0) magnitude = real'(clamped[22:0]) * tb_blend_pkg::power2(-149);
    else
      magnitude = real'({1'b1, clamped[22:0]}) * tb_blend_pkg::power2(int'(clamped[30:23]) - 150);
    scaled   = magnitude * 16777215.0;
    integral = longint'($floor(scaled));
    fraction = scaled - real'(integral);
    if ((fraction > 0.5) || ((fraction == 0.5) && integral[0])) integral++;
    return 24'(integral);
  endfunction

  // Depth values that reach the clamp and the rounding
  function automatic logic [31:0] depth_value(int choice, int unsigned bits);
    case (choice % 8)
      0: return 32'h3F80_0000;
      1: return 32'h7FC0_0000;
      2: return 32'hBF00_0000;
      3: return 32'h4000_0000;
      4: return 32'h0000_0003;
      5: return 32'h3300_0000;
      default: return {2'b00, 1'b1, 29'(bits)} & 32'h3F7F_FFFF;
    endcase
  endfunction

endpackage
