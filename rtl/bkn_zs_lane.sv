// Early depth and stencil lane

module bkn_zs_lane
  import bkn_pkg::*;
  import bkn_zs_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 6,
    parameter int unsigned STATE_DEPTH = PASS_COPIES * STATES,
    localparam int unsigned STATE_ADDR_WIDTH = $clog2(STATE_DEPTH)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_raster_quad_valid,
    output logic                                 o_raster_quad_ready,
    input  raster_quad_t                         i_raster_quad,
    output logic                                 o_zs_quad_valid,
    input  logic                                 i_zs_quad_ready,
    output zs_quad_t                             o_zs_quad,
    input  pass_t         [     PASS_COPIES-1:0] i_rnd_pass,
    input  bkn_tile_buffer_pkg::layout_t [PASS_COPIES-1:0] i_layout,
    input  logic                                 i_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A retire notice is used for its position and late flag
    input  retire_t                              i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_hold,
    input  logic                                 i_state_wr_en,
    input  logic          [STATE_ADDR_WIDTH-1:0] i_state_wr_addr,
    input  zs_state_t                            i_state_wr_data,
    input  logic          [      TILE_SLOTS-1:0] i_slot_ready,
    output logic                                 o_zs_depth_rd_en,
    input  logic                                 i_zs_depth_rd_grant,
    output depth_addr_t                          o_zs_depth_rd_addr,
    input  ram_word_t                            i_zs_depth_rd_data,
    output logic                                 o_zs_depth_wr_en,
    output depth_addr_t                          o_zs_depth_wr_addr,
    output ram_word_t                            o_zs_depth_wr_data,
    output byte_mask_t                           o_zs_depth_wr_mask,
    output logic                                 o_zs_stencil_rd_en,
    input  logic                                 i_zs_stencil_rd_grant,
    output stencil_addr_t                        o_zs_stencil_rd_addr,
    input  ram_word_t                            i_zs_stencil_rd_data,
    output logic                                 o_zs_stencil_wr_en,
    output stencil_addr_t                        o_zs_stencil_wr_addr,
    output ram_word_t                            o_zs_stencil_wr_data,
    output byte_mask_t                           o_zs_stencil_wr_mask,
    output logic                                 o_hiz_update_valid,
    output bkn_hiz_pkg::update_t                 o_hiz_update,
    output logic                                 o_hiz_release_valid,
    output bkn_hiz_pkg::block_t                  o_hiz_release_block,
    output logic                                 o_hiz_raise_valid,
    output bkn_hiz_pkg::block_t                  o_hiz_raise_block,
    output logic                                 o_hiz_lower_valid,
    output bkn_hiz_pkg::block_t                  o_hiz_lower_block,
    // Depth-stencil slot of each colour slot, and the tiles that leave the lane
    output tile_slot_t    [      TILE_SLOTS-1:0] o_zs_slot_map,
    output logic          [      TILE_SLOTS-1:0] o_late_idle,
    output logic                                 o_end_valid,
    output tile_slot_t                           o_end_slot
);

  localparam int unsigned COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DEPTH_BANK_BITS = $clog2(DEPTH_LANE_WORDS / BANKS);
  localparam int unsigned STENCIL_BANK_BITS = $clog2(STENCIL_LANE_WORDS / BANKS);
  localparam int unsigned RETIRE_DELAY = 6;
  localparam int unsigned LATE_WIDTH = TAG_WIDTH + 1;

  // One quad between the state lookup and the compute stage
  typedef struct packed {
    raster_quad_t  quad;
    zs_state_t     state;
    samples_e      samples;
    depth_format_e depth_format;
    logic [5:0]    quad_index;
    logic          need_depth;
    logic          need_stencil;
    logic          first_word;
    logic          last_word;
    depth_addr_t   depth_addr;
    stencil_addr_t stencil_addr;
  } op_t;

  // Credit for every quad between input and output buffer
  logic         [COUNT_WIDTH-1:0] outstanding_r;
  logic                           accept;
  logic                           drop;
  logic                           pop;

  // Input stage with the state lookup
  logic                           in_valid_r;
  raster_quad_t                   in_quad_r;
  zs_state_t                      in_state;
  logic                           in_to_op;
  logic                           offer_valid;
  raster_quad_t                   offer;
  logic                           take_ready;

  // Take quads through a skid buffer. The input stage frees itself by the slot ready and the read
  // grants of this clock, and that decision may not reach the rasterizer's ready in one clock.
  bkn_skid #(
      .WIDTH($bits(raster_quad_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_raster_quad_valid),
      .o_ready(o_raster_quad_ready),
      .i_data (i_raster_quad),
      .o_valid(offer_valid),
      .i_ready(take_ready),
      .o_data (offer)
  );

  assign take_ready = (outstanding_r < COUNT_WIDTH'(OUT_DEPTH)) && (!in_valid_r || in_to_op);
  assign accept = offer_valid && take_ready;

  bkn_ram_1r1w #(
      .WIDTH($bits(zs_state_t)),
      .DEPTH(STATE_DEPTH)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (accept),
      .i_rd_addr(STATE_ADDR_WIDTH'({offer.job.copy, offer.state_id})),
      .o_rd_data(in_state),
      .i_wr_en  (i_state_wr_en),
      .i_wr_addr(i_state_wr_addr),
      .i_wr_data(i_state_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (accept) begin
      in_valid_r <= 1'b1;
    end else if (in_to_op) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_quad_r <= offer;
    end
  end

  // Learn the pass copy and the depth-stencil slot of each colour slot from the lane's own items.
  // A tile keeps its depth-stencil slot until its late quads have retired, and its colour slot
  // longer, so a retire notice always finds its own tile here.
  copy_t      [TILE_SLOTS-1:0] slot_copy_r;
  tile_slot_t [TILE_SLOTS-1:0] zs_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_copy_r <= '0;
      zs_slot_r   <= '0;
    end else if (accept) begin
      slot_copy_r[offer.job.slot] <= offer.job.copy;
      zs_slot_r[offer.job.slot]   <= offer.job.zs_slot;
    end
  end

  assign o_zs_slot_map = zs_slot_r;

  // Decide the accesses and addresses of the quad
  pass_t               in_pass;
  logic                in_triangle;
  logic                in_late;
  logic                in_pending;
  logic                in_access;
  logic          [2:0] in_slots_log2;
  logic          [5:0] in_quad_index;
  logic                in_low_half;
  logic                in_high_half;
  op_t                 in_op;
  depth_addr_t         depth_slot_base;
  stencil_addr_t       stencil_slot_base;
  depth_addr_t         depth_offset;
  stencil_addr_t       stencil_offset;

  assign in_pass = i_rnd_pass[in_quad_r.job.copy];
  assign in_triangle = (in_quad_r.kind == PAIR_TRIANGLE);
  assign in_slots_log2 = slots_log2(in_pass.derived.zs_slots_per_bank);
  assign in_quad_index = lane_quad_index(
      in_pass.desc.tile_size, in_quad_r.qx[3:1], in_quad_r.qy[3:1]
  );
  assign in_late = in_quad_r.late || in_state.writes_depth || in_state.may_discard || in_pending;
  assign in_access = in_triangle && !in_late && (in_pass.desc.depth_format != DEPTH_NONE)
      && (in_state.depth_enable || in_state.stencil_enable);
  assign in_low_half = (in_quad_r.mask[7:0] != '0);
  assign in_high_half = (in_quad_r.mask[15:8] != '0);

  // Late-Z pending count per quad position. A quad that finds a late quad pending at its
  // position is tested late too, so no early depth write overtakes the late one.
  pending_t  [POSITIONS-1:0] pending_r;
  position_t                 in_position;
  logic                      raise;
  logic                      lower;
  position_t                 lower_position;

  assign in_position = position_of(i_layout[in_quad_r.job.copy], in_quad_r.job.zs_slot,
                                   in_quad_r.qx, in_quad_r.qy);
  assign in_pending = (pending_r[in_position] != '0);
  assign raise = in_to_op && in_triangle && in_late;

  // Lower the count only once the late quad's depth write is in the RAM
  logic                [RETIRE_DELAY-1:0] retire_late_r;
  position_t           [RETIRE_DELAY-1:0] retire_position_r;
  bkn_hiz_pkg::block_t [RETIRE_DELAY-1:0] retire_block_r;
  tile_slot_t          [RETIRE_DELAY-1:0] retire_zs_slot_r;
  tile_slot_t                             retire_zs_slot;

  assign retire_zs_slot = zs_slot_r[i_retire.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_late_r <= '0;
    end else begin
      retire_late_r <= {retire_late_r[RETIRE_DELAY-2:0], i_retire_valid && i_retire.late};
    end
  end

  always_ff @(posedge i_clk) begin
    retire_position_r <= {
      retire_position_r[RETIRE_DELAY-2:0],
      position_of(i_layout[slot_copy_r[i_retire.slot]], retire_zs_slot, i_retire.qx, i_retire.qy)
    };
    retire_block_r <= {
      retire_block_r[RETIRE_DELAY-2:0],
      bkn_hiz_pkg::quad_block(
          i_layout[slot_copy_r[i_retire.slot]], retire_zs_slot, i_retire.qx, i_retire.qy
      )
    };
    retire_zs_slot_r <= {retire_zs_slot_r[RETIRE_DELAY-2:0], retire_zs_slot};
  end

  assign lower = retire_late_r[RETIRE_DELAY-1];
  assign lower_position = retire_position_r[RETIRE_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (!(raise && lower && (in_position == lower_position))) begin
      if (raise) pending_r[in_position] <= pending_r[in_position] + 1'b1;
      if (lower) pending_r[lower_position] <= pending_r[lower_position] - 1'b1;
    end
  end

  // Count the pending late quads of each depth-stencil slot, so that the slot is given back only
  // once its tile's last late test has written
  logic [TILE_SLOTS-1:0][LATE_WIDTH-1:0] late_r;
  tile_slot_t                            lower_zs_slot;

  assign lower_zs_slot = retire_zs_slot_r[RETIRE_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else if (!(raise && lower && (in_quad_r.job.zs_slot == lower_zs_slot))) begin
      if (raise) late_r[in_quad_r.job.zs_slot] <= late_r[in_quad_r.job.zs_slot] + 1'b1;
      if (lower) late_r[lower_zs_slot] <= late_r[lower_zs_slot] - 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < TILE_SLOTS; slot++) o_late_idle[slot] = (late_r[slot] == '0);
  end

  // Report late quads to hierarchical Z one clock after the count rises. The raise depends on the
  // slot ready and read grants of its clock, so it is registered before it leaves the unit. A
  // release of the same quad lands four clocks after its report, later than this raise.
  logic                raise_valid_r;
  bkn_hiz_pkg::block_t raise_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) raise_valid_r <= 1'b0;
    else raise_valid_r <= raise;
  end

  always_ff @(posedge i_clk) begin
    raise_block_r <= bkn_hiz_pkg::quad_block(
        i_layout[in_quad_r.job.copy], in_quad_r.job.zs_slot, in_quad_r.qx, in_quad_r.qy
    );
  end

  assign o_hiz_raise_valid = raise_valid_r;
  assign o_hiz_raise_block = raise_block_r;
  assign o_hiz_lower_valid = lower;
  assign o_hiz_lower_block = retire_block_r[RETIRE_DELAY-1];

  // Slot base in the lane's half of the RAM, then the quad's word in the slot
  always_comb begin
    depth_slot_base = {
      in_quad_r.job.zs_slot[4],
      DEPTH_BANK_BITS'(in_quad_r.job.zs_slot[3:0]) << (3'(DEPTH_BANK_BITS) - in_slots_log2)
    };
    stencil_slot_base = {
      in_quad_r.job.zs_slot[4],
      STENCIL_BANK_BITS'(in_quad_r.job.zs_slot[3:0]) << (3'(STENCIL_BANK_BITS) - in_slots_log2)
    };
    case (in_pass.desc.samples)
      SAMPLES_2: begin
        depth_offset   = depth_addr_t'(in_quad_index);
        stencil_offset = stencil_addr_t'(in_quad_index[5:2]);
      end
      SAMPLES_4: begin
        depth_offset   = depth_addr_t'({in_quad_index, !in_low_half});
        stencil_offset = stencil_addr_t'(in_quad_index[5:1]);
      end
      default: begin
        depth_offset   = depth_addr_t'(in_quad_index[5:1]);
        stencil_offset = stencil_addr_t'(in_quad_index[5:3]);
      end
    endcase
  end

  always_comb begin
    in_op.quad = in_quad_r;
    in_op.quad.late = in_triangle && in_late;
    in_op.state = in_state;
    in_op.samples = in_pass.desc.samples;
    in_op.depth_format = in_pass.desc.depth_format;
    in_op.quad_index = in_quad_index;
    in_op.need_depth = in_access
        && ((in_pass.desc.depth_format == DEPTH_D24S8) || in_state.depth_enable);
    in_op.need_stencil = in_access && (in_pass.desc.depth_format == DEPTH_D32F_S8)
        && in_state.stencil_enable;
    in_op.first_word = 1'b1;
    in_op.last_word = !(in_access && (in_pass.desc.samples == SAMPLES_4) && in_low_half && in_high_half);
    in_op.depth_addr = depth_slot_base + depth_offset;
    in_op.stencil_addr = stencil_slot_base + stencil_offset;
  end

  // Request stage: read the words of the quad
  logic      op_valid_r;
  op_t       op_r;
  logic      depth_done_r;
  logic      stencil_done_r;
  logic      depth_prev_r;
  logic      stencil_prev_r;
  ram_word_t depth_buffer_r;
  ram_word_t stencil_buffer_r;
  ram_word_t depth_buffer_nxt;
  ram_word_t stencil_buffer_nxt;
  logic      depth_ok;
  logic      stencil_ok;
  logic      op_to_compute;
  logic      op_leaves;
  write_t    depth_write_r;
  write_t    depth_last_r;
  write_t    stencil_write_r;
  write_t    stencil_last_r;

  assign in_to_op = in_valid_r && (!in_triangle || i_slot_ready[in_quad_r.job.slot])
      && (!op_valid_r || op_leaves);

  assign o_zs_depth_rd_en = op_valid_r && op_r.need_depth && !depth_done_r && !i_hold;
  assign o_zs_depth_rd_addr = op_r.depth_addr;
  assign o_zs_stencil_rd_en = op_valid_r && op_r.need_stencil && !stencil_done_r && !i_hold;
  assign o_zs_stencil_rd_addr = op_r.stencil_addr;

  assign depth_ok = !op_r.need_depth || depth_done_r || i_zs_depth_rd_grant;
  assign stencil_ok = !op_r.need_stencil || stencil_done_r || i_zs_stencil_rd_grant;
  assign op_to_compute = op_valid_r && depth_ok && stencil_ok;
  assign op_leaves = op_to_compute && op_r.last_word;

  // Keep a word read in an earlier clock current with every later write
  assign depth_buffer_nxt = depth_prev_r ? merge(
      merge(
          i_zs_depth_rd_data, 8'(op_r.depth_addr), depth_last_r
      ),
      8'(op_r.depth_addr),
      depth_write_r
  ) : merge(
      depth_buffer_r, 8'(op_r.depth_addr), depth_write_r
  );
  assign stencil_buffer_nxt = stencil_prev_r ? merge(
      merge(
          i_zs_stencil_rd_data, 8'(op_r.stencil_addr), stencil_last_r
      ),
      8'(op_r.stencil_addr),
      stencil_write_r
  ) : merge(
      stencil_buffer_r, 8'(op_r.stencil_addr), stencil_write_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      depth_done_r <= 1'b0;
      stencil_done_r <= 1'b0;
      depth_prev_r <= 1'b0;
      stencil_prev_r <= 1'b0;
    end else if (in_to_op) begin
      op_valid_r <= 1'b1;
      depth_done_r <= 1'b0;
      stencil_done_r <= 1'b0;
      depth_prev_r <= 1'b0;
      stencil_prev_r <= 1'b0;
    end else if (op_leaves) begin
      op_valid_r <= 1'b0;
      depth_prev_r <= 1'b0;
      stencil_prev_r <= 1'b0;
    end else if (op_to_compute) begin
      depth_done_r   <= 1'b0;
      stencil_done_r <= 1'b0;
      depth_prev_r   <= 1'b0;
      stencil_prev_r <= 1'b0;
    end else begin
      depth_done_r   <= depth_done_r || o_zs_depth_rd_en && i_zs_depth_rd_grant;
      stencil_done_r <= stencil_done_r || o_zs_stencil_rd_en && i_zs_stencil_rd_grant;
      depth_prev_r   <= o_zs_depth_rd_en && i_zs_depth_rd_grant;
      stencil_prev_r <= o_zs_stencil_rd_en && i_zs_stencil_rd_grant;
    end
  end

  // Step a 4x quad to its second word
  always_ff @(posedge i_clk) begin
    depth_buffer_r   <= depth_buffer_nxt;
    stencil_buffer_r <= stencil_buffer_nxt;
    if (in_to_op) begin
      op_r <= in_op;
    end else if (op_to_compute && !op_r.last_word) begin
      op_r.first_word <= 1'b0;
      op_r.last_word  <= 1'b1;
      op_r.depth_addr <= op_r.depth_addr + 1'b1;
    end
  end

  // Compute stage
  logic       compute_valid_r;
  op_t        compute_r;
  logic       depth_direct_r;
  logic       stencil_direct_r;
  ram_word_t  depth_held_r;
  ram_word_t  stencil_held_r;
  ram_word_t  depth_word;
  ram_word_t  stencil_word;
  ram_word_t  depth_result;
  ram_word_t  stencil_result;
  byte_mask_t depth_mask;
  byte_mask_t stencil_mask;
  quad_mask_t killed;
  quad_mask_t survivors_r;
  quad_mask_t base_mask;
  quad_mask_t result_mask;
  logic       compute_access;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compute_valid_r <= 1'b0;
    end else begin
      compute_valid_r <= op_to_compute;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_to_compute) begin
      compute_r <= op_r;
      depth_direct_r <= !depth_done_r;
      stencil_direct_r <= !stencil_done_r;
      depth_held_r <= depth_buffer_nxt;
      stencil_held_r <= stencil_buffer_nxt;
    end
  end

  // Read data of the last clock meets the writes of this clock and the one before
  assign depth_word = depth_direct_r ? merge(
      merge(
          i_zs_depth_rd_data, 8'(compute_r.depth_addr), depth_last_r
      ),
      8'(compute_r.depth_addr),
      depth_write_r
  ) : merge(
      depth_held_r, 8'(compute_r.depth_addr), depth_write_r
  );
  assign stencil_word = stencil_direct_r ? merge(
      merge(
          i_zs_stencil_rd_data, 8'(compute_r.stencil_addr), stencil_last_r
      ),
      8'(compute_r.stencil_addr),
      stencil_write_r
  ) : merge(
      stencil_held_r, 8'(compute_r.stencil_addr), stencil_write_r
  );

  bkn_zs_word u_word (
      .i_samples     (compute_r.samples),
      .i_depth_format(compute_r.depth_format),
      .i_quad_index  (compute_r.quad_index[2:0]),
      .i_word        (!compute_r.first_word || (compute_r.quad.mask[7:0] == '0)),
      .i_mask        (compute_r.quad.mask),
      .i_depth       (compute_r.quad.depth),
      .i_state       (compute_r.state),
      .i_front       (compute_r.quad.front),
      .i_depth_word  (depth_word),
      .i_stencil_word(stencil_word),
      .o_depth_word  (depth_result),
      .o_depth_mask  (depth_mask),
      .o_stencil_word(stencil_result),
      .o_stencil_mask(stencil_mask),
      .o_killed      (killed)
  );

  assign compute_access = compute_r.need_depth || compute_r.need_stencil;
  assign base_mask = compute_r.first_word ? compute_r.quad.mask : survivors_r;
  assign result_mask = compute_access ? (base_mask & ~killed) : base_mask;

  always_ff @(posedge i_clk) begin
    if (compute_valid_r) begin
      survivors_r <= result_mask;
    end
  end

  // Register the writes
  bkn_zs_write u_depth_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(compute_valid_r && compute_r.need_depth && (depth_mask != '0)),
      .i_addr (8'(compute_r.depth_addr)),
      .i_data (depth_result),
      .i_mask (depth_mask),
      .o_write(depth_write_r),
      .o_last (depth_last_r)
  );

  bkn_zs_write u_stencil_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(compute_valid_r && compute_r.need_stencil && (stencil_mask != '0)),
      .i_addr (8'(compute_r.stencil_addr)),
      .i_data (stencil_result),
      .i_mask (stencil_mask),
      .o_write(stencil_write_r),
      .o_last (stencil_last_r)
  );

  assign o_zs_depth_wr_en = depth_write_r.valid;
  assign o_zs_depth_wr_addr = depth_addr_t'(depth_write_r.addr);
  assign o_zs_depth_wr_data = depth_write_r.data;
  assign o_zs_depth_wr_mask = depth_write_r.mask;
  assign o_zs_stencil_wr_en = stencil_write_r.valid;
  assign o_zs_stencil_wr_addr = stencil_addr_t'(stencil_write_r.addr);
  assign o_zs_stencil_wr_data = stencil_write_r.data;
  assign o_zs_stencil_wr_mask = stencil_write_r.mask;

  // Report each tested quad that hierarchical Z counted, with the depth it wrote
  bkn_tile_buffer_pkg::layout_t compute_layout;
  logic                         compute_counted;
  logic                         compute_writes;

  assign compute_layout = i_layout[compute_r.quad.job.copy];
  assign compute_counted = compute_valid_r && compute_r.last_word
      && (compute_r.quad.kind == PAIR_TRIANGLE) && (compute_r.depth_format != DEPTH_NONE)
      && compute_r.state.depth_enable && compute_r.state.depth_write;
  assign compute_writes = compute_counted && compute_r.need_depth && (result_mask != '0);

  assign o_hiz_release_valid = compute_counted;
  assign o_hiz_release_block = o_hiz_update.block;
  assign o_hiz_update_valid = compute_writes;

  always_comb begin
    o_hiz_update.slot = compute_r.quad.job.zs_slot;
    o_hiz_update.block = bkn_hiz_pkg::quad_block(
        compute_layout, compute_r.quad.job.zs_slot, compute_r.quad.qx, compute_r.quad.qy
    );
    o_hiz_update.quad = bkn_hiz_pkg::quad_in_block(compute_r.quad.qx, compute_r.quad.qy);
    o_hiz_update.full = (result_mask == bkn_hiz_pkg::full_mask(compute_r.samples));
    o_hiz_update.narrow = (compute_layout.tile_width_log2 == 3'd4);
    o_hiz_update.written = result_mask;
    o_hiz_update.depth = compute_r.quad.depth;
  end

  // Forward surviving quads and every tile token
  logic       push;
  logic       push_ready;
  zs_quad_t   push_data;
  logic       marker;
  logic [7:0] sent_sequence_r;

  // Send a failed quad on as a marker once the lane has sent nothing for MARKER_SPAN tokens.
  // Dispatch closes a lane's old tokens only from the items that reach it, so a lane whose quads
  // all fail the early test would otherwise hold back every later token.
  assign marker = (compute_r.quad.kind == PAIR_TRIANGLE) && (result_mask == '0)
      && (8'(compute_r.quad.prim_sequence - sent_sequence_r) >= 8'(bkn_raster_pkg::MARKER_SPAN));
  assign push = compute_valid_r && compute_r.last_word
      && ((compute_r.quad.kind != PAIR_TRIANGLE) || (result_mask != '0) || marker);
  assign drop = compute_valid_r && compute_r.last_word && !push;

  // Report a tile end once every earlier quad of the lane has been tested
  assign o_end_valid = push && (compute_r.quad.kind == PAIR_TILE_END);
  assign o_end_slot  = compute_r.quad.job.zs_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_sequence_r <= '0;
    end else if (push) begin
      sent_sequence_r <= compute_r.quad.prim_sequence;
    end
  end

  always_comb begin
    push_data.kind = marker ? PAIR_MARKER : compute_r.quad.kind;
    push_data.job = compute_r.quad.job;
    push_data.qx = compute_r.quad.qx;
    push_data.qy = compute_r.quad.qy;
    push_data.mask = result_mask;
    push_data.prim_sequence = compute_r.quad.prim_sequence;
    push_data.state_id = compute_r.quad.state_id;
    push_data.front = compute_r.quad.front;
    push_data.late = compute_r.quad.late;
  end

  bkn_fifo #(
      .WIDTH($bits(zs_quad_t)),
      .DEPTH(OUT_DEPTH)
  ) u_output (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (o_zs_quad_valid),
      .i_pop_ready (i_zs_quad_ready),
      .o_pop_data  (o_zs_quad),
      /* verilator lint_off PINCONNECTEMPTY */
      // The credit counter already bounds the buffer
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pop = o_zs_quad_valid && i_zs_quad_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + COUNT_WIDTH'(accept) - COUNT_WIDTH'(pop) - COUNT_WIDTH'(drop);
    end
  end

`ifdef BKN_ASSERT
  // Handshake rules
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_zs_quad_valid && !i_zs_quad_ready |=> o_zs_quad_valid && $stable(
      o_zs_quad
  ));

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_raster_quad_ready);

  // Grants answer requests only
  a_depth_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zs_depth_rd_grant |-> o_zs_depth_rd_en);
  a_stencil_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zs_stencil_rd_grant |-> o_zs_stencil_rd_en);

  // The output buffer always has room for a pushed quad
  a_output_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= COUNT_WIDTH'(OUT_DEPTH));

  // Counts never wrap
  a_pending_raise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      raise |-> pending_r[in_position] != '1 || (lower && lower_position == in_position));
  a_pending_lower :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lower |-> pending_r[lower_position] != '0 || (raise && lower_position == in_position))
  else $error("bkn_zs_lane: late quad retired at position %0d with none pending", lower_position);

  // Early accesses stay off the ports while the late test holds them
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold |-> !o_zs_depth_rd_en && !o_zs_stencil_rd_en);

  // Only a prepared slot is read or written
  a_slot_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r && (op_r.need_depth || op_r.need_stencil) |-> i_slot_ready[op_r.quad.job.slot]);

  // Quads leave with samples
  a_forward_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && push_data.kind == PAIR_TRIANGLE |-> push_data.mask != '0);
`endif

endmodule
