// Testbench shared helpers

package bkn_tb_pkg;

  import bkn_pkg::*;

  // Failures of the whole testbench
  int unsigned error_count = 0;
  string first_error = "";

  // A self-test that provokes an error sets errors_expected and counts them instead
  bit errors_expected = 0;
  int unsigned expected_error_count = 0;

  // The test ends at this many errors, so that a broken block does not flood the log
  int unsigned error_limit = 40;

  // Figures short of their specification target. They are not errors, so that every other check
  // of the test still runs, but a test with one does not pass.
  int unsigned miss_count = 0;
  string first_miss = "";

  // Last line of every test
  function automatic void finish_test();
    if (error_count == 0 && miss_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else if (error_count == 0) begin
      $display("%0d targets missed", miss_count);
      $display("TEST MISSED TARGET: %s", first_miss);
      $fatal(1, "test missed a target");
    end else begin
      $display("%0d errors, %0d targets missed", error_count, miss_count);
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "test failed");
    end
  endfunction

  // Report a measured rate or latency that misses the specification's figure
  function automatic void target_miss(string source, string message);
    if (miss_count == 0) first_miss = {source, ": ", message};
    miss_count++;
    $display("%0t TARGET MISSED [%s] %s", $time, source, message);
  endfunction

  function automatic void fail(string source, string message);
    if (errors_expected) begin
      expected_error_count++;
      $display("%0t expected error [%s] %s", $time, source, message);
      return;
    end
    if (error_count == 0) first_error = {source, ": ", message};
    error_count++;
    $display("%0t ERROR [%s] %s", $time, source, message);
    if (error_count >= error_limit) begin
      $display("stopping after %0d errors", error_count);
      finish_test();
    end
  endfunction

  function automatic void note(string source, string message);
    $display("%0t [%s] %s", $time, source, message);
    // Flush each line so that a run stopped by its time limit still shows how far it got
    $fflush();
  endfunction

  // Seed names
  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c_9dc5;
    for (int i = 0; i < name.len(); i++) begin
      value = (value ^ 32'(name[i])) * 32'h0100_0193;
    end
    return value;
  endfunction

  function automatic string seed_name();
    string name;
    if (!$value$plusargs("seed_name=%s", name)) name = "default";
    return name;
  endfunction

  // Random source of one component, splitmix64
  class random_source;
    longint unsigned state;

    function new(string name);
      state = {32'h9e37_79b9, hash_name(name)};
    endfunction

    function int unsigned next();
      longint unsigned z;
      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z = z ^ (z >> 31);
      return z[31:0];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function int signed signed_range(int signed low, int signed high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // Shared sparse memory, one 256-bit line per 32 bytes
  typedef longint unsigned line_index_t;

  axi_data_t memory[line_index_t];
  int unsigned unwritten_reads = 0;

  function automatic axi_data_t unwritten_line(line_index_t index);
    return {8{32'hbad0_0000 | 32'(index[15:0])}};
  endfunction

  function automatic axi_data_t memory_read_line(addr_t address);
    line_index_t index = line_index_t'(address >> 5);
    if (memory.exists(index)) return memory[index];
    unwritten_reads++;
    return unwritten_line(index);
  endfunction

  function automatic void memory_write_line(addr_t address, axi_data_t data, axi_strb_t strobes);
    line_index_t index = line_index_t'(address >> 5);
    axi_data_t   line = memory.exists(index) ? memory[index] : unwritten_line(index);
    for (int b = 0; b < 32; b++) begin
      if (strobes[b]) line[8*b+:8] = data[8*b+:8];
    end
    memory[index] = line;
  endfunction

  function automatic logic [7:0] memory_read_byte(addr_t address);
    axi_data_t line = memory_read_line(address);
    return line[8*address[4:0]+:8];
  endfunction

  function automatic void memory_write_byte(addr_t address, logic [7:0] value);
    axi_data_t data = '0;
    data[8*address[4:0]+:8] = value;
    memory_write_line(address, data, axi_strb_t'(1) << address[4:0]);
  endfunction

  function automatic logic [31:0] memory_read32(addr_t address);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = memory_read_byte(address + addr_t'(b));
    return value;
  endfunction

  function automatic void memory_write32(addr_t address, logic [31:0] value);
    for (int b = 0; b < 4; b++) memory_write_byte(address + addr_t'(b), value[8*b+:8]);
  endfunction

  function automatic logic [63:0] memory_read64(addr_t address);
    return {memory_read32(address + 40'd4), memory_read32(address)};
  endfunction

  function automatic void memory_write64(addr_t address, logic [63:0] value);
    memory_write32(address, value[31:0]);
    memory_write32(address + 40'd4, value[63:32]);
  endfunction

  function automatic void memory_clear();
    memory.delete();
    unwritten_reads = 0;
  endfunction

  // Writes in flight on either manager, for the address ordering rules
  typedef struct {
    addr_t           low;
    addr_t           high;
    int unsigned     manager;
    longint unsigned serial;
  } write_region_t;

  write_region_t writes_in_flight[$];
  longint unsigned write_serial = 0;
  bit check_write_overlap = 1;
  bit check_read_after_write = 1;

  function automatic bit overlaps(addr_t low_a, addr_t high_a, addr_t low_b, addr_t high_b);
    return (low_a <= high_b) && (low_b <= high_a);
  endfunction

  function automatic longint unsigned write_issued(addr_t low, addr_t high, int unsigned manager);
    write_region_t region;
    foreach (writes_in_flight[i]) begin
      if (check_write_overlap && overlaps(
              low, high, writes_in_flight[i].low, writes_in_flight[i].high
          ))
        fail("memory", $sformatf(
             "write 0x%010h-0x%010h on m%0d overlaps a write still in flight at 0x%010h-0x%010h",
             low,
             high,
             manager,
             writes_in_flight[i].low,
             writes_in_flight[i].high
             ));
    end
    write_serial++;
    region.low = low;
    region.high = high;
    region.manager = manager;
    region.serial = write_serial;
    writes_in_flight.push_back(region);
    return write_serial;
  endfunction

  function automatic void write_done(longint unsigned serial);
    foreach (writes_in_flight[i]) begin
      if (writes_in_flight[i].serial == serial) begin
        writes_in_flight.delete(i);
        return;
      end
    end
  endfunction

  function automatic void read_issued(addr_t low, addr_t high, int unsigned manager);
    if (!check_read_after_write) return;
    foreach (writes_in_flight[i]) begin
      if (overlaps(low, high, writes_in_flight[i].low, writes_in_flight[i].high))
        fail("memory", $sformatf(
             "read 0x%010h-0x%010h on m%0d issued while a write to 0x%010h-0x%010h is in flight",
             low,
             high,
             manager,
             writes_in_flight[i].low,
             writes_in_flight[i].high
             ));
    end
  endfunction

  function automatic void writes_forget(int unsigned manager);
    for (int i = writes_in_flight.size() - 1; i >= 0; i--) begin
      if (writes_in_flight[i].manager == manager) writes_in_flight.delete(i);
    end
  endfunction

  // AXI transfers of the manager driver
  typedef struct {
    bit              is_write;
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic [3:0]      qos;
    axi_data_t       data[AXI_MAX_BEATS];
    axi_strb_t       strobes[AXI_MAX_BEATS];
    longint unsigned serial;
  } axi_request_t;

  typedef struct {
    axi_request_t    request;
    logic [1:0]      resp;
    axi_data_t       data[AXI_MAX_BEATS];
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
  } axi_completion_t;

  // One acknowledged write burst, as the memory model logs it
  typedef struct {
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    logic [1:0]      resp;
    longint unsigned request_cycle;
    longint unsigned response_cycle;
  } write_record_t;

  // Stream beats
  typedef struct packed {
    logic [TRI_TDATA_WIDTH-1:0] tdata;
    logic [TRI_TUSER_WIDTH-1:0] tuser;
    logic                       tlast;
  } stream_beat_t;

  typedef struct {
    int signed   x[3];
    int signed   y[3];
    logic [31:0] z[3];
    logic [31:0] prim_id;
    int unsigned state_id;
  } triangle_t;

  localparam int signed COORD_MIN = -(1 << 23);
  localparam int signed COORD_MAX = (1 << 23) - 1;

  function automatic stream_beat_t triangle_beat(triangle_t triangle, bit end_of_strip, bit last);
    stream_beat_t beat = '0;
    for (int v = 0; v < 3; v++) begin
      beat.tdata[80*v+:24] = triangle.x[v][23:0];
      beat.tdata[80*v+24+:24] = triangle.y[v][23:0];
      beat.tdata[80*v+48+:32] = triangle.z[v];
    end
    beat.tuser[31:0] = triangle.prim_id;
    beat.tuser[37:32] = triangle.state_id[5:0];
    beat.tuser[38] = end_of_strip;
    beat.tuser[39] = 1'b0;
    beat.tlast = last;
    return beat;
  endfunction

  function automatic stream_beat_t marker_beat(bit end_of_strip, bit last);
    stream_beat_t beat = '0;
    beat.tuser[38] = end_of_strip;
    beat.tuser[39] = 1'b1;
    beat.tlast = last;
    return beat;
  endfunction

  function automatic triangle_t beat_triangle(stream_beat_t beat);
    triangle_t triangle;
    for (int v = 0; v < 3; v++) begin
      triangle.x[v] = int'(signed'(beat.tdata[80*v+:24]));
      triangle.y[v] = int'(signed'(beat.tdata[80*v+24+:24]));
      triangle.z[v] = beat.tdata[80*v+48+:32];
    end
    triangle.prim_id  = beat.tuser[31:0];
    triangle.state_id = beat.tuser[37:32];
    return triangle;
  endfunction

  // Scene files: one beat per line
  //   tri PRIM STATE X0 Y0 Z0 X1 Y1 Z1 X2 Y2 Z2 [eos] [last]
  //   marker [eos] [last]
  // X and Y are pixels with up to eight fractional bits, Z is FP32 in hex.
  // Class methods are kept out of line by Verilator, unlike package functions.
  class scene_reader;
    static function void split_words(string line, ref string words[$]);
      string word = "";
      words.delete();
      for (int i = 0; i < line.len(); i++) begin
        byte c = line[i];
        if (c == "#") break;
        if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    static function bit parse_coordinate(string word, output int signed value);
      real pixels;
      real scaled;
      if ($sscanf(word, "%f", pixels) != 1) return 0;
      scaled = pixels * 256.0;
      value  = $rtoi(scaled);
      if ($itor(value) != scaled) return 0;
      return (value >= COORD_MIN) && (value <= COORD_MAX);
    endfunction

    static function int load_scene(string path, ref stream_beat_t beats[$]);
      int file;
      int line_number = 0;
      string line;
      string words[$];
      file = $fopen(path, "r");
      if (file == 0) begin
        fail("scene", $sformatf("cannot open %s", path));
        return -1;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        int first_flag;
        bit end_of_strip = 0;
        bit last = 0;
        line_number++;
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words[0] == "tri") first_flag = 12;
        else if (words[0] == "marker") first_flag = 1;
        else begin
          fail("scene", $sformatf("%s:%0d: unknown beat '%s'", path, line_number, words[0]));
          $fclose(file);
          return -1;
        end
        if (words.size() < first_flag) begin
          fail("scene", $sformatf("%s:%0d: too few fields", path, line_number));
          $fclose(file);
          return -1;
        end
        for (int i = first_flag; i < words.size(); i++) begin
          if (words[i] == "eos") end_of_strip = 1;
          else if (words[i] == "last") last = 1;
          else begin
            fail("scene", $sformatf("%s:%0d: unknown flag '%s'", path, line_number, words[i]));
            $fclose(file);
            return -1;
          end
        end
        if (words[0] == "marker") begin
          beats.push_back(marker_beat(end_of_strip, last));
        end else begin
          triangle_t triangle;
          bit ok = 1;
          ok &= ($sscanf(words[1], "%d", triangle.prim_id) == 1);
          ok &= ($sscanf(words[2], "%d", triangle.state_id) == 1);
          for (int v = 0; v < 3; v++) begin
            ok &= parse_coordinate(words[3+3*v], triangle.x[v]);
            ok &= parse_coordinate(words[4+3*v], triangle.y[v]);
            ok &= ($sscanf(words[5+3*v], "%h", triangle.z[v]) == 1);
          end
          if (!ok) begin
            fail("scene", $sformatf("%s:%0d: bad number", path, line_number));
            $fclose(file);
            return -1;
          end
          beats.push_back(triangle_beat(triangle, end_of_strip, last));
        end
      end
      $fclose(file);
      return beats.size();
    endfunction
  endclass

  function automatic bit parse_coordinate(string word, output int signed value);
    return scene_reader::parse_coordinate(word, value);
  endfunction

  function automatic int load_scene(string path, ref stream_beat_t beats[$]);
    return scene_reader::load_scene(path, beats);
  endfunction

  // Pass configuration, encoded as the descriptor of the specification
  typedef struct {
    int unsigned tile_size;
    int unsigned samples;
    int unsigned targets;
    int unsigned depth_format;
    int unsigned tile_order;
    bit          strip_mode;
    bit          hiz_off;
    int unsigned strip_rows;
    int unsigned width;
    int unsigned height;
    int unsigned scissor_x0;
    int unsigned scissor_y0;
    int unsigned scissor_x1;
    int unsigned scissor_y1;
    logic [3:0]  color_load;
    logic [3:0]  color_discard;
    bit          depth_load;
    bit          depth_discard;
    int unsigned large_threshold;
    addr_t       state_base;
    int unsigned state_count;
    addr_t       pool_base;
    int unsigned pool_bytes;
    addr_t       header_base;
    int unsigned header_bytes;
    addr_t       scratch_base;
    int unsigned scratch_bytes;
    addr_t       depth_base;
    int unsigned depth_pitch;
    bit          depth_layout;
    logic [31:0] depth_clear;
    logic [7:0]  stencil_clear;
    logic [31:0] pass_id;
    addr_t       target_base[MAX_TARGETS];
    int unsigned target_pitch[MAX_TARGETS];
    bit          target_layout[MAX_TARGETS];
    int unsigned target_format[MAX_TARGETS];
    logic [63:0] target_clear[MAX_TARGETS];
  } pass_config_t;

  function automatic int unsigned tile_width_of(pass_config_t pass);
    return (pass.tile_size == 0) ? 16 : 32;
  endfunction

  function automatic int unsigned tile_height_of(pass_config_t pass);
    return (pass.tile_size == 2) ? 32 : 16;
  endfunction

  function automatic int unsigned sample_count_of(pass_config_t pass);
    return 1 << pass.samples;
  endfunction

  function automatic int unsigned tiles_x_of(pass_config_t pass);
    return (pass.width + tile_width_of(pass) - 1) / tile_width_of(pass);
  endfunction

  function automatic int unsigned tiles_y_of(pass_config_t pass);
    return (pass.height + tile_height_of(pass) - 1) / tile_height_of(pass);
  endfunction

  function automatic int unsigned format_bytes_of(int unsigned format);
    return (format == 2) ? 8 : 4;
  endfunction

  function automatic int unsigned depth_bytes_of(pass_config_t pass);
    return (pass.depth_format == 2) ? 8 : ((pass.depth_format == 1) ? 4 : 0);
  endfunction

  // Bytes of a surface from its base, whole 16-row blocks for the blocked layout
  function automatic int unsigned surface_bytes(int unsigned pitch, int unsigned height, bit blocked);
    return pitch * (blocked ? (height + 15) / 16 * 16 : height);
  endfunction

  // Least legal pitch, rounded up to 256 bytes
  function automatic int unsigned surface_pitch(int unsigned width, int unsigned bytes_per_pixel,
                                                bit blocked);
    int unsigned pixels = blocked ? (width + 15) / 16 * 16 : width;
    return (pixels * bytes_per_pixel + 255) / 256 * 256;
  endfunction

  // Pixel of a byte offset into a surface
  function automatic void surface_pixel(int unsigned offset, int unsigned pitch,
                                        int unsigned bytes_per_pixel, bit blocked,
                                        output int unsigned x, output int unsigned y);
    int unsigned block_row;
    int unsigned block;
    int unsigned pixel_index;
    if (!blocked) begin
      y = offset / pitch;
      x = (offset % pitch) / bytes_per_pixel;
      return;
    end
    block_row = offset / (16 * pitch);
    block = (offset % (16 * pitch)) / (256 * bytes_per_pixel);
    pixel_index = (offset % (256 * bytes_per_pixel)) / bytes_per_pixel;
    y = 16 * block_row + pixel_index / 16;
    x = 16 * block + pixel_index % 16;
  endfunction

  function automatic int unsigned color_footprint_of(pass_config_t pass);
    int unsigned bytes = 0;
    for (int t = 0; t < pass.targets; t++) bytes += format_bytes_of(pass.target_format[t]);
    return tile_width_of(pass) * tile_height_of(pass) * sample_count_of(pass) * bytes;
  endfunction

  function automatic int unsigned depth_footprint_of(pass_config_t pass);
    return tile_width_of(pass) * tile_height_of(pass) * sample_count_of(pass) *
        depth_bytes_of(pass);
  endfunction

  function automatic int unsigned header_area_bytes(pass_config_t pass);
    int unsigned strips;
    int unsigned stride;
    if (!pass.strip_mode) return 32 + 8 * tiles_x_of(pass) * tiles_y_of(pass);
    strips = (tiles_y_of(pass) + pass.strip_rows - 1) / pass.strip_rows;
    stride = (32 + 8 * tiles_x_of(pass) * pass.strip_rows + 255) / 256 * 256;
    return strips * stride;
  endfunction

  function automatic int unsigned scratch_area_bytes(pass_config_t pass);
    int unsigned stride = (color_footprint_of(pass) + depth_footprint_of(pass) + 255) / 256 * 256;
    return stride * tiles_x_of(pass) * tiles_y_of(pass);
  endfunction



  // State record of the specification
  typedef struct {
    int unsigned cull;
    bit          front_negative;
    bit          depth_enable;
    int unsigned depth_func;
    bit          depth_write;
    bit          stencil_enable;
    bit          writes_depth;
    bit          may_discard;
    int unsigned stencil_func[2];
    int unsigned fail_op[2];
    int unsigned depth_fail_op[2];
    int unsigned pass_op[2];
    logic [7:0]  reference[2];
    logic [7:0]  read_mask[2];
    logic [7:0]  write_mask[2];
    bit          blend_enable[MAX_TARGETS];
    int unsigned src_color[MAX_TARGETS];
    int unsigned dst_color[MAX_TARGETS];
    int unsigned color_equation[MAX_TARGETS];
    int unsigned src_alpha[MAX_TARGETS];
    int unsigned dst_alpha[MAX_TARGETS];
    int unsigned alpha_equation[MAX_TARGETS];
    logic [3:0]  color_mask[MAX_TARGETS];
    logic [31:0] blend_constant[4];
  } state_config_t;

  // Descriptor and state record words, kept out of line
  class record_writer;
    static function void descriptor_words(pass_config_t pass, output logic [31:0] words[64]);
      foreach (words[i]) words[i] = '0;
      words[0][1:0] = 2'(pass.tile_size);
      words[0][3:2] = 2'(pass.samples);
      words[0][5:4] = 2'(pass.targets - 1);
      words[0][7:6] = 2'(pass.depth_format);
      words[0][9:8] = 2'(pass.tile_order);
      words[0][10] = pass.strip_mode;
      words[0][11] = pass.hiz_off;
      words[0][23:16] = 8'(pass.strip_rows);
      words[1][11:0] = 12'(pass.width - 1);
      words[1][27:16] = 12'(pass.height - 1);
      words[2][11:0] = 12'(pass.scissor_x0);
      words[2][27:16] = 12'(pass.scissor_y0);
      words[3][12:0] = 13'(pass.scissor_x1);
      words[3][28:16] = 13'(pass.scissor_y1);
      words[4][3:0] = pass.color_load;
      words[4][11:8] = pass.color_discard;
      words[4][16] = pass.depth_load;
      words[4][17] = pass.depth_discard;
      words[5][15:0] = 16'(pass.large_threshold);
      words[6] = pass.state_base[31:0];
      words[7][7:0] = pass.state_base[39:32];
      words[7][14:8] = 7'(pass.state_count - 1);
      words[8] = pass.pool_base[31:0];
      words[9][7:0] = pass.pool_base[39:32];
      words[10] = pass.pool_bytes;
      words[11] = pass.header_base[31:0];
      words[12][7:0] = pass.header_base[39:32];
      words[13] = pass.header_bytes;
      words[14] = pass.scratch_base[31:0];
      words[15][7:0] = pass.scratch_base[39:32];
      words[16] = pass.scratch_bytes;
      words[17] = pass.depth_base[31:0];
      words[18][7:0] = pass.depth_base[39:32];
      words[19][23:0] = 24'(pass.depth_pitch);
      words[19][24] = pass.depth_layout;
      words[20] = pass.depth_clear;
      words[21][7:0] = pass.stencil_clear;
      words[22] = pass.pass_id;
      for (int t = 0; t < pass.targets; t++) begin
        words[24+4*t] = pass.target_base[t][31:0];
        words[25+4*t][7:0] = pass.target_base[t][39:32];
        words[25+4*t][9:8] = 2'(pass.target_format[t]);
        words[26+4*t][23:0] = 24'(pass.target_pitch[t]);
        words[26+4*t][24] = pass.target_layout[t];
        words[40+2*t] = pass.target_clear[t][31:0];
        words[41+2*t] = pass.target_clear[t][63:32];
      end
    endfunction

    static function state_config_t default_state();
      state_config_t state;
      state.cull = 0;
      state.front_negative = 0;
      state.depth_enable = 0;
      state.depth_func = 7;
      state.depth_write = 0;
      state.stencil_enable = 0;
      state.writes_depth = 0;
      state.may_discard = 0;
      for (int f = 0; f < 2; f++) begin
        state.stencil_func[f] = 7;
        state.fail_op[f] = 0;
        state.depth_fail_op[f] = 0;
        state.pass_op[f] = 0;
        state.reference[f] = '0;
        state.read_mask[f] = '1;
        state.write_mask[f] = '1;
      end
      for (int t = 0; t < MAX_TARGETS; t++) begin
        state.blend_enable[t] = 0;
        state.src_color[t] = 1;
        state.dst_color[t] = 0;
        state.color_equation[t] = 0;
        state.src_alpha[t] = 1;
        state.dst_alpha[t] = 0;
        state.alpha_equation[t] = 0;
        state.color_mask[t] = 4'hf;
      end
      foreach (state.blend_constant[c]) state.blend_constant[c] = '0;
      return state;
    endfunction

    static function void state_words(state_config_t state, output logic [31:0] words[16]);
      foreach (words[i]) words[i] = '0;
      words[0][1:0] = 2'(state.cull);
      words[0][2]   = state.front_negative;
      words[0][3]   = state.depth_enable;
      words[0][6:4] = 3'(state.depth_func);
      words[0][7]   = state.depth_write;
      words[0][8]   = state.stencil_enable;
      words[0][9]   = state.writes_depth;
      words[0][10]  = state.may_discard;
      for (int f = 0; f < 2; f++) begin
        words[1+2*f][2:0]   = 3'(state.stencil_func[f]);
        words[1+2*f][5:3]   = 3'(state.fail_op[f]);
        words[1+2*f][8:6]   = 3'(state.depth_fail_op[f]);
        words[1+2*f][11:9]  = 3'(state.pass_op[f]);
        words[1+2*f][23:16] = state.reference[f];
        words[2+2*f][7:0]   = state.read_mask[f];
        words[2+2*f][15:8]  = state.write_mask[f];
      end
      for (int t = 0; t < MAX_TARGETS; t++) begin
        words[5+t][0] = state.blend_enable[t];
        words[5+t][4:1] = 4'(state.src_color[t]);
        words[5+t][8:5] = 4'(state.dst_color[t]);
        words[5+t][11:9] = 3'(state.color_equation[t]);
        words[5+t][15:12] = 4'(state.src_alpha[t]);
        words[5+t][19:16] = 4'(state.dst_alpha[t]);
        words[5+t][22:20] = 3'(state.alpha_equation[t]);
        words[5+t][27:24] = state.color_mask[t];
      end
      for (int c = 0; c < 4; c++) words[9+c] = state.blend_constant[c];
    endfunction
  endclass

  function automatic void descriptor_words(pass_config_t pass, output logic [31:0] words[64]);
    record_writer::descriptor_words(pass, words);
  endfunction

  function automatic state_config_t default_state();
    return record_writer::default_state();
  endfunction

  function automatic void state_words(state_config_t state, output logic [31:0] words[16]);
    record_writer::state_words(state, words);
  endfunction

  // Test shader of the reference model, a pure function of primitive, state, pixel and target
  function automatic logic [31:0] shader_mix(logic [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb_352d;
    value = value ^ (value >> 15);
    value = value * 32'h846c_a68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  // Sign kept only when bits 15 and 14 are both set, so a channel stays within (-2, 2)
  function automatic logic [15:0] shader_channel(logic [15:0] bits);
    return {bits[15] & bits[14], 1'b0, bits[13:0]};
  endfunction

  function automatic void shader_function(input logic [31:0] prim_id, input int unsigned state_id,
                                          input int unsigned x, input int unsigned y,
                                          input int unsigned target, output logic [63:0] color,
                                          output logic [31:0] depth, output bit discard);
    logic [31:0] position = {4'd0, 6'(state_id), 11'(y), 11'(x)};
    logic [31:0] pixel = shader_mix(prim_id ^ shader_mix(position));
    logic [31:0] low = shader_mix(pixel + 32'h9e37_79b9 * (2 * target + 1));
    logic [31:0] high = shader_mix(low ^ 32'h85eb_ca6b);
    logic [31:0] depth_hash = shader_mix(pixel ^ 32'h27d4_eb2f);
    logic [31:0] discard_hash = shader_mix(pixel ^ 32'h1656_67b1);
    color = {
      shader_channel(high[31:16]),
      shader_channel(high[15:0]),
      shader_channel(low[31:16]),
      shader_channel(low[15:0])
    };
    case (depth_hash[31:28])
      4'hf: depth = 32'h3f80_0000 + 32'(depth_hash[2:0]);
      4'he: depth = 32'h7fc0_0000 | 32'(depth_hash[7:0]);
      4'hd: depth = 32'hbf00_0000 | 32'(depth_hash[15:0]);
      default: depth = 32'h3e80_0000 + 32'(depth_hash[23:0]);
    endcase
    discard = prim_id[31] | (discard_hash[2:0] == 3'd0);
  endfunction

  // Order in which the shader model returns quads that are ready
  typedef enum {
    RETURN_RANDOM,
    RETURN_OLDEST,
    RETURN_NEWEST
  } return_order_e;

  // Return interval of a quad, from its pass and state
  function automatic int unsigned quad_interval(pass_config_t pass, state_config_t state, bit late);
    int unsigned samples = sample_count_of(pass);
    int unsigned interval = 1;
    for (int t = 0; t < pass.targets; t++) begin
      int unsigned words = (4 * samples * format_bytes_of(pass.target_format[t]) + 31) / 32;
      if (pass.target_format[t] == 3 && state.blend_enable[t]) words *= 2;
      if (words > interval) interval = words;
    end
    if (late && pass.depth_format != 0) begin
      int unsigned words = (4 * samples * 4 + 31) / 32;
      if (words > interval) interval = words;
    end
    return interval;
  endfunction

endpackage
