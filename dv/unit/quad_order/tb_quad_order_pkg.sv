// Quad dispatch and order testbench model

package tb_quad_order_pkg;

  import bkn_pkg::*;

  // Random numbers from a named seed
  class tb_random;
    longint unsigned state;

    function new(string name);
      state = 64'hCBF2_9CE4_8422_2325;
      for (int index = 0; index < name.len(); index++) begin
        state = (state ^ longint'(name[index])) * 64'h0000_0100_0000_01B3;
      end
      if (state == 0) state = 1;
    endfunction

    function automatic longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Uniform in [0, limit)
    function automatic int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    // Uniform in [low, high]
    function automatic int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    // True with the given percentage
    function automatic bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // One item of a lane's stream from the depth unit
  typedef struct {
    int         id;
    pair_kind_e kind;
    int         tile;
    int         prim;
    int         copy;
    int         slot;
    int         tile_x;
    int         tile_y;
    int         qx;
    int         qy;
    quad_mask_t mask;
    int         state;
    bit         front;
    bit         late;
    int         stamp;
  } item_t;

  // Words of one beat in the tile buffer, from the specification's Quad return section
  function automatic int expected_interval(pass_t pass, state_t state, bit late);
    int samples;
    int words;
    samples = int'(sample_count(pass.desc.samples));
    words   = 1;
    for (int target = 0; target <= int'(pass.desc.targets_m1); target++) begin
      int bytes;
      int target_words;
      bytes = int'(format_bytes(pass.desc.target[target].format));
      target_words = (4 * samples * bytes + 31) / 32;
      if (pass.desc.target[target].format == FORMAT_R32F && state.blend[target].enable) begin
        target_words = 2 * target_words;
      end
      if (target_words > words) words = target_words;
    end
    if (late && ((4 * samples * 4 + 31) / 32) > words) words = (4 * samples * 4 + 31) / 32;
    return words;
  endfunction

  // Samples that exist at the pass's sample count
  function automatic quad_mask_t sample_mask_limit(samples_e samples);
    case (samples)
      SAMPLES_2: return 16'h3333;
      SAMPLES_4: return 16'hFFFF;
      default:   return 16'h1111;
    endcase
  endfunction

  // Every sample of a discarded pixel goes
  function automatic quad_mask_t discard_mask(logic [3:0] discard);
    quad_mask_t mask;
    for (int pixel = 0; pixel < 4; pixel++) mask[4*pixel+:4] = {4{discard[pixel]}};
    return mask;
  endfunction

  // Render target size in quads along each axis of a tile
  function automatic int tile_quads_x(tile_size_e size);
    return int'(tile_width(size)) / 2;
  endfunction

  function automatic int tile_quads_y(tile_size_e size);
    return int'(tile_height(size)) / 2;
  endfunction

endpackage
