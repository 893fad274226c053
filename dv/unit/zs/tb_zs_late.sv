// Late depth and stencil testbench

module tb_zs_late;

  import bkn_pkg::*;
  import tb_zs_pkg::*;

`include "bkn_model_dpi.svh"

  localparam int unsigned STATES_USED = 16;
  localparam int unsigned DEPTH_BANK_LANE_BYTES = DS_BANK_BYTES / LANES;
  localparam int unsigned STENCIL_BANK_LANE_BYTES = DEPTH_BANK_LANE_BYTES / 4;
  localparam int unsigned TEST_CLOCKS = 5;
  localparam int unsigned ORDER_CLOCKS = 3;
  localparam int unsigned RETIRE_LIMIT = 10;
  localparam int unsigned SPACING = 8;

  // Clock, reset and the unit
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  logic          [      LANES-1:0]       raster_valid;
  logic          [      LANES-1:0]       raster_ready;
  raster_quad_t  [      LANES-1:0]       raster_quad;
  logic          [      LANES-1:0]       out_valid;
  zs_quad_t      [      LANES-1:0]       out_quad;
  logic          [PASS_COPIES-1:0]       rnd_valid;
  pass_t         [PASS_COPIES-1:0]       rnd_pass;
  logic                                  state_write_valid;
  state_write_t                          state_write;
  logic                                  prim_valid;
  prim_planes_t                          prim;
  logic          [      LANES-1:0]       retire_valid;
  retire_t       [      LANES-1:0]       retire;
  logic          [      LANES-1:0]       beat_valid;
  retire_beat_t  [      LANES-1:0]       beat;
  quad_mask_t    [      LANES-1:0]       survivors;
  logic          [      LANES-1:0]       depth_rd_en;
  depth_addr_t   [      LANES-1:0]       depth_rd_addr;
  ram_word_t     [      LANES-1:0]       depth_rd_data;
  logic          [      LANES-1:0]       depth_wr_en;
  depth_addr_t   [      LANES-1:0]       depth_wr_addr;
  ram_word_t     [      LANES-1:0]       depth_wr_data;
  logic          [      LANES-1:0][31:0] depth_wr_mask;
  logic          [      LANES-1:0]       stencil_rd_en;
  stencil_addr_t [      LANES-1:0]       stencil_rd_addr;
  ram_word_t     [      LANES-1:0]       stencil_rd_data;
  logic          [      LANES-1:0]       stencil_wr_en;
  stencil_addr_t [      LANES-1:0]       stencil_wr_addr;
  ram_word_t     [      LANES-1:0]       stencil_wr_data;
  logic          [      LANES-1:0][31:0] stencil_wr_mask;

  bkn_zs u_zs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_raster_quad_valid  (raster_valid),
      .o_raster_quad_ready  (raster_ready),
      .i_raster_quad        (raster_quad),
      .o_zs_quad_valid      (out_valid),
      .i_zs_quad_ready      ('1),
      .o_zs_quad            (out_quad),
      .i_rnd_valid          (rnd_valid),
      .i_rnd_pass           (rnd_pass),
      .i_state_write_valid  (state_write_valid),
      .i_state_write        (state_write),
      .i_slot_ready         ('1),
      .i_prim_valid         (prim_valid),
      .i_prim_ready         (1'b1),
      .i_prim               (prim),
      .i_retire_valid       (retire_valid),
      .i_retire             (retire),
      .i_retire_beat_valid  (beat_valid),
      .i_retire_beat        (beat),
      .o_survivors          (survivors),
      .o_zs_depth_rd_en     (depth_rd_en),
      .i_zs_depth_rd_grant  (depth_rd_en),
      .o_zs_depth_rd_addr   (depth_rd_addr),
      .i_zs_depth_rd_data   (depth_rd_data),
      .o_zs_depth_wr_en     (depth_wr_en),
      .o_zs_depth_wr_addr   (depth_wr_addr),
      .o_zs_depth_wr_data   (depth_wr_data),
      .o_zs_depth_wr_mask   (depth_wr_mask),
      .o_zs_stencil_rd_en   (stencil_rd_en),
      .i_zs_stencil_rd_grant(stencil_rd_en),
      .o_zs_stencil_rd_addr (stencil_rd_addr),
      .i_zs_stencil_rd_data (stencil_rd_data),
      .o_zs_stencil_wr_en   (stencil_wr_en),
      .o_zs_stencil_wr_addr (stencil_wr_addr),
      .o_zs_stencil_wr_data (stencil_wr_data),
      .o_zs_stencil_wr_mask (stencil_wr_mask)
  );

  // Settings and counters
  tb_random     rng;
  string        seed_name;
  string        mode;
  int           quads_per_phase;
  longint       cycle;
  int           quads_tested;
  int           samples_tested;
  int           samples_killed;
  int           later_beats;
  int           worst_write;
  int           writes_seen;

  // Tile buffer model and what it must hold
  byte unsigned depth_ram      [LANES][DEPTH_LANE_WORDS * 32];
  byte unsigned stencil_ram    [LANES][STENCIL_LANE_WORDS * 32];
  byte unsigned expect_depth   [LANES][DEPTH_LANE_WORDS * 32];
  byte unsigned expect_stencil [LANES][STENCIL_LANE_WORDS * 32];
  ram_word_t    depth_rd_data_r   [LANES];
  ram_word_t    stencil_rd_data_r [LANES];

  state_t       states [STATES_USED];
  fp32_t        planes [PRIM_SLOTS][3];

  // Beats waiting for their clock, and the survivors each must show five clocks later
  typedef struct {
    longint       due;
    retire_beat_t beat;
    quad_mask_t   survivors;
    quad_mask_t   compare;
    bit [1:0]     writes;
  } scheduled_t;

  scheduled_t   schedule [LANES][$];
  scheduled_t   checks   [LANES][$];
  longint       write_due [LANES][$];
  longint       position_used [LANES][int];

  // Quads of one position in a row, each with samples that the others of the row do not have
  typedef struct {
    bit          valid;
    int          slot;
    quad_coord_t qx;
    quad_coord_t qy;
    int          key;
    quad_mask_t  used;
    longint      test_due;
    bit          late;
    bit          stencil;
  } run_t;

  run_t         run [LANES];
  int           disjoint_pairs;
  int           disjoint_stencil_pairs;

  task automatic fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  // Byte of a sample in the lane's depth and stencil RAM, from the tile buffer layout
  function automatic int lane_quad(int qx, int qy);
    int width;
    int height;
    width  = int'(tile_width(rnd_pass[0].desc.tile_size)) / 2;
    height = int'(tile_height(rnd_pass[0].desc.tile_size)) / 2;
    return ((qy % height) / 2) * (width / 2) + (qx % width) / 2;
  endfunction

  function automatic int slot_bytes(int slot, int bank_bytes);
    return (slot / 16) * bank_bytes + (slot % 16) * (bank_bytes / int'(rnd_pass[0].derived.slots_per_bank));
  endfunction

  function automatic int depth_byte(int slot, int qx, int qy, int index);
    int samples;
    samples = int'(sample_count(rnd_pass[0].desc.samples));
    return slot_bytes(slot, DEPTH_BANK_LANE_BYTES) + (lane_quad(qx, qy) * 4 * samples + index) * 4;
  endfunction

  function automatic int stencil_byte(int slot, int qx, int qy, int index);
    int samples;
    samples = int'(sample_count(rnd_pass[0].desc.samples));
    return slot_bytes(slot, STENCIL_BANK_LANE_BYTES) + lane_quad(qx, qy) * 4 * samples + index;
  endfunction

  // Stimulus value as FP32, truncated from the double
  function automatic logic [31:0] to_f32(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:0] == '0) return {bits[63], 31'd0};
    return {bits[63], 8'(int'(bits[62:52]) - 1023 + 127), bits[51:29]};
  endfunction

  // Shader depth as the specification converts it: NaN to +0, clamp to [+0, 1.0], D24 rounds z * (2^24 - 1)
  function automatic longint unsigned convert_shader(logic [31:0] z, bit d24);
    longint unsigned significand;
    longint unsigned product;
    longint unsigned kept;
    longint unsigned rest;
    int              shift;
    if (z[30:23] == 8'hFF && z[22:0] != 0) z = 0;
    if (z[31]) z = 0;
    if (z > 32'h3F80_0000) z = 32'h3F80_0000;
    if (!d24) return longint'(z);
    significand = (z[30:23] == 0) ? longint'(z[22:0]) : (longint'(1) << 23) | longint'(z[22:0]);
    product = significand * 64'd16777215;
    shift = 150 - ((z[30:23] == 0) ? 1 : int'(z[30:23]));
    if (shift >= 63) return 0;
    kept = product >> shift;
    rest = product - (kept << shift);
    if (rest > (longint'(1) << (shift - 1)) || (rest == (longint'(1) << (shift - 1)) && kept[0])) kept++;
    return kept;
  endfunction

  // Interpolated depth of a sample from the reference model's fused sum
  function automatic longint unsigned interpolate(int prim_slot, int qx, int qy, int pixel,
                                                  int sample);
    int width;
    int height;
    int dx;
    int dy;
    int offset_x[2][4];
    int offset_y[2][4];
    offset_x = '{'{64, -64, 0, 0}, '{-32, 96, -96, 32}};
    offset_y = '{'{64, -64, 0, 0}, '{-96, -32, 32, 96}};
    width = int'(tile_width(rnd_pass[0].desc.tile_size));
    height = int'(tile_height(rnd_pass[0].desc.tile_size));
    dx = ((2 * qx + pixel % 2) % width) * 256 + 128;
    dy = ((2 * qy + pixel / 2) % height) * 256 + 128;
    if (rnd_pass[0].desc.samples != SAMPLES_1) begin
      dx += offset_x[rnd_pass[0].desc.samples - 1][sample];
      dy += offset_y[rnd_pass[0].desc.samples - 1][sample];
    end
    return longint'(bkn_dpi_depth_sum(planes[prim_slot][0], planes[prim_slot][1],
                                      planes[prim_slot][2], dx, dy,
                                      rnd_pass[0].desc.depth_format == DEPTH_D24S8));
  endfunction

  // The specification's per-sample test of a late quad against the expected buffer
  // A 4x quad writes its two depth words separately, so writes are flagged per word
  function automatic quad_mask_t model_test(int lane, retire_beat_t quad, output bit [1:0] writes);
    state_t         state;
    stencil_state_t stencil;
    quad_mask_t     result;
    bit             d24;
    int             samples;
    state   = states[int'(quad.state_id)];
    stencil = quad.front ? state.front : state.back;
    d24     = (rnd_pass[0].desc.depth_format == DEPTH_D24S8);
    samples = int'(sample_count(rnd_pass[0].desc.samples));
    result  = quad.mask;
    writes  = '0;
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < samples; sample++) begin
        longint unsigned incoming;
        longint unsigned stored;
        int              address;
        int              stencil_address;
        int              stencil_old;
        int              stencil_new;
        int              op;
        bit              stencil_pass;
        bit              depth_pass;
        if (!quad.mask[4*pixel+sample]) continue;
        address = depth_byte(int'(quad.slot), int'(quad.qx), int'(quad.qy), pixel * samples + sample);
        stencil_address = stencil_byte(int'(quad.slot), int'(quad.qx), int'(quad.qy), pixel * samples + sample);
        stored = 0;
        for (int index = (d24 ? 2 : 3); index >= 0; index--) begin
          stored = (stored << 8) | expect_depth[lane][address+index];
        end
        stencil_old = d24 ? int'(expect_depth[lane][address+3]) : int'(expect_stencil[lane][stencil_address]);
        incoming = state.writes_depth ? convert_shader(quad.depth[pixel], d24)
            : interpolate(int'(quad.prim_slot), int'(quad.qx), int'(quad.qy), pixel, sample);
        stencil_pass = !state.stencil_enable || passes(
            int'(stencil.func),
            longint'(stencil.reference & stencil.read_mask),
            longint'(8'(stencil_old) & stencil.read_mask)
        );
        depth_pass = !state.depth_enable || passes(int'(state.depth_func), incoming, stored);
        op = !stencil_pass ? int'(stencil.fail_op) : !depth_pass ? int'(stencil.depth_fail_op)
            : int'(stencil.pass_op);
        stencil_new = stencil_old;
        if (state.stencil_enable) begin
          stencil_new = (stencil_old & ~int'(stencil.write_mask))
              | (stencil_result(op, stencil_old, int'(stencil.reference)) & int'(stencil.write_mask));
        end
        if (stencil_pass && depth_pass && state.depth_enable && state.depth_write) begin
          for (int index = 0; index < (d24 ? 3 : 4); index++) begin
            expect_depth[lane][address+index] = 8'(incoming >> (8 * index));
          end
        end
        if (d24) expect_depth[lane][address+3] = 8'(stencil_new);
        else expect_stencil[lane][stencil_address] = 8'(stencil_new);
        writes[(samples == 4) ? (4 * pixel + sample) / 8 : 0] |= (state.depth_enable && state.depth_write) || (d24 && state.stencil_enable);
        samples_tested++;
        if (!(stencil_pass && depth_pass)) begin
          result[4*pixel+sample] = 1'b0;
          samples_killed++;
        end
      end
    end
    return result;
  endfunction

  // Tile buffer model: read data one clock after the read, byte-masked writes after the reads
  always @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (depth_rd_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          depth_rd_data_r[lane][8*index+:8] = depth_ram[lane][int'(depth_rd_addr[lane])*32+index];
        end
      end
      if (stencil_rd_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          stencil_rd_data_r[lane][8*index+:8] = stencil_ram[lane][int'(stencil_rd_addr[lane])*32+index];
        end
      end
      if (depth_wr_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          if (depth_wr_mask[lane][index]) depth_ram[lane][int'(depth_wr_addr[lane])*32+index] = depth_wr_data[lane][8*index+:8];
        end
      end
      if (stencil_wr_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          if (stencil_wr_mask[lane][index]) stencil_ram[lane][int'(stencil_wr_addr[lane])*32+index] = stencil_wr_data[lane][8*index+:8];
        end
      end
    end
    depth_rd_data <= {depth_rd_data_r[3], depth_rd_data_r[2], depth_rd_data_r[1], depth_rd_data_r[0]};
    stencil_rd_data <= {stencil_rd_data_r[3], stencil_rd_data_r[2], stencil_rd_data_r[1], stencil_rd_data_r[0]};
  end

  task automatic tick();
    @(posedge i_clk);
    cycle++;
  endtask

  // Pass of one copy, with slots per bank from its footprint
  task automatic setup_pass(depth_format_e format, samples_e samples, tile_size_e size);
    int pixels;
    rnd_pass[0] = '0;
    rnd_pass[0].desc.tile_size = size;
    rnd_pass[0].desc.samples = samples;
    rnd_pass[0].desc.depth_format = format;
    rnd_pass[0].desc.target[0].format = FORMAT_RGBA8;
    pixels = int'(tile_width(size)) * int'(tile_height(size));
    rnd_pass[0].derived.slots_per_bank = 5'(slots_per_bank(pixels, int'(sample_count(samples)), 4,
                                                            (format == DEPTH_D24S8) ? 4 : 8));
    rnd_pass[0].derived.zs_slots_per_bank = rnd_pass[0].derived.slots_per_bank;
    rnd_pass[1] = rnd_pass[0];
    $display("pass: %s, %0dx, %0dx%0d tiles, %0d slots per bank", format.name(), sample_count(samples),
             tile_width(size), tile_height(size), rnd_pass[0].derived.slots_per_bank);
    map_slots();
  endtask

  // Send a tile start of every slot down each early lane, so that the unit learns that every
  // colour slot uses the depth-stencil slot of the same number. A token sent twice does no harm, so
  // the slots go round until every lane has learned them all.
  function automatic bit slots_mapped();
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      if (u_zs.g_lane[0].zs_slot_map[slot] != tile_slot_t'(slot)) return 1'b0;
      if (u_zs.g_lane[1].zs_slot_map[slot] != tile_slot_t'(slot)) return 1'b0;
      if (u_zs.g_lane[2].zs_slot_map[slot] != tile_slot_t'(slot)) return 1'b0;
      if (u_zs.g_lane[3].zs_slot_map[slot] != tile_slot_t'(slot)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic map_slots();
    raster_quad_t token;
    int rounds;
    rounds = 0;
    do begin
      for (int slot = 0; slot < TILE_SLOTS; slot++) begin
        token = '0;
        token.kind = PAIR_TILE_START;
        token.job.slot = tile_slot_t'(slot);
        token.job.zs_slot = tile_slot_t'(slot);
        raster_quad <= {LANES{token}};
        raster_valid <= '1;
        repeat (2) tick();
      end
      raster_valid <= '0;
      repeat (16) tick();
      rounds++;
      if (rounds > 8) fail("the early lanes did not learn the slots");
    end while (!slots_mapped());
  endtask

  // States with every compare function and stencil operation, front and back
  task automatic write_states();
    for (int index = 0; index < STATES_USED; index++) begin
      state_t state;
      state = '0;
      state.front = stencil_state_t'(rng.next());
      state.back = stencil_state_t'(rng.next());
      state.depth_enable = rng.chance(85);
      state.depth_func = compare_e'(index % 8);
      state.depth_write = rng.chance(75);
      state.stencil_enable = rng.chance(70);
      state.writes_depth = rng.chance(35);
      state.may_discard = !state.writes_depth;
      state.front.func = compare_e'((index + 3) % 8);
      state.back.func = compare_e'((index + 5) % 8);
      state.front.pass_op = stencil_op_e'(index % 8);
      state.back.pass_op = stencil_op_e'((index + 1) % 8);
      if (rng.chance(40)) state.front.read_mask = 8'hFF;
      if (rng.chance(40)) state.back.write_mask = 8'hFF;
      state.front.reference = 8'(rng.range(0, 3));
      state.back.reference = 8'(rng.range(0, 3));
      states[index] = state;
      state_write_valid <= 1'b1;
      state_write <= '{bin_copy: 1'b0, copy: '0, index: state_id_t'(index), state: state};
      tick();
    end
    state_write_valid <= 1'b0;
  endtask

  // Planes of every primitive slot through the side channel
  task automatic write_planes();
    prim_planes_t planes_next;
    bit           d24;
    d24 = (rnd_pass[0].desc.depth_format == DEPTH_D24S8);
    for (int slot = 0; slot < PRIM_SLOTS; slot++) begin
      real c;
      real a;
      real b;
      c = real'(rng.range(200, 800)) / 1000.0;
      a = real'(rng.range(-2000, 2000)) * 1.0e-8;
      b = real'(rng.range(-2000, 2000)) * 1.0e-8;
      if (rng.chance(10)) a = 0.0;
      if (d24) begin
        c = c * 16777215.0;
        a = a * 16777215.0;
        b = b * 16777215.0;
      end
      planes[slot][0] = to_f32(c);
      planes[slot][1] = to_f32(a);
      planes[slot][2] = to_f32(b);
      planes_next = '0;
      planes_next.slot = prim_slot_t'(slot);
      planes_next.depth_c = planes[slot][0];
      planes_next.depth_a = planes[slot][1];
      planes_next.depth_b = planes[slot][2];
      prim_valid <= 1'b1;
      prim <= planes_next;
      tick();
    end
    prim_valid <= 1'b0;
  endtask

  // Random stored depth and stencil, in the range the planes interpolate to
  task automatic fill_buffer();
    bit d24;
    d24 = (rnd_pass[0].desc.depth_format == DEPTH_D24S8);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < DEPTH_LANE_WORDS * 32; index += 4) begin
        real    value;
        logic [31:0] bits;
        value = real'(rng.range(150, 850)) / 1000.0;
        bits = d24 ? {8'(rng.range(0, 3)), 24'(int'(value * 16777215.0))} : to_f32(value);
        for (int part = 0; part < 4; part++) depth_ram[lane][index+part] = bits[8*part+:8];
      end
      for (int index = 0; index < STENCIL_LANE_WORDS * 32; index++) stencil_ram[lane][index] = 8'(rng.range(0, 3));
      for (int index = 0; index < DEPTH_LANE_WORDS * 32; index++) expect_depth[lane][index] = depth_ram[lane][index];
      for (int index = 0; index < STENCIL_LANE_WORDS * 32; index++) begin
        expect_stencil[lane][index] = stencil_ram[lane][index];
      end
    end
  endtask

  // A quad of one to four beats at a random position of a slot, spaced from the last quad there
  task automatic make_quad(int lane, longint start, bit late);
    retire_beat_t first;
    int           width;
    int           height;
    int           slot;
    int           key;
    int           targets;
    longint       due;
    quad_mask_t   limit;
    quad_mask_t   result;
    bit   [1:0]   writes;
    bit           continued;
    quad_mask_t   free;
    width = int'(tile_width(rnd_pass[0].desc.tile_size)) / 2;
    height = int'(tile_height(rnd_pass[0].desc.tile_size)) / 2;
    limit = (rnd_pass[0].desc.samples == SAMPLES_4) ? 16'hFFFF
        : (rnd_pass[0].desc.samples == SAMPLES_2) ? 16'h3333 : 16'h1111;
    slot = rng.range(0, int'(rnd_pass[0].derived.slots_per_bank) - 1) + 16 * rng.range(0, 1);
    first = '0;
    first.slot = tile_slot_t'(slot);
    first.qx = quad_coord_t'(2 * rng.range(0, width / 2 - 1) + lane % 2 + width * rng.range(0, 3));
    first.qy = quad_coord_t'(2 * rng.range(0, height / 2 - 1) + lane / 2 + height * rng.range(0, 3));
    key = slot * 4096 + lane_quad(int'(first.qx), int'(first.qy));
    continued = 1'b0;
    if ((mode == "disjoint") && run[lane].valid && rng.chance(75)) begin
      free = quad_mask_t'(rng.next()) & limit & ~run[lane].used;
      if (free != '0) begin
        continued = 1'b1;
        slot = run[lane].slot;
        first.slot = tile_slot_t'(slot);
        first.qx = run[lane].qx;
        first.qy = run[lane].qy;
        key = run[lane].key;
      end
    end
    if (!continued && position_used[lane].exists(key) && position_used[lane][key] + SPACING > start) begin
      start = position_used[lane][key] + SPACING;
    end
    first.tag = tag_t'(rng.next());
    first.first = 1'b1;
    first.late = late;
    first.mask = quad_mask_t'(rng.next()) & limit;
    if (first.mask == '0) first.mask = limit & 16'h0001;
    if (continued) first.mask = free;
    first.state_id = state_id_t'(rng.below(STATES_USED));
    first.front = rng.chance(50);
    first.prim_slot = prim_slot_t'(rng.next());
    first.color = {rng.next(), rng.next(), rng.next(), rng.next()};
    for (int pixel = 0; pixel < 4; pixel++) begin
      first.depth[pixel] = to_f32(real'(rng.range(100, 900)) / 1000.0);
      if (rng.chance(5)) first.depth[pixel] = 32'h7FC0_0000;
      if (rng.chance(5)) first.depth[pixel] = 32'hBF00_0000;
      if (rng.chance(5)) first.depth[pixel] = 32'h3FC0_0000;
    end
    // Give EQUAL something to find: the shader returns the stored depth of the pixel's first sample
    if (rng.chance(30) && rnd_pass[0].desc.depth_format == DEPTH_D32F_S8) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        int address;
        address = depth_byte(slot, int'(first.qx), int'(first.qy),
                             pixel * int'(sample_count(rnd_pass[0].desc.samples)));
        first.depth[pixel] = {expect_depth[lane][address+3], expect_depth[lane][address+2],
                              expect_depth[lane][address+1], expect_depth[lane][address]};
      end
    end
    writes = '0;
    result = late ? model_test(lane, first, writes) : '1;
    if (late) quads_tested++;
    targets = rng.range(1, 4);
    if (mode == "disjoint") begin
      bit stencil;
      stencil = states[int'(first.state_id)].stencil_enable;
      if (rng.chance(50)) targets = 1;
      if (continued && late && run[lane].late && (start - run[lane].test_due < longint'(TEST_CLOCKS))) begin
        disjoint_pairs++;
        if (stencil && run[lane].stencil) disjoint_stencil_pairs++;
      end
      if (!continued) begin
        run[lane].valid = 1'b1;
        run[lane].slot = slot;
        run[lane].qx = first.qx;
        run[lane].qy = first.qy;
        run[lane].key = key;
        run[lane].used = '0;
      end
      run[lane].used |= first.mask;
      run[lane].test_due = start;
      run[lane].late = late;
      run[lane].stencil = stencil;
    end
    due = start;
    for (int target = 0; target < targets; target++) begin
      retire_beat_t item;
      item = first;
      item.target = 2'(target);
      item.first = (target == 0);
      item.last = (target == targets - 1);
      if (target > 0) item.depth = '0;
      schedule[lane].push_back('{due: due, beat: item, survivors: result, compare: '1,
                                 writes: (target == 0) ? writes : 2'b00});
      due += longint'(rng.range(min_interval(), 3));
    end
    position_used[lane][key] = due;
  endtask

  // A late 4x beat holds its lane for two clocks
  function automatic int min_interval();
    return (rnd_pass[0].desc.samples == SAMPLES_4) ? 2 : 1;
  endfunction

  // Drive due beats, check survivors five clocks later and count the late writes
  task automatic drive_and_check();
    logic         [LANES-1:0] valid_next;
    retire_beat_t [LANES-1:0] beat_next;
    for (int lane = 0; lane < LANES; lane++) begin
      valid_next[lane] = 1'b0;
      beat_next[lane] = '0;
      if (schedule[lane].size() != 0 && schedule[lane][0].due <= cycle + 1) begin
        scheduled_t item;
        item = schedule[lane].pop_front();
        valid_next[lane] = 1'b1;
        beat_next[lane] = item.beat;
        item.due = cycle + 1 + TEST_CLOCKS;
        if (rnd_pass[0].desc.samples == SAMPLES_4 && item.beat.first && item.beat.late) begin
          // Blend's first word sees the first half's result, its second word the whole quad's
          scheduled_t low;
          low = item;
          low.compare = 16'h00FF;
          low.writes = 2'b00;
          checks[lane].push_back(low);
          item.due = cycle + 2 + TEST_CLOCKS;
        end
        checks[lane].push_back(item);
        if (item.writes[0]) write_due[lane].push_back(cycle + 1);
        if (item.writes[1]) write_due[lane].push_back(cycle + 1);
        if (!item.beat.first) later_beats++;
      end
      if (checks[lane].size() != 0 && checks[lane][0].due == cycle) begin
        scheduled_t item;
        item = checks[lane].pop_front();
        if ((survivors[lane] & item.compare) != (item.survivors & item.compare)) begin
          fail($sformatf("lane %0d tag %0d target %0d (%0d,%0d): survivors %h, expected %h", lane,
                         item.beat.tag, item.beat.target, item.beat.qx, item.beat.qy,
                         survivors[lane], item.survivors));
        end
      end
      if (depth_wr_en[lane]) begin
        int latency;
        if (write_due[lane].size() == 0) fail($sformatf("lane %0d wrote depth with no late test", lane));
        latency = int'(cycle - write_due[lane].pop_front());
        if (latency > worst_write) worst_write = latency;
        writes_seen++;
      end
    end
    beat_valid <= valid_next;
    beat <= beat_next;
  endtask

  task automatic check_buffer(string label);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < DEPTH_LANE_WORDS * 32; index++) begin
        if (depth_ram[lane][index] != expect_depth[lane][index]) begin
          fail($sformatf("[%s] lane %0d depth byte %0d holds %h, expected %h", label, lane, index,
                         depth_ram[lane][index], expect_depth[lane][index]));
        end
      end
      for (int index = 0; index < STENCIL_LANE_WORDS * 32; index++) begin
        if (stencil_ram[lane][index] != expect_stencil[lane][index]) begin
          fail($sformatf("[%s] lane %0d stencil byte %0d holds %h, expected %h", label, lane, index,
                         stencil_ram[lane][index], expect_stencil[lane][index]));
        end
      end
    end
  endtask

  // Random late quads on every lane until each lane has made its share
  task automatic run_phase(string label, depth_format_e format, samples_e samples, tile_size_e size);
    int     made;
    longint start;
    setup_pass(format, samples, size);
    for (int lane = 0; lane < LANES; lane++) run[lane].valid = 1'b0;
    disjoint_pairs = 0;
    disjoint_stencil_pairs = 0;
    tick();
    write_states();
    write_planes();
    fill_buffer();
    made = 0;
    start = cycle;
    while (made < quads_per_phase || busy()) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (made < quads_per_phase && schedule[lane].size() < 4) begin
          longint after;
          after = (schedule[lane].size() != 0) ? schedule[lane][$].due + longint'(rng.range(min_interval(), 3))
              : cycle + 2;
          if ((mode == "disjoint") && (schedule[lane].size() != 0)) after = schedule[lane][$].due + longint'(min_interval());
          make_quad(lane, after, rng.chance(85));
          made++;
        end
      end
      drive_and_check();
      tick();
    end
    repeat (4) begin
      drive_and_check();
      tick();
    end
    check_buffer(label);
    $display("[%s] %0d quads in %0d cycles: %0d late quads tested, %0d later beats, %0d samples tested, %0d killed",
             label, made, cycle - start, quads_tested, later_beats, samples_tested, samples_killed);
    if (mode == "disjoint") begin
      $display("[%s] late tests at one position with disjoint samples less than %0d clocks apart: %0d, %0d of them both with stencil enabled",
               label, TEST_CLOCKS, disjoint_pairs, disjoint_stencil_pairs);
      if (disjoint_pairs == 0) fail({label, ": no late tests with disjoint samples back to back"});
      if (disjoint_stencil_pairs == 0) fail({label, ": no stencil-writing late tests with disjoint samples back to back"});
    end
  endtask

  function automatic bit busy();
    for (int lane = 0; lane < LANES; lane++) begin
      if (schedule[lane].size() != 0 || checks[lane].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Two-target quad with may_discard and stencil INCR: the second beat must not test again
  task automatic two_target_case();
    retire_beat_t quad;
    state_t       state;
    int           address;
    setup_pass(DEPTH_D24S8, SAMPLES_1, TILE_16X16);
    tick();
    state = '0;
    state.depth_enable = 1'b1;
    state.depth_func = FUNC_ALWAYS;
    state.depth_write = 1'b1;
    state.stencil_enable = 1'b1;
    state.may_discard = 1'b1;
    state.front.func = FUNC_ALWAYS;
    state.front.pass_op = STENCIL_INCR_SAT;
    state.front.write_mask = 8'hFF;
    state.front.read_mask = 8'hFF;
    for (int index = 0; index < STATES_USED; index++) states[index] = state;
    states[1].depth_func = FUNC_LESS;
    write_states_as_given();
    write_planes();
    fill_buffer();
    for (int lane = 0; lane < LANES; lane++) begin
      quad = '0;
      quad.slot = 5'd2;
      quad.qx = quad_coord_t'(lane % 2 + 2);
      quad.qy = quad_coord_t'(lane / 2);
      quad.tag = tag_t'(7 + lane);
      quad.first = 1'b1;
      quad.late = 1'b1;
      quad.front = 1'b1;
      quad.mask = 16'h1011;
      quad.state_id = state_id_t'(lane % 2);
      quad.prim_slot = prim_slot_t'(lane);
      address = depth_byte(2, int'(quad.qx), int'(quad.qy), 0);
      expect_depth[lane][address+3] = 8'd5;
      depth_ram[lane][address+3] = 8'd5;
      begin
        bit   [1:0] writes;
        quad_mask_t result;
        result = model_test(lane, quad, writes);
        schedule[lane].push_back('{due: cycle + 2, beat: quad, survivors: result, compare: '1, writes: writes});
        quad.first = 1'b0;
        quad.last = 1'b1;
        quad.target = 2'd1;
        schedule[lane].push_back('{due: cycle + 3, beat: quad, survivors: result, compare: '1, writes: 2'b00});
      end
    end
    while (busy()) begin
      drive_and_check();
      tick();
    end
    repeat (4) begin
      drive_and_check();
      tick();
    end
    check_buffer("two targets");
    for (int lane = 0; lane < LANES; lane += 2) begin
      if (depth_ram[lane][depth_byte(2, lane % 2 + 2, lane / 2, 0)+3] != 8'd6) begin
        fail($sformatf("lane %0d stencil of pixel 0 is %0d after one INCR from 5", lane,
                       depth_ram[lane][depth_byte(2, lane % 2 + 2, lane / 2, 0)+3]));
      end
    end
    $display("[two targets] stencil incremented once per passing sample, and the second beat kept the first beat's mask");
  endtask

  task automatic write_states_as_given();
    for (int index = 0; index < STATES_USED; index++) begin
      state_write_valid <= 1'b1;
      state_write <= '{bin_copy: 1'b0, copy: '0, index: state_id_t'(index), state: states[index]};
      tick();
    end
    state_write_valid <= 1'b0;
  endtask

  // Demotion: an early quad behind a pending late quad at its position is sent late
  task automatic offer(int lane, int qx, int qy, int state_id, output zs_quad_t result);
    raster_quad_t quad;
    quad = '0;
    quad.kind = PAIR_TRIANGLE;
    quad.job.slot = 5'd1;
    quad.job.zs_slot = 5'd1;
    quad.qx = quad_coord_t'(qx);
    quad.qy = quad_coord_t'(qy);
    quad.mask = 16'h1111;
    for (int index = 0; index < QUAD_MASK_WIDTH; index++) quad.depth[index] = 32'h0000_0010;
    quad.state_id = state_id_t'(state_id);
    raster_valid <= 4'(1 << lane);
    raster_quad <= {LANES{quad}};
    do tick(); while (!raster_ready[lane]);
    raster_valid <= '0;
    do tick(); while (!out_valid[lane]);
    result = out_quad[lane];
  endtask

  // Retire notices of late quads, one per clock, with the lines held between them
  task automatic retire_late(int lane, int qx, int qy, int count);
    retire_t notice;
    notice = '0;
    notice.slot = 5'd1;
    notice.qx = quad_coord_t'(qx);
    notice.qy = quad_coord_t'(qy);
    notice.late = 1'b1;
    retire <= {LANES{notice}};
    retire_valid <= 4'(1 << lane);
    repeat (count) tick();
    retire_valid <= '0;
  endtask

  task automatic expect_late(string step, zs_quad_t quad, bit late);
    if (quad.late != late) fail($sformatf("%s: quad left with late %0d, expected %0d", step, quad.late, late));
    $display("[demotion] %s: late %0d at cycle %0d", step, quad.late, cycle);
  endtask

  task automatic demotion_case();
    state_t   early;
    state_t   late;
    zs_quad_t result;
    setup_pass(DEPTH_D24S8, SAMPLES_1, TILE_16X16);
    tick();
    early = '0;
    early.depth_enable = 1'b1;
    early.depth_func = FUNC_ALWAYS;
    early.depth_write = 1'b1;
    late = early;
    late.may_discard = 1'b1;
    states[0] = early;
    states[1] = late;
    for (int index = 2; index < STATES_USED; index++) states[index] = early;
    write_states_as_given();
    fill_buffer();
    for (int lane = 0; lane < LANES; lane++) begin
      int qx;
      int qy;
      qx = lane % 2;
      qy = lane / 2;
      offer(lane, qx, qy, 0, result);
      expect_late($sformatf("lane %0d early quad, nothing pending", lane), result, 1'b0);
      for (int count = 0; count < 3; count++) begin
        offer(lane, qx, qy, 1, result);
        expect_late($sformatf("lane %0d late quad %0d", lane, count), result, 1'b1);
      end
      offer(lane, qx + 2, qy, 0, result);
      expect_late($sformatf("lane %0d early quad at the next position", lane), result, 1'b0);
      offer(lane, qx, qy, 0, result);
      expect_late($sformatf("lane %0d early quad behind three late ones", lane), result, 1'b1);
      // The demoted quad counts as late, so four retires clear the position
      retire_late(lane, qx, qy, 3);
      repeat (10) tick();
      offer(lane, qx, qy, 0, result);
      expect_late($sformatf("lane %0d early quad after three of four retires", lane), result, 1'b1);
      retire_late(lane, qx, qy, 2);
      offer(lane, qx, qy, 0, result);
      expect_late($sformatf("lane %0d early quad right after the last retire", lane), result, 1'b1);
      retire_late(lane, qx, qy, 1);
      repeat (10) tick();
      offer(lane, qx, qy, 0, result);
      expect_late($sformatf("lane %0d early quad once every late quad retired", lane), result, 1'b0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "zs_late";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("quads=%d", quads_per_phase)) quads_per_phase = 2000;
    rng = new(seed_name);
    $display("late depth and stencil test, mode %s, seed %s", mode, seed_name);
    raster_valid = '0;
    raster_quad = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    prim_valid = 1'b0;
    prim = '0;
    retire_valid = '0;
    retire = '0;
    beat_valid = '0;
    beat = '0;
    rnd_valid = '1;
    rnd_pass = '0;
    cycle = 0;
    worst_write = 0;
    writes_seen = 0;
    repeat (3) tick();
    i_rst_n <= 1'b1;
    tick();

    if ((mode == "random") || (mode == "disjoint")) begin
      run_phase("D24S8 1x", DEPTH_D24S8, SAMPLES_1, TILE_16X16);
      run_phase("D32F 1x", DEPTH_D32F_S8, SAMPLES_1, TILE_32X32);
      run_phase("D24S8 2x", DEPTH_D24S8, SAMPLES_2, TILE_32X16);
      run_phase("D32F 2x", DEPTH_D32F_S8, SAMPLES_2, TILE_16X16);
      run_phase("D24S8 4x", DEPTH_D24S8, SAMPLES_4, TILE_16X16);
      run_phase("D32F 4x", DEPTH_D32F_S8, SAMPLES_4, TILE_32X16);
      if (writes_seen == 0) fail("no late depth write was seen");
      $display("late test: depth written %0d clocks after the retire beat (worst of %0d writes), survivors at blend's write stage %0d clocks after it",
               worst_write, writes_seen, TEST_CLOCKS);
      $display("late quad: in the tile buffer %0d cycles after its return (order unit %0d + late test and blend %0d), limit %0d",
               ORDER_CLOCKS + worst_write, ORDER_CLOCKS, worst_write, RETIRE_LIMIT);
      if (ORDER_CLOCKS + worst_write > RETIRE_LIMIT)
        bkn_tb_pkg::target_miss("retire_latency", "late quad misses the retire latency");
    end else if (mode == "two_targets") begin
      two_target_case();
    end else if (mode == "demotion") begin
      demotion_case();
    end else begin
      fail({"unknown mode ", mode});
    end
    bkn_tb_pkg::finish_test();
  end

endmodule
