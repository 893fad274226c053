// Late depth and stencil lane

module bkn_zs_late
  import bkn_pkg::*;
  import bkn_zs_pkg::*;
#(
    parameter int unsigned STATE_DEPTH = PASS_COPIES * STATES,
    localparam int unsigned STATE_ADDR_WIDTH = $clog2(STATE_DEPTH)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  bkn_tile_buffer_pkg::layout_t [     PASS_COPIES-1:0]    i_layout,
    input  tile_slot_t                   [      TILE_SLOTS-1:0]    i_zs_slot_map,
    input  logic                                                   i_state_wr_en,
    input  logic                         [STATE_ADDR_WIDTH-1:0]    i_state_wr_addr,
    input  zs_state_t                                              i_state_wr_data,
    input  logic                                                   i_plane_wr_en,
    input  prim_slot_t                                             i_plane_wr_slot,
    input  fp32_t                        [                 2:0]    i_plane_wr_data,
    input  logic                                                   i_retire_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Colour is for blend, and the target only matters through the first flag
    input  retire_beat_t                                           i_retire_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output quad_mask_t                                             o_survivors,
    output logic                                                   o_hold,
    output logic                                                   o_depth_rd_en,
    output depth_addr_t                                            o_depth_rd_addr,
    input  ram_word_t                                              i_depth_rd_data,
    output logic                                                   o_depth_wr_en,
    output depth_addr_t                                            o_depth_wr_addr,
    output ram_word_t                                              o_depth_wr_data,
    output byte_mask_t                                             o_depth_wr_mask,
    output logic                                                   o_stencil_rd_en,
    output stencil_addr_t                                          o_stencil_rd_addr,
    input  ram_word_t                                              i_stencil_rd_data,
    output logic                                                   o_stencil_wr_en,
    output stencil_addr_t                                          o_stencil_wr_addr,
    output ram_word_t                                              o_stencil_wr_data,
    output byte_mask_t                                             o_stencil_wr_mask,
    output logic                                                   o_hiz_update_valid,
    output bkn_hiz_pkg::update_t                                   o_hiz_update
);

  localparam int unsigned SUM_LATENCY = 3;
  localparam int unsigned UNITS = bkn_raster_pkg::DEPTH_UNITS;
  localparam int unsigned OFFSET_WIDTH = bkn_raster_pkg::DEPTH_OFFSET_WIDTH;
  localparam int unsigned TAG_DEPTH = 1 << TAG_WIDTH;

  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;

  // A beat between the reads and the test
  typedef struct packed {
    logic                             test;
    logic                             later;
    logic                             half;
    logic                             last_half;
    logic                             float_depth;
    samples_e                         samples;
    depth_format_e                    depth_format;
    logic [5:0]                       quad;
    tag_t                             tag;
    logic                             front;
    quad_mask_t                       mask;
    depth_addr_t                      depth_addr;
    stencil_addr_t                    stencil_addr;
    tile_slot_t                       slot;
    bkn_hiz_pkg::block_t              block;
    logic [1:0]                       block_quad;
    logic                             narrow;
  } carry_t;

  // Place the beat and read its words, state and planes
  bkn_tile_buffer_pkg::layout_t                        beat_layout;
  carry_t                                              beat_carry;
  logic                                                beat_test;
  logic                                                second_valid_r;
  carry_t                                              second_r;
  logic                         [STATE_ADDR_WIDTH-1:0] second_state_addr_r;
  prim_slot_t                                          second_slot_r;
  carry_t                                              place;
  logic                                                place_test;
  logic                                                place_valid;
  logic                         [STATE_ADDR_WIDTH-1:0] place_state_addr;
  prim_slot_t                                          place_slot;

  // Find the beat's depth-stencil slot from its colour slot
  tile_slot_t beat_zs_slot;

  assign beat_zs_slot = i_zs_slot_map[i_retire_beat.slot];
  assign beat_layout = i_layout[i_retire_beat.copy];
  assign beat_test = i_retire_beat_valid && i_retire_beat.late && i_retire_beat.first
      && (beat_layout.depth_format != DEPTH_NONE);

  always_comb begin
    beat_carry.test = beat_test;
    beat_carry.later = i_retire_beat_valid && i_retire_beat.late && !i_retire_beat.first
        && (beat_layout.depth_format != DEPTH_NONE);
    beat_carry.half = 1'b0;
    beat_carry.last_half = (samples_e'(beat_layout.samples_log2) != SAMPLES_4);
    beat_carry.float_depth = (beat_layout.depth_format == DEPTH_D32F_S8);
    beat_carry.samples = samples_e'(beat_layout.samples_log2);
    beat_carry.depth_format = beat_layout.depth_format;
    beat_carry.quad = bkn_tile_buffer_pkg::lane_quad_index(
        beat_layout, i_retire_beat.qx, i_retire_beat.qy
    );
    beat_carry.tag = i_retire_beat.tag;
    beat_carry.front = i_retire_beat.front;
    beat_carry.mask = i_retire_beat.mask;
    beat_carry.depth_addr = bkn_tile_buffer_pkg::depth_word(
        beat_layout, beat_zs_slot, beat_carry.quad, 2'd0
    );
    beat_carry.stencil_addr = bkn_tile_buffer_pkg::stencil_word(
        beat_layout, beat_zs_slot, beat_carry.quad
    );
    beat_carry.slot = beat_zs_slot;
    beat_carry.block = bkn_hiz_pkg::quad_block(
        beat_layout, beat_zs_slot, i_retire_beat.qx, i_retire_beat.qy
    );
    beat_carry.block_quad = bkn_hiz_pkg::quad_in_block(i_retire_beat.qx, i_retire_beat.qy);
    beat_carry.narrow = (beat_layout.tile_width_log2 == 3'd4);
  end

  // Step a 4x quad to its second depth word in the next clock, which its interval of two keeps free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_valid_r <= 1'b0;
    end else begin
      second_valid_r <= beat_test && !beat_carry.last_half;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_test) begin
      second_r <= beat_carry;
      second_r.half <= 1'b1;
      second_r.last_half <= 1'b1;
      second_r.depth_addr <= bkn_tile_buffer_pkg::depth_word(
          beat_layout, beat_zs_slot, beat_carry.quad, 2'd1
      );
      second_state_addr_r <= STATE_ADDR_WIDTH'({i_retire_beat.copy, i_retire_beat.state_id});
      second_slot_r <= i_retire_beat.prim_slot;
    end
  end

  assign place = second_valid_r ? second_r : beat_carry;
  assign place_test = second_valid_r || beat_test;
  assign place_valid = second_valid_r || i_retire_beat_valid;
  assign place_state_addr = second_valid_r ? second_state_addr_r
      : STATE_ADDR_WIDTH'({i_retire_beat.copy, i_retire_beat.state_id});
  assign place_slot = second_valid_r ? second_slot_r : i_retire_beat.prim_slot;

  zs_state_t            state;
  fp32_t     [     2:0] planes;
  quad_mask_t           kept_read;

  bkn_ram_1r1w #(
      .WIDTH($bits(zs_state_t)),
      .DEPTH(STATE_DEPTH)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (place_test),
      .i_rd_addr(place_state_addr),
      .o_rd_data(state),
      .i_wr_en  (i_state_wr_en),
      .i_wr_addr(i_state_wr_addr),
      .i_wr_data(i_state_wr_data)
  );

  bkn_ram_1r1w #(
      .WIDTH(3 * 32),
      .DEPTH(PRIM_SLOTS)
  ) u_planes (
      .i_clk    (i_clk),
      .i_rd_en  (place_test),
      .i_rd_addr(place_slot),
      .o_rd_data(planes),
      .i_wr_en  (i_plane_wr_en),
      .i_wr_addr(i_plane_wr_slot),
      .i_wr_data(i_plane_wr_data)
  );

  // First stage: state and planes arrive
  logic                                    first_valid_r;
  carry_t                                  first_r;
  logic          [QUAD_MASK_WIDTH-1:0][31:0] first_shader;
  logic          [3:0][31:0]               shader_raw_r;
  logic          [4:0]                     tile_qx_r;
  logic          [4:0]                     tile_qy_r;
  write_t                                  depth_write_r;
  write_t                                  stencil_write_r;
  write_t                                  depth_last_r;
  write_t                                  stencil_last_r;
  ram_word_t                               depth_word;
  ram_word_t                               stencil_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
    end else begin
      first_valid_r <= place_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_valid) begin
      first_r <= place;
    end
    if (i_retire_beat_valid) begin
      shader_raw_r <= i_retire_beat.depth;
      tile_qx_r <= (beat_layout.tile_width_log2 == 3'd4) ? {2'd0, i_retire_beat.qx[2:0]}
          : {1'b0, i_retire_beat.qx[3:0]};
      tile_qy_r <= (beat_layout.tile_height_log2 == 3'd4) ? {2'd0, i_retire_beat.qy[2:0]}
          : {1'b0, i_retire_beat.qy[3:0]};
    end
  end

  // Read the words one clock after the beat, from the first stage. Read from the beat itself, the
  // placement sat between two ports, and the words are not needed before the test anyway.
  assign o_depth_rd_en = i_rst_n && first_valid_r && first_r.test;
  assign o_depth_rd_addr = first_r.depth_addr;
  assign o_stencil_rd_en = i_rst_n && first_valid_r && first_r.test && first_r.float_depth;
  assign o_stencil_rd_addr = first_r.stencil_addr;

  // Convert the shader's depth, one value per pixel for each of its samples
  logic [3:0][31:0] pixel_depth;

  always_comb begin
    for (int pixel = 0; pixel < 4; pixel++) begin
      pixel_depth[pixel] = shader_depth(!first_r.float_depth, shader_raw_r[pixel]);
      for (int sample = 0; sample < MAX_SAMPLES; sample++) begin
        first_shader[MAX_SAMPLES*pixel+sample] = pixel_depth[pixel];
      end
    end
  end

  // Interpolate the depth of up to eight samples, one depth word, from the slot's plane
  offset_t [UNITS-1:0] offset_x;
  offset_t [UNITS-1:0] offset_y;
  fp32_t   [UNITS-1:0] sum;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      logic [1:0] pixel;
      logic [1:0] sample;
      case (first_r.samples)
        SAMPLES_2: begin
          pixel  = 2'(unit >> 1);
          sample = 2'(unit & 1);
        end
        SAMPLES_4: begin
          pixel  = {first_r.half, 1'(unit >> 2)};
          sample = 2'(unit & 3);
        end
        default: begin
          pixel  = 2'(unit);
          sample = 2'd0;
        end
      endcase
      offset_x[unit] = offset_t'({tile_qx_r, pixel[0], 8'd128})
          + offset_t'(bkn_raster_pkg::sample_offset_x(first_r.samples, sample));
      offset_y[unit] = offset_t'({tile_qy_r, pixel[1], 8'd128})
          + offset_t'(bkn_raster_pkg::sample_offset_y(first_r.samples, sample));
    end
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    /* verilator lint_off PINCONNECTEMPTY */
    // The carry registers below already follow the sums
    bkn_depth_sum #(
        .OFFSET_WIDTH(OFFSET_WIDTH)
    ) u_sum (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (first_valid_r && first_r.test),
        .i_c       (planes[0]),
        .i_a       (planes[1]),
        .i_b       (planes[2]),
        .i_dx      (offset_x[unit]),
        .i_dy      (offset_y[unit]),
        .i_int_mode(!first_r.float_depth),
        .o_valid   (),
        .o_result  (sum[unit])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Carry the beat, its words and state beside the sums
  logic      [SUM_LATENCY-1:0]                        carry_valid_r;
  carry_t    [SUM_LATENCY-1:0]                        carry_r;
  zs_state_t [SUM_LATENCY-1:0]                        state_r;
  ram_word_t [SUM_LATENCY-2:0]                        depth_held_r;
  ram_word_t [SUM_LATENCY-2:0]                        stencil_held_r;
  logic      [SUM_LATENCY-1:0][QUAD_MASK_WIDTH-1:0][31:0] shader_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= '0;
    end else begin
      carry_valid_r <= {carry_valid_r[SUM_LATENCY-2:0], first_valid_r};
    end
  end

  // Merge the words with the write of the clock they were read in
  assign depth_word = merge(i_depth_rd_data, 8'(carry_r[0].depth_addr), depth_last_r);
  assign stencil_word = merge(i_stencil_rd_data, 8'(carry_r[0].stencil_addr), stencil_last_r);

  always_ff @(posedge i_clk) begin
    carry_r <= {carry_r[SUM_LATENCY-2:0], first_r};
    state_r <= {state_r[SUM_LATENCY-2:0], state};
    depth_held_r <= {depth_held_r[SUM_LATENCY-3:0], depth_word};
    stencil_held_r <= {stencil_held_r[SUM_LATENCY-3:0], stencil_word};
    shader_r <= {shader_r[SUM_LATENCY-2:0], first_shader};
  end

  // Signals of the test stage
  carry_t                                  test;
  zs_state_t                               test_state;
  logic       [QUAD_MASK_WIDTH-1:0][31:0] incoming;
  ram_word_t                               depth_result;
  ram_word_t                               stencil_result;
  byte_mask_t                              depth_mask;
  byte_mask_t                              stencil_mask;
  quad_mask_t                              killed;
  quad_mask_t                              test_mask;
  logic                                    test_valid;

  // Look up the kept mask of a later beat one clock before the test
  logic       kept_write;
  logic       kept_last_r;
  tag_t       kept_last_tag_r;
  quad_mask_t kept_last_mask_r;
  quad_mask_t kept;

  bkn_ram_1r1w #(
      .WIDTH($bits(quad_mask_t)),
      .DEPTH(TAG_DEPTH)
  ) u_kept (
      .i_clk    (i_clk),
      .i_rd_en  (carry_valid_r[SUM_LATENCY-2] && carry_r[SUM_LATENCY-2].later),
      .i_rd_addr(carry_r[SUM_LATENCY-2].tag),
      .o_rd_data(kept_read),
      .i_wr_en  (kept_write),
      .i_wr_addr(carry_r[SUM_LATENCY-1].tag),
      .i_wr_data(test_mask)
  );

  // Test stage
  assign test = carry_r[SUM_LATENCY-1];
  assign test_state = state_r[SUM_LATENCY-1];
  assign test_valid = carry_valid_r[SUM_LATENCY-1];

  always_comb begin
    incoming = shader_r[SUM_LATENCY-1];
    if (!test_state.writes_depth) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (test.samples == SAMPLES_4) begin
          incoming[8*int'(test.half)+unit] = sum_clamp(!test.float_depth, sum[unit]);
        end else if (test.samples == SAMPLES_2) begin
          incoming[4*(unit>>1)+(unit&1)] = sum_clamp(!test.float_depth, sum[unit]);
        end else if (unit < 4) begin
          incoming[4*unit] = sum_clamp(!test.float_depth, sum[unit]);
        end
      end
    end
  end

  bkn_zs_word u_word (
      .i_samples     (test.samples),
      .i_depth_format(test.depth_format),
      .i_quad_index  (test.quad[2:0]),
      .i_word        (test.half),
      .i_mask        (test.mask),
      .i_depth       (incoming),
      .i_state       (test_state),
      .i_front       (test.front),
      .i_depth_word  (depth_held_r[SUM_LATENCY-2]),
      .i_stencil_word(stencil_held_r[SUM_LATENCY-2]),
      .o_depth_word  (depth_result),
      .o_depth_mask  (depth_mask),
      .o_stencil_word(stencil_result),
      .o_stencil_mask(stencil_mask),
      .o_killed      (killed)
  );

  // Keep the first half's kills for the quad's full mask
  quad_mask_t killed_first_r;

  always_ff @(posedge i_clk) begin
    if (test_valid && test.test && !test.last_half) begin
      killed_first_r <= killed;
    end
  end

  assign test_mask = test.mask & ~killed & (test.half ? ~killed_first_r : '1);
  assign kept_write = test_valid && test.test && test.last_half;
  assign kept = (kept_last_r && (kept_last_tag_r == test.tag)) ? kept_last_mask_r : kept_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_last_r <= 1'b0;
    end else begin
      kept_last_r <= kept_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (kept_write) begin
      kept_last_tag_r  <= test.tag;
      kept_last_mask_r <= test_mask;
    end
  end

  // Keep the first half's depths, so that a 4x quad is reported once with all its samples
  logic [QUAD_MASK_WIDTH/2-1:0][31:0] incoming_first_r;

  always_ff @(posedge i_clk) begin
    if (test_valid && test.test && !test.last_half) begin
      incoming_first_r <= incoming[QUAD_MASK_WIDTH/2-1:0];
    end
  end

  // Report the depth written to hierarchical Z
  assign o_hiz_update_valid = test_valid && test.test && test.last_half && test_state.depth_enable
      && test_state.depth_write && (test_mask != '0);

  always_comb begin
    o_hiz_update.slot = test.slot;
    o_hiz_update.block = test.block;
    o_hiz_update.quad = test.block_quad;
    o_hiz_update.full = (test_mask == bkn_hiz_pkg::full_mask(test.samples));
    o_hiz_update.narrow = test.narrow;
    o_hiz_update.written = test_mask;
    o_hiz_update.depth = incoming;
    if (test.half) begin
      o_hiz_update.depth[QUAD_MASK_WIDTH/2-1:0] = incoming_first_r;
    end
  end

  // Hand the surviving samples to blend's write stage, held until the next beat
  quad_mask_t survivors_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      survivors_r <= '1;
    end else if (test_valid) begin
      survivors_r <= test.test ? test_mask : test.later ? kept : '1;
    end
  end

  assign o_survivors = survivors_r;

  // Register the writes
  bkn_zs_write u_depth_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(test_valid && test.test && (depth_mask != '0)),
      .i_addr (8'(test.depth_addr)),
      .i_data (depth_result),
      .i_mask (depth_mask),
      .o_write(depth_write_r),
      .o_last (depth_last_r)
  );

  bkn_zs_write u_stencil_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(test_valid && test.test && test.float_depth && (stencil_mask != '0)),
      .i_addr (8'(test.stencil_addr)),
      .i_data (stencil_result),
      .i_mask (stencil_mask),
      .o_write(stencil_write_r),
      .o_last (stencil_last_r)
  );

  assign o_depth_wr_en = depth_write_r.valid;
  assign o_depth_wr_addr = depth_addr_t'(depth_write_r.addr);
  assign o_depth_wr_data = depth_write_r.data;
  assign o_depth_wr_mask = depth_write_r.mask;
  assign o_stencil_wr_en = stencil_write_r.valid;
  assign o_stencil_wr_addr = stencil_addr_t'(stencil_write_r.addr);
  assign o_stencil_wr_data = stencil_write_r.data;
  assign o_stencil_wr_mask = stencil_write_r.mask;

  // Keep early tests off the ports while a late read is issued and two clocks before a late write
  assign o_hold = o_depth_rd_en || (carry_valid_r[SUM_LATENCY-2] && carry_r[SUM_LATENCY-2].test);

`ifdef BKN_ASSERT
  // A late 4x quad's second word takes the clock after its beat
  a_second_word_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_valid_r |-> !i_retire_beat_valid)
  else $error("bkn_zs_late: a beat arrived in the second word's clock of a late 4x quad");

  // Tests at one quad position whose masks meet are at least five clocks apart, because a read
  // is forwarded only the write of its own clock. Disjoint masks write disjoint bytes.
  a_spacing_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_test && first_valid_r && first_r.test && (first_r.depth_addr == beat_carry.depth_addr)
      && (first_r.quad == beat_carry.quad) |-> (first_r.mask & beat_carry.mask) == '0);

  for (genvar stage = 0; stage < SUM_LATENCY; stage++) begin : g_spacing
    a_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_test && carry_valid_r[stage] && carry_r[stage].test
        && (carry_r[stage].depth_addr == beat_carry.depth_addr) && (carry_r[stage].quad == beat_carry.quad)
        |-> (carry_r[stage].mask & beat_carry.mask) == '0)
    else
      $error(
          "bkn_zs_late: quad %0d tested %0d clocks after the last one with samples %h in common",
          beat_carry.quad,
          stage + 2,
          carry_r[stage].mask & beat_carry.mask
      );
  end
`endif

endmodule
