// Resolve and store

module bkn_resolve_store
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned SETTLE = 7,
    parameter int unsigned BEAT_DEPTH = 32,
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

  // Burst and next position of each engine's pick
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_burst
    bkn_resolve_store_burst #(
        .ENGINE(engine)
    ) u_burst (
        .i_job          (job_r[pick_slot[engine]]),
        .i_pass         (i_rnd_pass[job_r[pick_slot[engine]].copy]),
        .i_layout       (layout_r[job_r[pick_slot[engine]].copy]),
        .i_position     (pick_position[engine]),
        .i_rows         (rows_r[pick_slot[engine]]),
        .i_surfaces     (surfaces_r[pick_slot[engine]][engine]),
        .i_scratch_area (scratch_area_r[pick_slot[engine]]),
        .o_burst        (pick_burst[engine]),
        .o_next_position(next_position[engine])
    );
  end

  // Read ports of the engines, shared through the crossbar
  localparam int unsigned PAIR = 2;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned READERS = GROUPS * PAIR;

  logic          [ENGINES-1:0][ GROUPS-1:0] engine_pair;
  logic          [ENGINES-1:0]              engine_second;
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

  bkn_resolve_store_ports u_ports (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (start),
      .i_pair                  (engine_pair),
      .i_second                (engine_second),
      .i_color_rd_en           (engine_color_rd_en),
      .o_color_rd_grant        (engine_color_rd_grant),
      .i_color_rd_addr         (engine_color_rd_addr),
      .o_color_rd_data         (engine_color_rd_data),
      .i_depth_rd_en           (engine_depth_rd_en),
      .o_depth_rd_grant        (engine_depth_rd_grant),
      .i_depth_rd_addr         (engine_depth_rd_addr),
      .o_depth_rd_data         (engine_depth_rd_data),
      .i_stencil_rd_en         (engine_stencil_rd_en),
      .o_stencil_rd_grant      (engine_stencil_rd_grant),
      .i_stencil_rd_addr       (engine_stencil_rd_addr),
      .o_stencil_rd_data       (engine_stencil_rd_data),
      .o_store_color_rd_en     (o_store_color_rd_en),
      .i_store_color_rd_grant  (i_store_color_rd_grant),
      .o_store_color_rd_addr   (o_store_color_rd_addr),
      .i_store_color_rd_data   (i_store_color_rd_data),
      .o_store_color2_rd_en    (o_store_color2_rd_en),
      .i_store_color2_rd_grant (i_store_color2_rd_grant),
      .o_store_color2_rd_addr  (o_store_color2_rd_addr),
      .i_store_color2_rd_data  (i_store_color2_rd_data),
      .o_store_depth_rd_en     (o_store_depth_rd_en),
      .i_store_depth_rd_grant  (i_store_depth_rd_grant),
      .o_store_depth_rd_addr   (o_store_depth_rd_addr),
      .i_store_depth_rd_data   (i_store_depth_rd_data),
      .o_store_stencil_rd_en   (o_store_stencil_rd_en),
      .i_store_stencil_rd_grant(i_store_stencil_rd_grant),
      .o_store_stencil_rd_addr (o_store_stencil_rd_addr),
      .i_store_stencil_rd_data (i_store_stencil_rd_data)
  );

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
