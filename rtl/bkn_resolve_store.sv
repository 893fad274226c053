// Resolve and store

module bkn_resolve_store
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned SETTLE = 7,
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned OUTSTANDING = 64
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [    PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t         [    PASS_COPIES-1:0] i_rnd_pass,
    input  logic                                i_store_job_valid,
    output logic                                o_store_job_ready,
    input  tile_job_t                           i_store_job,
    input  logic                                i_store_end_valid,
    input  copy_t                               i_store_end,
    input  logic                                i_slot_done_valid,
    input  tile_slot_t                          i_slot_done,
    input  logic          [TILE_SLOT_COUNT-1:0] i_slot_ready,
    output logic                                o_slot_free_valid,
    output tile_slot_t                          o_slot_free,
    output logic                                o_pass_stored_valid,
    output copy_t                               o_pass_stored,
    output logic          [ STORE_CHANNELS-1:0] o_store_wr_req_valid,
    input  logic          [ STORE_CHANNELS-1:0] i_store_wr_req_ready,
    output mem_wreq_t     [ STORE_CHANNELS-1:0] o_store_wr_req,
    output logic          [ STORE_CHANNELS-1:0] o_store_wr_data_valid,
    input  logic          [ STORE_CHANNELS-1:0] i_store_wr_data_ready,
    output mem_wdata_t    [ STORE_CHANNELS-1:0] o_store_wr_data,
    input  logic                                i_store_wr_ack_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bursts are tagged with their pass copy and the scratch flag
    input  logic          [                7:0] i_store_wr_ack_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [          LANES-1:0] o_store_color_rd_en,
    input  logic          [          LANES-1:0] i_store_color_rd_grant,
    output color_addr_t   [          LANES-1:0] o_store_color_rd_addr,
    input  ram_word_t     [          LANES-1:0] i_store_color_rd_data,
    output logic          [          LANES-1:0] o_store_color2_rd_en,
    input  logic          [          LANES-1:0] i_store_color2_rd_grant,
    output color_addr_t   [          LANES-1:0] o_store_color2_rd_addr,
    input  ram_word_t     [          LANES-1:0] i_store_color2_rd_data,
    output logic          [          LANES-1:0] o_store_depth_rd_en,
    input  logic          [          LANES-1:0] i_store_depth_rd_grant,
    output depth_addr_t   [          LANES-1:0] o_store_depth_rd_addr,
    input  ram_word_t     [          LANES-1:0] i_store_depth_rd_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // A query names a tile by its copy, index and slot
    input  tile_job_t                           i_scratch_query,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                o_scratch_wait,
    output logic          [          LANES-1:0] o_store_stencil_rd_en,
    input  logic          [          LANES-1:0] i_store_stencil_rd_grant,
    output stencil_addr_t [          LANES-1:0] o_store_stencil_rd_addr,
    input  ram_word_t     [          LANES-1:0] i_store_stencil_rd_data
);

  localparam int unsigned ENGINES = STORE_CHANNELS;
  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned PENDING_WIDTH = $clog2(OUTSTANDING + 1);
  localparam int unsigned SCRATCH_WIDTH = $clog2(PASS_COPIES * OUTSTANDING + 1);

  typedef logic [SLOT_WIDTH-1:0] slot_index_t;

  // Store position of one engine inside a slot: surface, then the engine's rows
  typedef struct packed {
    logic       done;
    logic [2:0] surface;
    logic [1:0] sample;
    logic [3:0] row;
    logic       half;
  } position_t;

  // First tile row of the k-th burst row of an engine. Linear rows alternate between the engines
  // in pairs, and blocked granule rows one by one, so a granule is read by one engine alone
  function automatic logic [6:0] row_of(logic [3:0] index, logic engine, logic blocked,
                                        logic narrow);
    if (!blocked) return {2'b00, index[3:1], engine, index[0]};
    if (narrow) return {index, engine, 2'b00};
    return {1'b0, index, engine, 1'b0};
  endfunction


  function automatic logic [2:0] first_surface(logic [SURFACES-1:0] surfaces, logic [2:0] after);
    for (int surface = 0; surface < SURFACES; surface++) begin
      if (surfaces[surface] && (3'(surface) >= after)) return 3'(surface);
    end
    return 3'(SURFACES);
  endfunction

  // Placement of each rendering copy
  layout_t [PASS_COPIES-1:0] layout_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= layout_of(i_rnd_pass[copy]);
    end
  end

  // Jobs of open slots
  logic      [TILE_SLOT_COUNT-1:0] job_valid_r;
  tile_job_t [TILE_SLOT_COUNT-1:0] job_r;

  assign o_store_job_ready = i_rst_n;

  // Compute the scratch area of each open slot, two clocks after its job
  logic                   area_valid_r;
  slot_index_t            area_slot_r;
  logic        [23:0]     area_units_r;
  addr_t                  area_base_r;
  addr_t [TILE_SLOT_COUNT-1:0] scratch_area_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      area_valid_r <= 1'b0;
    end else begin
      area_valid_r <= i_store_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_store_job_valid) begin
      area_slot_r  <= i_store_job.slot[SLOT_WIDTH-1:0];
      area_units_r <= scratch_units(i_store_job.tile, i_rnd_pass[i_store_job.copy].derived.scratch_tile_stride);
      area_base_r  <= i_rnd_pass[i_store_job.copy].desc.scratch_base;
    end
    if (area_valid_r) scratch_area_r[area_slot_r] <= area_base_r + (addr_t'(area_units_r) << 8);
  end

  // Hold a finished slot until its clear or load has landed. A tile whose triangles
  // send no quad can end while its load from scratch still waits for an earlier store.
  logic       [TILE_SLOT_COUNT-1:0] done_wait_r;
  logic       [TILE_SLOT_COUNT-1:0] done_wait_ready;
  logic                             done_now;
  logic                             done_valid;
  tile_slot_t                       done_slot;
  logic                             done_from_wait;

  assign done_now = i_slot_done_valid && i_slot_ready[i_slot_done[SLOT_WIDTH-1:0]];
  assign done_wait_ready = done_wait_r & i_slot_ready;

  always_comb begin
    done_valid     = done_now;
    done_slot      = i_slot_done;
    done_from_wait = 1'b0;
    if (!done_now) begin
      for (int slot = TILE_SLOT_COUNT - 1; slot >= 0; slot--) begin
        if (done_wait_ready[slot]) begin
          done_valid     = 1'b1;
          done_slot      = tile_slot_t'(slot);
          done_from_wait = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_wait_r <= '0;
    end else begin
      if (i_slot_done_valid && !done_now) done_wait_r[i_slot_done[SLOT_WIDTH-1:0]] <= 1'b1;
      if (done_from_wait) done_wait_r[done_slot[SLOT_WIDTH-1:0]] <= 1'b0;
    end
  end

  // Hold a finished slot back until its last blend write has landed: slot_done comes at least two
  // clocks after the last retire beat, whose last word is written up to 6 + 3 clocks after the beat
  // and is seen by reads of the following clock
  logic       [SETTLE-1:0] settle_valid_r;
  tile_slot_t [SETTLE-1:0] settle_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_valid_r <= '0;
    end else begin
      settle_valid_r <= {settle_valid_r[SETTLE-2:0], done_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    settle_slot_r <= {settle_slot_r[SETTLE-2:0], done_slot};
  end

  // Work of a slot that has become ready for store
  logic                       ready;
  slot_index_t                ready_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // A ready slot needs only the modes and the tile row of its job
  tile_job_t                  ready_job;
  pass_t                      ready_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SURFACES-1:0] ready_surfaces;
  logic        [ ENGINES-1:0][SURFACES-1:0] ready_engine_surfaces;
  logic        [         5:0] ready_rows;
  logic        [         5:0] ready_height;
  logic        [        12:0] rows_left;
  position_t   [ ENGINES-1:0] ready_position;

  assign ready = settle_valid_r[SETTLE-1];
  assign ready_slot = slot_index_t'(settle_slot_r[SETTLE-1]);
  assign ready_job = job_r[ready_slot];
  assign ready_pass = i_rnd_pass[ready_job.copy];
  assign ready_height = (ready_pass.desc.tile_size == TILE_32X32) ? 6'd32 : 6'd16;
  assign rows_left = ready_pass.desc.height - ((13'(ready_job.tile_y) << 4) << (ready_height == 6'd32));
  assign ready_rows = (rows_left < 13'(ready_height)) ? 6'(rows_left) : ready_height;

  always_comb begin
    for (int target = 0; target < MAX_TARGETS; target++) begin
      ready_surfaces[target] = (2'(target) <= ready_pass.desc.targets_m1)
          && (!ready_pass.desc.target[target].discard || !ready_job.segment_final);
    end
    ready_surfaces[SURFACE_DEPTH] = (ready_pass.desc.depth_format != DEPTH_NONE)
        && (!ready_pass.desc.depth_discard || !ready_job.segment_final);
    // An engine takes the surfaces in which it has a first row
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int surface = 0; surface < SURFACES; surface++) begin
        logic blocked;
        blocked = ready_job.segment_final && surface_blocked(ready_pass, 3'(surface));
        ready_engine_surfaces[engine][surface] = ready_surfaces[surface] && (row_of(
            4'd0, 1'(engine), blocked, surface_narrow(ready_pass, 3'(surface))
        ) < 7'(ready_rows));
      end
      ready_position[engine].surface = first_surface(ready_engine_surfaces[engine], 3'd0);
      ready_position[engine].row = '0;
      ready_position[engine].sample = '0;
      ready_position[engine].half = 1'b0;
      ready_position[engine].done = (ready_engine_surfaces[engine] == '0);
    end
  end

  // Queues: slots whose first burst is still to go, and each engine's slots in store order
  localparam int unsigned FRESH_WIDTH = $clog2(TILE_SLOT_COUNT + 1);

  logic                             fresh_push;
  tile_slot_t [TILE_SLOT_COUNT-1:0] fresh_r;
  logic       [     SLOT_WIDTH-1:0] fresh_head_r;
  logic       [    FRESH_WIDTH-1:0] fresh_count_r;
  logic       [                1:0] fresh_taken;
  tile_slot_t [        ENGINES-1:0] fresh_entry;
  logic       [        ENGINES-1:0] order_push;
  logic       [        ENGINES-1:0] order_valid;
  logic       [        ENGINES-1:0] order_pop;
  tile_slot_t [        ENGINES-1:0] order_head;

  assign fresh_push = ready && !ready_position[0].done;

  // Two engines can each take a fresh slot in one clock, so the queue is read at its two oldest entries
  assign fresh_entry[0] = fresh_r[fresh_head_r];
  assign fresh_entry[1] = fresh_r[fresh_head_r+SLOT_WIDTH'(1)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_head_r  <= '0;
      fresh_count_r <= '0;
    end else begin
      fresh_head_r  <= fresh_head_r + SLOT_WIDTH'(fresh_taken);
      fresh_count_r <= fresh_count_r + FRESH_WIDTH'(fresh_push) - FRESH_WIDTH'(fresh_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fresh_push) fresh_r[fresh_head_r+SLOT_WIDTH'(fresh_count_r)] <= tile_slot_t'(ready_slot);
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_order
    assign order_push[engine] = ready && !ready_position[engine].done;

    bkn_fifo #(
        .WIDTH($bits(tile_slot_t)),
        .DEPTH(TILE_SLOT_COUNT)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(order_push[engine]),
        /* verilator lint_off PINCONNECTEMPTY */
        // One entry per slot, so the queue never fills
        .o_push_ready(),
        .i_push_data (tile_slot_t'(ready_slot)),
        .o_pop_valid (order_valid[engine]),
        .i_pop_ready (order_pop[engine]),
        .o_pop_data  (order_head[engine]),
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Positions of every slot
  position_t   [TILE_SLOT_COUNT-1:0][ ENGINES-1:0] position_r;
  logic        [TILE_SLOT_COUNT-1:0][         5:0] rows_r;
  logic        [TILE_SLOT_COUNT-1:0][ ENGINES-1:0][SURFACES-1:0] surfaces_r;

  // Pick the next burst of each engine: a fresh slot first, then the engine's oldest slot
  logic        [        ENGINES-1:0]               engine_free;
  logic        [        ENGINES-1:0]               engine_free_first;
  logic        [        ENGINES-1:0]               start;
  slot_index_t [        ENGINES-1:0]               pick_slot;
  logic        [        ENGINES-1:0]               pick_fresh;
  logic        [        ENGINES-1:0]               pick_valid;
  position_t   [        ENGINES-1:0]               pick_position;
  position_t   [        ENGINES-1:0]               next_position;
  burst_t      [        ENGINES-1:0]               pick_burst;
  logic        [        ENGINES-1:0]               pick_split;
  logic        [        ENGINES-1:0]               pick_blocked;
  logic        [        ENGINES-1:0]               pick_narrow;
  logic        [        ENGINES-1:0]               engine_busy;
  tile_slot_t  [        ENGINES-1:0]               engine_slot;

  copy_t       [        ENGINES-1:0]               pick_copy;

  // While a finished slot settles, engines wait for it rather than start a burst of an older slot
  logic                                            settling;

  // Room of each copy's burst count for one and for two more starts
  logic        [    PASS_COPIES-1:0]               pending_room_one_r;
  logic        [    PASS_COPIES-1:0]               pending_room_two_r;

  assign settling = done_valid || (settle_valid_r[SETTLE-2:0] != '0);

  always_comb begin
    logic  started_any;
    copy_t started_copy;
    started_any  = 1'b0;
    started_copy = '0;
    fresh_taken  = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      slot_index_t fresh_slot;
      slot_index_t order_slot;
      fresh_slot = slot_index_t'(fresh_entry[fresh_taken]);
      order_slot = slot_index_t'(order_head[engine]);
      pick_fresh[engine] = (FRESH_WIDTH'(fresh_taken) < fresh_count_r) && !position_r[fresh_slot][engine].done;
      pick_slot[engine] = pick_fresh[engine] ? fresh_slot : order_slot;
      pick_valid[engine] = pick_fresh[engine]
          || (!settling && order_valid[engine] && !position_r[order_slot][engine].done);
      pick_position[engine] = position_r[pick_slot[engine]][engine];
      pick_copy[engine] = job_r[pick_slot[engine]].copy;
      start[engine] = pick_valid[engine]
          && (pick_fresh[engine] ? engine_free_first[engine] : engine_free[engine])
          && ((started_any && (started_copy == pick_copy[engine]))
              ? pending_room_two_r[pick_copy[engine]] : pending_room_one_r[pick_copy[engine]]);
      if (start[engine]) begin
        started_any  = 1'b1;
        started_copy = pick_copy[engine];
      end
      if (start[engine] && pick_fresh[engine]) fresh_taken = fresh_taken + 2'd1;
      order_pop[engine] = order_valid[engine] && position_r[order_slot][engine].done;
    end
  end

  // Next position after a burst: the next row of the engine, else the next sample of a scratch
  // store, else the next surface
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      logic [2:0] surface;
      logic [1:0] last_sample;
      copy_t      copy;
      copy = job_r[pick_slot[engine]].copy;
      last_sample = job_r[pick_slot[engine]].segment_final ? 2'd0
          : 2'((3'd1 << layout_r[copy].samples_log2) - 3'd1);
      surface = '0;
      next_position[engine] = pick_position[engine];
      next_position[engine].half = 1'b0;
      if (pick_split[engine] && !pick_position[engine].half) begin
        next_position[engine].half = 1'b1;
      end else if ((row_of(
              pick_position[engine].row + 4'd1, 1'(engine), pick_blocked[engine], pick_narrow[engine]
          ) < 7'(rows_r[pick_slot[engine]])) && (pick_position[engine].row != 4'd15)) begin
        next_position[engine].row = pick_position[engine].row + 4'd1;
      end else if (pick_position[engine].sample != last_sample) begin
        next_position[engine].row = '0;
        next_position[engine].sample = pick_position[engine].sample + 2'd1;
      end else begin
        surface = first_surface(surfaces_r[pick_slot[engine]][engine],
                                pick_position[engine].surface + 3'd1);
        next_position[engine].row = '0;
        next_position[engine].sample = '0;
        next_position[engine].surface = surface;
        next_position[engine].done = (surface == 3'(SURFACES));
      end
    end
  end

  // Burst of the picked position
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // A burst takes the copy, slot and tile position of the job, and the addresses of the pass
      tile_job_t            job;
      pass_t                pass;
      /* verilator lint_on UNUSEDSIGNAL */
      layout_t              layout;
      logic          [ 2:0] surface;
      logic                 depth;
      color_format_e        format;
      logic          [ 1:0] bytes_log2;
      logic          [ 5:0] width;
      logic          [12:0] columns_left;
      logic          [ 4:0] row;
      logic          [ 5:0] columns;
      logic          [PIXEL_COORD_WIDTH-1:0] block_column;
      job = job_r[pick_slot[engine]];
      pass = i_rnd_pass[job.copy];
      layout = layout_r[job.copy];
      surface = pick_position[engine].surface;
      depth = (surface == 3'(SURFACE_DEPTH));
      format = pass.desc.target[surface[1:0]].format;
      pick_blocked[engine] = job.segment_final && surface_blocked(pass, surface);
      pick_narrow[engine] = surface_narrow(pass, surface);
      row = 5'(row_of(pick_position[engine].row, 1'(engine), pick_blocked[engine], pick_narrow[engine]));
      columns = 6'd1 << layout.tile_width_log2;
      columns_left = pass.desc.width - (13'(job.tile_x) << layout.tile_width_log2);
      width = (columns_left < 13'(columns)) ? 6'(columns_left) : columns;
      if (depth) begin
        bytes_log2 = (pass.desc.depth_format == DEPTH_D32F_S8) ? 2'd3 : 2'd2;
        pick_burst[engine].shape.kind = (pass.desc.depth_format == DEPTH_D32F_S8) ? STORE_D32F : STORE_NARROW;
        pick_burst[engine].pitch = pass.desc.depth_pitch;
        pick_burst[engine].offset = pass.desc.depth_base;
      end else begin
        bytes_log2 = bytes_log2_of(format);
        pick_burst[engine].shape.kind = is_wide(format) ? STORE_WIDE : STORE_NARROW;
        pick_burst[engine].pitch = pass.desc.target[surface[1:0]].pitch;
        pick_burst[engine].offset = pass.desc.target[surface[1:0]].base;
      end
      pick_burst[engine].offset = pick_burst[engine].offset
          + (addr_t'(job.tile_x) << (4'(layout.tile_width_log2) + 4'(bytes_log2)));
      pick_burst[engine].copy = job.copy;
      pick_burst[engine].row_abs = PIXEL_COORD_WIDTH'((13'(job.tile_y) << layout.tile_height_log2) + 13'(row));
      pick_burst[engine].shape.unresolved = !job.segment_final;
      pick_burst[engine].shape.sample = pick_position[engine].sample;

      // A scratch row holds one sample of a tile row, and the sample's rows follow each other
      if (!job.segment_final) begin
        pick_burst[engine].offset = scratch_area_r[pick_slot[engine]]
            + addr_t'(scratch_surface(depth, layout.target_base[surface[1:0]],
                                  pass.derived.color_footprint));
        pick_burst[engine].pitch = 24'(1) << (4'(layout.tile_width_log2) + 4'(bytes_log2));
        pick_burst[engine].row_abs =
            (PIXEL_COORD_WIDTH'(pick_position[engine].sample) << layout.tile_height_log2)
            + PIXEL_COORD_WIDTH'(row);
      end
      pick_burst[engine].shape.depth = depth;
      pick_burst[engine].shape.format = format;
      pick_burst[engine].shape.samples_log2 = layout.samples_log2;
      pick_burst[engine].shape.tile_width_log2 = layout.tile_width_log2;
      pick_burst[engine].shape.tile_height_log2 = layout.tile_height_log2;
      pick_burst[engine].shape.row = row;
      pick_burst[engine].shape.width = width;
      // Rows of more than four beats go as two bursts, so that a new tile's first burst reads
      // for at most eight clocks and starts within the store budget
      pick_burst[engine].shape.beats_m1 = 3'(((9'(width) << bytes_log2) - 9'd1) >> 5);
      pick_burst[engine].shape.first_beat = '0;
      pick_split[engine] = (pick_burst[engine].shape.beats_m1 > 3'(STORE_BURST_BEATS - 1));
      if (pick_split[engine] && !pick_position[engine].half) begin
        pick_burst[engine].shape.beats_m1 = 3'(STORE_BURST_BEATS - 1);
      end else if (pick_split[engine]) begin
        pick_burst[engine].shape.first_beat = 3'(STORE_BURST_BEATS);
        pick_burst[engine].shape.beats_m1 = pick_burst[engine].shape.beats_m1 - 3'(STORE_BURST_BEATS);
      end
      pick_burst[engine].shape.blocked = pick_blocked[engine];
      pick_burst[engine].shape.rows = rows_r[pick_slot[engine]];

      // A blocked granule is one full burst. A tile 32 pixels wide has two block columns, taken
      // one after the other as the halves of a position
      block_column = '0;
      if (pick_blocked[engine]) begin
        block_column = PIXEL_COORD_WIDTH'((13'(job.tile_x) << (layout.tile_width_log2 - 3'd4))
            + 13'(pick_position[engine].half));
        pick_split[engine] = (layout.tile_width_log2 == 3'd5) && (width > 6'd16);
        pick_burst[engine].shape.beats_m1 = 3'd7;
        pick_burst[engine].shape.first_beat = 3'(pick_position[engine].half) << (bytes_log2 - 2'd1);
        pick_burst[engine].offset = (depth ? pass.desc.depth_base : pass.desc.target[surface[1:0]].base)
            + blocked_offset(block_column, row, bytes_log2);
        pick_burst[engine].row_abs = PIXEL_COORD_WIDTH'((13'(job.tile_y) << layout.tile_height_log2)
            + 13'({row[4], 4'd0}));
      end
      pick_burst[engine].shape.color_base = color_word(layout, job.slot, surface[1:0], 6'd0, 2'd0);
      pick_burst[engine].shape.depth_base = depth_word(layout, job.slot, 6'd0, 2'd0);
      pick_burst[engine].shape.stencil_base = stencil_word(layout, job.slot, 6'd0);
    end
  end

  // Read ports of the engines. A beat reads one pair of lanes, lanes 0 and 1 or 2 and 3, and an
  // engine reads with two groups of two readers: group 0 reads the beats of half 0, and group 1
  // the beats of half 1 on the other pair, or the second word of a step pair of group 0. Each
  // lane has two colour store ports. Engine 0 takes the first port of a pair whenever it reads
  // there, and engine 1 the second, so both engines read at once where their words lie in
  // different parts, as they do in different slots. Otherwise engine 1 waits, which lets it fall
  // one tile behind engine 0 and then read beside it. A port that no primary read takes serves a
  // second word. The depth and stencil store ports have one reader per pair, the pair's owner
  // first, and the owner changes whenever it starts a burst.
  localparam int unsigned PAIR = 2;
  localparam int unsigned PAIRS = LANES / PAIR;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned READERS = GROUPS * PAIR;

  logic          [ENGINES-1:0][ GROUPS-1:0] engine_pair;
  logic          [ENGINES-1:0][ GROUPS-1:0] engine_pair_r;
  logic          [ENGINES-1:0]              engine_second;
  logic          [ENGINES-1:0][ GROUPS-1:0] engine_on_second;
  logic          [ENGINES-1:0][ GROUPS-1:0] engine_on_second_r;
  logic          [ENGINES-1:0][READERS-1:0] engine_color_rd_en;
  logic          [ENGINES-1:0][READERS-1:0] engine_color_rd_grant;
  color_addr_t   [ENGINES-1:0][READERS-1:0] engine_color_rd_addr;
  ram_word_t     [ENGINES-1:0][READERS-1:0] engine_color_rd_data;
  logic          [ENGINES-1:0][READERS-1:0] engine_depth_rd_en;
  logic          [ENGINES-1:0][READERS-1:0] engine_depth_rd_grant;
  depth_addr_t   [ENGINES-1:0][READERS-1:0] engine_depth_rd_addr;
  ram_word_t     [ENGINES-1:0][READERS-1:0] engine_depth_rd_data;
  logic          [ENGINES-1:0][   PAIR-1:0] engine_stencil_rd_en;
  logic          [ENGINES-1:0][   PAIR-1:0] engine_stencil_rd_grant;
  stencil_addr_t [ENGINES-1:0][   PAIR-1:0] engine_stencil_rd_addr;
  ram_word_t     [ENGINES-1:0][   PAIR-1:0] engine_stencil_rd_data;

  // Port users of each pair
  typedef struct packed {
    logic valid;
    logic engine;
    logic group;
  } port_user_t;

  logic       [PAIRS-1:0] pair_owner_r;
  port_user_t [PAIRS-1:0] first_user;
  port_user_t [PAIRS-1:0] second_user;
  port_user_t [PAIRS-1:0] ds_user;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      port_user_t [ENGINES-1:0] primary;
      port_user_t [ENGINES-1:0] secondary;
      port_user_t [ENGINES-1:0] ds;
      logic                     owner;
      for (int engine = 0; engine < ENGINES; engine++) begin
        logic [GROUPS-1:0] color_wants;
        logic [GROUPS-1:0] ds_wants;
        for (int group = 0; group < GROUPS; group++) begin
          color_wants[group] = (engine_color_rd_en[engine][PAIR*group+:PAIR] != '0)
              && (engine_pair[engine][group] == 1'(pair));
          ds_wants[group] = ((engine_depth_rd_en[engine][PAIR*group+:PAIR] != '0)
              || ((group == 0) && (engine_stencil_rd_en[engine] != '0)))
              && (engine_pair[engine][group] == 1'(pair));
        end
        primary[engine] = '{valid: 1'b0, engine: 1'(engine), group: 1'b0};
        if (color_wants[0]) primary[engine].valid = 1'b1;
        else if (color_wants[1] && !engine_second[engine]) primary[engine] = '{1'b1, 1'(engine), 1'b1};
        secondary[engine] = '{valid: color_wants[1] && engine_second[engine], engine: 1'(engine),
                              group: 1'b1};
        ds[engine] = '{valid: ds_wants != '0, engine: 1'(engine), group: !ds_wants[0]};
      end

      // Give the first port to engine 0, the second to engine 1 or to a second word
      first_user[pair] = primary[0].valid ? primary[0] : primary[1];
      second_user[pair] = '0;
      if (primary[0].valid && primary[1].valid) second_user[pair] = primary[1];
      else if (primary[0].valid && secondary[0].valid) second_user[pair] = secondary[0];
      else if (primary[1].valid && secondary[1].valid) second_user[pair] = secondary[1];

      owner = pair_owner_r[pair];
      ds_user[pair] = ds[owner].valid ? ds[owner] : ds[!owner];
    end
  end

  // Route the requests of each port's user to the lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      port_user_t first;
      port_user_t second;
      port_user_t ds;
      int unsigned first_reader;
      int unsigned second_reader;
      int unsigned ds_reader;
      first = first_user[lane/PAIR];
      second = second_user[lane/PAIR];
      ds = ds_user[lane/PAIR];
      first_reader = PAIR * int'(first.group) + lane % PAIR;
      second_reader = PAIR * int'(second.group) + lane % PAIR;
      ds_reader = PAIR * int'(ds.group) + lane % PAIR;
      o_store_color_rd_en[lane] = first.valid && engine_color_rd_en[first.engine][first_reader];
      o_store_color_rd_addr[lane] = engine_color_rd_addr[first.engine][first_reader];
      o_store_color2_rd_en[lane] = second.valid && engine_color_rd_en[second.engine][second_reader];
      o_store_color2_rd_addr[lane] = engine_color_rd_addr[second.engine][second_reader];
      o_store_depth_rd_en[lane] = ds.valid && engine_depth_rd_en[ds.engine][ds_reader];
      o_store_depth_rd_addr[lane] = engine_depth_rd_addr[ds.engine][ds_reader];
      o_store_stencil_rd_en[lane] = ds.valid && !ds.group
          && engine_stencil_rd_en[ds.engine][lane%PAIR];
      o_store_stencil_rd_addr[lane] = engine_stencil_rd_addr[ds.engine][lane%PAIR];
    end
  end

  // Return grants now and data a clock later, from the port each group used
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic       pair;
        logic       on_first;
        logic       on_second;
        logic       on_ds;
        pair = engine_pair[engine][group];
        on_first = first_user[pair].valid && (first_user[pair].engine == 1'(engine))
            && (first_user[pair].group == 1'(group));
        on_second = second_user[pair].valid && (second_user[pair].engine == 1'(engine))
            && (second_user[pair].group == 1'(group));
        on_ds = ds_user[pair].valid && (ds_user[pair].engine == 1'(engine))
            && (ds_user[pair].group == 1'(group));
        engine_on_second[engine][group] = on_second;
        for (int lane = 0; lane < PAIR; lane++) begin
          logic [1:0] physical;
          logic [1:0] captured;
          physical = {pair, 1'(lane)};
          captured = {engine_pair_r[engine][group], 1'(lane)};
          engine_color_rd_grant[engine][PAIR*group+lane] = (on_first && i_store_color_rd_grant[physical])
              || (on_second && i_store_color2_rd_grant[physical]);
          engine_depth_rd_grant[engine][PAIR*group+lane] = on_ds && i_store_depth_rd_grant[physical];
          engine_color_rd_data[engine][PAIR*group+lane] = engine_on_second_r[engine][group]
              ? i_store_color2_rd_data[captured] : i_store_color_rd_data[captured];
          engine_depth_rd_data[engine][PAIR*group+lane] = i_store_depth_rd_data[captured];
          if (group == 0) begin
            engine_stencil_rd_grant[engine][lane] = on_ds && i_store_stencil_rd_grant[physical];
            engine_stencil_rd_data[engine][lane] = i_store_stencil_rd_data[captured];
          end
        end
      end
    end
  end

  // Pass the depth and stencil ports of a pair on when their owner starts a burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_owner_r <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (start[pair_owner_r[pair]]) pair_owner_r[pair] <= !pair_owner_r[pair];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    engine_pair_r <= engine_pair;
    engine_on_second_r <= engine_on_second;
  end

  // Engines, each on one channel of the memory port
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    bkn_resolve_store_engine #(
        .BEAT_DEPTH(BEAT_DEPTH)
    ) u_engine (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .o_free            (engine_free[engine]),
        .o_free_first      (engine_free_first[engine]),
        .i_start           (start[engine]),
        .i_burst           (pick_burst[engine]),
        .i_first           (pick_fresh[engine]),
        .o_busy            (engine_busy[engine]),
        .o_slot            (engine_slot[engine]),
        .o_pair            (engine_pair[engine]),
        .o_second          (engine_second[engine]),
        .i_start_slot      (tile_slot_t'(pick_slot[engine])),
        .o_color_rd_en     (engine_color_rd_en[engine]),
        .i_color_rd_grant  (engine_color_rd_grant[engine]),
        .o_color_rd_addr   (engine_color_rd_addr[engine]),
        .i_color_rd_data   (engine_color_rd_data[engine]),
        .o_depth_rd_en     (engine_depth_rd_en[engine]),
        .i_depth_rd_grant  (engine_depth_rd_grant[engine]),
        .o_depth_rd_addr   (engine_depth_rd_addr[engine]),
        .i_depth_rd_data   (engine_depth_rd_data[engine]),
        .o_stencil_rd_en   (engine_stencil_rd_en[engine]),
        .i_stencil_rd_grant(engine_stencil_rd_grant[engine]),
        .o_stencil_rd_addr (engine_stencil_rd_addr[engine]),
        .i_stencil_rd_data (engine_stencil_rd_data[engine]),
        .o_req_valid       (o_store_wr_req_valid[engine]),
        .i_req_ready       (i_store_wr_req_ready[engine]),
        .o_req             (o_store_wr_req[engine]),
        .o_beat_valid      (o_store_wr_data_valid[engine]),
        .i_beat_ready      (i_store_wr_data_ready[engine]),
        .o_beat            (o_store_wr_data[engine])
    );
  end

  // Slot state: positions advance at each burst start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= '0;
    end else begin
      if (i_store_job_valid) job_valid_r[i_store_job.slot[SLOT_WIDTH-1:0]] <= 1'b1;
      if (o_slot_free_valid) job_valid_r[o_slot_free[SLOT_WIDTH-1:0]] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_store_job_valid) job_r[i_store_job.slot[SLOT_WIDTH-1:0]] <= i_store_job;
    if (ready) begin
      position_r[ready_slot] <= ready_position;
      rows_r[ready_slot] <= ready_rows;
      surfaces_r[ready_slot] <= ready_engine_surfaces;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (start[engine]) position_r[pick_slot[engine]][engine] <= next_position[engine];
    end
  end

  // A slot is freed once both engines have read all of it and left it in no queue
  logic [TILE_SLOT_COUNT-1:0][ENGINES-1:0] queued_r;
  logic [TILE_SLOT_COUNT-1:0]              storing_r;
  logic [TILE_SLOT_COUNT-1:0]              finished;
  logic [TILE_SLOT_COUNT-1:0]              free_r;
  logic [TILE_SLOT_COUNT-1:0]              free_grant;
  logic [     SLOT_WIDTH-1:0]              free_index;

  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      finished[slot] = storing_r[slot] && position_r[slot][0].done && position_r[slot][1].done
          && (queued_r[slot] == '0);
      for (int engine = 0; engine < ENGINES; engine++) begin
        if ((engine_busy[engine] && (slot_index_t'(engine_slot[engine]) == slot_index_t'(slot)))
            || (start[engine] && (pick_slot[engine] == slot_index_t'(slot)))) begin
          finished[slot] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      storing_r <= '0;
      queued_r <= '0;
      free_r <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (order_pop[engine]) queued_r[slot_index_t'(order_head[engine])][engine] <= 1'b0;
        if (order_push[engine]) queued_r[ready_slot][engine] <= 1'b1;
      end
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        if (ready && (ready_slot == slot_index_t'(slot))) storing_r[slot] <= 1'b1;
        else if (finished[slot]) storing_r[slot] <= 1'b0;
      end
      free_r <= (free_r & ~free_grant) | finished;
    end
  end

  bkn_arb_rr #(
      .N(TILE_SLOT_COUNT)
  ) u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (free_r),
      .i_accept     (o_slot_free_valid),
      .o_grant      (free_grant),
      .o_grant_index(free_index)
  );

  assign o_slot_free_valid = (free_r != '0);
  assign o_slot_free = tile_slot_t'(free_index);

  // Bursts of each copy from burst start to acknowledgement, and the end of each copy's jobs
  logic [PASS_COPIES-1:0][PENDING_WIDTH-1:0] pending_r;
  logic [PASS_COPIES-1:0]                    end_seen_r;
  logic [PASS_COPIES-1:0]                    copy_open;
  logic [PASS_COPIES-1:0]                    stored;

  always_comb begin
    copy_open = '0;
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      if (job_valid_r[slot]) copy_open[job_r[slot].copy] = 1'b1;
    end
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      stored[copy] = end_seen_r[copy] && !copy_open[copy] && (pending_r[copy] == '0)
          && !(i_store_job_valid && (i_store_job.copy == copy_t'(copy)));
    end
  end

  assign o_pass_stored_valid = (stored != '0);
  assign o_pass_stored = stored[0] ? copy_t'(0) : copy_t'(1);

  // Stop starting bursts of a copy once OUTSTANDING of them wait for their acknowledgement, so
  // that the count never wraps whatever the memory takes ahead of its responses
  logic [PASS_COPIES-1:0][PENDING_WIDTH-1:0] pending_nxt;

  always_comb begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      logic [1:0] started;
      started = '0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (start[engine] && (pick_copy[engine] == copy_t'(copy))) started = started + 2'd1;
      end
      pending_nxt[copy] = pending_r[copy] + PENDING_WIDTH'(started)
          - PENDING_WIDTH'(i_store_wr_ack_valid && (i_store_wr_ack_tag[0] == 1'(copy)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_room_one_r <= '1;
      pending_room_two_r <= '1;
    end else begin
      for (int copy = 0; copy < PASS_COPIES; copy++) begin
        pending_room_one_r[copy] <= pending_nxt[copy] < PENDING_WIDTH'(OUTSTANDING);
        pending_room_two_r[copy] <= pending_nxt[copy] < PENDING_WIDTH'(OUTSTANDING - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= '0;
      end_seen_r <= '0;
    end else begin
      for (int copy = 0; copy < PASS_COPIES; copy++) begin
        pending_r[copy] <= pending_nxt[copy];
        if (i_store_end_valid && (i_store_end == copy_t'(copy))) end_seen_r[copy] <= 1'b1;
        else if (o_pass_stored_valid && (o_pass_stored == copy_t'(copy))) end_seen_r[copy] <= 1'b0;
      end
    end
  end

  // Count scratch bursts from burst start to acknowledgement
  logic [SCRATCH_WIDTH-1:0] scratch_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_pending_r <= '0;
    end else begin
      scratch_pending_r <= scratch_pending_r
          + SCRATCH_WIDTH'(start[0] && pick_burst[0].shape.unresolved)
          + SCRATCH_WIDTH'(start[1] && pick_burst[1].shape.unresolved)
          - SCRATCH_WIDTH'(i_store_wr_ack_valid && i_store_wr_ack_tag[TAG_SCRATCH]);
    end
  end

  // A load from scratch waits while any scratch write is unacknowledged, and while the store of
  // the same tile from an earlier segment is open in another slot
  always_comb begin
    o_scratch_wait = (scratch_pending_r != '0);
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      if (job_valid_r[slot] && !job_r[slot].segment_final && (job_r[slot].copy == i_scratch_query.copy)
          && (job_r[slot].tile == i_scratch_query.tile)
          && (slot_index_t'(slot) != i_scratch_query.slot[SLOT_WIDTH-1:0])) begin
        o_scratch_wait = 1'b1;
      end
    end
  end

`ifdef BKN_ASSERT
  // Jobs arrive for free slots of live copies
  a_job_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_job_valid |-> !job_valid_r[i_store_job.slot[SLOT_WIDTH-1:0]]);
  a_job_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_job_valid |-> i_rnd_valid[i_store_job.copy]);

  // A finished slot had its job and was not finished already
  a_done_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> job_valid_r[i_slot_done[SLOT_WIDTH-1:0]]);
  a_ready_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready |-> !storing_r[ready_slot]);

  // A slot ends once, and a held end waits only for its clear or load
  a_done_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> !done_wait_r[i_slot_done[SLOT_WIDTH-1:0]]);

  a_scratch_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scratch_pending_r <= SCRATCH_WIDTH'(PASS_COPIES * OUTSTANDING));

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[0] <= PENDING_WIDTH'(OUTSTANDING)
                   && pending_r[1] <= PENDING_WIDTH'(OUTSTANDING));

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_check
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_store_wr_req_valid[engine] && !i_store_wr_req_ready[engine]
        |=> o_store_wr_req_valid[engine] && $stable(o_store_wr_req[engine]));
  end
`endif

endmodule
