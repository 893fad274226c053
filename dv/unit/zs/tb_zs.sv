// Depth and stencil testbench

module tb_zs;

  import bkn_pkg::*;
  import tb_zs_pkg::*;

  localparam int unsigned STATES_USED = 12;
  localparam int unsigned DEPTH_BANK_LANE_BYTES = DS_BANK_BYTES / LANES;
  localparam int unsigned STENCIL_BANK_LANE_BYTES = DEPTH_BANK_LANE_BYTES / 4;

  // Clock, reset and the unit
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  logic          [      LANES-1:0]       raster_valid;
  logic          [      LANES-1:0]       raster_ready;
  raster_quad_t  [      LANES-1:0]       raster_quad;
  logic          [      LANES-1:0]       out_valid;
  logic          [      LANES-1:0]       out_ready;
  zs_quad_t      [      LANES-1:0]       out_quad;
  logic          [PASS_COPIES-1:0]       rnd_valid;
  pass_t         [PASS_COPIES-1:0]       rnd_pass;
  logic                                  state_write_valid;
  state_write_t                          state_write;
  logic          [ TILE_SLOTS-1:0]       slot_ready;
  logic          [      LANES-1:0]       depth_rd_en;
  logic          [      LANES-1:0]       depth_rd_grant;
  depth_addr_t   [      LANES-1:0]       depth_rd_addr;
  ram_word_t     [      LANES-1:0]       depth_rd_data;
  logic          [      LANES-1:0]       depth_wr_en;
  depth_addr_t   [      LANES-1:0]       depth_wr_addr;
  ram_word_t     [      LANES-1:0]       depth_wr_data;
  logic          [      LANES-1:0][31:0] depth_wr_mask;
  logic          [      LANES-1:0]       stencil_rd_en;
  logic          [      LANES-1:0]       stencil_rd_grant;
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
      .i_zs_quad_ready      (out_ready),
      .o_zs_quad            (out_quad),
      .i_rnd_valid          (rnd_valid),
      .i_rnd_pass           (rnd_pass),
      .i_state_write_valid  (state_write_valid),
      .i_state_write        (state_write),
      .i_slot_ready         (slot_ready),
      .i_prim_valid         (1'b0),
      .i_prim_ready         (1'b0),
      .i_prim               ('0),
      .i_retire_valid       ('0),
      .i_retire             ('0),
      .i_retire_beat_valid  ('0),
      .i_retire_beat        ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      // This bench drives early tests only
      .o_survivors          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_zs_depth_rd_en     (depth_rd_en),
      .i_zs_depth_rd_grant  (depth_rd_grant),
      .o_zs_depth_rd_addr   (depth_rd_addr),
      .i_zs_depth_rd_data   (depth_rd_data),
      .o_zs_depth_wr_en     (depth_wr_en),
      .o_zs_depth_wr_addr   (depth_wr_addr),
      .o_zs_depth_wr_data   (depth_wr_data),
      .o_zs_depth_wr_mask   (depth_wr_mask),
      .o_zs_stencil_rd_en   (stencil_rd_en),
      .i_zs_stencil_rd_grant(stencil_rd_grant),
      .o_zs_stencil_rd_addr (stencil_rd_addr),
      .i_zs_stencil_rd_data (stencil_rd_data),
      .o_zs_stencil_wr_en   (stencil_wr_en),
      .o_zs_stencil_wr_addr (stencil_wr_addr),
      .o_zs_stencil_wr_data (stencil_wr_data),
      .o_zs_stencil_wr_mask (stencil_wr_mask)
  );

  // Settings
  tb_random     rng;
  string        seed_name;
  string        mode;
  int           tiles_per_phase;
  int           grant_percent;
  int           ready_percent;
  int           raster_percent;
  int           positions_used;
  int           prims_max;
  int           fail_run;
  int           expect_markers;
  longint       max_cycles;

  // Tile buffer model, byte arrays per lane
  byte unsigned depth_ram       [      LANES][  DEPTH_LANE_WORDS * 32];
  byte unsigned stencil_ram     [      LANES][STENCIL_LANE_WORDS * 32];

  // What the tile buffer must hold, written by the per-sample model
  byte unsigned expect_depth    [      LANES][  DEPTH_LANE_WORDS * 32];
  byte unsigned expect_stencil  [      LANES][STENCIL_LANE_WORDS * 32];

  state_t       states          [PASS_COPIES][            STATES_USED];

  // Positions where a late quad has passed. This bench retires no quad, so they stay pending.
  bit           pending_key     [      LANES][int];

  // Quads on their way in and the outputs they must give
  typedef struct {
    raster_quad_t quad;
    int           tile;
  } item_t;

  typedef struct {
    int slot;
    int copy;
    int lanes_out;
    int quads_left;
    bit ready;
    longint ready_at;
  } tile_t;

  item_t     lane_items           [     LANES] [$];
  zs_quad_t  expected             [     LANES] [$];
  int        expected_tile        [     LANES] [$];
  logic      [7:0] sent_sequence  [     LANES];
  int        markers;
  tile_t     tiles                [int];
  int        tiles_made;
  int        tiles_finished;
  int        slot_tile            [TILE_SLOTS];
  longint    cycle;
  int        quads_in;
  int        quads_out;
  int        quads_killed;
  int        quads_late;
  int        samples_tested;
  int        samples_killed;
  int        depth_writes;
  int        stencil_writes;
  int        reads_granted;
  int        same_word_backtoback;
  int        last_write_addr      [     LANES];
  longint    last_write_cycle     [     LANES];

  // Read data registers of the tile buffer model
  ram_word_t depth_rd_data_r      [     LANES];
  ram_word_t stencil_rd_data_r    [     LANES];

  task automatic fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  // Byte addresses of a sample in the lane's depth and stencil RAM, from the tile buffer layout
  function automatic int lane_quad(int copy, int qx, int qy);
    int width;
    int height;
    width  = int'(tile_width(rnd_pass[copy].desc.tile_size)) / 2;
    height = int'(tile_height(rnd_pass[copy].desc.tile_size)) / 2;
    return ((qy % height) / 2) * (width / 2) + (qx % width) / 2;
  endfunction

  function automatic int depth_byte(int copy, int slot, int qx, int qy, int sample);
    int samples;
    int stride;
    samples = int'(sample_count(rnd_pass[copy].desc.samples));
    stride  = DEPTH_BANK_LANE_BYTES / int'(rnd_pass[copy].derived.slots_per_bank);
    return (slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride + (lane_quad(
        copy, qx, qy
    ) * 4 * samples + sample) * 4;
  endfunction

  function automatic int stencil_byte(int copy, int slot, int qx, int qy, int sample);
    int samples;
    int stride;
    samples = int'(sample_count(rnd_pass[copy].desc.samples));
    stride  = STENCIL_BANK_LANE_BYTES / int'(rnd_pass[copy].derived.slots_per_bank);
    return (slot / 16) * STENCIL_BANK_LANE_BYTES + (slot % 16) * stride + lane_quad(
        copy, qx, qy
    ) * 4 * samples + sample;
  endfunction

  // Counter of a quad position: its first depth word in the lane, and at 1x the half of it
  function automatic int position_key(int copy, int slot, int qx, int qy);
    int offset;
    offset = depth_byte(copy, slot, qx, qy, 0) - (slot / 16) * DEPTH_BANK_LANE_BYTES;
    return (slot / 16) * 256 + (offset / 16) % 256;
  endfunction

  // Depth and stencil of a sample as the model expects them
  function automatic longint unsigned model_depth(int lane, int copy, int slot, int qx, int qy,
                                                  int sample);
    int address;
    longint unsigned value;
    address = depth_byte(copy, slot, qx, qy, sample);
    value   = 0;
    for (int index = 3; index >= 0; index--)
    value = (value << 8) | expect_depth[lane][address+index];
    if (rnd_pass[copy].desc.depth_format == DEPTH_D24S8) value = value & 32'h00FF_FFFF;
    return value;
  endfunction

  function automatic int model_stencil(int lane, int copy, int slot, int qx, int qy, int sample);
    if (rnd_pass[copy].desc.depth_format == DEPTH_D24S8) begin
      return int'(expect_depth[lane][depth_byte(copy, slot, qx, qy, sample)+3]);
    end
    return int'(expect_stencil[lane][stencil_byte(copy, slot, qx, qy, sample)]);
  endfunction

  task automatic set_model(int lane, int copy, int slot, int qx, int qy, int sample,
                           longint unsigned depth, int stencil);
    int address;
    address = depth_byte(copy, slot, qx, qy, sample);
    if (rnd_pass[copy].desc.depth_format == DEPTH_D24S8) begin
      for (int index = 0; index < 3; index++)
      expect_depth[lane][address+index] = 8'(depth >> (8 * index));
      expect_depth[lane][address+3] = 8'(stencil);
    end else begin
      for (int index = 0; index < 4; index++)
      expect_depth[lane][address+index] = 8'(depth >> (8 * index));
      expect_stencil[lane][stencil_byte(copy, slot, qx, qy, sample)] = 8'(stencil);
    end
  endtask

  // Set up two rendering copies of the given formats
  task automatic setup_pass(int copy, depth_format_e format, samples_e samples, tile_size_e size);
    int pixels;
    int depth_bytes;
    rnd_pass[copy] = '0;
    rnd_pass[copy].desc.tile_size = size;
    rnd_pass[copy].desc.samples = samples;
    rnd_pass[copy].desc.depth_format = format;
    rnd_pass[copy].desc.target[0].format = FORMAT_RGBA8;
    pixels = int'(tile_width(size)) * int'(tile_height(size));
    depth_bytes = (format == DEPTH_D24S8) ? 4 : (format == DEPTH_D32F_S8) ? 8 : 0;
    rnd_pass[copy].derived.slots_per_bank =
        5'(slots_per_bank(pixels, int'(sample_count(samples)), 4, depth_bytes));
    rnd_pass[copy].derived.zs_slots_per_bank = rnd_pass[copy].derived.slots_per_bank;
    $display("copy %0d: %s, %0dx, %0dx%0d tiles, %0d slots per bank", copy, format.name(),
             sample_count(samples), tile_width(size), tile_height(size),
             rnd_pass[copy].derived.slots_per_bank);
  endtask

  task automatic make_states();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int index = 0; index < STATES_USED; index++) begin
        state_t state;
        state = '0;
        state.front = stencil_state_t'(rng.next());
        state.back = stencil_state_t'(rng.next());
        state.depth_enable = rng.chance(80);
        state.depth_func = compare_e'(rng.below(8));
        state.depth_write = rng.chance(70);
        state.stencil_enable = rng.chance(60);
        state.writes_depth = rng.chance(10);
        state.may_discard = rng.chance(10);
        if (rng.chance(30)) state.front.read_mask = 8'hFF;
        if (rng.chance(30)) state.front.write_mask = 8'hFF;
        if (rng.chance(30)) state.back.read_mask = 8'hFF;
        state.front.reference = 8'(rng.range(0, 3));
        state.back.reference  = 8'(rng.range(0, 3));
        states[copy][index]   = state;
      end

      // Keep the last state failing every early test, for runs of failed quads
      if (fail_run != 0) begin
        state_t never;
        never = '0;
        never.depth_enable = 1'b1;
        never.depth_func = FUNC_NEVER;
        states[copy][STATES_USED-1] = never;
      end
    end
  endtask

  task automatic write_states();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int index = 0; index < STATES_USED; index++) begin
        @(posedge i_clk);
        cycle++;
        state_write_valid <= 1'b1;
        state_write.bin_copy <= 1'b0;
        state_write.copy <= copy_t'(copy);
        state_write.index <= state_id_t'(index);
        state_write.state <= states[copy][index];
      end
    end
    // A binning copy write must not reach the depth unit
    @(posedge i_clk);
    cycle++;
    state_write.bin_copy <= 1'b1;
    state_write.copy <= '0;
    state_write.index <= '0;
    state_write.state <= '0;
    @(posedge i_clk);
    cycle++;
    state_write_valid <= 1'b0;
  endtask

  // Random depth in the attachment's range, from a few values so that ties happen
  function automatic logic [31:0] random_depth(int copy, int tile);
    if (rnd_pass[copy].desc.depth_format == DEPTH_D24S8) begin
      return rng.chance(50) ? 32'(rng.range(0, 7) * 2000000) : 32'(rng.below(24'hFF_FFFF + 1));
    end
    return rng.chance(
        50
    ) ? 32'h3E80_0000 + 32'(rng.range(
        0, 7
    )) * 32'h0010_0000 : 32'(rng.below(
        32'h3F80_0001
    ));
  endfunction

  // Fill a slot of the tile buffer model with random samples
  task automatic fill_slot(int slot, int copy);
    int stride;
    int base;
    stride = DEPTH_BANK_LANE_BYTES / int'(rnd_pass[copy].derived.slots_per_bank);
    base   = (slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < stride; index++) begin
        depth_ram[lane][(slot/16)*DEPTH_BANK_LANE_BYTES+(slot%16)*stride+index] = 8'(rng.next());
      end
      for (int index = 0; index < stride / 4; index++) begin
        stencil_ram[lane][(slot / 16) * STENCIL_BANK_LANE_BYTES + (slot % 16) * (stride / 4) + index] =
            8'(rng.range(0, 4));
      end
      // Keep some stored depths in the interpolated range so that tests go both ways
      for (int index = 0; index < stride; index += 4) begin
        logic [31:0] value;
        value = random_depth(copy, 0);
        if (rng.chance(80)) begin
          depth_ram[lane][(slot/16)*DEPTH_BANK_LANE_BYTES+(slot%16)*stride+index]   = value[7:0];
          depth_ram[lane][(slot/16)*DEPTH_BANK_LANE_BYTES+(slot%16)*stride+index+1] = value[15:8];
          depth_ram[lane][(slot/16)*DEPTH_BANK_LANE_BYTES+(slot%16)*stride+index+2] = value[23:16];
          if (rnd_pass[copy].desc.depth_format == DEPTH_D32F_S8) begin
            depth_ram[lane][(slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride + index + 3] = value[31:24];
          end else begin
            depth_ram[lane][(slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride + index + 3] =
                8'(rng.range(0, 4));
          end
        end
      end
      for (int index = 0; index < stride; index++)
      expect_depth[lane][base+index] = depth_ram[lane][base+index];
      for (int index = 0; index < stride / 4; index++) begin
        expect_stencil[lane][base/4+index] = stencil_ram[lane][base/4+index];
      end
    end
  endtask

  // One tile of quads at a few positions, in primitive order per lane
  task automatic make_tile(int slot, int copy, int prims);
    int         tile;
    int         width;
    int         height;
    int         tile_x;
    int         tile_y;
    int         samples;
    quad_mask_t sample_limit;
    int         position_x   [$];
    int         position_y   [$];
    tile = tiles_made++;
    width = int'(tile_width(rnd_pass[copy].desc.tile_size)) / 2;
    height = int'(tile_height(rnd_pass[copy].desc.tile_size)) / 2;
    tile_x = rng.range(0, 30);
    tile_y = rng.range(0, 30);
    samples = int'(sample_count(rnd_pass[copy].desc.samples));
    sample_limit = (samples == 4) ? 16'hFFFF : (samples == 2) ? 16'h3333 : 16'h1111;
    tiles[tile] = '{
        slot: slot,
        copy: copy,
        lanes_out: 0,
        quads_left: 0,
        ready: 0,
        ready_at: cycle + longint'(rng.range(0, 60))
    };
    slot_tile[slot] = tile;
    fill_slot(slot, copy);
    for (int index = 0; index < positions_used; index++) begin
      position_x.push_back(rng.range(0, width - 1));
      position_y.push_back(rng.range(0, height - 1));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      item_t item;
      item.quad = '0;
      item.quad.kind = PAIR_TILE_START;
      item.quad.job.copy = copy_t'(copy);
      item.quad.job.slot = tile_slot_t'(slot);
      item.quad.job.zs_slot = tile_slot_t'(slot);
      item.tile = tile;
      lane_items[lane].push_back(item);
    end
    for (int prim = 0; prim < prims; prim++) begin
      int state;
      bit front;
      bit late;
      int count;
      bit used  [int];
      state = rng.range(0, STATES_USED - 1);
      front = rng.chance(50);
      late  = rng.chance(8);
      count = rng.range(1, 6);
      if (prim >= 8 && prim < 8 + fail_run) begin
        state = STATES_USED - 1;
        late  = 1'b0;
      end
      for (int index = 0; index < count; index++) begin
        item_t item;
        int    pick;
        int    local_x;
        int    local_y;
        pick = rng.range(0, positions_used - 1);
        local_x = position_x[pick];
        // Late quads go to the lower half of the tile and stay pending, so the upper half keeps its early tests
        local_y = position_y[pick] % (height / 2);
        if (late || states[copy][state].writes_depth || states[copy][state].may_discard) begin
          local_y += height / 2;
        end
        if (used.exists(local_y * 64 + local_x)) continue;
        used[local_y*64+local_x] = 1'b1;
        item.quad = '0;
        item.quad.kind = PAIR_TRIANGLE;
        item.quad.job.copy = copy_t'(copy);
        item.quad.job.slot = tile_slot_t'(slot);
        item.quad.job.zs_slot = tile_slot_t'(slot);
        item.quad.job.tile_x = TILE_COORD_WIDTH'(tile_x);
        item.quad.job.tile_y = TILE_COORD_WIDTH'(tile_y);
        item.quad.qx = quad_coord_t'(tile_x * width + local_x);
        item.quad.qy = quad_coord_t'(tile_y * height + local_y);
        item.quad.mask = quad_mask_t'(rng.next()) & sample_limit;
        if (item.quad.mask == '0) item.quad.mask = 16'h0001;
        for (int sample = 0; sample < QUAD_MASK_WIDTH; sample ++)
        item.quad.depth[sample] = random_depth(copy, tile);
        item.quad.prim_sequence = 8'(prim);
        item.quad.state_id = state_id_t'(state);
        item.quad.front = front;
        item.quad.late = late || states[copy][state].writes_depth || states[copy][state].may_discard;
        item.tile = tile;
        lane_items[(local_x%2)+2*(local_y%2)].push_back(item);
        tiles[tile].quads_left++;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      item_t item;
      item.quad = '0;
      item.quad.kind = PAIR_TILE_END;
      item.quad.job.copy = copy_t'(copy);
      item.quad.job.slot = tile_slot_t'(slot);
      item.quad.job.zs_slot = tile_slot_t'(slot);
      item.tile = tile;
      lane_items[lane].push_back(item);
    end
  endtask

  // Apply the specification's per-sample test to an accepted quad and give the expected output
  task automatic model_quad(int lane, item_t item);
    raster_quad_t   quad;
    zs_quad_t       result;
    state_t         state;
    stencil_state_t stencil;
    int             copy;
    int             slot;
    int             samples;
    int             key;
    bit             late;
    quad = item.quad;
    copy = int'(quad.job.copy);
    slot = int'(quad.job.slot);
    result.kind = quad.kind;
    result.job = quad.job;
    result.qx = quad.qx;
    result.qy = quad.qy;
    result.mask = quad.mask;
    result.prim_sequence = quad.prim_sequence;
    result.state_id = quad.state_id;
    result.front = quad.front;
    result.late = quad.late;
    if (quad.kind != PAIR_TRIANGLE) begin
      if (quad.kind == PAIR_TILE_END) tiles[item.tile].lanes_out++;
      sent_sequence[lane] = quad.prim_sequence;
      expected[lane].push_back(result);
      expected_tile[lane].push_back(item.tile);
      return;
    end
    quads_in++;
    state = states[copy][int'(quad.state_id)];
    key = position_key(copy, slot, int'(quad.qx), int'(quad.qy));
    late = quad.late || state.writes_depth || state.may_discard || pending_key[lane].exists(key);
    if (late) pending_key[lane][key] = 1'b1;
    result.late = late;
    samples = int'(sample_count(rnd_pass[copy].desc.samples));
    stencil = quad.front ? state.front : state.back;
    if (late) quads_late++;
    if (!late && rnd_pass[copy].desc.depth_format != DEPTH_NONE) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        for (int sample = 0; sample < samples; sample ++) begin
          longint unsigned incoming;
          longint unsigned stored;
          longint unsigned depth_new;
          int              stencil_old;
          int              stencil_new;
          int              op;
          int              index;
          bit              stencil_pass;
          bit              depth_pass;
          if (!quad.mask[4*pixel+sample]) continue;
          index = pixel * samples + sample;
          incoming = longint'(quad.depth[4*pixel+sample]);
          stored = model_depth(lane, copy, slot, int'(quad.qx), int'(quad.qy), index);
          stencil_old = model_stencil(lane, copy, slot, int'(quad.qx), int'(quad.qy), index);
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
            int written;
            written = stencil_result(op, stencil_old, int'(stencil.reference));
            stencil_new = (stencil_old & ~int'(stencil.write_mask)) | (written & int'(stencil.write_mask));
          end
          depth_new = (stencil_pass && depth_pass && state.depth_enable && state.depth_write) ? incoming : stored;
          set_model(lane, copy, slot, int'(quad.qx), int'(quad.qy), index, depth_new, stencil_new);
          if (0)
            $display(
                "DEBUG cycle %0d slot %0d px %0d s %0d in %h stored %h sold %0d spass %0d dpass %0d func %0d senable %0d denable %0d sfunc %0d ref %h rmask %h byte %0d",
                cycle,
                slot,
                pixel,
                sample,
                incoming,
                stored,
                stencil_old,
                stencil_pass,
                depth_pass,
                state.depth_func,
                state.stencil_enable,
                state.depth_enable,
                stencil.func,
                stencil.reference,
                stencil.read_mask,
                depth_byte(
                    copy, slot, int'(quad.qx), int'(quad.qy), index
                )
            );
          samples_tested++;
          if (!(stencil_pass && depth_pass)) begin
            result.mask[4*pixel+sample] = 1'b0;
            samples_killed++;
          end
        end
      end
    end
    tiles[item.tile].quads_left--;
    // Expect a marker in place of a failed quad when the lane has sent nothing for a marker span
    if (result.mask == '0) begin
      quads_killed++;
      if (8'(quad.prim_sequence - sent_sequence[lane]) < 8'(bkn_raster_pkg::MARKER_SPAN)) return;
      result.kind = PAIR_MARKER;
      markers++;
    end
    sent_sequence[lane] = quad.prim_sequence;
    expected[lane].push_back(result);
    expected_tile[lane].push_back(item.tile);
  endtask

  // Tile buffer model: grants, read data one clock after the grant, byte-masked writes
  task automatic serve_memory();
    logic [LANES-1:0] depth_grant_next;
    logic [LANES-1:0] stencil_grant_next;
    for (int lane = 0; lane < LANES; lane++) begin
      // Reads of the clock that ended see the words before that clock's writes
      if (depth_rd_en[lane] && depth_rd_grant[lane]) begin
        for (int index = 0; index < 32; index++) begin
          depth_rd_data_r[lane][8*index+:8] = depth_ram[lane][int'(depth_rd_addr[lane])*32+index];
        end
        reads_granted++;
      end
      if (stencil_rd_en[lane] && stencil_rd_grant[lane]) begin
        for (int index = 0; index < 32; index++) begin
          stencil_rd_data_r[lane][8*index+:8] = stencil_ram[lane][int'(stencil_rd_addr[lane]) * 32 + index];
        end
        reads_granted++;
      end
      if (depth_wr_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          if (depth_wr_mask[lane][index])
            depth_ram[lane][int'(depth_wr_addr[lane])*32+index] = depth_wr_data[lane][8*index+:8];
        end
        if (last_write_addr[lane] == int'(depth_wr_addr[lane]) && last_write_cycle[lane] >= cycle - 2) begin
          same_word_backtoback++;
        end
        last_write_addr[lane]  = int'(depth_wr_addr[lane]);
        last_write_cycle[lane] = cycle;
        depth_writes++;
      end
      if (stencil_wr_en[lane]) begin
        for (int index = 0; index < 32; index++) begin
          if (stencil_wr_mask[lane][index])
            stencil_ram[lane][int'(stencil_wr_addr[lane]) * 32 + index] =
              stencil_wr_data[lane][8*index+:8];
        end
        stencil_writes++;
      end
      depth_grant_next[lane]   = rng.chance(grant_percent);
      stencil_grant_next[lane] = rng.chance(grant_percent);
    end
    // The grant answers the request of the same clock, so it is driven from the request
    grant_gate_depth <= depth_grant_next;
    grant_gate_stencil <= stencil_grant_next;
    depth_rd_data <= {
      depth_rd_data_r[3], depth_rd_data_r[2], depth_rd_data_r[1], depth_rd_data_r[0]
    };
    stencil_rd_data <= {
      stencil_rd_data_r[3], stencil_rd_data_r[2], stencil_rd_data_r[1], stencil_rd_data_r[0]
    };
  endtask

  logic [LANES-1:0] grant_gate_depth;
  logic [LANES-1:0] grant_gate_stencil;

  assign depth_rd_grant   = depth_rd_en & grant_gate_depth;
  assign stencil_rd_grant = stencil_rd_en & grant_gate_stencil;

  // Writes may only go to prepared slots
  task automatic check_write_slots();
    for (int lane = 0; lane < LANES; lane++) begin
      if (depth_wr_en[lane] || stencil_wr_en[lane]) begin
        bit found;
        found = 1'b0;
        for (int slot = 0; slot < TILE_SLOTS; slot++) begin
          int tile;
          int copy;
          int stride;
          int base;
          tile = slot_tile[slot];
          if (tile < 0 || !slot_ready[slot]) continue;
          copy   = tiles[tile].copy;
          stride = DEPTH_BANK_LANE_BYTES / int'(rnd_pass[copy].derived.slots_per_bank);
          base   = (slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride;
          if (depth_wr_en[lane] && int'(depth_wr_addr[lane]) * 32 >= base
              && int'(depth_wr_addr[lane]) * 32 < base + stride)
            found = 1'b1;
          if (!depth_wr_en[lane] && int'(stencil_wr_addr[lane]) * 32 >= base / 4
              && int'(stencil_wr_addr[lane]) * 32 < (base + stride) / 4)
            found = 1'b1;
        end
        if (!found) fail($sformatf("lane %0d wrote outside every prepared slot", lane));
      end
    end
  endtask

  // Offer quads like the rasterizer and take outputs with backpressure
  task automatic drive(logic [LANES-1:0] taken);
    logic         [LANES-1:0] valid_next;
    raster_quad_t [LANES-1:0] quad_next;
    logic         [LANES-1:0] ready_next;
    valid_next = raster_valid;
    quad_next  = raster_quad;
    for (int lane = 0; lane < LANES; lane++) begin
      ready_next[lane] = rng.chance(ready_percent);
      if (raster_valid[lane] && !taken[lane]) continue;
      valid_next[lane] = 1'b0;
      if (lane_items[lane].size() != 0 && rng.chance(raster_percent)) begin
        valid_next[lane] = 1'b1;
        quad_next[lane]  = lane_items[lane][0].quad;
      end
    end
    raster_valid <= valid_next;
    raster_quad <= quad_next;
    out_ready <= ready_next;
  endtask

  // Compare outputs with the model
  task automatic check_outputs();
    for (int lane = 0; lane < LANES; lane++) begin
      if (out_valid[lane] && out_ready[lane]) begin
        zs_quad_t want;
        int       tile;
        if (expected[lane].size() == 0) fail($sformatf("lane %0d gave an unexpected quad", lane));
        want = expected[lane].pop_front();
        tile = expected_tile[lane].pop_front();
        if (out_quad[lane] != want) begin
          fail($sformatf(
               "lane %0d kind %0d quad (%0d,%0d) mask %h late %0d, expected kind %0d (%0d,%0d) mask %h late %0d",
               lane,
               out_quad[lane].kind,
               out_quad[lane].qx,
               out_quad[lane].qy,
               out_quad[lane].mask,
               out_quad[lane].late,
               want.kind,
               want.qx,
               want.qy,
               want.mask,
               want.late
               ));
        end
        if (want.kind == PAIR_TRIANGLE) quads_out++;
        if (want.kind == PAIR_TILE_END) tiles[tile].lanes_out--;
      end
    end
  endtask

  // Compare the whole slot with the model, so that a stray byte is found too
  task automatic check_slot(int tile);
    int slot;
    int copy;
    int stride;
    int base;
    slot   = tiles[tile].slot;
    copy   = tiles[tile].copy;
    stride = DEPTH_BANK_LANE_BYTES / int'(rnd_pass[copy].derived.slots_per_bank);
    base   = (slot / 16) * DEPTH_BANK_LANE_BYTES + (slot % 16) * stride;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < stride; index++) begin
        if (depth_ram[lane][base+index] != expect_depth[lane][base+index]) begin
          fail($sformatf(
               "lane %0d slot %0d depth RAM byte %0d holds %h, expected %h",
               lane,
               slot,
               base + index,
               depth_ram[lane][base+index],
               expect_depth[lane][base+index]
               ));
        end
      end
      for (int index = 0; index < stride / 4; index++) begin
        if (stencil_ram[lane][base/4+index] != expect_stencil[lane][base/4+index]) begin
          fail($sformatf(
               "lane %0d slot %0d stencil RAM byte %0d holds %h, expected %h",
               lane,
               slot,
               base / 4 + index,
               stencil_ram[lane][base/4+index],
               expect_stencil[lane][base/4+index]
               ));
        end
      end
    end
  endtask

  // Prepare slots, start tiles and retire finished ones
  task automatic manage_slots(int tiles_wanted);
    logic [TILE_SLOTS-1:0] ready_next;
    ready_next = slot_ready;
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      int tile;
      int copy;
      tile = slot_tile[slot];
      if (tile < 0) begin
        int queued;
        queued = 0;
        for (int lane = 0; lane < LANES; lane++) queued += lane_items[lane].size();
        // Each copy keeps its own bank, because a bank changes its slot layout only when empty
        copy = slot / 16;
        if (tiles_made < tiles_wanted && queued < 200 && slot % 16 < int'(rnd_pass[copy].derived.slots_per_bank)
            && rng.chance(
                20
            )) begin
          make_tile(slot, copy, rng.range(1, prims_max));
        end
        continue;
      end
      if (!tiles[tile].ready && cycle >= tiles[tile].ready_at) begin
        tiles[tile].ready = 1'b1;
        ready_next[slot]  = 1'b1;
      end
      // Every quad and every tile end has left the unit
      if (tiles[tile].ready && tiles[tile].quads_left == 0 && tiles[tile].lanes_out == 0) begin
        bit left;
        left = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int index = 0; index < lane_items[lane].size(); index++) begin
            if (lane_items[lane][index].tile == tile) left = 1'b1;
          end
          for (int index = 0; index < expected_tile[lane].size(); index++) begin
            if (expected_tile[lane][index] == tile) left = 1'b1;
          end
        end
        if (!left && !depth_wr_en && !stencil_wr_en) begin
          check_slot(tile);
          ready_next[slot] = 1'b0;
          slot_tile[slot]  = -1;
          tiles_finished++;
        end
      end
    end
    slot_ready <= ready_next;
  endtask

  task automatic step(int tiles_wanted);
    logic [LANES-1:0] taken;
    @(posedge i_clk);
    cycle++;
    taken = raster_valid & raster_ready;
    check_outputs();
    check_write_slots();
    serve_memory();
    for (int lane = 0; lane < LANES; lane++) begin
      if (taken[lane]) model_quad(lane, lane_items[lane].pop_front());
    end
    manage_slots(tiles_wanted);
    drive(taken);
    if (cycle > max_cycles) fail("cycle watchdog");
  endtask

  function automatic bit busy();
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_items[lane].size() != 0 || expected[lane].size() != 0) return 1'b1;
    end
    for (int slot = 0; slot < TILE_SLOTS; slot++) if (slot_tile[slot] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  // Run one phase until every tile is checked
  task automatic run_phase(string label, int tiles_wanted);
    longint start;
    int     made;
    int     first_in;
    start = cycle;
    made = tiles_made;
    first_in = quads_in;
    while (tiles_made < made + tiles_wanted || busy()) begin
      step(made + tiles_wanted);
      if ((cycle - start) % 20000 == 0) begin
        $display("[%s] cycle %0d: %0d tiles finished, %0d quads in, %0d out", label, cycle,
                 tiles_finished, quads_in, quads_out);
      end
    end
    $display(
        "[%s] %0d tiles in %0d cycles: %0d quads in, %0d out, %0d killed (%0d sent on as markers), %0d late; %0d samples tested, %0d killed",
        label, tiles_wanted, cycle - start, quads_in, quads_out, quads_killed, markers, quads_late,
        samples_tested, samples_killed);
    $display(
        "[%s] %0.2f quads per clock over four lanes (grant %0d%%, ready %0d%%, raster valid %0d%%)",
        label, real'(quads_in - first_in) / real'(cycle - start), grant_percent, ready_percent,
        raster_percent);
  endtask

  task automatic check_reset_outputs();
    if (raster_ready != '0 || out_valid != '0 || depth_rd_en != '0 || depth_wr_en != '0 || stencil_rd_en != '0
        || stencil_wr_en != '0) begin
      fail("an output is high in reset");
    end
  endtask

  // Reset in the middle of traffic: the tile buffer keeps what was written, the model follows it
  task automatic reset_in_traffic();
    raster_valid <= '0;
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    cycle++;
    serve_memory();
    repeat (3) begin
      @(posedge i_clk);
      cycle++;
      check_reset_outputs();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].delete();
      expected[lane].delete();
      expected_tile[lane].delete();
      pending_key[lane].delete();
      sent_sequence[lane] = '0;
    end
    tiles.delete();
    for (int slot = 0; slot < TILE_SLOTS; slot++) slot_tile[slot] = -1;
    slot_ready <= '0;
    i_rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "zs";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("tiles=%d", tiles_per_phase)) tiles_per_phase = 60;
    if (!$value$plusargs("grant_percent=%d", grant_percent)) grant_percent = 70;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("raster_percent=%d", raster_percent)) raster_percent = 80;
    if (!$value$plusargs("positions=%d", positions_used)) positions_used = 6;
    if (!$value$plusargs("prims_max=%d", prims_max)) prims_max = 40;
    if (!$value$plusargs("expect_markers=%d", expect_markers)) expect_markers = 0;
    if (!$value$plusargs("fail_run=%d", fail_run)) fail_run = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    rng = new(seed_name);
    $display("depth and stencil test, mode %s, seed %s", mode, seed_name);

    raster_valid = '0;
    raster_quad = '0;
    out_ready = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    slot_ready = '0;
    grant_gate_depth = '0;
    grant_gate_stencil = '0;
    rnd_valid = '1;
    cycle = 0;
    tiles_made = 0;
    tiles_finished = 0;
    for (int slot = 0; slot < TILE_SLOTS; slot++) slot_tile[slot] = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      last_write_addr[lane]  = -1;
      last_write_cycle[lane] = 0;
      sent_sequence[lane]    = '0;
    end

    make_states();
    setup_pass(0, DEPTH_D24S8, SAMPLES_1, TILE_16X16);
    setup_pass(1, DEPTH_D32F_S8, SAMPLES_4, TILE_32X32);
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    write_states();

    run_phase("D24S8 1x and D32F 4x", tiles_per_phase);
    setup_pass(0, DEPTH_D32F_S8, SAMPLES_2, TILE_32X16);
    setup_pass(1, DEPTH_D24S8, SAMPLES_4, TILE_16X16);
    run_phase("D32F 2x and D24S8 4x", tiles_per_phase);
    setup_pass(0, DEPTH_NONE, SAMPLES_1, TILE_32X32);
    setup_pass(1, DEPTH_D24S8, SAMPLES_2, TILE_32X16);
    run_phase("no depth and D24S8 2x", tiles_per_phase);
    setup_pass(0, DEPTH_D32F_S8, SAMPLES_1, TILE_16X16);
    setup_pass(1, DEPTH_D24S8, SAMPLES_1, TILE_32X32);
    run_phase("D32F 1x and D24S8 1x", tiles_per_phase);

    if (mode == "reset") begin
      longint stop;
      // Stop in the middle of a phase, reset, and offer a quad in the first clock after reset
      stop = cycle + 800;
      while (cycle < stop) step(tiles_made + 1000);
      $display("[reset] reset with %0d tiles in progress", tiles_made - tiles_finished);
      reset_in_traffic();
      tiles_made = 0;
      tiles_finished = 0;
      make_tile(0, 0, 4);
      tiles[0].ready_at = cycle + 8;
      drive('0);
      raster_valid <= '1;
      raster_quad <= {
        lane_items[3][0].quad, lane_items[2][0].quad, lane_items[1][0].quad, lane_items[0][0].quad
      };
      @(posedge i_clk);
      cycle++;
      serve_memory();
      if (raster_ready != '1) fail("a quad in the first clock after reset was not taken");
      for (int lane = 0; lane < LANES; lane++) model_quad(lane, lane_items[lane].pop_front());
      drive('1);
      run_phase("after reset", tiles_per_phase);
    end

    $display(
        "tile buffer traffic: %0d reads granted, %0d depth writes, %0d stencil writes, %0d writes to the word written one or two clocks before",
        reads_granted, depth_writes, stencil_writes, same_word_backtoback);
    if (same_word_backtoback == 0 && mode != "reset")
      fail("no back-to-back writes to one word, forwarding untested");
    $display("%0d failed quads sent on as markers", markers);
    if (markers < expect_markers)
      fail($sformatf("%0d markers, expected at least %0d", markers, expect_markers));
    $display("TEST PASSED");
    $finish;
  end

endmodule
