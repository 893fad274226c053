// Pass set-up in memory and in the reference model

package bkn_tb_pass_pkg;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;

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

  // Kept in a class so that Verilator compiles each step once
  class pass_builder;

    // Mirror a word into the testbench memory and the model's image
    static function void preload32(addr_t address, logic [31:0] data);
      memory_write32(address, data);
      bkn_dpi_mem_write32(longint'(address), data);
    endfunction

    // Noise in every byte of a buffer, so that each stored word must be written
    static function void preload_noise(random_source random, addr_t base, int unsigned pitch,
                                       int unsigned height);
      for (int unsigned offset = 0; offset < pitch * height; offset += 4)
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
      pass.depth_clear = 32'h3f80_0000;
      pass.stencil_clear = 8'h00;
      pass.pass_id = pass_id;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target_base[t]   = TARGET_BASE + TARGET_STRIDE * t;
        pass.target_format[t] = 0;
        pass.target_pitch[t]  = (width * 4 + 255) / 256 * 256;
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
          preload_noise(random, pass.target_base[t], pass.target_pitch[t], pass.height);
      end
      if (pass.depth_format != 0 && (pass.depth_load || !pass.depth_discard))
        preload_noise(random, pass.depth_base, pass.depth_pitch, pass.height);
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

endpackage
