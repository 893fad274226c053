// Pass set-up in memory and in the reference model

package bkn_tb_pass_pkg;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;
  import bkn_tb_scene_pkg::*;

  // Memory map of every pass
  localparam addr_t RING_BASE = 40'h00_1000_0000;
  localparam int unsigned RING_ENTRIES = 4;
  localparam addr_t STATE_BASE = 40'h00_1001_0000;
  localparam addr_t POOL_BASE = 40'h00_2000_0000;
  localparam int unsigned POOL_BYTES = 8 << 20;
  localparam addr_t HEADER_BASE = 40'h00_3000_0000;
  localparam addr_t SCRATCH_BASE = 40'h00_4000_0000;
  localparam addr_t DEPTH_BASE = 40'h00_5000_0000;
  localparam addr_t TARGET_BASE = 40'h00_6000_0000;
  localparam addr_t TARGET_STRIDE = 40'h00_0100_0000;
  localparam int unsigned COLOR_FOOTPRINT_BYTES = 65536;
  localparam int unsigned DEPTH_FOOTPRINT_BYTES = 16384;

  // Kept in a class so that Verilator compiles each step once
  class pass_builder;

    // Mirror a word into the testbench memory and the model's image
    static function void preload32(addr_t address, logic [31:0] data);
      memory_write32(address, data);
      bkn_dpi_mem_write32(longint'(address), data);
    endfunction

    // Noise in every byte of a buffer, so that each stored word must be written
    static function void preload_noise(random_source random, addr_t base, int unsigned pitch,
                                       int unsigned height, bit blocked = 0);
      for (int unsigned offset = 0; offset < surface_bytes(pitch, height, blocked); offset += 4)
      preload32(base + addr_t'(offset), random.next());
    endfunction

    static function pass_config_t make_pass(int unsigned width, int unsigned height,
                                            int unsigned tile_size, int unsigned depth_format,
                                            logic [31:0] pass_id);
      pass_config_t pass;
      pass.tile_size = tile_size;
      pass.samples = 0;
      pass.targets = 1;
      pass.depth_format = depth_format;
      pass.tile_order = 0;
      pass.strip_mode = 0;
      pass.hiz_off = 0;
      pass.strip_rows = 1;
      pass.width = width;
      pass.height = height;
      pass.scissor_x0 = 0;
      pass.scissor_y0 = 0;
      pass.scissor_x1 = width;
      pass.scissor_y1 = height;
      pass.color_load = '0;
      pass.color_discard = '0;
      pass.depth_load = 0;
      pass.depth_discard = 0;
      pass.large_threshold = 0;
      pass.state_base = STATE_BASE;
      pass.state_count = 1;
      pass.pool_base = POOL_BASE;
      pass.pool_bytes = POOL_BYTES;
      pass.header_base = HEADER_BASE;
      pass.scratch_base = SCRATCH_BASE;
      pass.depth_base = DEPTH_BASE;
      pass.depth_pitch = (width * ((depth_format == 2) ? 8 : 4) + 255) / 256 * 256;
      pass.depth_layout = 0;
      pass.depth_clear = 32'h3f80_0000;
      pass.stencil_clear = 8'h00;
      pass.pass_id = pass_id;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target_base[t]   = TARGET_BASE + TARGET_STRIDE * t;
        pass.target_format[t] = 0;
        pass.target_pitch[t]  = (width * 4 + 255) / 256 * 256;
        pass.target_layout[t] = 0;
        pass.target_clear[t]  = 64'h0000_0000_8040_2010;
      end
      pass.header_bytes  = header_area_bytes(pass);
      pass.scratch_bytes = scratch_area_bytes(pass);
      return pass;
    endfunction

    // Descriptor, state table and buffers in memory, then the pass opened in the model
    static function int load(pass_config_t pass, state_config_t states[STATES], int unsigned index,
                             random_source random);
      load_memory(pass, states, index, random);
      return bkn_dpi_begin_pass(longint'(RING_BASE + addr_t'(256 * index)));
    endfunction

    // Descriptor, state table and buffers in memory, with the model's pass left closed
    static function void load_memory(pass_config_t pass, state_config_t states[STATES],
                                     int unsigned index, random_source random);
      logic [31:0] words[64];
      logic [31:0] record[16];
      addr_t entry = RING_BASE + addr_t'(256 * index);
      descriptor_words(pass, words);
      foreach (words[i]) preload32(entry + addr_t'(4 * i), words[i]);
      for (int s = 0; s < pass.state_count; s++) begin
        state_words(states[s], record);
        foreach (record[i]) preload32(pass.state_base + addr_t'(64 * s + 4 * i), record[i]);
      end

      // Buffers that are neither loaded nor stored are left alone
      for (int t = 0; t < pass.targets; t++) begin
        if (pass.color_load[t] || !pass.color_discard[t])
          preload_noise(random, pass.target_base[t], pass.target_pitch[t], pass.height,
                        pass.target_layout[t]);
      end
      if (pass.depth_format != 0 && (pass.depth_load || !pass.depth_discard))
        preload_noise(random, pass.depth_base, pass.depth_pitch, pass.height, pass.depth_layout);
    endfunction

    static function void describe(pass_config_t pass);
      note("test", $sformatf(
           "pass 0x%0h: %0dx%0d, tile %0dx%0d, %0dx, %0d target(s), depth format %0d, %0s binning",
           pass.pass_id,
           pass.width,
           pass.height,
           tile_width_of(
               pass
           ),
           tile_height_of(
               pass
           ),
           sample_count_of(
               pass
           ),
           pass.targets,
           pass.depth_format,
           pass.strip_mode ? "strip" : "frame"
           ));
    endfunction

  endclass

  // Random modes, formats and states of the mode tests
  class mode_builder;

    // A finite value of each format, for clear colours
    static function logic [63:0] random_clear(random_source random, int unsigned format);
      logic [31:0] bits = random.next();
      case (format)
        2: return {shader_channel(16'(random.next())), shader_channel(16'(random.next())),
                   shader_channel(16'(random.next())), shader_channel(16'(random.next()))};
        3: return 64'({bits[31], 8'(random.range(100, 127)), bits[22:0]});
        default: return 64'(random.next());
      endcase
    endfunction

    static function void set_target(random_source random, ref pass_config_t pass,
                                    input int unsigned t, input int unsigned format);
      pass.target_format[t] = format;
      pass.target_pitch[t]  = (pass.width * format_bytes_of(format) + 255) / 256 * 256;
      pass.target_clear[t]  = random_clear(random, format);
    endfunction

    // Pitches and areas that depend on the modes
    static function void finish_layout(ref pass_config_t pass);
      pass.depth_pitch   = (pass.width * ((pass.depth_format == 2) ? 8 : 4) + 255) / 256 * 256;
      pass.header_bytes  = header_area_bytes(pass);
      pass.scratch_bytes = scratch_area_bytes(pass);
    endfunction

    // Layout of each target (a bit per target) and of depth, with the least pitches they allow
    static function void set_layouts(ref pass_config_t pass, input logic [3:0] targets_blocked,
                                     input bit depth_blocked);
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target_layout[t] = targets_blocked[t];
        pass.target_pitch[t] = surface_pitch(pass.width, format_bytes_of(pass.target_format[t]),
                                             targets_blocked[t]);
      end
      pass.depth_layout = depth_blocked;
      pass.depth_pitch = surface_pitch(pass.width, (pass.depth_format == 2) ? 8 : 4, depth_blocked);
    endfunction

    static function bit fits(pass_config_t pass);
      return color_footprint_of(pass) <= COLOR_FOOTPRINT_BYTES &&
          depth_footprint_of(pass) <= DEPTH_FOOTPRINT_BYTES;
    endfunction

    // Choose every mode given as negative, then formats that fit the footprints. A format of -1
    // draws from all four, and -2 from the UNORM formats alone.
    static function void random_modes(random_source random, ref pass_config_t pass,
                                      input int tile_size, input int samples, input int targets,
                                      input int format, input int depth_format,
                                      input int tile_order);
      int unsigned tries = 0;
      pass.tile_size = (tile_size < 0) ? random.range(0, 2) : tile_size;
      pass.samples = (samples < 0) ? random.range(0, 2) : samples;
      pass.targets = (targets < 0) ? random.range(1, MAX_TARGETS) : targets;
      pass.depth_format = (depth_format < 0) ? random.range(0, 2) : depth_format;
      pass.tile_order = (tile_order < 0) ? random.range(0, 2) : tile_order;
      pass.strip_rows = random.range(1, 3);

      // Draw formats until the colour footprint fits, and fall back to RGBA8
      do begin
        for (int t = 0; t < pass.targets; t++)
        set_target(random, pass, t, (format >= 0) ? format : random.range(0, (format == -1) ? 3 : 1));
        tries++;
      end while (color_footprint_of(pass) > COLOR_FOOTPRINT_BYTES && tries < 100);
      if (color_footprint_of(pass) > COLOR_FOOTPRINT_BYTES)
        for (int t = 0; t < pass.targets; t++) set_target(random, pass, t, 0);
      if (depth_footprint_of(pass) > DEPTH_FOOTPRINT_BYTES) pass.depth_format = 1;
      pass.depth_clear = 32'h3f00_0000 + (random.next() & 32'h007f_ffff);
      pass.stencil_clear = 8'(random.next());
      finish_layout(pass);
    endfunction

    // Depth, stencil, blend and write masks of each state at random
    static function void random_states(random_source random, pass_config_t pass,
                                       ref state_config_t states[STATES], input int unsigned count);
      for (int s = 0; s < count; s++) begin
        states[s] = default_state();
        states[s].depth_enable = random.chance(80);
        states[s].depth_func = random.range(1, 7);
        states[s].depth_write = random.chance(70);
        states[s].stencil_enable = random.chance(30);
        for (int f = 0; f < 2; f++) begin
          states[s].stencil_func[f] = random.range(0, 7);
          states[s].fail_op[f] = random.range(0, 7);
          states[s].depth_fail_op[f] = random.range(0, 7);
          states[s].pass_op[f] = random.range(0, 7);
          states[s].reference[f] = 8'(random.next());
          states[s].read_mask[f] = 8'(random.next());
          states[s].write_mask[f] = 8'(random.next());
        end
        for (int t = 0; t < MAX_TARGETS; t++) begin
          states[s].blend_enable[t] = random.chance(60);
          states[s].src_color[t] = random.range(0, 14);
          states[s].dst_color[t] = random.range(0, 14);
          states[s].color_equation[t] = random.range(0, 4);
          states[s].src_alpha[t] = random.range(0, 14);
          states[s].dst_alpha[t] = random.range(0, 14);
          states[s].alpha_equation[t] = random.range(0, 4);
          states[s].color_mask[t] = random.chance(70) ? 4'hf : 4'(random.next());
        end
        for (int c = 0; c < 4; c++)
        states[s].blend_constant[c] = 32'h3e00_0000 + (random.next() & 32'h01ff_ffff);
      end
    endfunction

    // A random pass of four random states over random triangles of 16 to 800 pixels
    static function void random_plan(random_source random, ref pass_config_t pass,
                                     ref state_config_t states[STATES], ref stream_beat_t beats[$],
                                     input int tile_size, input int samples, input int targets,
                                     input int format, input int depth_format,
                                     input int tile_order, input int unsigned triangles);
      random_modes(random, pass, tile_size, samples, targets, format, depth_format, tile_order);
      random_states(random, pass, states, 4);
      pass.state_count = 4;
      scene_builder::random_scene(random, triangles, pass.width, pass.height, 16, 800, 4, beats);
    endfunction

    // Additive blend into every target, so a sample hit twice or missed changes the image
    static function state_config_t additive_state();
      state_config_t state = default_state();
      for (int t = 0; t < MAX_TARGETS; t++) begin
        state.blend_enable[t] = 1;
        state.src_color[t] = 1;
        state.dst_color[t] = 1;
        state.src_alpha[t] = 1;
        state.dst_alpha[t] = 1;
      end
      return state;
    endfunction

    static function string format_name(int unsigned format);
      case (format)
        0: return "RGBA8";
        1: return "RGB10A2";
        2: return "RGBA16F";
        default: return "R32F";
      endcase
    endfunction

    static function void describe_modes(pass_config_t pass);
      string formats = "";
      for (int t = 0; t < pass.targets; t++)
      formats = {formats, (t == 0) ? "" : " ", format_name(pass.target_format[t])};
      note("modes", $sformatf(
           "formats %0s, depth %0s, tile order %0s (strip rows %0d), footprints %0d and %0d bytes",
           formats,
           (pass.depth_format == 0) ? "none" : ((pass.depth_format == 1) ? "D24S8" : "D32F_S8X24"),
           (pass.tile_order == 0) ? "raster" : ((pass.tile_order == 1) ? "strip" : "Morton"),
           pass.strip_rows,
           color_footprint_of(
               pass
           ),
           depth_footprint_of(
               pass
           )
           ));
    endfunction

  endclass

endpackage
