// Tile list writer

module bkn_list_writer
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned TILES = MAX_TILES,
    parameter int unsigned WAYS = 64,
    parameter int unsigned LINES = 80,
    parameter int unsigned RETIRE_ENTRIES = 8,
    parameter int unsigned WRITE_TAGS = MAX_WRITE_TAGS,
    parameter int unsigned DIRTY_CAP = 8,
    parameter int unsigned FRAME_RESERVE = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Binning pass
    input  logic             i_bin_valid,
    input  copy_t            i_bin_copy,
    input  pass_t            i_bin_pass,
    // Tile hits from tile overlap
    input  logic             i_bin_hits_valid,
    output logic             o_bin_hits_ready,
    input  bin_hits_t        i_bin_hits,
    // Memory write client
    output logic       [1:0] o_bin_wr_req_valid,
    input  logic       [1:0] i_bin_wr_req_ready,
    output mem_wreq_t  [1:0] o_bin_wr_req,
    output logic       [1:0] o_bin_wr_data_valid,
    input  logic       [1:0] i_bin_wr_data_ready,
    output mem_wdata_t [1:0] o_bin_wr_data,
    input  logic             i_bin_wr_ack_valid,
    input  logic       [7:0] i_bin_wr_ack_tag,
    // Completed domains
    output logic             o_domain_valid,
    input  logic             i_domain_ready,
    output domain_t          o_domain,
    // Pool release from the list reader
    input  logic             i_release_valid,
    input  release_t         i_release,
    // Pass end and status
    output logic             o_bin_done,
    output logic             o_strip_binning,
    // Domain slots for the strip reservations of bin setup
    output slot_count_t      o_slots_idle,
    output logic             o_strip_opened,
    output logic             o_pool_exhausted,
    output logic       [2:0] o_perf_hits
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned DOMAIN_QUEUE = 8;
  localparam int unsigned HITS = 4;
  localparam int unsigned POOL_UNIT_SHIFT = $clog2(POOL_UNIT_BYTES);

  typedef enum logic [2:0] {
    DOMAIN_IDLE    = 3'd0,
    DOMAIN_BINNING = 3'd1,
    DOMAIN_ENDED   = 3'd2,
    DOMAIN_HEADERS = 3'd3,
    DOMAIN_WAIT    = 3'd4,
    DOMAIN_DONE    = 3'd5,
    DOMAIN_DRAIN   = 3'd6
  } domain_state_e;

  typedef logic [7:0] strip_t;
  typedef logic [RESERVE_WIDTH-1:0] reserve_t;

  // Check the sizes against the package's index widths
  if (WAYS > MAX_WAYS || LINES > MAX_LINES || WRITE_TAGS > MAX_WRITE_TAGS) begin : g_size_check
    $error("bkn_list_writer: WAYS, LINES or WRITE_TAGS above the package index widths");
  end
  if (LINES < WAYS + RETIRE_ENTRIES + HIT_LANES + 1) begin : g_line_check
    $error("bkn_list_writer: LINES must cover every way, retired chunk, spare and the launcher");
  end
  if (TILES < TAIL_BANKS || (TILES & (TILES - 1)) != 0) begin : g_tile_check
    $error("bkn_list_writer: TILES must be a power of two of at least four");
  end

  // Keep a clean way for a missing list while the other lane's list holds one.
  // With fewer reserved ways the frame cleaner can stop with every other way
  // dirty, and the install waits for ever (two ways with a reserve of one hang).
  if (FRAME_RESERVE < HIT_LANES || FRAME_RESERVE > WAYS) begin : g_reserve_check
    $error("bkn_list_writer: FRAME_RESERVE must be at least HIT_LANES and at most WAYS");
  end

  // Track up to four domains: strips, or the whole pass in frame binning
  domain_state_e [DOMAIN_SLOTS-1:0] dom_state_r;
  strip_t [DOMAIN_SLOTS-1:0] dom_index_r;
  gen_t [DOMAIN_SLOTS-1:0] dom_gen_r;
  tile_index_t [DOMAIN_SLOTS-1:0] dom_first_r;
  tile_count_t [DOMAIN_SLOTS-1:0] dom_tiles_r;
  addr_t [DOMAIN_SLOTS-1:0] dom_area_r;
  unit_t [DOMAIN_SLOTS-1:0] dom_start_r, dom_end_r;
  logic [DOMAIN_SLOTS-1:0] dom_final_r;
  logic [DOMAIN_SLOTS-1:0] dom_segment_r;
  logic [DOMAIN_SLOTS-1:0] dom_ended;
  logic [DOMAIN_SLOTS-1:0] dom_flush;
  logic [DOMAIN_SLOTS-1:0] dom_launching;

  dslot_t cur_slot_r, hdr_slot_r, out_slot_r;
  strip_t cur_strip_r;
  logic cur_live_r;

  // -------------------------------------------------------------------------
  // Take the pass state at its first beat

  logic pass_active_r;
  logic s0_stop_r;
  copy_t copy_r;
  addr_t pool_base_r;
  logic strip_mode_r;
  strip_t strips_r;
  tile_count_t tiles_r;
  tile_count_t strip_tiles_r;
  logic [31:0] stride_r;
  logic start;
  logic tail_ready;
  tile_count_t tail_cleared;

  logic head_valid, head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // A triangle's last beat needs no action, because records go out at the first hit
  bin_hits_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // The input buffer's fill level is not needed
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count strip ends as they enter the unit. Beats after the pass's end wait
  // outside until the pass is done.
  logic in_ready, in_push;
  strip_t in_ends_r;
  logic   in_pass_end_r;

  assign o_bin_hits_ready = in_ready && !in_pass_end_r;
  assign in_push = i_bin_hits_valid && o_bin_hits_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_bin_done) begin
      in_ends_r     <= '0;
      in_pass_end_r <= 1'b0;
    end else if (in_push) begin
      if (i_bin_hits.kind == BIN_END_STRIP && in_ends_r != '1) in_ends_r <= in_ends_r + 1'b1;
      if (i_bin_hits.kind == BIN_END_PASS) in_pass_end_r <= 1'b1;
    end
  end

  bkn_fifo #(
      .WIDTH($bits(bin_hits_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(in_push),
      .o_push_ready(in_ready),
      .i_push_data (i_bin_hits),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      .o_count     (in_count)
  );

  assign start = !pass_active_r && head_valid && i_bin_valid;

  always_ff @(posedge i_clk) begin
    if (start) begin
      copy_r        <= i_bin_copy;
      pool_base_r   <= i_bin_pass.desc.pool_base;
      strip_mode_r  <= i_bin_pass.desc.strip_mode;
      strips_r      <= strip_t'(i_bin_pass.derived.strips);
      tiles_r       <= i_bin_pass.derived.tiles;
      strip_tiles_r <= tile_count_t'(i_bin_pass.desc.strip_rows * i_bin_pass.derived.tiles_x);
      stride_r      <= i_bin_pass.derived.strip_header_stride;
    end
  end

  // -------------------------------------------------------------------------
  // Cut beats into slices of up to two hits

  logic s0_part_r;
  logic tri_open_r;
  record_t record_r;
  prim_id_t prim_id_r;
  dslot_t s0_slot_r;
  strip_t s0_strip_r;
  logic s0_live_r;

  logic slice_valid, slice_ready, slice_fire, slice_last, slot_open;
  logic slice_offered, slice_needs_room, pool_room, segment_end, rerecord_r;
  reserve_t reserve_r, slice_need;
  slice_t slice;
  tile_index_t [HITS-1:0] packed_tile;
  logic [2:0] hit_count;
  logic beat_empty;

  always_comb begin
    int unsigned n;
    n           = 0;
    packed_tile = '0;
    for (int j = 0; j < HITS; j++) begin
      if (head.hit_valid[j]) begin
        packed_tile[n] = head.hit_tile[j];
        n++;
      end
    end
    hit_count = 3'(n);
  end

  assign beat_empty = head.kind == BIN_TRIANGLE && !head.large_prim && hit_count == '0;
  assign slice_last = head.kind != BIN_TRIANGLE || head.large_prim || hit_count <= 3'd2 || s0_part_r;

  always_comb begin
    slice               = '0;
    slice.kind          = head.kind;
    slice.domain        = s0_slot_r;
    slice.prim_id       = head.first ? head.prim_id : prim_id_r;
    slice.record        = head.first ? head.record : record_r;
    slice.assign_record = head.kind == BIN_TRIANGLE &&
        (rerecord_r || (!s0_part_r && (head.first || tri_open_r)));
    if (head.kind == BIN_TRIANGLE) begin
      // Each domain has its own large list, so that a later strip never joins an ended one
      if (head.large_prim) begin
        slice.valid[0]         = 1'b1;
        slice.list[0].is_large = 1'b1;
        slice.list[0].tile     = tile_index_t'(s0_slot_r);
      end else begin
        for (int k = 0; k < HIT_LANES; k++) begin
          slice.valid[k]     = 3'(2 * s0_part_r + k) < hit_count;
          slice.list[k].tile = packed_tile[2*s0_part_r+k];
        end
      end
    end
  end

  // Hits of a new strip wait until its domain slot is free, because the slot
  // names the domain in every way and write from here on
  assign slot_open   = head.kind != BIN_TRIANGLE || dom_state_r[s0_slot_r] == DOMAIN_IDLE ||
      (s0_slot_r == cur_slot_r && dom_state_r[s0_slot_r] == DOMAIN_BINNING);
  assign slice_offered = pass_active_r && !s0_stop_r && head_valid && !beat_empty && slot_open;
  assign slice_needs_room = head.kind == BIN_TRIANGLE;
  assign slice_valid = slice_offered && (!slice_needs_room || pool_room);
  assign slice_fire = slice_valid && slice_ready;
  assign head_pop    = pass_active_r && !s0_stop_r && head_valid && slot_open && (beat_empty || (slice_fire && slice_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_part_r  <= 1'b0;
      tri_open_r <= 1'b0;
      s0_stop_r  <= 1'b0;
      s0_slot_r  <= '0;
      s0_strip_r <= '0;
      s0_live_r  <= 1'b0;
    end else if (start) begin
      s0_part_r  <= 1'b0;
      tri_open_r <= 1'b0;
      s0_stop_r  <= 1'b0;
      s0_slot_r  <= '0;
      s0_strip_r <= '0;
      s0_live_r  <= 1'b1;
    end else begin
      if (slice_fire) s0_part_r <= !slice_last;
      if (head_pop && head.kind == BIN_TRIANGLE) begin
        if (beat_empty && head.first) tri_open_r <= 1'b1;
        else if (slice_fire) tri_open_r <= 1'b0;
      end else if (slice_fire && slice.assign_record) begin
        tri_open_r <= 1'b0;
      end
      if (slice_fire && head.kind == BIN_END_PASS) s0_stop_r <= 1'b1;
      if (slice_fire && head.kind == BIN_END_STRIP && strip_mode_r && s0_live_r) begin
        s0_slot_r  <= s0_slot_r + 1'b1;
        s0_strip_r <= s0_strip_r + 1'b1;
        s0_live_r  <= s0_strip_r + 1'b1 < strips_r;
      end
      if (segment_end) s0_slot_r <= s0_slot_r + 1'b1;
    end
  end

  // Write the interrupted triangle's record again in the new segment, because
  // its old block is released with the old segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) rerecord_r <= 1'b0;
    else if (segment_end) rerecord_r <= 1'b1;
    else if (slice_fire && head.kind == BIN_TRIANGLE) rerecord_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (head_valid && head.first && head_pop) begin
      record_r  <= head.record;
      prim_id_r <= head.prim_id;
    end
  end

  // -------------------------------------------------------------------------
  // Sequence the domains

  // Step tokens at the update stage
  logic token_valid;
  bin_kind_e token_kind;
  dslot_t token_domain;
  logic close_now, next_starts, token_step, token_consume, token_close;
  dslot_t next_slot;
  tile_index_t next_first;
  tile_count_t next_left;
  gen_t next_gen;
  logic [DOMAIN_SLOTS-1:0] domain_clear;

  // Report from the other blocks
  unit_t bump;
  logic pool_ok, pool_waiting;
  logic [DOMAIN_SLOTS-1:0] cache_busy, cache_tails, rec_pending, domain_idle;
  tail_t [DOMAIN_SLOTS-1:0] large_tail;
  logic hdr_done;
  logic domain_fire, done_push, done_ready;
  domain_t done_domain;

  // A strip's writes take flush priority once its end has entered the unit,
  // which can be well before the update stage reaches the end token
  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) begin
      dom_ended[d] = dom_state_r[d] != DOMAIN_IDLE && dom_state_r[d] != DOMAIN_BINNING;
      dom_flush[d] = dom_ended[d] ||
          (dom_state_r[d] == DOMAIN_BINNING && (dom_index_r[d] < in_ends_r || in_pass_end_r));
      dom_launching[d] = dom_flush[d] && dom_state_r[d] != DOMAIN_WAIT && dom_state_r[d] != DOMAIN_DONE;
    end
  end

  assign next_slot = cur_slot_r + 1'b1;
  assign close_now   = cur_live_r && (token_kind == BIN_END_PASS || (token_kind == BIN_END_STRIP && strip_mode_r));
  assign next_starts = close_now && strip_mode_r && cur_strip_r + 1'b1 < strips_r;
  assign token_step = token_valid && (!next_starts || dom_state_r[next_slot] == DOMAIN_IDLE);
  assign token_consume = token_kind == BIN_END_STRIP || !next_starts;
  assign token_close = token_step && close_now;
  assign next_first = dom_first_r[cur_slot_r] + tile_index_t'(strip_tiles_r);
  assign next_left = tiles_r - tile_count_t'(next_first);
  assign next_gen = (dom_gen_r[cur_slot_r] == gen_t'(3)) ? gen_t'(1) : dom_gen_r[cur_slot_r] + 1'b1;

  assign domain_fire = o_domain_valid && i_domain_ready;
  assign done_push   = pass_active_r && dom_state_r[out_slot_r] == DOMAIN_DONE && done_ready;

  // A slot's large list is cleared when the slot frees, because the next
  // domain's hits can look it up before the update stage starts that domain
  always_comb begin
    domain_clear = start ? '1 : '0;
    if (done_push) domain_clear[out_slot_r] = 1'b1;
  end

  // Widen each domain's union of large-primitive tile boxes, which the renderer of a
  // segment visits besides the tiles with entries. An empty box has x0 above x1.
  localparam tile_coord_t [3:0] EMPTY_BOX = {
    {TILE_COORD_WIDTH{1'b0}}, {TILE_COORD_WIDTH{1'b0}}, {TILE_COORD_WIDTH{1'b1}}, {TILE_COORD_WIDTH{1'b1}}
  };

  tile_coord_t [DOMAIN_SLOTS-1:0][3:0] large_box_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < DOMAIN_SLOTS; d++) large_box_r[d] <= EMPTY_BOX;
    end else begin
      for (int d = 0; d < DOMAIN_SLOTS; d++) begin
        tile_coord_t [3:0] box;
        box = domain_clear[d] ? EMPTY_BOX : large_box_r[d];
        if (slice_fire && slice.kind == BIN_TRIANGLE && head.large_prim && s0_slot_r == dslot_t'(d)) begin
          for (int k = 0; k < 2; k++) begin
            if (tile_coord_t'(head.hit_tile[k]) < box[k]) box[k] = tile_coord_t'(head.hit_tile[k]);
            if (tile_coord_t'(head.hit_tile[k+2]) > box[k+2]) box[k+2] = tile_coord_t'(head.hit_tile[k+2]);
          end
        end
        large_box_r[d] <= box;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r <= 1'b0;
      dom_state_r   <= {DOMAIN_SLOTS{DOMAIN_IDLE}};
      cur_slot_r    <= '0;
      hdr_slot_r    <= '0;
      out_slot_r    <= '0;
      cur_strip_r   <= '0;
      cur_live_r    <= 1'b0;
    end else if (start) begin
      pass_active_r  <= 1'b1;
      dom_state_r[0] <= DOMAIN_BINNING;
      cur_slot_r     <= '0;
      hdr_slot_r     <= '0;
      out_slot_r     <= '0;
      cur_strip_r    <= '0;
      cur_live_r     <= 1'b1;
    end else begin
      if (token_close) begin
        dom_state_r[cur_slot_r] <= DOMAIN_ENDED;
        cur_slot_r              <= next_slot;
        cur_strip_r             <= cur_strip_r + 1'b1;
        if (next_starts) dom_state_r[next_slot] <= DOMAIN_BINNING;
        else cur_live_r <= 1'b0;
      end

      // Open the next segment at once. It takes hits only once the release of
      // the ended one makes room.
      if (segment_end) begin
        dom_state_r[cur_slot_r] <= DOMAIN_ENDED;
        dom_state_r[next_slot]  <= DOMAIN_BINNING;
        cur_slot_r              <= next_slot;
      end

      // Start headers once the domain's tails are back in the table, beside its
      // chunk and record writes
      if (dom_state_r[hdr_slot_r] == DOMAIN_ENDED && !cache_tails[hdr_slot_r])
        dom_state_r[hdr_slot_r] <= DOMAIN_HEADERS;
      if (hdr_done) begin
        dom_state_r[hdr_slot_r] <= DOMAIN_DRAIN;
        hdr_slot_r              <= hdr_slot_r + 1'b1;
      end

      // Close a domain's write count once its last write has been launched, and
      // complete the domain once every write has been acknowledged. Headers are no
      // longer the last writes, so an idle count alone does not end the domain.
      for (int d = 0; d < DOMAIN_SLOTS; d++) begin
        if (dom_state_r[d] == DOMAIN_DRAIN && !cache_busy[d] && !rec_pending[d]) dom_state_r[d] <= DOMAIN_WAIT;
        if (dom_state_r[d] == DOMAIN_WAIT && domain_idle[d]) dom_state_r[d] <= DOMAIN_DONE;
      end

      if (done_push) begin
        dom_state_r[out_slot_r] <= DOMAIN_IDLE;
        out_slot_r              <= out_slot_r + 1'b1;
      end
      if (domain_fire && o_domain.final_segment) pass_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      dom_index_r[0] <= '0;
      dom_gen_r[0] <= gen_t'(1);
      dom_first_r[0] <= '0;
      dom_tiles_r[0] <= i_bin_pass.desc.strip_mode ?
          tile_count_t'(i_bin_pass.desc.strip_rows * i_bin_pass.derived.tiles_x) : i_bin_pass.derived.tiles;
      if (i_bin_pass.desc.strip_mode &&
          tile_count_t'(i_bin_pass.desc.strip_rows * i_bin_pass.derived.tiles_x) > i_bin_pass.derived.tiles)
        dom_tiles_r[0] <= i_bin_pass.derived.tiles;
      dom_area_r[0]  <= i_bin_pass.desc.header_base;
      dom_start_r[0] <= '0;
      dom_final_r[0] <= 1'b0;
      dom_segment_r[0] <= 1'b0;
    end else if (token_close) begin
      dom_end_r[cur_slot_r]   <= bump;
      dom_final_r[cur_slot_r] <= !next_starts;
      if (next_starts) begin
        dom_index_r[next_slot]   <= cur_strip_r + 1'b1;
        dom_gen_r[next_slot]     <= next_gen;
        dom_first_r[next_slot]   <= next_first;
        dom_tiles_r[next_slot]   <= (next_left < strip_tiles_r) ? next_left : strip_tiles_r;
        dom_area_r[next_slot]    <= dom_area_r[cur_slot_r] + addr_t'(stride_r);
        dom_start_r[next_slot]   <= bump;
        dom_final_r[next_slot]   <= 1'b0;
        dom_segment_r[next_slot] <= 1'b0;
      end
    end else if (segment_end) begin
      // Give the next segment the whole frame again and a new generation
      dom_end_r[cur_slot_r]     <= bump;
      dom_final_r[cur_slot_r]   <= 1'b0;
      dom_segment_r[cur_slot_r] <= 1'b1;
      dom_index_r[next_slot]    <= dom_index_r[cur_slot_r];
      dom_gen_r[next_slot]      <= next_gen;
      dom_first_r[next_slot]    <= dom_first_r[cur_slot_r];
      dom_tiles_r[next_slot]    <= dom_tiles_r[cur_slot_r];
      dom_area_r[next_slot]     <= dom_area_r[cur_slot_r];
      dom_start_r[next_slot]    <= bump;
      dom_final_r[next_slot]    <= 1'b0;
      dom_segment_r[next_slot]  <= 1'b0;
    end
  end

  always_comb begin
    done_domain               = '0;
    done_domain.copy          = copy_r;
    done_domain.index         = (TILE_COORD_WIDTH + 1)'(dom_index_r[out_slot_r]);
    done_domain.strip         = strip_mode_r;
    done_domain.final_segment = dom_final_r[out_slot_r];
    done_domain.segment       = dom_segment_r[out_slot_r];
    done_domain.pool_start    = 32'(dom_start_r[out_slot_r]);
    done_domain.pool_end      = 32'(dom_end_r[out_slot_r]);
    done_domain.large_x0      = large_box_r[out_slot_r][0];
    done_domain.large_y0      = large_box_r[out_slot_r][1];
    done_domain.large_x1      = large_box_r[out_slot_r][2];
    done_domain.large_y1      = large_box_r[out_slot_r][3];
  end

  // Queue completed domains for the scheduler and free their slots at once, so
  // that binning runs several strips ahead of a slow renderer
  bkn_fifo #(
      .WIDTH($bits(domain_t)),
      .DEPTH(DOMAIN_QUEUE)
  ) u_domain_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(done_push),
      .o_push_ready(done_ready),
      .i_push_data (done_domain),
      .o_pop_valid (o_domain_valid),
      .i_pop_ready (i_domain_ready),
      .o_pop_data  (o_domain),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_bin_done = domain_fire && o_domain.final_segment;
  assign o_strip_binning = pass_active_r && strip_mode_r;

  // Report idle slots and strip opens from the same slot state, so that the
  // pulse and the count change at the same edge. A segment opens no strip.
  logic strip_opened_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strip_opened_r <= 1'b0;
    else strip_opened_r <= (start && i_bin_pass.desc.strip_mode) || (token_close && next_starts);
  end

  always_comb begin
    o_slots_idle = '0;
    for (int d = 0; d < DOMAIN_SLOTS; d++) o_slots_idle = o_slots_idle + slot_count_t'(dom_state_r[d] == DOMAIN_IDLE);
  end
  assign o_strip_opened = strip_opened_r;

  // -------------------------------------------------------------------------
  // Connect the blocks

  logic [HIT_LANES-1:0] tail_read_valid, tail_write_valid;
  tile_index_t [HIT_LANES-1:0] tail_read_tile, tail_write_tile;
  tail_t [HIT_LANES-1:0] tail_read_data, tail_write_data;
  logic walk_valid, walk_busy;
  tile_index_t [TAIL_BANKS-1:0] walk_tile, clear_tile;
  tail_t [TAIL_BANKS-1:0] walk_data;
  logic [TAIL_BANKS-1:0] clear_valid;

  logic [HIT_LANES-1:0] image_write_valid;
  line_t [HIT_LANES-1:0] image_write_line;
  fill_t [HIT_LANES-1:0] image_write_slot;
  list_entry_t [HIT_LANES-1:0] image_write_entry;
  logic [1:0] image_read_valid;
  line_t [1:0] image_read_line;
  logic [1:0][1:0] image_read_beat;
  logic [1:0][BEAT_ENTRIES-1:0][31:0] image_read_data;

  logic alloc_commit;
  logic [HIT_LANES-1:0] alloc_need, alloc_class;
  chunk_t [HIT_LANES-1:0] alloc_chunk;
  unit_t record_unit;

  logic record_assign, record_need_unit, record_ready;
  record_t record;
  prim_id_t record_prim_id;
  dslot_t record_domain;
  list_entry_t record_entry;
  logic [1:0] rec_job_valid, rec_job_buffer, rec_take;
  unit_t  [1:0] rec_job_unit;
  dslot_t [1:0] rec_job_domain;
  logic [1:0] rec_read_valid, rec_read_buffer, rec_read_last;
  logic [1:0][2:0] rec_read_beat;
  axi_data_t [1:0] rec_read_data;

  logic [1:0] chunk_valid, chunk_take;
  chunk_job_t [1:0] chunk;
  lw_tag_t [1:0] chunk_tag;
  logic [1:0] active_valid, orphan, line_free_valid;
  way_t [1:0] active_way;
  line_t [1:0] line_free;
  lw_tag_t [HIT_LANES-1:0] lookup_tag;
  chunk_t [HIT_LANES-1:0] lookup_chunk;
  logic [HIT_LANES-1:0] lookup_busy;

  header_job_t hdr;
  logic hdr_valid;

  bkn_list_writer_tail #(
      .TILES(TILES)
  ) u_tail (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_ready      (tail_ready),
      .o_cleared    (tail_cleared),
      .i_read_valid (tail_read_valid),
      .i_read_tile  (tail_read_tile),
      .o_read_data  (tail_read_data),
      .i_write_valid(tail_write_valid),
      .i_write_tile (tail_write_tile),
      .i_write_data (tail_write_data),
      .i_walk_valid (walk_valid),
      .i_walk_tile  (walk_tile),
      .o_walk_data  (walk_data),
      .i_clear_valid(clear_valid),
      .i_clear_tile (clear_tile)
  );

  bkn_list_writer_cache #(
      .WAYS          (WAYS),
      .LINES         (LINES),
      .RETIRE_ENTRIES(RETIRE_ENTRIES),
      .DIRTY_CAP     (DIRTY_CAP),
      .FRAME_RESERVE (FRAME_RESERVE)
  ) u_cache (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_strip_mode       (strip_mode_r),
      .i_domain_gen       (dom_gen_r),
      .i_domain_ended     (dom_flush),
      .i_domain_clear     (domain_clear),
      .i_slice_valid      (slice_valid),
      .o_slice_ready      (slice_ready),
      .i_slice            (slice),
      .o_tail_read_valid  (tail_read_valid),
      .o_tail_read_tile   (tail_read_tile),
      .i_tail_read_data   (tail_read_data),
      .o_tail_write_valid (tail_write_valid),
      .o_tail_write_tile  (tail_write_tile),
      .o_tail_write_data  (tail_write_data),
      .i_tail_ready       (tail_ready && !walk_busy),
      .i_tail_cleared     (tail_cleared),
      .o_image_write_valid(image_write_valid),
      .o_image_write_line (image_write_line),
      .o_image_write_slot (image_write_slot),
      .o_image_write_entry(image_write_entry),
      .i_pool_ok          (pool_ok),
      .o_alloc_commit     (alloc_commit),
      .o_alloc_need       (alloc_need),
      .o_alloc_class      (alloc_class),
      .i_alloc_chunk      (alloc_chunk),
      .o_record_assign    (record_assign),
      .o_record           (record),
      .o_record_prim_id   (record_prim_id),
      .o_record_domain    (record_domain),
      .i_record_ready     (record_ready),
      .i_record_entry     (record_entry),
      .o_token_valid      (token_valid),
      .o_token_kind       (token_kind),
      .o_token_domain     (token_domain),
      .i_token_step       (token_step || segment_end),
      .i_token_consume    (token_consume),
      .i_token_close      (token_close || segment_end),
      .i_token_domain     (cur_slot_r),
      .o_chunk_valid      (chunk_valid),
      .o_chunk            (chunk),
      .i_chunk_take       (chunk_take),
      .i_chunk_tag        (chunk_tag),
      .i_active_valid     (active_valid),
      .i_active_way       (active_way),
      .o_orphan           (orphan),
      .i_line_free_valid  (line_free_valid),
      .i_line_free        (line_free),
      .i_ack_valid        (i_bin_wr_ack_valid),
      .i_ack_tag          (i_bin_wr_ack_tag),
      .o_lookup_tag       (lookup_tag),
      .o_lookup_chunk     (lookup_chunk),
      .i_lookup_busy      (lookup_busy),
      .o_domain_busy      (cache_busy),
      .o_domain_tails     (cache_tails),
      .o_large_tail       (large_tail),
      .o_perf_hits        (o_perf_hits)
  );

  bkn_list_writer_alloc u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_units        (unit_t'(i_bin_pass.desc.pool_bytes >> POOL_UNIT_SHIFT)),
      .i_commit       (alloc_commit),
      .i_record_need  (record_assign && record_need_unit),
      .i_chunk_need   (alloc_need),
      .i_chunk_class  (alloc_class),
      .o_record_unit  (record_unit),
      .o_chunk        (alloc_chunk),
      .i_domain_end   (token_close || segment_end),
      .o_bump         (bump),
      .i_release_valid(i_release_valid && pass_active_r && i_release.copy == copy_r),
      .i_release_end  (unit_t'(i_release.pool_end)),
      .i_reserve      (reserve_r),
      .i_need         (slice_need),
      .o_room         (pool_room),
      .o_ok           (pool_ok),
      .o_waiting      (pool_waiting)
  );

  bkn_list_writer_records u_records (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_assign        (record_assign),
      .i_record        (record),
      .i_prim_id       (record_prim_id),
      .i_domain        (record_domain),
      .i_unit          (record_unit),
      .o_need_unit     (record_need_unit),
      .o_ready         (record_ready),
      .o_entry         (record_entry),
      .i_close         (token_close || segment_end),
      .o_job_valid     (rec_job_valid),
      .o_job_buffer    (rec_job_buffer),
      .o_job_unit      (rec_job_unit),
      .o_job_domain    (rec_job_domain),
      .i_job_take      (rec_take),
      .i_read_valid    (rec_read_valid),
      .i_read_buffer   (rec_read_buffer),
      .i_read_beat     (rec_read_beat),
      .i_read_last     (rec_read_last),
      .o_read_data     (rec_read_data),
      .o_domain_pending(rec_pending)
  );

  bkn_list_writer_image #(
      .LINES(LINES)
  ) u_image (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_valid(image_write_valid),
      .i_write_line (image_write_line),
      .i_write_slot (image_write_slot),
      .i_write_entry(image_write_entry),
      .i_read_valid (image_read_valid),
      .i_read_line  (image_read_line),
      .i_read_beat  (image_read_beat),
      .o_read_data  (image_read_data)
  );

  always_comb begin
    hdr            = '0;
    hdr.domain     = hdr_slot_r;
    hdr.area       = dom_area_r[hdr_slot_r];
    hdr.first      = dom_first_r[hdr_slot_r];
    hdr.tiles      = dom_tiles_r[hdr_slot_r];
    hdr.gen        = dom_gen_r[hdr_slot_r];
    hdr.large_tail = large_tail[hdr_slot_r];
  end
  assign hdr_valid = dom_state_r[hdr_slot_r] == DOMAIN_HEADERS;

  bkn_list_writer_launch #(
      .WRITE_TAGS(WRITE_TAGS)
  ) u_launch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pool_base       (pool_base_r),
      .i_strip_mode      (strip_mode_r),
      .i_domain_ended    (dom_flush),
      .i_domain_launching(dom_launching),
      .i_hdr_valid       (hdr_valid),
      .i_hdr             (hdr),
      .o_hdr_done        (hdr_done),
      .i_rec_valid       (rec_job_valid),
      .i_rec_buffer      (rec_job_buffer),
      .i_rec_unit        (rec_job_unit),
      .i_rec_domain      (rec_job_domain),
      .o_rec_take        (rec_take),
      .o_rec_read_valid  (rec_read_valid),
      .o_rec_read_buffer (rec_read_buffer),
      .o_rec_read_beat   (rec_read_beat),
      .o_rec_read_last   (rec_read_last),
      .i_rec_read_data   (rec_read_data),
      .i_chunk_valid     (chunk_valid),
      .i_chunk           (chunk),
      .o_chunk_take      (chunk_take),
      .o_chunk_tag       (chunk_tag),
      .o_image_read_valid(image_read_valid),
      .o_image_read_line (image_read_line),
      .o_image_read_beat (image_read_beat),
      .i_image_read_data (image_read_data),
      .o_active_valid    (active_valid),
      .o_active_way      (active_way),
      .i_orphan          (orphan),
      .o_line_free_valid (line_free_valid),
      .o_line_free       (line_free),
      .o_walk_valid      (walk_valid),
      .o_walk_tile       (walk_tile),
      .i_walk_data       (walk_data),
      .o_clear_valid     (clear_valid),
      .o_clear_tile      (clear_tile),
      .o_walk_busy       (walk_busy),
      .i_tail_ready      (tail_ready),
      .i_tail_cleared    (tail_cleared),
      .i_ack_valid       (i_bin_wr_ack_valid),
      .i_ack_tag         (i_bin_wr_ack_tag),
      .i_lookup_tag      (lookup_tag),
      .i_lookup_chunk    (lookup_chunk),
      .o_lookup_busy     (lookup_busy),
      .o_domain_idle     (domain_idle),
      .o_req_valid       (o_bin_wr_req_valid),
      .i_req_ready       (i_bin_wr_req_ready),
      .o_req             (o_bin_wr_req),
      .o_data_valid      (o_bin_wr_data_valid),
      .i_data_ready      (i_bin_wr_data_ready),
      .o_data            (o_bin_wr_data)
  );

  // Reserve the most units that each slice in the update pipeline can take
  reserve_t reserve_add, reserve_sub;

  always_comb begin
    slice_need = reserve_t'(slice.assign_record);
    for (int k = 0; k < HIT_LANES; k++) slice_need = slice_need + reserve_t'(slice.valid[k]);
    reserve_add = (slice_fire && slice_needs_room) ? slice_need : '0;
    reserve_sub = reserve_t'(record_assign);
    for (int k = 0; k < HIT_LANES; k++) reserve_sub = reserve_sub + reserve_t'(image_write_valid[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reserve_r <= '0;
    else reserve_r <= reserve_r + reserve_add - reserve_sub;
  end

  // End the segment when the pipeline has drained, the next slice finds no
  // room and no earlier domain will give units back. A strip end token still
  // on its way to the update stage holds no units, so the slicer's slot must
  // match the update stage's. An empty strip holds no units but can still
  // hold the next slot, so that slot is checked as well.
  assign segment_end = slice_offered && slice_needs_room && cur_live_r && s0_slot_r == cur_slot_r &&
      dom_state_r[cur_slot_r] == DOMAIN_BINNING && dom_state_r[next_slot] == DOMAIN_IDLE &&
      reserve_r == '0 && !pool_room && !pool_waiting;

  // Pulse at each segment that pool exhaustion ends
  logic exhausted_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) exhausted_r <= 1'b0;
    else exhausted_r <= segment_end;
  end
  assign o_pool_exhausted = exhausted_r;

`ifdef BKN_ASSERT
  // Input handshake
  a_hits_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bin_hits_valid && !o_bin_hits_ready |=> i_bin_hits_valid && $stable(
      i_bin_hits
  ));

  // Hits arrive only within a live domain, for tiles of the pass
  a_hits_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slice_valid && head.kind == BIN_TRIANGLE |-> s0_live_r);
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_tile_range
    a_tile_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_valid && slice.valid[k] && !slice.list[k].is_large |-> tile_count_t'(slice.list[k].tile) < tiles_r);
  end

  // The slicer's domain count follows the update stage's
  a_slot_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_valid && token_kind == BIN_END_STRIP && strip_mode_r |-> cur_slot_r == token_domain);

  // Domains leave in order and every started pass ends with a final domain
  a_domain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_domain_valid && !i_domain_ready |=> o_domain_valid && $stable(
      o_domain
  ));

  // Headers run for one ended domain at a time, after its tails are back
  a_header_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid |-> dom_ended[hdr_slot_r] && !cache_tails[hdr_slot_r]);

  // A domain completes only after its headers and every other write have been launched
  for (genvar d = 0; d < DOMAIN_SLOTS; d++) begin : g_complete
    a_complete_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dom_state_r[d] == DOMAIN_WAIT |-> !cache_busy[d] && !rec_pending[d]);
  end

  // A segment ends only with the pipeline empty and its next slot free
  a_segment_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    segment_end |-> !alloc_commit && !token_close && dom_state_r[next_slot] == DOMAIN_IDLE);

  // Reserved units cover every slice in the pipeline
  a_reserve_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_sub <= reserve_r);

  // A strip open takes exactly one idle slot
  a_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_strip_opened && $past(i_rst_n) && !$past(done_push) |-> o_slots_idle + 1'b1 == $past(o_slots_idle));

  a_idle_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pass_active_r |-> o_slots_idle == slot_count_t'(DOMAIN_SLOTS));

  // Nothing moves between passes
  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pass_active_r |-> !o_domain_valid && !slice_valid && !token_valid);
`endif

endmodule
