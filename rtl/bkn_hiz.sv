// Hierarchical Z

module bkn_hiz
  import bkn_pkg::*;
  import bkn_hiz_pkg::*;
  import bkn_raster_pkg::hiz_query_t;
  import bkn_raster_pkg::hiz_deal_t;
  import bkn_raster_pkg::hiz_blocks_t;
  import bkn_zs_pkg::zs_state_t;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  pass_t        [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                          i_state_write_valid,
    input  state_write_t                  i_state_write,
    input  logic                          i_hiz_query_valid,
    input  hiz_query_t                    i_hiz_query,
    output hiz_blocks_t                   o_hiz_reject,
    input  logic         [      LANES-1:0] i_hiz_deal_valid,
    input  hiz_deal_t    [      LANES-1:0] i_hiz_deal,
    input  logic                          i_prep_valid,
    input  logic                          i_prep_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the depth-stencil slot, copy and load flag of a prepared job matter
    input  tile_job_t                     i_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_zs_free_valid,
    input  tile_slot_t                    i_zs_free,
    input  logic         [      LANES-1:0] i_update_valid,
    input  update_t      [      LANES-1:0] i_update,
    input  logic         [      LANES-1:0] i_release_valid,
    input  block_t       [      LANES-1:0] i_release_block,
    input  logic         [      LANES-1:0] i_raise_valid,
    input  block_t       [      LANES-1:0] i_raise_block,
    input  logic         [      LANES-1:0] i_lower_valid,
    input  block_t       [      LANES-1:0] i_lower_block,
    output logic         [            2:0] o_perf_rejects
);

  localparam int unsigned STATE_DEPTH = PASS_COPIES * STATES;
  localparam int unsigned STATE_ADDR_WIDTH = $clog2(STATE_DEPTH);
  localparam int unsigned SUM_LATENCY = 3;
  localparam int unsigned FIRST_SUM_STAGE = 2;
  localparam int unsigned ANSWER_STAGE = HIZ_LATENCY;
  localparam int unsigned DEAL_STAGE = HIZ_LATENCY + 1;
  localparam int unsigned OFFSET_WIDTH = bkn_raster_pkg::DEPTH_OFFSET_WIDTH;

  if (FIRST_SUM_STAGE + SUM_LATENCY + 1 != HIZ_LATENCY) begin : g_latency_check
    $error("bkn_hiz: the stages do not add up to HIZ_LATENCY");
  end

  typedef logic [OFFSET_WIDTH-1:0] offset_t;

  // Window of a query between the lookup and the answer
  typedef struct packed {
    logic                   enable;
    logic                   writes;
    logic                   first;
    tile_slot_t             slot;
    compare_e               func;
    hiz_blocks_t            covered;
    hiz_blocks_t            area;
    logic [2:0]             slots_log2;
    logic                   narrow;
    logic [CLASSES-1:0]     tested;
    logic [CLASSES-1:0]     busy;
    block_t [CLASSES-1:0]   block;
    logic [CLASSES-1:0][3:0] tile_block_index;
  } window_info_t;

  // Keep the depth and stencil fields of each rendering copy's states
  logic                        state_wr_en;
  logic [STATE_ADDR_WIDTH-1:0] state_wr_addr;
  zs_state_t                   state_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Discard does not matter to a reject
  zs_state_t                   state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign state_wr_en   = i_rst_n && i_state_write_valid && !i_state_write.bin_copy;
  assign state_wr_addr = STATE_ADDR_WIDTH'({i_state_write.copy, i_state_write.index});
  assign state_wr_data = bkn_zs_pkg::zs_state_of(i_state_write.state);

  bkn_ram_1r1w #(
      .WIDTH($bits(zs_state_t)),
      .DEPTH(STATE_DEPTH)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (i_hiz_query_valid),
      .i_rd_addr(STATE_ADDR_WIDTH'({i_hiz_query.job.copy, i_hiz_query.state_id})),
      .o_rd_data(state),
      .i_wr_en  (state_wr_en),
      .i_wr_addr(state_wr_addr),
      .i_wr_data(state_wr_data)
  );

  // Keep the placement, format and converted clear depth of each copy
  bkn_tile_buffer_pkg::layout_t [PASS_COPIES-1:0] layout_r;
  logic                         [PASS_COPIES-1:0][31:0] clear_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= bkn_tile_buffer_pkg::layout_of(i_rnd_pass[copy]);
      clear_r[copy] <= bkn_zs_pkg::shader_depth(
          i_rnd_pass[copy].desc.depth_format == DEPTH_D24S8, i_rnd_pass[copy].desc.depth_clear
      );
    end
  end

  // Remember how each depth-stencil slot was prepared
  logic                        prep_take;
  logic   [              2:0]  free_slots_log2;
  logic   [ TILE_SLOTS-1:0]    slot_loaded_r;
  copy_t  [ TILE_SLOTS-1:0]    slot_copy_r;
  range_t [ TILE_SLOTS-1:0]    start;
  logic   [BLOCK_COUNT-1:0]    free_blocks;

  assign prep_take       = i_prep_valid && i_prep_ready;
  assign free_slots_log2 = layout_r[slot_copy_r[i_zs_free]].zs_slots_log2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_loaded_r <= '0;
      slot_copy_r   <= '0;
    end else if (prep_take) begin
      slot_loaded_r[i_prep.zs_slot] <= i_rnd_pass[i_prep.copy].desc.depth_load || i_prep.loaded;
      slot_copy_r[i_prep.zs_slot]   <= i_prep.copy;
    end
  end

  always_comb begin
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      start[slot] = start_range(slot_loaded_r[slot], layout_r[slot_copy_r[slot]].depth_format,
                                clear_r[slot_copy_r[slot]]);
    end
    for (int block = 0; block < BLOCK_COUNT; block++) begin
      logic [BANK_BLOCK_BITS-1:0] in_bank;
      in_bank = BANK_BLOCK_BITS'(block);
      free_blocks[block] = (1'(block >> BANK_BLOCK_BITS) == i_zs_free[TILE_SLOT_WIDTH-1])
          && (4'(in_bank >> (3'(BANK_BLOCK_BITS) - free_slots_log2)) == i_zs_free[3:0]);
    end
  end

  // Lane ranges, and the blocks that no depth write has reached since their slot was freed. A
  // query reads such a block as the start range of its own tile, so a block can be rejected
  // before its tile's clear or load has finished, while no quad can write it yet. A bank changes
  // its layout only once every slot of it is free, so then all its blocks are fresh.
  logic        [LANES-1:0][BLOCK_COUNT-1:0] fresh_r;
  logic        [LANES-1:0]                  write_valid;
  block_t      [LANES-1:0]                  write_block;
  logic                                     query_en;
  class_addr_t [CLASSES-1:0]                query_addr;
  range_t      [LANES-1:0][CLASSES-1:0]     lane_range;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bkn_hiz_lane u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_update_valid(i_update_valid[lane]),
        .i_update      (i_update[lane]),
        .i_start       (start),
        .i_fresh       (fresh_r[lane]),
        .o_write_valid (write_valid[lane]),
        .o_write_block (write_block[lane]),
        .i_query_en    (query_en),
        .i_query_addr  (query_addr),
        .o_query_range (lane_range[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int block = 0; block < BLOCK_COUNT; block++) begin
          if (i_zs_free_valid && free_blocks[block]) begin
            fresh_r[lane][block] <= 1'b1;
          end else if (write_valid[lane] && (write_block[lane] == block_t'(block))) begin
            fresh_r[lane][block] <= 1'b0;
          end
        end
      end
    end
  end

  // Quads in flight per lane and block that can still move a range
  busy_t  [LANES-1:0][BLOCK_COUNT-1:0] busy_r;
  logic   [LANES-1:0]                  raise_valid_r;
  block_t [LANES-1:0]                  raise_block_r;
  logic   [UPDATE_LATENCY-1:0][LANES-1:0] release_valid_r;
  block_t [UPDATE_LATENCY-1:0][LANES-1:0] release_block_r;
  logic   [UPDATE_LATENCY-1:0][LANES-1:0] lower_valid_r;
  block_t [UPDATE_LATENCY-1:0][LANES-1:0] lower_block_r;

  // Delay releases and lowers until the range writes of their quads have landed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raise_valid_r   <= '0;
      release_valid_r <= '0;
      lower_valid_r   <= '0;
    end else begin
      raise_valid_r   <= i_raise_valid;
      release_valid_r <= {release_valid_r[UPDATE_LATENCY-2:0], i_release_valid};
      lower_valid_r   <= {lower_valid_r[UPDATE_LATENCY-2:0], i_lower_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    raise_block_r   <= i_raise_block;
    release_block_r <= {release_block_r[UPDATE_LATENCY-2:0], i_release_block};
    lower_block_r   <= {lower_block_r[UPDATE_LATENCY-2:0], i_lower_block};
  end

  // Query stage 1: the window with its state
  logic         s1_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tile coordinates of the job are not needed here
  hiz_query_t   s1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  depth_format_e s1_depth_format;
  logic         s1_hiz_off;
  bkn_tile_buffer_pkg::layout_t s1_layout;
  logic         s1_narrow;
  logic         s1_short;
  logic [2:0]   s1_first_x;
  logic [2:0]   s1_first_y;
  logic [2:0]   s1_last_x;
  logic [2:0]   s1_last_y;
  logic [2:0]   s1_blocks_x;
  logic [2:0]   s1_blocks_y;
  logic         s1_use_max;
  logic         s1_int_mode;
  logic         s1_func_ok;
  logic         s1_stencil_quiet;
  logic         s1_planes_finite;
  logic [7:0]   s1_margin;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the operations and the write mask can make a stencil write
  stencil_state_t s1_stencil;
  /* verilator lint_on UNUSEDSIGNAL */
  window_info_t s1_info;
  offset_t [CLASSES-1:0] s1_dx;
  offset_t [CLASSES-1:0] s1_dy;
  logic [CLASSES-1:0][LANES-1:0] s1_fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_hiz_query_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hiz_query_valid) s1_r <= i_hiz_query;
  end

  assign s1_depth_format = i_rnd_pass[s1_r.job.copy].desc.depth_format;
  assign s1_hiz_off = i_rnd_pass[s1_r.job.copy].desc.hiz_off;
  assign s1_layout = layout_r[s1_r.job.copy];
  assign s1_narrow = (s1_layout.tile_width_log2 == 3'd4);
  assign s1_short = (s1_layout.tile_height_log2 == 3'd4);
  assign s1_blocks_x = s1_narrow ? 3'd2 : 3'd4;
  assign s1_blocks_y = s1_short ? 3'd2 : 3'd4;

  // A window starts on any quad, so it touches up to three block columns and rows
  always_comb begin
    logic [5:0] last_row;
    case (s1_r.samples)
      SAMPLES_2: last_row = 6'(s1_r.window_y) + 6'd7;
      SAMPLES_4: last_row = 6'(s1_r.window_y) + 6'd3;
      default:   last_row = 6'(s1_r.window_y) + 6'd15;
    endcase
    s1_first_x = 3'(s1_r.window_x[4:3]);
    s1_first_y = 3'(s1_r.window_y[4:3]);
    s1_last_x = 3'((6'(s1_r.window_x) + 6'd15) >> 3);
    s1_last_y = 3'(last_row >> 3);
  end
  assign s1_use_max = (state.depth_func == FUNC_GREATER) || (state.depth_func == FUNC_GEQUAL);
  assign s1_int_mode = (s1_depth_format == DEPTH_D24S8);
  assign s1_func_ok = (state.depth_func == FUNC_LESS) || (state.depth_func == FUNC_LEQUAL)
      || s1_use_max;
  assign s1_stencil = s1_r.front ? state.front : state.back;
  assign s1_stencil_quiet = !state.stencil_enable || (s1_stencil.write_mask == '0)
      || ((s1_stencil.fail_op == STENCIL_KEEP) && (s1_stencil.depth_fail_op == STENCIL_KEEP)
      && (s1_stencil.pass_op == STENCIL_KEEP));
  assign s1_planes_finite = (s1_r.depth_c[30:23] != 8'hFF) && (s1_r.depth_a[30:23] != 8'hFF)
      && (s1_r.depth_b[30:23] != 8'hFF);

  // Samples reach this far beyond the outer pixel centres of a block
  always_comb begin
    case (s1_r.samples)
      SAMPLES_2: s1_margin = 8'd64;
      SAMPLES_4: s1_margin = 8'd96;
      default:   s1_margin = 8'd0;
    endcase
  end

  // Older windows that were accepted and not yet dealt
  logic         [DEAL_STAGE:FIRST_SUM_STAGE] stage_valid_r;
  window_info_t [DEAL_STAGE:FIRST_SUM_STAGE] stage_info_r;

  always_comb begin
    s1_info.enable = (s1_depth_format != DEPTH_NONE) && !s1_hiz_off
        && state.depth_enable && s1_func_ok && !state.writes_depth && s1_stencil_quiet
        && s1_planes_finite;
    s1_info.writes = (s1_depth_format != DEPTH_NONE) && state.depth_enable
        && state.depth_write;
    s1_info.first = s1_r.first;
    s1_info.slot = s1_r.job.zs_slot;
    s1_info.func = state.depth_func;
    s1_info.covered = s1_r.covered;
    s1_info.slots_log2 = s1_layout.zs_slots_log2;
    s1_info.narrow = s1_narrow;

    // Every block of the tile that the window touches
    s1_info.area = '0;
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        if ((3'(bx) >= s1_first_x) && (3'(bx) <= s1_last_x) && (3'(bx) < s1_blocks_x)
            && (3'(by) >= s1_first_y) && (3'(by) <= s1_last_y) && (3'(by) < s1_blocks_y)) begin
          s1_info.area[4*by+bx] = 1'b1;
        end
      end
    end

    // Test the first two block columns and rows of the window, one block per parity class
    for (int c = 0; c < CLASSES; c++) begin
      logic [2:0] wide_x;
      logic [2:0] wide_y;
      logic [1:0] block_x;
      logic [1:0] block_y;
      logic       counted;
      wide_x = s1_first_x + 3'(1'(c) ^ s1_first_x[0]);
      wide_y = s1_first_y + 3'(1'(c >> 1) ^ s1_first_y[0]);
      block_x = wide_x[1:0];
      block_y = wide_y[1:0];
      s1_info.tested[c] = (wide_x <= s1_last_x) && (wide_x < s1_blocks_x)
          && (wide_y <= s1_last_y) && (wide_y < s1_blocks_y);
      s1_info.block[c] = tile_block(s1_layout, s1_r.job.zs_slot, block_x, block_y);
      s1_info.tile_block_index[c] = {block_y, block_x};
      counted = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        counted = counted || (busy_r[lane][s1_info.block[c]] != '0);
        s1_fresh[c][lane] = fresh_r[lane][s1_info.block[c]];
      end
      s1_info.busy[c] = counted;
      query_addr[c] = class_addr(s1_narrow, s1_info.block[c]);

      // Pick the block corner of the sample box where the plane is lowest, or highest
      s1_dx[c] = (s1_r.depth_a[31] ^ s1_use_max) ?
          offset_t'({block_x, 11'd1920}) + offset_t'(s1_margin) :
          offset_t'({block_x, 11'd128}) - offset_t'(s1_margin);
      s1_dy[c] = (s1_r.depth_b[31] ^ s1_use_max) ?
          offset_t'({block_y, 11'd1920}) + offset_t'(s1_margin) :
          offset_t'({block_y, 11'd128}) - offset_t'(s1_margin);
    end
  end

  assign query_en = s1_valid_r;

  // Stage 2: start the depth sums and gather the lanes' ranges
  logic                          s2_valid;
  logic                          sum_int_mode_r;
  fp32_t                         sum_c_r;
  fp32_t                         sum_a_r;
  fp32_t                         sum_b_r;
  offset_t [CLASSES-1:0]         sum_dx_r;
  offset_t [CLASSES-1:0]         sum_dy_r;
  logic [CLASSES-1:0][LANES-1:0] fresh_hit_r;
  range_t                        start_r;
  range_t [CLASSES-1:0]          gathered;

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      sum_int_mode_r <= s1_int_mode;
      sum_c_r <= s1_r.depth_c;
      sum_a_r <= s1_r.depth_a;
      sum_b_r <= s1_r.depth_b;
      sum_dx_r <= s1_dx;
      sum_dy_r <= s1_dy;
      fresh_hit_r <= s1_fresh;
      start_r <= start_range(i_rnd_pass[s1_r.job.copy].desc.depth_load || s1_r.job.loaded,
                             s1_depth_format, clear_r[s1_r.job.copy]);
    end
  end

  assign s2_valid = stage_valid_r[FIRST_SUM_STAGE];

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      range_t [LANES-1:0] range;
      for (int lane = 0; lane < LANES; lane++) begin
        range[lane] = fresh_hit_r[c][lane] ? start_r : lane_range[lane][c];
      end
      gathered[c] = range_union(range_union(range[0], range[1]), range_union(range[2], range[3]));
    end
  end

  logic  [CLASSES-1:0] sum_valid;
  fp32_t [CLASSES-1:0] sum;

  for (genvar c = 0; c < CLASSES; c++) begin : g_sum
    bkn_depth_sum #(
        .OFFSET_WIDTH(OFFSET_WIDTH)
    ) u_sum (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (s2_valid),
        .i_c       (sum_c_r),
        .i_a       (sum_a_r),
        .i_b       (sum_b_r),
        .i_dx      (sum_dx_r[c]),
        .i_dy      (sum_dy_r[c]),
        .i_int_mode(sum_int_mode_r),
        .o_valid   (sum_valid[c]),
        .o_result  (sum[c])
    );
  end

  // Carry the windows and their block ranges alongside the sums
  range_t [ANSWER_STAGE-1:FIRST_SUM_STAGE+1][CLASSES-1:0] range_r;
  logic   [SUM_LATENCY-1:0]                               int_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[DEAL_STAGE-1:FIRST_SUM_STAGE], s1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_info_r <= {stage_info_r[DEAL_STAGE-1:FIRST_SUM_STAGE], s1_info};
    range_r <= {range_r[ANSWER_STAGE-2:FIRST_SUM_STAGE+1], gathered};
    int_mode_r <= {int_mode_r[SUM_LATENCY-2:0], sum_int_mode_r};
  end

  // Stage 5: a block is rejected where the triangle's bound fails against its whole range
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads the fields it needs
  window_info_t                   test_info;
  window_info_t answer_info;
  logic         answer_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  range_t       [    CLASSES-1:0] test_range;
  hiz_blocks_t                    reject;

  assign test_info  = stage_info_r[ANSWER_STAGE-1];
  assign test_range = range_r[ANSWER_STAGE-1];

  // Answers of the windows between answer and deal
  hiz_blocks_t reject_r;
  hiz_blocks_t deal_reject_r;
  hiz_blocks_t [DEAL_STAGE:ANSWER_STAGE] stage_reject;

  assign stage_reject[ANSWER_STAGE] = reject_r;
  assign stage_reject[DEAL_STAGE] = deal_reject_r;

  // Look at the busy counts again, because windows that were between stages 2 and 7 in clock 1
  // have been dealt since. The rasterizer deals a window one clock after its answer, so the two
  // windows ahead are not yet counted. A window deals quads to exactly the blocks where it covers
  // samples and that it did not reject.
  logic [CLASSES-1:0] test_busy;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      logic counted;
      counted = test_info.busy[c];
      for (int lane = 0; lane < LANES; lane++) begin
        counted = counted || (busy_r[lane][test_info.block[c]] != '0);
      end
      for (int stage = ANSWER_STAGE; stage <= DEAL_STAGE; stage++) begin
        counted = counted || (stage_valid_r[stage] && stage_info_r[stage].writes
            && (stage_info_r[stage].slot == test_info.slot)
            && stage_info_r[stage].covered[test_info.tile_block_index[c]]
            && !stage_reject[stage][test_info.tile_block_index[c]]);
      end
      test_busy[c] = counted;
    end
  end

  always_comb begin
    reject = '0;
    for (int c = 0; c < CLASSES; c++) begin
      logic [31:0] bound;
      logic        fails;
      bound = bkn_zs_pkg::sum_clamp(int_mode_r[SUM_LATENCY-1], sum[c]);
      case (test_info.func)
        FUNC_LESS:    fails = (bound >= test_range[c].high);
        FUNC_LEQUAL:  fails = (bound > test_range[c].high);
        FUNC_GREATER: fails = (bound <= test_range[c].low);
        default:      fails = (bound < test_range[c].low);
      endcase
      if (stage_valid_r[ANSWER_STAGE-1] && test_info.enable && test_info.tested[c]
          && !test_busy[c] && fails) begin
        reject[test_info.tile_block_index[c]] = 1'b1;
      end
    end
  end

  // Stage 6: answer
  hiz_blocks_t  counted_r;
  hiz_blocks_t  counted_before;
  hiz_blocks_t  counted_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_r <= '0;
      deal_reject_r <= '0;
    end else begin
      reject_r <= reject;
      deal_reject_r <= reject_r;
    end
  end

  assign answer_valid = stage_valid_r[ANSWER_STAGE];
  assign answer_info  = stage_info_r[ANSWER_STAGE];
  assign o_hiz_reject = reject_r;

  // Count each block once per triangle, because at 4x a block spans two windows
  assign counted_before = answer_info.first ? '0 : counted_r;
  assign counted_now = reject_r & answer_info.covered & ~counted_before;
  assign o_perf_rejects = answer_valid ? 3'($countones(counted_now)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
    end else if (answer_valid) begin
      counted_r <= counted_before | (reject_r & answer_info.covered);
    end
  end

  // Stage 7: count the quads that the lanes take. Find each block's place in the dealt tile.
  logic                        deal_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The deal needs the slot, its layout and the blocks that the window covers
  window_info_t                deal_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCK_COUNT-1:0]      deal_blocks;
  logic [BLOCK_COUNT-1:0][3:0] deal_index;

  assign deal_valid = stage_valid_r[DEAL_STAGE];
  assign deal_info  = stage_info_r[DEAL_STAGE];

  always_comb begin
    for (int block = 0; block < BLOCK_COUNT; block++) begin
      logic [BANK_BLOCK_BITS-1:0] in_bank;
      logic [BANK_BLOCK_BITS-1:0] in_slot;
      logic [2:0]                 shift;
      in_bank = BANK_BLOCK_BITS'(block);
      shift = 3'(BANK_BLOCK_BITS) - deal_info.slots_log2;
      in_slot = in_bank & ((BANK_BLOCK_BITS'(1) << shift) - BANK_BLOCK_BITS'(1));
      deal_blocks[block] = (1'(block >> BANK_BLOCK_BITS) == deal_info.slot[TILE_SLOT_WIDTH-1])
          && (4'(in_bank >> shift) == deal_info.slot[3:0])
          && (in_slot < (deal_info.narrow ? BANK_BLOCK_BITS'(8) : BANK_BLOCK_BITS'(16)));
      deal_index[block] = deal_info.narrow ? {in_slot[2:1], 1'b0, in_slot[0]} : in_slot[3:0];
    end
  end

  // Update the busy counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int block = 0; block < BLOCK_COUNT; block++) begin
          busy_t step_up;
          busy_t step_down;
          step_up = '0;
          if (deal_valid && i_hiz_deal_valid[lane] && deal_info.writes && deal_blocks[block]) begin
            step_up = step_up + busy_t'(i_hiz_deal[lane].quads[deal_index[block]]);
          end
          if (raise_valid_r[lane] && (raise_block_r[lane] == block_t'(block))) begin
            step_up = step_up + busy_t'(1);
          end
          step_down = '0;
          if (release_valid_r[UPDATE_LATENCY-1][lane]
              && (release_block_r[UPDATE_LATENCY-1][lane] == block_t'(block))) begin
            step_down = step_down + busy_t'(1);
          end
          if (lower_valid_r[UPDATE_LATENCY-1][lane]
              && (lower_block_r[UPDATE_LATENCY-1][lane] == block_t'(block))) begin
            step_down = step_down + busy_t'(1);
          end
          busy_r[lane][block] <= busy_r[lane][block] + step_up - step_down;
        end
      end
    end
  end

`ifdef BKN_ASSERT
  // Deals belong to the window being answered
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_deal_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hiz_deal_valid[lane] |-> deal_valid && (i_hiz_deal[lane].slot == deal_info.slot));

    // Counts neither wrap nor fall below zero
    a_busy_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        busy_r[lane][release_block_r[UPDATE_LATENCY-1][lane]] != '0
        || !release_valid_r[UPDATE_LATENCY-1][lane])
    else $error("bkn_hiz: lane %0d released block %0d with no quad counted", lane,
                release_block_r[UPDATE_LATENCY-1][lane]);
    a_lower_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        busy_r[lane][lower_block_r[UPDATE_LATENCY-1][lane]] != '0
        || !lower_valid_r[UPDATE_LATENCY-1][lane])
    else $error("bkn_hiz: lane %0d lowered block %0d with no quad counted", lane,
                lower_block_r[UPDATE_LATENCY-1][lane]);
    a_raise_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        raise_valid_r[lane] |-> busy_r[lane][raise_block_r[lane]] != '1);
  end

  // Windows start on a block column, and at 1x on a block row, so every block of a window is tested
  hiz_blocks_t s1_tested_blocks;

  always_comb begin
    s1_tested_blocks = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (s1_info.tested[c]) s1_tested_blocks[s1_info.tile_block_index[c]] = 1'b1;
    end
  end

  a_window_tested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> (s1_info.area & ~s1_tested_blocks) == '0)
  else $error("bkn_hiz: window at %0d,%0d touches blocks %04h, tests %04h", s1_r.window_x,
              s1_r.window_y, s1_info.area, s1_tested_blocks);

  // The sums run in step with the windows
  a_sum_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid == {CLASSES{stage_valid_r[ANSWER_STAGE-1]}});

  // Rejects stay inside the answered window
  a_reject_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reject_r & ~(answer_valid ? answer_info.area : '0)) == '0);

  // A window deals to every block that it covers and did not reject, as the busy test assumes
  hiz_blocks_t dealt_blocks;

  always_comb begin
    dealt_blocks = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int block = 0; block < 16; block++) begin
        if (i_hiz_deal_valid[lane] && (i_hiz_deal[lane].quads[block] != '0)) dealt_blocks[block] = 1'b1;
      end
    end
  end

  a_deal_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deal_valid |-> (deal_info.covered & ~deal_reject_r & ~dealt_blocks) == '0);

  // Quads are dealt only to blocks of the window
  for (genvar lane = 0; lane < LANES; lane++) begin : g_deal_area
    for (genvar block = 0; block < 16; block++) begin : g_block
      a_deal_area :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_hiz_deal_valid[lane] && (i_hiz_deal[lane].quads[block] != '0)
          |-> deal_info.area[block] && deal_info.covered[block] && !deal_reject_r[block]);
    end
  end

`endif

endmodule
