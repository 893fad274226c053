// Blend lane against the reference blend and a tile buffer model

`timescale 1ns / 1ps

module tb_blend;

  import bkn_pkg::*;
  import tb_blend_pkg::*;
  import bkn_tb_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RAM_WORDS = COLOR_LANE_WORDS;
  localparam int LATENCY = 5;
  localparam int WRITE_LATENCY = 6;
  localparam int PHASES = 3;

  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  longint   cycle = 0;
  string    seed_name;
  string    mode;
  bit       r32f_blend;
  int       beat_count;
  int       errors = 0;
  int       r32f_samples = 0;
  tb_random random;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: [%0d] %s", cycle, what);
    if (errors >= 40) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  endfunction

  // Device under test
  logic                           beat_valid = 1'b0;
  retire_beat_t                   beat = '0;
  logic         [PASS_COPIES-1:0] rnd_valid = '0;
  pass_t        [PASS_COPIES-1:0] rnd_pass = '0;
  logic                           state_write_valid = 1'b0;
  state_write_t                   state_write = '0;
  logic                           rd_en;
  color_addr_t                    rd_addr;
  ram_word_t                      rd_data;
  logic                           wr_en;
  color_addr_t                    wr_addr;
  ram_word_t                      wr_data;
  logic         [           31:0] wr_mask;

  bkn_blend u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_retire_beat_valid(beat_valid),
      .i_retire_beat      (beat),
      .i_survivors        ('1),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .o_color_rd_en      (rd_en),
      .o_color_rd_addr    (rd_addr),
      .i_color_rd_data    (rd_data),
      .o_color_wr_en      (wr_en),
      .o_color_wr_addr    (wr_addr),
      .o_color_wr_data    (wr_data),
      .o_color_wr_mask    (wr_mask)
  );

  // Tile buffer model: one clock read latency, a read sees the word before a write of the same clock
  ram_word_t ram[RAM_WORDS];

  always @(posedge clk) begin
    if (rd_en) rd_data <= ram[rd_addr];
    if (wr_en) begin
      for (int index = 0; index < 32; index++) begin
        if (wr_mask[index]) ram[wr_addr][8*index+:8] <= wr_data[8*index+:8];
      end
    end
  end

  // Placement of each copy, written here from the tile buffer description
  typedef struct {
    int samples;
    int tile_width;
    int tile_height;
    int targets;
    color_format_e format[4];
    int slots;
    int slot_words;
    int region_base[4];
    int quad_bytes[4];
  } layout_t;

  layout_t layout[PASS_COPIES];
  state_t  states[PASS_COPIES] [STATES];

  function automatic int bytes_of(color_format_e format);
    return (format == FORMAT_RGBA16F) ? 8 : 4;
  endfunction

  function automatic void make_pass(int copy, bit landing, int samples_log2);
    pass_t pass;
    int    footprint;
    int    depth_footprint;
    int    slots;
    pass = '0;
    pass.desc.tile_size = landing ? TILE_32X32 : tile_size_e'(random.below(3));
    pass.desc.samples = landing ? SAMPLES_1 : samples_e'(samples_log2);
    pass.desc.targets_m1 = landing ? 2'd0 : 2'(random.below(4));
    pass.desc.depth_format = DEPTH_D24S8;
    layout[copy].samples = 1 << pass.desc.samples;
    layout[copy].tile_width = (pass.desc.tile_size == TILE_16X16) ? 16 : 32;
    layout[copy].tile_height = (pass.desc.tile_size == TILE_32X32) ? 32 : 16;
    layout[copy].targets = int'(pass.desc.targets_m1) + 1;
    footprint = 0;
    for (int target = 0; target < 4; target++) begin
      color_format_e format;
      format = landing ? FORMAT_RGBA8 : color_format_e'(random.below(4));
      if (r32f_blend && random.chance(60)) format = FORMAT_R32F;
      pass.desc.target[target].format = format;
      layout[copy].format[target] = format;
      layout[copy].quad_bytes[target] = 4 * layout[copy].samples * bytes_of(format);
    end
    // Drop targets until the footprint fits a bank
    forever begin
      footprint = 0;
      for (int target = 0; target < layout[copy].targets; target++) begin
        footprint += layout[copy].tile_width * layout[copy].tile_height * layout[copy].samples
            * bytes_of(layout[copy].format[target]);
      end
      if (footprint <= 65536) break;
      layout[copy].targets--;
    end
    pass.desc.targets_m1 = 2'(layout[copy].targets - 1);
    depth_footprint = layout[copy].tile_width * layout[copy].tile_height * layout[copy].samples * 4;
    slots = 16;
    while ((slots * footprint > 65536) || (slots * depth_footprint > 16384)) slots = slots / 2;
    layout[copy].slots = slots;
    layout[copy].slot_words = 512 / slots;
    pass.derived.slots_per_bank = 5'(slots);
    pass.derived.tile_slot_stride = 17'(65536 / slots);
    // Target regions follow each other inside the slot of every lane
    begin
      int base = 0;
      for (int target = 0; target < 4; target++) begin
        layout[copy].region_base[target] = base;
        base += layout[copy].tile_width * layout[copy].tile_height / 16 * layout[copy].quad_bytes[target] / 32;
      end
    end
    rnd_pass[copy] = pass;
    $display(
        "[blend] copy %0d: %0dx%0d tile, %0d samples, %0d targets (%s %s %s %s), %0d slots per bank",
        copy, layout[copy].tile_width, layout[copy].tile_height, layout[copy].samples,
        layout[copy].targets, layout[copy].format[0].name(), layout[copy].format[1].name(),
        layout[copy].format[2].name(), layout[copy].format[3].name(), slots);
  endfunction

  function automatic state_t random_state(int copy);
    state_t state;
    state = '0;
    for (int target = 0; target < 4; target++) begin
      state.blend[target] = random_blend(random, r32f_blend || (layout[copy].format[target] != FORMAT_R32F));
    end
    for (int channel = 0; channel < 4; channel++)
    state.blend_constant[channel] = random_f32(random);
    return state;
  endfunction

  // Word of a pixel sample of a quad, and the byte inside it
  function automatic int lane_quad(int copy, int qx, int qy);
    int column;
    int row;
    column = (qx % (layout[copy].tile_width / 2)) / 2;
    row = (qy % (layout[copy].tile_height / 2)) / 2;
    return row * (layout[copy].tile_width / 4) + column;
  endfunction

  function automatic int sample_byte(int copy, int slot, int target, int quad, int item);
    int offset;
    offset = quad * layout[copy].quad_bytes[target] + item * bytes_of(layout[copy].format[target]);
    return ((slot / 16) * 512 + (slot % 16) * layout[copy].slot_words + layout[copy].region_base[target]) * 32
        + offset;
  endfunction

  // Expected image, expected writes in order, and recent words for the spacing rule
  ram_word_t expected_ram[RAM_WORDS];

  typedef struct {
    int          addr;
    ram_word_t   data;
    logic [31:0] mask;
    longint      issued;
  } write_t;

  write_t expected_writes[$];
  write_t recent[$];

  int beats_sent = 0;
  int writes_seen = 0;
  int words_issued = 0;
  int forwarded = 0;
  int neighbours = 0;
  longint latency_min = 1000;
  longint latency_max = 0;
  int format_beats[4];
  int sample_beats[3];
  int disjoint_pairs = 0;
  int disjoint_same_target = 0;
  int disjoint_blended_r32f = 0;
  int disjoint_formats[4];
  int disjoint_samples[3];

  // Words and masks a beat touches, in word order
  function automatic void beat_words(retire_beat_t value, output int addrs[$],
                                     output logic [31:0] masks[$]);
    int copy;
    int quad;
    int bytes;
    addrs = {};
    masks = {};
    copy  = int'(value.copy);
    quad  = lane_quad(copy, int'(value.qx), int'(value.qy));
    bytes = bytes_of(layout[copy].format[value.target]);
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < layout[copy].samples; sample ++) begin
        int position;
        int addr;
        int index;
        int found;
        position = sample_byte(copy, int'(value.slot), int'(value.target), quad,
                               pixel * layout[copy].samples + sample);
        addr = position / 32;
        found = -1;
        foreach (addrs[index2]) if (addrs[index2] == addr) found = index2;
        if (found < 0) begin
          addrs.push_back(addr);
          masks.push_back('0);
          found = addrs.size() - 1;
        end
        if (value.mask[4*pixel+sample]) begin
          for (index = 0; index < bytes; index++) masks[found][(position%32)+index] = 1'b1;
        end
      end
    end
  endfunction

  // Apply a beat to the expected image and queue the writes it makes
  function automatic void expect_beat(retire_beat_t value, longint issued);
    int copy;
    int quad;
    int bytes;
    int addrs[$];
    logic [31:0] masks[$];
    blend_state_t blend;
    copy  = int'(value.copy);
    quad  = lane_quad(copy, int'(value.qx), int'(value.qy));
    bytes = bytes_of(layout[copy].format[value.target]);
    blend = states[copy][value.state_id].blend[value.target];
    beat_words(value, addrs, masks);
    foreach (addrs[word]) begin
      write_t write;
      write.addr   = addrs[word];
      write.mask   = '0;
      write.data   = '0;
      write.issued = issued + word;
      for (int pixel = 0; pixel < 4; pixel++) begin
        for (int sample = 0; sample < layout[copy].samples; sample ++) begin
          int position;
          logic [63:0] stored;
          logic [63:0] result;
          fp32_t constant[4];
          position = sample_byte(
              copy,
              int'(value.slot),
              int'(value.target),
              quad,
              pixel * layout[copy].samples + sample
          );
          if ((position / 32 != addrs[word]) || !value.mask[4*pixel+sample]) continue;
          stored = '0;
          for (int index = 0; index < bytes; index++) begin
            stored[8*index+:8] = expected_ram[position/32][8*((position%32)+index)+:8];
          end
          for (int channel = 0; channel < 4; channel++) begin
            constant[channel] = states[copy][value.state_id].blend_constant[channel];
          end
          if ((layout[copy].format[value.target] == FORMAT_R32F) && blend.enable) begin
            result = r32f_sample(blend, constant, value.color[pixel], stored);
          end else begin
            result = blend_sample(layout[copy].format[value.target], blend, constant,
                                  value.color[pixel], stored);
          end
          if ((layout[copy].format[value.target] == FORMAT_R32F) ? !blend.write_mask[0] : (blend.write_mask == 0)) begin
            continue;
          end
          for (int index = 0; index < bytes; index++) begin
            expected_ram[position/32][8*((position%32)+index)+:8] = result[8*index+:8];
            write.data[8*((position%32)+index)+:8] = result[8*index+:8];
            write.mask[(position%32)+index] = 1'b1;
          end
        end
      end
      if (write.mask != 0) expected_writes.push_back(write);
    end
  endfunction

  // Check every write against the queue
  always @(posedge clk) begin
    if (wr_en) begin
      writes_seen++;
      if (expected_writes.size() == 0) begin
        report_error($sformatf("unexpected write to word %0d mask %h", wr_addr, wr_mask));
      end else begin
        write_t write;
        write = expected_writes.pop_front();
        if ((int'(wr_addr) != write.addr) || (wr_mask != write.mask)) begin
          report_error($sformatf(
                       "write to word %0d mask %h, expected word %0d mask %h",
                       wr_addr,
                       wr_mask,
                       write.addr,
                       write.mask
                       ));
        end else begin
          for (int index = 0; index < 32; index++) begin
            if (wr_mask[index] && (wr_data[8*index+:8] !== write.data[8*index+:8])) begin
              report_error($sformatf(
                           "word %0d byte %0d is %h, expected %h (data %h expected %h)",
                           wr_addr,
                           index,
                           wr_data[8*index+:8],
                           write.data[8*index+:8],
                           wr_data,
                           write.data
                           ));
              break;
            end
          end
        end
        if (cycle - write.issued < latency_min) latency_min = cycle - write.issued;
        if (cycle - write.issued > latency_max) latency_max = cycle - write.issued;
      end
    end
  end

  // Outputs stay low in each cycle after an edge that sampled reset
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (reset_seen && (rd_en || wr_en)) report_error("read or write enable high during reset");
    reset_seen <= !rst_n;
  end

  // Spacing rule: no word is read again within LATENCY clocks of an unwritten overlapping read
  function automatic bit beat_fits(retire_beat_t value, longint start);
    int addrs[$];
    logic [31:0] masks[$];
    beat_words(value, addrs, masks);
    foreach (addrs[word]) begin
      foreach (recent[index]) begin
        if ((recent[index].addr == addrs[word]) && ((recent[index].mask & masks[word]) != 0)
            && (start + word - recent[index].issued < LATENCY)) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  function automatic void remember(retire_beat_t value, longint start);
    int addrs[$];
    logic [31:0] masks[$];
    beat_words(value, addrs, masks);
    foreach (addrs[word]) begin
      write_t entry;
      entry.addr   = addrs[word];
      entry.mask   = masks[word];
      entry.issued = start + word;
      recent.push_back(entry);
    end
    while ((recent.size() > 0) && (recent[0].issued < start - 8)) void'(recent.pop_front());
  endfunction

  function automatic retire_beat_t random_beat();
    retire_beat_t value;
    int copy;
    copy = int'(random.below(PASS_COPIES));
    value = '0;
    value.copy = copy_t'(copy);
    // Each copy owns one bank, as the slot allocator keeps layouts apart
    value.slot = tile_slot_t'(copy * 16 + int'(random.below(layout[copy].slots)));
    value.qx = quad_coord_t'(random.below(1024));
    value.qy = quad_coord_t'(random.below(1024));
    value.target = 2'(random.below(layout[copy].targets));
    value.state_id = state_id_t'(random.below(STATES));
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < layout[copy].samples; sample ++) begin
        if (random.chance(75)) value.mask[4*pixel+sample] = 1'b1;
      end
    end
    if (value.mask == 0) value.mask[0] = 1'b1;
    for (int pixel = 0; pixel < 4; pixel++) begin
      if (layout[copy].format[value.target] == FORMAT_R32F) begin
        value.color[pixel] = {random_f32(random), random_f32(random)};
      end else begin
        for (int channel = 0; channel < 4; channel++)
        value.color[pixel][16*channel+:16] = random_f16(random);
      end
    end
    return value;
  endfunction

  function automatic int words_of(retire_beat_t value);
    int size;
    size = layout[value.copy].quad_bytes[value.target];
    return (size <= 32) ? 1 : size / 32;
  endfunction

  // Clocks that a beat holds the lane: twice its words for a blended R32F target
  function automatic int interval_of(retire_beat_t value);
    blend_state_t blend;
    blend = states[value.copy][value.state_id].blend[value.target];
    if ((layout[value.copy].format[value.target] == FORMAT_R32F) && blend.enable) begin
      return 2 * words_of(value);
    end
    return words_of(value);
  endfunction

  // Blended R32F samples come from the reference model's FP32 arithmetic
  function automatic logic [63:0] r32f_sample(blend_state_t blend, fp32_t constant[4],
                                              logic [63:0] color, logic [63:0] stored);
    logic [31:0]  word;
    bit   [127:0] constant_bits;
    bit   [ 63:0] result;
    word = {
      4'd0, blend.write_mask, 1'b0, 3'(blend.alpha_equation), 4'(blend.dst_alpha),
      4'(blend.src_alpha), 3'(blend.color_equation), 4'(blend.dst_color), 4'(blend.src_color),
      blend.enable
    };
    for (int channel = 0; channel < 4; channel++) constant_bits[32*channel+:32] = constant[channel];
    bkn_dpi_blend(int'(FORMAT_R32F), word, constant_bits, color, {32'd0, stored[31:0]}, result);
    r32f_samples++;
    return {stored[63:32], result[31:0]};
  endfunction

  // Write every state of both copies, one record per clock
  task automatic write_states();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int index = 0; index < STATES; index++) begin
        states[copy][index] = random_state(copy);
        state_write_valid = 1'b1;
        state_write.bin_copy = 1'b0;
        state_write.copy = copy_t'(copy);
        state_write.index = state_id_t'(index);
        state_write.state = states[copy][index];
        @(negedge clk);
      end
    end
    state_write_valid = 1'b0;
  endtask

  // Send beats at the lane's spacing, some at one position five clocks apart
  task automatic send_beats(int count, int reset_at);
    retire_beat_t history[longint];
    longint next_free;
    bit reuse;
    bit disjoint;
    longint last_start;
    next_free = cycle;
    reuse = (mode == "forward") || (mode == "landing");
    disjoint = (mode == "disjoint");
    last_start = -1;
    for (int sent = 0; sent < count;) begin
      retire_beat_t value;
      bit found;
      if (sent == reset_at) begin
        reset_at = -1;
        reset_in_traffic();
        next_free = cycle;
        history.delete();
        recent = {};
        last_start = -1;
      end
      beat_valid = 1'b0;
      found = 0;
      if ((cycle >= next_free) && random.chance((mode == "sparse") ? 40 : 90)) begin
        for (int attempt = 0; attempt < 20 && !found; attempt++) begin
          value = random_beat();
          if (disjoint && (last_start >= 0) && (cycle == next_free) && random.chance(70)) begin
            quad_mask_t busy;
            busy = '0;
            for (longint start = cycle - 2 * LATENCY; start < cycle; start++) begin
              if (history.exists(start) && same_position(history[start], history[last_start])) begin
                busy |= history[start].mask;
              end
            end
            value = follow_disjoint(history[last_start], busy);
          end else if (reuse && history.exists(cycle - LATENCY) && random.chance(60)) begin
            retire_beat_t earlier;
            earlier = history[cycle-LATENCY];
            value.copy = earlier.copy;
            value.slot = earlier.slot;
            value.qx = earlier.qx;
            value.qy = earlier.qy;
            value.target = earlier.target;
            value = retarget(value);
          end else if (reuse && history.exists(cycle - 1) && random.chance(50)) begin
            retire_beat_t earlier;
            earlier = history[cycle-1];
            value.copy = earlier.copy;
            value.slot = earlier.slot;
            value.qx = earlier.qx ^ 10'd2;
            value.qy = earlier.qy;
            value.target = earlier.target;
            value = retarget(value);
          end
          found = beat_fits(value, cycle);
        end
      end
      if (found) begin
        if ((last_start >= 0) && (cycle == next_free)) count_disjoint(history[last_start], value);
        if (history.exists(
                cycle - LATENCY
            ) && (history[cycle-LATENCY].slot == value.slot) && (
                history[cycle-LATENCY].qx == value.qx) && (history[cycle-LATENCY].qy == value.qy) &&
                (history[cycle-LATENCY].target == value.target)) begin
          forwarded++;
        end
        if (history.exists(
                cycle - 1
            ) && (history[cycle-1].qx == (value.qx ^ 10'd2)) && (history[cycle-1].slot == value.slot
                ) && (history[cycle-1].target == value.target)) begin
          neighbours++;
        end
        beat_valid = 1'b1;
        beat = value;
        history[cycle] = value;
        remember(value, cycle);
        expect_beat(value, cycle);
        next_free = cycle + interval_of(value);
        last_start = cycle;
        words_issued += words_of(value);
        format_beats[layout[value.copy].format[value.target]]++;
        sample_beats[$clog2(layout[value.copy].samples)]++;
        sent++;
        beats_sent++;
        if (beats_sent % 2000 == 0)
          $display("[blend] %0d beats sent, %0d writes checked", beats_sent, writes_seen);
      end
      @(negedge clk);
    end
    beat_valid = 1'b0;
  endtask

  // Beat at the position of the beat before, on the next free clock, with none of the samples
  // that beats of that position still have in the pipeline
  function automatic retire_beat_t follow_disjoint(retire_beat_t earlier, quad_mask_t busy);
    retire_beat_t value;
    value = earlier;
    value.state_id = state_id_t'(random.below(STATES));
    value = retarget(value);
    value.mask &= ~busy;
    if (value.mask == '0) value.mask = ~busy & samples_of(int'(value.copy));
    if (value.mask == '0) value = random_beat();
    return value;
  endfunction

  function automatic bit same_position(retire_beat_t a, retire_beat_t b);
    return (a.copy == b.copy) && (a.slot == b.slot) && (a.qx == b.qx) && (a.qy == b.qy);
  endfunction

  function automatic quad_mask_t samples_of(int copy);
    quad_mask_t mask;
    mask = '0;
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < layout[copy].samples; sample++) mask[4*pixel+sample] = 1'b1;
    end
    return mask;
  endfunction

  // Count a beat that entered right behind the beat before at the same position with other samples
  function automatic void count_disjoint(retire_beat_t earlier, retire_beat_t value);
    color_format_e format;
    if (!same_position(earlier, value) || (value.mask == '0) || ((earlier.mask & value.mask) != '0)) return;
    format = layout[value.copy].format[value.target];
    disjoint_pairs++;
    disjoint_formats[format]++;
    disjoint_samples[$clog2(layout[value.copy].samples)]++;
    if (earlier.target == value.target) disjoint_same_target++;
    if ((format == FORMAT_R32F) && states[value.copy][value.state_id].blend[value.target].enable) begin
      disjoint_blended_r32f++;
    end
  endfunction

  // Keep the mask and colour valid for the copy of a reused position
  function automatic retire_beat_t retarget(retire_beat_t value);
    int copy;
    copy = int'(value.copy);
    value.mask = '0;
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < layout[copy].samples; sample ++) begin
        if (random.chance(75)) value.mask[4*pixel+sample] = 1'b1;
      end
      if (layout[copy].format[value.target] == FORMAT_R32F) begin
        value.color[pixel] = {random_f32(random), random_f32(random)};
      end else begin
        for (int channel = 0; channel < 4; channel++)
        value.color[pixel][16*channel+:16] = random_f16(random);
      end
    end
    if (value.mask == 0) value.mask[0] = 1'b1;
    return value;
  endfunction

  // Reset with words in flight, then write a state in the first clock after reset
  task automatic reset_in_traffic();
    int index;
    $display("[blend] reset with %0d writes in flight at cycle %0d", expected_writes.size(), cycle);
    beat_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expected_writes = {};
    for (int word = 0; word < RAM_WORDS; word++) expected_ram[word] = ram[word];
    rst_n = 1'b1;
    index = int'(random.below(STATES));
    states[0][index] = random_state(0);
    state_write_valid = 1'b1;
    state_write.bin_copy = 1'b0;
    state_write.copy = '0;
    state_write.index = state_id_t'(index);
    state_write.state = states[0][index];
    @(negedge clk);
    state_write_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "blend";
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("beats=%d", beat_count)) beat_count = 6000;
    r32f_blend = $test$plusargs("r32f_blend");
    random = new(seed_name);
    $display("[blend] seed %s, mode %s, %0d beats", seed_name, mode, beat_count);

    for (int word = 0; word < RAM_WORDS; word++) begin
      for (int part = 0; part < 8; part++) ram[word][32*part+:32] = 32'(random.next());
      expected_ram[word] = ram[word];
    end
    rnd_valid = '1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Each phase gives both copies new modes and states once the lane is idle
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int copy = 0; copy < PASS_COPIES; copy++)
      make_pass(copy, mode == "landing", (phase + copy) % 3);
      write_states();
      send_beats(beat_count / PHASES, (phase == 1) ? beat_count / PHASES / 2 : -1);
      repeat (10) @(negedge clk);
    end
    repeat (10) @(negedge clk);

    if (expected_writes.size() != 0)
      report_error($sformatf("%0d expected writes never came", expected_writes.size()));
    for (int word = 0; word < RAM_WORDS; word++) begin
      if (ram[word] !== expected_ram[word]) begin
        report_error($sformatf("word %0d is %h, expected %h", word, ram[word], expected_ram[word]));
      end
    end

    $display("[blend] %0d beats, %0d words, %0d writes checked", beats_sent, words_issued,
             writes_seen);
    $display("[blend] beats per format: RGBA8 %0d, RGB10A2 %0d, RGBA16F %0d, R32F %0d",
             format_beats[0], format_beats[1], format_beats[2], format_beats[3]);
    $display("[blend] beats per sample count: 1x %0d, 2x %0d, 4x %0d", sample_beats[0],
             sample_beats[1], sample_beats[2]);
    $display("[blend] same position five clocks apart: %0d, word neighbour on the next clock: %0d",
             forwarded, neighbours);
    $display("[blend] latency from beat to tile buffer write: %0d to %0d clocks", latency_min,
             latency_max);
    if (r32f_blend) $display("[blend] blended R32F samples checked against the model: %0d", r32f_samples);
    if (mode == "disjoint") begin
      $display("[blend] back to back at one position with disjoint samples: %0d beats, %0d of the same target, %0d blended R32F",
               disjoint_pairs, disjoint_same_target, disjoint_blended_r32f);
      $display("[blend] back to back per format: RGBA8 %0d, RGB10A2 %0d, RGBA16F %0d, R32F %0d; per sample count: 1x %0d, 2x %0d, 4x %0d",
               disjoint_formats[0], disjoint_formats[1], disjoint_formats[2], disjoint_formats[3],
               disjoint_samples[0], disjoint_samples[1], disjoint_samples[2]);
      for (int format = 0; format < 4; format++) begin
        color_format_e name;
        name = color_format_e'(format);
        if (disjoint_formats[format] == 0)
          report_error($sformatf("no back-to-back disjoint beat of %s", name.name()));
      end
      for (int samples = 0; samples < 3; samples++) begin
        if (disjoint_samples[samples] == 0)
          report_error($sformatf("no back-to-back disjoint beat at %0dx", 1 << samples));
      end
      if (disjoint_same_target == 0) report_error("no back-to-back disjoint beat of the same target");
      if (r32f_blend && (disjoint_blended_r32f == 0))
        report_error("no back-to-back disjoint beat of a blended R32F target");
    end
    if (writes_seen == 0) report_error("no write checked");
    if (r32f_blend && (r32f_samples == 0)) report_error("no blended R32F sample checked");
    if (((mode == "forward") || (mode == "landing")) && (forwarded == 0))
      report_error("no beat reused a position five clocks later");
    if ((latency_min != WRITE_LATENCY) || (latency_max != WRITE_LATENCY))
      report_error($sformatf("latency differs from %0d clocks", WRITE_LATENCY));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
  end

endmodule
