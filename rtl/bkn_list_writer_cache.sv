// List writer tail cache and update pipeline

module bkn_list_writer_cache
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned WAYS = 64,
    parameter int unsigned LINES = 80,
    parameter int unsigned RETIRE_ENTRIES = 8,
    parameter int unsigned DIRTY_CAP = 10,
    parameter int unsigned FRAME_RESERVE = 8,
    parameter int unsigned IDLE_EPOCH = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Pass and domains
    input  logic                           i_strip_mode,
    input  gen_t        [DOMAIN_SLOTS-1:0] i_domain_gen,
    input  logic        [DOMAIN_SLOTS-1:0] i_domain_ended,
    input  logic        [DOMAIN_SLOTS-1:0] i_domain_clear,
    // Slices of hits and tokens
    input  logic                           i_slice_valid,
    output logic                           o_slice_ready,
    input  slice_t                         i_slice,
    // Tail table
    output logic        [   HIT_LANES-1:0] o_tail_read_valid,
    output tile_index_t [   HIT_LANES-1:0] o_tail_read_tile,
    input  tail_t       [   HIT_LANES-1:0] i_tail_read_data,
    output logic        [   HIT_LANES-1:0] o_tail_write_valid,
    output tile_index_t [   HIT_LANES-1:0] o_tail_write_tile,
    output tail_t       [   HIT_LANES-1:0] o_tail_write_data,
    input  logic                           i_tail_ready,
    input  tile_count_t                    i_tail_cleared,
    // Chunk images
    output logic        [   HIT_LANES-1:0] o_image_write_valid,
    output line_t       [   HIT_LANES-1:0] o_image_write_line,
    output fill_t       [   HIT_LANES-1:0] o_image_write_slot,
    output list_entry_t [   HIT_LANES-1:0] o_image_write_entry,
    // Pool units
    input  logic                           i_pool_ok,
    output logic                           o_alloc_commit,
    output logic        [   HIT_LANES-1:0] o_alloc_need,
    output logic        [   HIT_LANES-1:0] o_alloc_class,
    input  chunk_t      [   HIT_LANES-1:0] i_alloc_chunk,
    // Records
    output logic                           o_record_assign,
    output record_t                        o_record,
    output prim_id_t                       o_record_prim_id,
    output dslot_t                         o_record_domain,
    input  logic                           i_record_ready,
    input  list_entry_t                    i_record_entry,
    // Tokens at the update stage
    output logic                           o_token_valid,
    output bin_kind_e                      o_token_kind,
    output dslot_t                         o_token_domain,
    input  logic                           i_token_step,
    input  logic                           i_token_consume,
    input  logic                           i_token_close,
    input  dslot_t                         i_token_domain,
    // Launcher, one chunk offer and job per manager
    output logic        [             1:0] o_chunk_valid,
    output chunk_job_t  [             1:0] o_chunk,
    input  logic        [             1:0] i_chunk_take,
    input  lw_tag_t     [             1:0] i_chunk_tag,
    input  logic        [             1:0] i_active_valid,
    input  way_t        [             1:0] i_active_way,
    output logic        [             1:0] o_orphan,
    input  logic        [             1:0] i_line_free_valid,
    input  line_t       [             1:0] i_line_free,
    input  logic                           i_ack_valid,
    input  logic        [             7:0] i_ack_tag,
    output lw_tag_t     [   HIT_LANES-1:0] o_lookup_tag,
    output chunk_t      [   HIT_LANES-1:0] o_lookup_chunk,
    input  logic        [   HIT_LANES-1:0] i_lookup_busy,
    // Status
    output logic        [DOMAIN_SLOTS-1:0] o_domain_busy,
    output logic        [DOMAIN_SLOTS-1:0] o_domain_tails,
    output tail_t       [DOMAIN_SLOTS-1:0] o_large_tail,
    output logic        [             2:0] o_perf_hits
);

  // Above the soft cap the cleaner writes lines back early; at the hard cap a
  // hit that could dirty one more line of that manager waits.
  localparam int unsigned HARD_CAP = DIRTY_CAP + 2;
  localparam int unsigned WAY_INDEX_WIDTH = $clog2(WAYS);
  localparam int unsigned FRAME_CAP = WAYS - FRAME_RESERVE;
  localparam int unsigned CNT_WIDTH = WAY_INDEX_WIDTH + 1;
  localparam int unsigned LINE_RETURNS = 5 + HIT_LANES;
  localparam int unsigned BANK_WIDTH = $clog2(TAIL_BANKS);

  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [WAY_INDEX_WIDTH-1:0] way_index_t;
  typedef logic [CNT_WIDTH-1:0] cnt_t;

  // Find the first set way, or the first at or above a start
  function automatic logic [WAY_INDEX_WIDTH:0] first_way(way_vec_t vec);
    for (int i = 0; i < WAYS; i++) if (vec[i]) return {1'b1, WAY_INDEX_WIDTH'(i)};
    return '0;
  endfunction

  function automatic logic [WAY_INDEX_WIDTH:0] rotate_way(way_vec_t vec, way_index_t start);
    way_vec_t upper;
    for (int i = 0; i < WAYS; i++) upper[i] = vec[i] && WAY_INDEX_WIDTH'(i) >= start;
    if (upper != '0) return first_way(upper);
    return first_way(vec);
  endfunction

  function automatic logic [WAY_INDEX_WIDTH:0] last_way(way_vec_t vec);
    for (int i = WAYS - 1; i >= 0; i--) if (vec[i]) return {1'b1, WAY_INDEX_WIDTH'(i)};
    return '0;
  endfunction

  function automatic logic [WAY_INDEX_WIDTH:0] rotate_way_down(way_vec_t vec, way_index_t start);
    way_vec_t lower;
    for (int i = 0; i < WAYS; i++) lower[i] = vec[i] && WAY_INDEX_WIDTH'(i) < start;
    if (lower != '0) return last_way(lower);
    return last_way(vec);
  endfunction

  function automatic logic class_of(list_id_t list);
    return !list.is_large && list.tile[0];
  endfunction

  function automatic cnt_t count_ones(way_vec_t vec);
    cnt_t n;
    n = '0;
    for (int i = 0; i < WAYS; i++) n = n + cnt_t'(vec[i]);
    return n;
  endfunction

  way_index_t [1:0] active_way;
  assign active_way[0] = way_index_t'(i_active_way[0]);
  assign active_way[1] = way_index_t'(i_active_way[1]);

  // Hold each resident list's tail and the line of its chunk image
  way_vec_t
      w_valid_r, w_installing_r, w_closing_r, w_wb_done_r, w_flag_r, w_inflight_r, w_line_given_r;
  list_id_t [WAYS-1:0] w_list_r;
  dslot_t [WAYS-1:0] w_domain_r;
  chunk_t [WAYS-1:0] w_head_r;
  count_t [WAYS-1:0] w_count_r;
  chunk_t [WAYS-1:0] w_chunk_r;
  fill_t [WAYS-1:0] w_fill_r;
  fill_t [WAYS-1:0] w_written_r;
  line_t [WAYS-1:0] w_line_r;
  way_vec_t w_tag_valid_r;
  lw_tag_t [WAYS-1:0] w_tag_r;

  way_vec_t w_dirty, w_class, ack_clear;
  lw_tag_t ack_tag;

  assign ack_tag = lw_tag_t'(i_ack_tag);

  always_comb begin
    for (int i = 0; i < WAYS; i++) begin
      w_dirty[i]   = w_valid_r[i] && !w_installing_r[i] && w_fill_r[i] > w_written_r[i];
      w_class[i]   = class_of(w_list_r[i]);
      ack_clear[i] = i_ack_valid && w_inflight_r[i] && w_tag_valid_r[i] && w_tag_r[i] == ack_tag;
    end
  end

  // Keep each domain's large list while its way is not resident
  tail_t [DOMAIN_SLOTS-1:0] large_r;
  assign o_large_tail = large_r;

  function automatic tail_t tail_of(int i, gen_t gen);
    tail_t tail;
    tail.gen       = gen;
    tail.head      = w_head_r[i];
    tail.count     = w_count_r[i];
    tail.chunk     = w_chunk_r[i];
    tail.fill      = w_fill_r[i];
    tail.tag_valid = w_tag_valid_r[i];
    tail.tag       = w_tag_r[i];
    return tail;
  endfunction

  // Stage registers
  logic s1_valid_r, s2_valid_r, u_valid_r;
  slice_t s1_slice_r, s2_slice_r, u_slice_r;
  way_index_t [HIT_LANES-1:0] s2_way_r, u_way_r;
  logic [HIT_LANES-1:0] s2_fresh_r, u_fresh_r;
  logic [HIT_LANES-1:0] s2_ram_r;
  tail_t [HIT_LANES-1:0] s2_tail_r, u_tail_r, tail_now;

  logic u_token, u_stall, u_commit, u_go, s2_go, s2_accept, s1_go;

  // -------------------------------------------------------------------------
  // Look up each list's way and install the missing lists, both at once when
  // their tail reads and evictions fall in different table banks

  logic [HIT_LANES-1:0] hit, miss;
  way_index_t [HIT_LANES-1:0] hit_way;
  logic any_miss, both_miss, miss_lane, miss_large;
  way_vec_t ref_vec, u_ref_vec, u_write_vec, free_vec, evict_vec;
  logic [WAY_INDEX_WIDTH:0] victim_pick, second_pick;
  logic victim_found, victim_evicts, victim_write;
  logic second_found, second_evicts, second_write, dual;
  way_index_t victim, second;
  way_index_t evict_ptr_r;
  logic need_read, need_write, s1_tail_ok;
  logic [HIT_LANES-1:0] lanes_go, install;
  way_index_t [HIT_LANES-1:0] install_way;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      hit[k]     = 1'b0;
      hit_way[k] = '0;
      for (int i = 0; i < WAYS; i++) begin
        if (w_valid_r[i] && !w_closing_r[i] && w_list_r[i] == s1_slice_r.list[k]) begin
          hit[k]     = 1'b1;
          hit_way[k] = WAY_INDEX_WIDTH'(i);
        end
      end
      miss[k] = s1_valid_r && s1_slice_r.valid[k] && !hit[k];
    end
    any_miss  = |miss;
    both_miss = &miss;
    miss_lane = !miss[0];
    miss_large = s1_slice_r.list[miss_lane].is_large;
  end

  // Mark ways in use further down or by the launcher
  always_comb begin
    u_ref_vec = '0;
    ref_vec   = '0;
    for (int k = 0; k < HIT_LANES; k++) begin
      if (u_valid_r && u_slice_r.valid[k]) u_ref_vec[u_way_r[k]] = 1'b1;
      if (s2_valid_r && s2_slice_r.valid[k]) ref_vec[s2_way_r[k]] = 1'b1;
      if (s1_valid_r && s1_slice_r.valid[k] && hit[k]) ref_vec[hit_way[k]] = 1'b1;
    end
    for (int m = 0; m < 2; m++) if (i_active_valid[m]) ref_vec[active_way[m]] = 1'b1;
    ref_vec   = ref_vec | u_ref_vec;
    free_vec  = ~w_valid_r;
    evict_vec = w_valid_r & ~w_installing_r & ~w_closing_r & ~w_dirty & ~w_flag_r & ~ref_vec;
  end

  // Pick a free way first, else a clean one in rotation. The second victim is
  // searched from the other end, so that the two picks need no chain.
  always_comb begin
    logic [WAY_INDEX_WIDTH:0] free_last;
    free_last     = last_way(free_vec);
    victim_pick   = (free_vec != '0) ? first_way(free_vec) : rotate_way(evict_vec, evict_ptr_r);
    victim_found  = victim_pick[WAY_INDEX_WIDTH];
    victim        = victim_pick[WAY_INDEX_WIDTH-1:0];
    victim_evicts = w_valid_r[victim];
    victim_write  = victim_evicts && !w_list_r[victim].is_large;
    second_pick   = (free_last[WAY_INDEX_WIDTH] && free_last != victim_pick) ?
        free_last : rotate_way_down(evict_vec, evict_ptr_r);
    second        = second_pick[WAY_INDEX_WIDTH-1:0];
    second_found  = second_pick[WAY_INDEX_WIDTH] && second != victim;
    second_evicts = w_valid_r[second];
    second_write  = second_evicts && !w_list_r[second].is_large;
  end

  always_comb begin
    dual = both_miss && victim_found && second_found &&
        s1_slice_r.list[0].tile[BANK_WIDTH-1:0] != s1_slice_r.list[1].tile[BANK_WIDTH-1:0] &&
        !(victim_write && second_write &&
          w_list_r[victim].tile[BANK_WIDTH-1:0] == w_list_r[second].tile[BANK_WIDTH-1:0]);
    install[0]     = miss[0];
    install[1]     = miss[1] && (!miss[0] || dual);
    install_way[0] = victim;
    install_way[1] = miss[0] ? second : victim;
    need_read      = any_miss && !miss_large;
    need_write     = any_miss && victim_write;
    s1_tail_ok     = !(need_read || need_write) || i_tail_ready;
  end

  // Hold a slice whose tiles the table's clear has not reached. The flag is taken from
  // a register, so that it adds nothing to the path from the way lookup to the table.
  logic s1_cleared_r;

  function automatic logic slice_cleared(logic [HIT_LANES-1:0] valid, list_id_t [HIT_LANES-1:0] list,
                                         tile_count_t cleared);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < HIT_LANES; k++) begin
      if (valid[k] && !list[k].is_large && tile_count_t'(list[k].tile) >= cleared) ok = 1'b0;
    end
    return ok;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_cleared_r <= 1'b0;
    else if (o_slice_ready) s1_cleared_r <= slice_cleared(i_slice.valid, i_slice.list, i_tail_cleared);
    else s1_cleared_r <= slice_cleared(s1_slice_r.valid, s1_slice_r.list, i_tail_cleared);
  end

  assign u_token = u_valid_r && u_slice_r.kind != BIN_TRIANGLE;
  assign s1_go = s1_valid_r && s1_cleared_r && s2_accept && !u_token &&
      (!any_miss || (victim_found && s1_tail_ok));

  always_comb begin
    lanes_go = s1_slice_r.valid;
    if (both_miss && !dual) lanes_go = 2'b01;
    for (int k = 0; k < HIT_LANES; k++) begin
      o_tail_read_valid[k] = s1_go && install[k] && !s1_slice_r.list[k].is_large;
      o_tail_read_tile[k]  = s1_slice_r.list[k].tile;
    end
  end

  assign o_slice_ready = !s1_valid_r || (s1_go && (!both_miss || dual));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      evict_ptr_r <= '0;
    end else begin
      if (o_slice_ready) s1_valid_r <= i_slice_valid;
      if (s1_go && any_miss && victim_evicts) evict_ptr_r <= victim + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_slice_ready) begin
      s1_slice_r <= i_slice;
    end else if (s1_go && both_miss && !dual) begin
      s1_slice_r.valid[0]      <= 1'b0;
      s1_slice_r.assign_record <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Read the tail of an installed list from the table

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) tail_now[k] = s2_ram_r[k] ? i_tail_read_data[k] : s2_tail_r[k];
  end
  assign s2_go     = s2_valid_r && (!u_valid_r || u_go);
  assign s2_accept = !s2_valid_r || s2_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_ram_r   <= '0;
    end else begin
      if (s2_accept) begin
        s2_valid_r <= s1_go;
        s2_ram_r   <= o_tail_read_valid;
      end else begin
        s2_ram_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_accept && s1_go) begin
      s2_slice_r       <= s1_slice_r;
      s2_slice_r.valid <= lanes_go;
      for (int k = 0; k < HIT_LANES; k++) begin
        s2_way_r[k]   <= install[k] ? install_way[k] : hit_way[k];
        s2_fresh_r[k] <= install[k];
        s2_tail_r[k]  <= large_r[s1_slice_r.domain];
      end
    end else if (s2_valid_r && !s2_go) begin
      s2_tail_r <= tail_now;
    end
  end

  // -------------------------------------------------------------------------
  // Append each hit to its list

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) u_valid_r <= 1'b0;
    else if (!u_valid_r || u_go) u_valid_r <= s2_go;
  end

  always_ff @(posedge i_clk) begin
    if ((!u_valid_r || u_go) && s2_go) begin
      u_slice_r <= s2_slice_r;
      u_way_r   <= s2_way_r;
      u_fresh_r <= s2_fresh_r;
      u_tail_r  <= tail_now;
    end
  end

  // Derive each lane's list before and after the hit
  typedef struct packed {
    chunk_t  head;
    count_t  count;
    chunk_t  chunk;
    fill_t   fill;
    fill_t   written;
    line_t   line;
    logic    inflight;
    logic    tag_valid;
    lw_tag_t tag;
  } lane_state_t;

  lane_state_t [HIT_LANES-1:0] base, next;
  logic [HIT_LANES-1:0] empty, full, need_chunk, retire, retire_dirty, need_line, orphan_free;
  fill_t [HIT_LANES-1:0] entry_slot;
  list_entry_t tri_entry_r, entry;

  // Spare lines for installs and full chunks, and the full chunks themselves
  logic [HIT_LANES-1:0] spare_valid, spare_take;
  line_t [HIT_LANES-1:0] spare_line;
  logic retire_room;
  logic [1:0] retire_valid, retire_urgent, retire_take;
  chunk_job_t [1:0] retire_job;
  logic [DOMAIN_SLOTS-1:0] retire_busy;

  // Count dirty lines per manager, one clock late
  cnt_t [1:0] dirty_count_r, flag_count_r;
  logic hard_cap;

  logic [HIT_LANES-1:0] tail_listed;
  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      tail_listed[k]    = u_tail_r[k].gen != '0 && u_tail_r[k].gen == i_domain_gen[u_slice_r.domain];
      o_lookup_tag[k]   = u_tail_r[k].tag;
      o_lookup_chunk[k] = u_tail_r[k].chunk;
    end
  end
  assign entry = u_slice_r.assign_record ? i_record_entry : tri_entry_r;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      way_index_t w;
      w = u_way_r[k];
      if (u_fresh_r[k]) begin
        base[k] = '0;
        if (tail_listed[k]) begin
          base[k].head      = u_tail_r[k].head;
          base[k].count     = u_tail_r[k].count;
          base[k].chunk     = u_tail_r[k].chunk;
          base[k].fill      = u_tail_r[k].fill;
          base[k].written   = u_tail_r[k].fill;
          base[k].tag_valid = u_tail_r[k].tag_valid;
          base[k].tag       = u_tail_r[k].tag;
          base[k].inflight  = u_tail_r[k].tag_valid && i_lookup_busy[k];
        end
      end else begin
        base[k].head      = w_head_r[w];
        base[k].count     = w_count_r[w];
        base[k].chunk     = w_chunk_r[w];
        base[k].fill      = w_fill_r[w];
        base[k].written   = w_written_r[w];
        base[k].line      = w_line_r[w];
        base[k].tag_valid = w_tag_valid_r[w];
        base[k].tag       = w_tag_r[w];
        base[k].inflight  = w_inflight_r[w] && !ack_clear[w];
      end

      empty[k]        = base[k].count == '0;
      full[k]         = !empty[k] && base[k].fill == POINTER_SLOT;
      need_chunk[k]   = empty[k] || full[k];
      retire[k]       = u_slice_r.valid[k] && full[k];
      retire_dirty[k] = retire[k] && base[k].written != POINTER_SLOT;
      need_line[k]    = u_slice_r.valid[k] && (u_fresh_r[k] || full[k]);
      orphan_free[k]  = retire[k] && !u_fresh_r[k] && !retire_dirty[k];
      entry_slot[k]   = need_chunk[k] ? '0 : base[k].fill;
    end
  end

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      next[k]       = base[k];
      next[k].count = base[k].count + 1'b1;
      next[k].fill  = entry_slot[k] + 1'b1;
      if (need_chunk[k]) begin
        next[k].chunk     = i_alloc_chunk[k];
        next[k].written   = '0;
        next[k].inflight  = 1'b0;
        next[k].tag_valid = 1'b0;
      end
      if (empty[k]) next[k].head = i_alloc_chunk[k];
      if (need_line[k]) next[k].line = spare_line[k];
    end
  end

  // Stall only on resources read from registers
  always_comb begin
    hard_cap = 1'b0;
    for (int k = 0; k < HIT_LANES; k++) begin
      if (i_strip_mode && u_slice_r.valid[k] && dirty_count_r[class_of(
              u_slice_r.list[k]
          )] >= cnt_t'(HARD_CAP))
        hard_cap = 1'b1;
    end
    u_stall = (u_slice_r.valid != '0) &&
        (!i_pool_ok || !retire_room || hard_cap ||
         (u_slice_r.valid[0] && !spare_valid[0]) || (u_slice_r.valid[1] && !spare_valid[1]) ||
         (u_slice_r.assign_record && !i_record_ready));
  end

  assign u_commit         = u_valid_r && !u_token && !u_stall;

  // Mark the ways written this clock, so that a stalled slice blocks nobody
  assign u_write_vec      = u_commit ? u_ref_vec : '0;
  assign u_go             = u_token ? (i_token_step && i_token_consume) : u_commit;

  assign o_token_valid    = u_token;
  assign o_token_kind     = u_slice_r.kind;
  assign o_token_domain   = u_slice_r.domain;
  assign o_alloc_commit   = u_commit;
  assign o_record_assign  = u_commit && u_slice_r.assign_record;
  assign o_record         = u_slice_r.record;
  assign o_record_prim_id = u_slice_r.prim_id;
  assign o_record_domain  = u_slice_r.domain;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      o_alloc_need[k]        = u_slice_r.valid[k] && need_chunk[k];
      o_alloc_class[k]       = class_of(u_slice_r.list[k]);
      o_image_write_valid[k] = u_commit && u_slice_r.valid[k];
      o_image_write_line[k]  = next[k].line;
      o_image_write_slot[k]  = entry_slot[k];
      o_image_write_entry[k] = entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_record_assign) tri_entry_r <= i_record_entry;
  end

  // Count entries of tile lists and large lists
  always_comb begin
    o_perf_hits = '0;
    if (u_commit) begin
      for (int k = 0; k < HIT_LANES; k++) o_perf_hits = o_perf_hits + 3'(u_slice_r.valid[k]);
    end
  end

  // Return old lines of full chunks with nothing left to write at once,
  // unless the launcher is still reading them
  logic [HIT_LANES-1:0] orphan_now;
  always_comb begin
    o_orphan = '0;
    for (int k = 0; k < HIT_LANES; k++) begin
      orphan_now[k] = 1'b0;
      for (int m = 0; m < 2; m++) begin
        if (u_commit && orphan_free[k] && i_active_valid[m] && active_way[m] == u_way_r[k]) begin
          orphan_now[k] = 1'b1;
          o_orphan[m]   = 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Write back dirty lines over the cap

  logic [1:0] over_cap;
  way_vec_t clean_cand, clean_pref;
  logic [WAY_INDEX_WIDTH:0] clean_pick;
  way_index_t clean_ptr_r;
  logic clean_turn_r;
  logic clean_valid;

  always_comb begin
    over_cap[0] = dirty_count_r[0] > flag_count_r[0] + cnt_t'(DIRTY_CAP);
    over_cap[1] = dirty_count_r[1] > flag_count_r[1] + cnt_t'(DIRTY_CAP);
    clean_cand  = w_dirty & ~w_flag_r & ~w_closing_r & ~u_write_vec;
    if (i_strip_mode) begin
      if (over_cap[clean_turn_r]) clean_cand = clean_cand & (clean_turn_r ? w_class : ~w_class);
      else if (over_cap[!clean_turn_r])
        clean_cand = clean_cand & (clean_turn_r ? ~w_class : w_class);
      else clean_cand = '0;
    end else if (dirty_count_r[0] + dirty_count_r[1] <=
                 flag_count_r[0] + flag_count_r[1] + cnt_t'(FRAME_CAP)) begin
      clean_cand = '0;
    end
    clean_pref  = clean_cand & ~w_inflight_r;
    clean_pick  = rotate_way((clean_pref != '0) ? clean_pref : clean_cand, clean_ptr_r);
    clean_valid = clean_pick[WAY_INDEX_WIDTH];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_count_r <= '0;
      flag_count_r  <= '0;
      clean_ptr_r   <= '0;
      clean_turn_r  <= 1'b0;
    end else begin
      dirty_count_r[0] <= count_ones(w_dirty & ~w_class);
      dirty_count_r[1] <= count_ones(w_dirty & w_class);
      flag_count_r[0]  <= count_ones(w_dirty & w_flag_r & ~w_class);
      flag_count_r[1]  <= count_ones(w_dirty & w_flag_r & w_class);
      clean_turn_r     <= !clean_turn_r;
      if (clean_valid) clean_ptr_r <= clean_pick[WAY_INDEX_WIDTH-1:0] + 1'b1;
    end
  end

  // Write back, in strip binning, the dirty lines that no hit has touched for a
  // whole epoch, so that tiles that binning has left are clean at the strip end
  localparam int unsigned EPOCH_WIDTH = $clog2(IDLE_EPOCH);

  way_vec_t w_recent_r, idle_vec;
  logic [EPOCH_WIDTH-1:0] epoch_r;
  logic epoch_end;

  assign epoch_end = i_strip_mode && epoch_r == EPOCH_WIDTH'(IDLE_EPOCH - 1);
  assign idle_vec  = epoch_end ? (w_dirty & ~w_recent_r & ~w_closing_r & ~u_ref_vec) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      w_recent_r <= '0;
    end else begin
      epoch_r <= epoch_r + 1'b1;
      if (epoch_end) w_recent_r <= '0;
      for (int k = 0; k < HIT_LANES; k++) begin
        if (u_commit && u_slice_r.valid[k]) w_recent_r[u_way_r[k]] <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Hand tails of ended domains back and free their ways

  way_vec_t wb_vec, release_vec;
  logic [WAY_INDEX_WIDTH:0] wb_pick, release_pick;
  logic wb_valid, wb_large, wb_table, release_valid;
  way_index_t wb_way, release_way;
  logic s1_write;

  assign s1_write = s1_go && (need_write || (dual && second_write));

  always_comb begin
    wb_vec      = w_valid_r & w_closing_r & ~w_wb_done_r;
    wb_pick     = first_way(wb_vec);
    wb_way      = wb_pick[WAY_INDEX_WIDTH-1:0];
    wb_large    = w_list_r[wb_way].is_large;
    wb_table    = wb_pick[WAY_INDEX_WIDTH] && !wb_large && i_tail_ready && !s1_write;
    wb_valid    = wb_pick[WAY_INDEX_WIDTH] && (wb_large || wb_table);
    release_vec = w_valid_r & w_closing_r & w_wb_done_r & ~w_dirty;
    for (int m = 0; m < 2; m++) if (i_active_valid[m]) release_vec[active_way[m]] = 1'b0;
    release_pick  = first_way(release_vec);
    release_way   = release_pick[WAY_INDEX_WIDTH-1:0];
    release_valid = release_pick[WAY_INDEX_WIDTH];
  end

  // Write the table from evictions, else from a close
  always_comb begin
    o_tail_write_valid[0] = (s1_go && need_write) || wb_table;
    o_tail_write_valid[1] = s1_go && dual && second_write;
    o_tail_write_tile[1]  = w_list_r[second].tile;
    o_tail_write_data[1]  = tail_of(int'(second), i_domain_gen[w_domain_r[second]]);
    if (s1_write) begin
      o_tail_write_tile[0] = w_list_r[victim].tile;
      o_tail_write_data[0] = tail_of(int'(victim), i_domain_gen[w_domain_r[victim]]);
    end else begin
      o_tail_write_tile[0] = w_list_r[wb_way].tile;
      o_tail_write_data[0] = tail_of(int'(wb_way), i_domain_gen[w_domain_r[wb_way]]);
    end
  end

  // -------------------------------------------------------------------------
  // Manage lines and full chunks

  logic [LINE_RETURNS-1:0] line_return;
  line_t [LINE_RETURNS-1:0] line_returned;
  full_chunk_t [HIT_LANES-1:0] retire_push_job;
  logic [HIT_LANES-1:0] retire_push;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) spare_take[k] = u_commit && need_line[k];
  end

  // Return lines of evicted ways, freed ways, orphaned chunks and finished jobs
  always_comb begin
    line_return      = '0;
    line_returned    = '0;
    line_return[0]   = s1_go && any_miss && victim_evicts;
    line_returned[0] = w_line_r[victim];
    line_return[1]   = release_valid && !w_line_given_r[release_way];
    line_returned[1] = w_line_r[release_way];
    for (int m = 0; m < 2; m++) begin
      line_return[2+m]   = i_line_free_valid[m];
      line_returned[2+m] = i_line_free[m];
    end
    for (int k = 0; k < HIT_LANES; k++) begin
      line_return[4+k]   = u_commit && orphan_free[k] && !orphan_now[k];
      line_returned[4+k] = w_line_r[u_way_r[k]];
    end
    line_return[4+HIT_LANES]   = s1_go && dual && second_evicts;
    line_returned[4+HIT_LANES] = w_line_r[second];
  end

  bkn_list_writer_lines #(
      .LINES  (LINES),
      .RETURNS(LINE_RETURNS)
  ) u_lines (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (spare_take),
      .o_spare_valid (spare_valid),
      .o_spare       (spare_line),
      .i_return_valid(line_return),
      .i_return      (line_returned)
  );

  // Keep full chunks until their last write, with the old line if entries remain
  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      retire_push[k]                = u_commit && retire[k];
      retire_push_job[k].chunk      = base[k].chunk;
      retire_push_job[k].first      = base[k].written;
      retire_push_job[k].next       = i_alloc_chunk[k];
      retire_push_job[k].line_valid = retire_dirty[k];
      retire_push_job[k].line       = base[k].line;
      retire_push_job[k].domain     = u_slice_r.domain;
      retire_push_job[k].manager    = class_of(u_slice_r.list[k]);
      retire_push_job[k].inflight   = base[k].inflight;
      retire_push_job[k].tag        = base[k].tag;
    end
  end

  bkn_list_writer_retire #(
      .ENTRIES(RETIRE_ENTRIES)
  ) u_retire (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (retire_push),
      .i_push_job     (retire_push_job),
      .o_room         (retire_room),
      .i_ack_valid    (i_ack_valid),
      .i_ack_tag      (ack_tag),
      .i_domain_urgent(i_domain_ended),
      .o_valid        (retire_valid),
      .o_urgent       (retire_urgent),
      .o_job          (retire_job),
      .i_take         (retire_take),
      .o_domain_busy  (retire_busy)
  );

  // -------------------------------------------------------------------------
  // Offer chunk writes to the launcher

  way_vec_t way_cand, way_taken;
  way_vec_t [1:0] way_class_cand, way_close_cand;
  logic [1:0][WAY_INDEX_WIDTH:0] way_pick;
  logic [1:0] pick_retire, cand_valid_r, cand_close_r, cand_ok;
  way_index_t [1:0] cand_way_r;

  // Rank full chunks of ended strips, closing ways, other full chunks, flagged ways.
  // Each manager's way is picked one clock ahead and offered while it still qualifies,
  // so that the launcher's selection starts from registers. Only a way appended in this
  // clock is held back, because a slice stalled at the cap can hold the very lines
  // whose write-back would release it.
  always_comb begin
    way_taken = '0;
    for (int m = 0; m < 2; m++) if (i_chunk_take[m] && !pick_retire[m]) way_taken[cand_way_r[m]] = 1'b1;
    way_cand = (w_flag_r | w_closing_r) & w_dirty & ~w_inflight_r & ~u_write_vec & ~way_taken;
    for (int m = 0; m < 2; m++) begin
      way_class_cand[m] = way_cand & (m == 1 ? w_class : ~w_class);
      way_close_cand[m] = way_class_cand[m] & w_closing_r;
      way_pick[m]       = first_way((way_close_cand[m] != '0) ? way_close_cand[m] : way_class_cand[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
      cand_close_r <= '0;
      cand_way_r     <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        cand_valid_r[m] <= way_pick[m][WAY_INDEX_WIDTH];
        cand_close_r[m] <= way_close_cand[m] != '0;
        cand_way_r[m]     <= way_pick[m][WAY_INDEX_WIDTH-1:0];
      end
    end
  end

  // Hold back the ways of a slice that may commit in this clock. The test leaves out the
  // retire queue, the spare lines and the record block, whose stalls end without a
  // write-back, because the full commit is too late for the launcher's tag writes. A
  // slice stalled at the cap or on the pool can wait for these very write-backs.
  way_vec_t offer_hold;
  assign offer_hold = (u_valid_r && !u_token && !hard_cap && i_pool_ok) ? u_ref_vec : '0;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      cand_ok[m] = cand_valid_r[m] && (w_flag_r[cand_way_r[m]] || w_closing_r[cand_way_r[m]]) &&
          w_valid_r[cand_way_r[m]] && !w_installing_r[cand_way_r[m]] &&
          w_fill_r[cand_way_r[m]] > w_written_r[cand_way_r[m]] && !w_inflight_r[cand_way_r[m]] &&
          !offer_hold[cand_way_r[m]];
      pick_retire[m] = retire_urgent[m] || (retire_valid[m] && !(cand_ok[m] && cand_close_r[m]));
      retire_take[m] = i_chunk_take[m] && pick_retire[m];
      o_chunk_valid[m] = pick_retire[m] || cand_ok[m];
      o_chunk[m] = retire_job[m];
      if (!pick_retire[m]) begin
        o_chunk[m]              = '0;
        o_chunk[m].chunk        = w_chunk_r[cand_way_r[m]];
        o_chunk[m].first        = w_written_r[cand_way_r[m]];
        o_chunk[m].last         = w_fill_r[cand_way_r[m]];
        o_chunk[m].line_valid   = 1'b1;
        o_chunk[m].line         = w_line_r[cand_way_r[m]];
        o_chunk[m].release_line = w_closing_r[cand_way_r[m]];
        o_chunk[m].from_way     = 1'b1;
        o_chunk[m].way          = way_t'(cand_way_r[m]);
        o_chunk[m].domain       = w_domain_r[cand_way_r[m]];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Update way state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r      <= '0;
      w_installing_r <= '0;
      w_closing_r    <= '0;
      w_wb_done_r    <= '0;
      w_flag_r       <= '0;
      w_inflight_r   <= '0;
      w_line_given_r <= '0;
      w_tag_valid_r  <= '0;
    end else begin
      w_inflight_r <= w_inflight_r & ~ack_clear;
      w_flag_r     <= w_flag_r | idle_vec;

      // Install missing lists
      for (int k = 0; k < HIT_LANES; k++) begin
        if (s1_go && install[k]) begin
          w_valid_r[install_way[k]]      <= 1'b1;
          w_installing_r[install_way[k]] <= 1'b1;
          w_closing_r[install_way[k]]    <= 1'b0;
          w_wb_done_r[install_way[k]]    <= 1'b0;
          w_flag_r[install_way[k]]       <= 1'b0;
          w_inflight_r[install_way[k]]   <= 1'b0;
          w_line_given_r[install_way[k]] <= 1'b0;
        end
      end

      // Append hits
      for (int k = 0; k < HIT_LANES; k++) begin
        if (u_commit && u_slice_r.valid[k]) begin
          w_installing_r[u_way_r[k]] <= 1'b0;
          w_inflight_r[u_way_r[k]]   <= next[k].inflight;
          w_tag_valid_r[u_way_r[k]]  <= next[k].tag_valid;
          if (retire[k]) w_flag_r[u_way_r[k]] <= 1'b0;
        end
      end

      // Close the ways of an ended domain
      if (i_token_step && i_token_close) begin
        for (int i = 0; i < WAYS; i++) begin
          if (w_valid_r[i] && w_domain_r[i] == i_token_domain) w_closing_r[i] <= 1'b1;
        end
      end

      if (clean_valid) w_flag_r[clean_pick[WAY_INDEX_WIDTH-1:0]] <= 1'b1;
      if (wb_valid) w_wb_done_r[wb_way] <= 1'b1;
      if (release_valid) begin
        w_valid_r[release_way]   <= 1'b0;
        w_closing_r[release_way] <= 1'b0;
      end

      // A launched write leaves the way clean until its next hit
      for (int m = 0; m < 2; m++) begin
        if (i_chunk_take[m] && !pick_retire[m]) begin
          w_flag_r[cand_way_r[m]]      <= 1'b0;
          w_inflight_r[cand_way_r[m]]  <= 1'b1;
          w_tag_valid_r[cand_way_r[m]] <= 1'b1;
          if (w_closing_r[cand_way_r[m]]) w_line_given_r[cand_way_r[m]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HIT_LANES; k++) begin
      if (s1_go && install[k]) begin
        w_list_r[install_way[k]]   <= s1_slice_r.list[k];
        w_domain_r[install_way[k]] <= s1_slice_r.domain;
      end
    end
    for (int k = 0; k < HIT_LANES; k++) begin
      if (u_commit && u_slice_r.valid[k]) begin
        w_head_r[u_way_r[k]]    <= next[k].head;
        w_count_r[u_way_r[k]]   <= next[k].count;
        w_chunk_r[u_way_r[k]]   <= next[k].chunk;
        w_fill_r[u_way_r[k]]    <= next[k].fill;
        w_written_r[u_way_r[k]] <= next[k].written;
        w_line_r[u_way_r[k]]    <= next[k].line;
        w_tag_r[u_way_r[k]]     <= next[k].tag;
      end
    end
    for (int m = 0; m < 2; m++) begin
      if (i_chunk_take[m] && !pick_retire[m]) begin
        w_written_r[cand_way_r[m]] <= w_fill_r[cand_way_r[m]];
        w_tag_r[cand_way_r[m]]     <= i_chunk_tag[m];
      end
    end
  end

  // Save large lists per domain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      large_r <= '0;
    end else begin
      for (int d = 0; d < DOMAIN_SLOTS; d++) if (i_domain_clear[d]) large_r[d] <= '0;
      if (s1_go && any_miss && victim_evicts && w_list_r[victim].is_large)
        large_r[w_domain_r[victim]] <= tail_of(int'(victim), i_domain_gen[w_domain_r[victim]]);
      if (s1_go && dual && second_evicts && w_list_r[second].is_large)
        large_r[w_domain_r[second]] <= tail_of(int'(second), i_domain_gen[w_domain_r[second]]);
      if (wb_valid && wb_large)
        large_r[w_domain_r[wb_way]] <= tail_of(int'(wb_way), i_domain_gen[w_domain_r[wb_way]]);
    end
  end

  // Report domains whose ways still hold tails that the header walk needs
  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) begin
      o_domain_tails[d] = 1'b0;
      for (int i = 0; i < WAYS; i++) begin
        if (w_valid_r[i] && !w_wb_done_r[i] && w_domain_r[i] == dslot_t'(d)) o_domain_tails[d] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) begin
      o_domain_busy[d] = 1'b0;
      for (int i = 0; i < WAYS; i++) begin
        if (w_valid_r[i] && w_domain_r[i] == dslot_t'(d)) o_domain_busy[d] = 1'b1;
      end
      if (retire_busy[d]) o_domain_busy[d] = 1'b1;
    end
  end

`ifdef BKN_ASSERT
  // Tags stay below the launcher's count
  a_ack_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_valid |-> i_ack_tag[7:LW_TAG_WIDTH] == '0);

  // Two lanes of a slice never name one list
  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_slice_r.valid == 2'b11 |-> s1_slice_r.list[0] != s1_slice_r.list[1]);

  // A list is resident in at most one way
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_unique
    logic [CNT_WIDTH-1:0] match_count;
    always_comb begin
      match_count = '0;
      for (int i = 0; i < WAYS; i++)
      match_count = match_count + CNT_WIDTH'(w_valid_r[i] && !w_closing_r[i] && w_list_r[i] == s1_slice_r.list[k]);
    end
    a_one_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> match_count <= 1);
  end

  // Lanes of the update stage use different ways
  a_update_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_valid_r && u_slice_r.valid == 2'b11 |-> u_way_r[0] != u_way_r[1]);

  // An installed way is met by its fresh hit before anything else
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_fresh
    a_fresh_installing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_valid_r && u_slice_r.valid[k] && u_fresh_r[k] |-> w_installing_r[u_way_r[k]]);
  end

  // Two installs in one clock take two ways
  a_dual_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_go && dual |-> victim != second);

  // A launched way is never appended in the same clock, and the two managers take different ways
  for (genvar m = 0; m < 2; m++) begin : g_take
    a_take_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_take[m] && !pick_retire[m] |-> !u_write_vec[cand_way_r[m]] && w_class[cand_way_r[m]] == 1'(m));
  end

  // Counts never exceed the list's chunks
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_commit && u_slice_r.valid[0] |-> next[0].fill != '0 && next[0].written < next[0].fill);

`endif

endmodule
