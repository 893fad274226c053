// List writer unit testbench

module tb_list_writer;

  import bkn_pkg::*;
  import tb_list_writer_pkg::*;

  parameter int unsigned TILES = MAX_TILES;
  parameter int unsigned WAYS = 64;
  parameter int unsigned LINES = 80;
  parameter int unsigned RETIRE_ENTRIES = 8;
  parameter int unsigned WRITE_TAGS = 64;
  parameter int unsigned DIRTY_CAP = 8;

  localparam int unsigned MANAGER_WRITES = 16;
  localparam int unsigned STALL_LIMIT = 40000;

  // Tail table clear after reset: the first triangles of a pass hit tiles below
  // CLEAR_LOW_TILES and must be entered within CLEAR_LOW_BOUND clocks, and a hit of a
  // tile t waits for the clear at four tiles a clock, so within t / 4 + CLEAR_LOW_BOUND
  localparam int CLEAR_LOW_TRIS = 8;
  localparam int CLEAR_LOW_TILES = 64;
  localparam int CLEAR_LOW_BOUND = 40;

  // ---------------------------------------------------------------------------
  // Configuration

  string seed_name;
  string mode;
  int cfg_passes = 4;
  int cfg_tris = 400;
  int cfg_max_hits = 6;
  int cfg_large_pct = 3;
  int cfg_grid_max = 24;
  int cfg_tiles_x = 0;
  int cfg_tiles_y = 0;
  int cfg_strip_rows = 0;
  int cfg_pool_units = 65536;
  int cfg_lat_min = 1;
  int cfg_lat_max = 120;
  int cfg_req_bp = 20;
  int cfg_data_bp = 20;
  int cfg_dom_bp = 30;
  int cfg_gap = 20;
  int cfg_release_max = 200;
  int cfg_resets = 0;
  int cfg_hot = 60;
  int cfg_early_end = 25;
  longint unsigned cfg_max_cycles = 3000000;
  bit cfg_rate = 0;
  bit cfg_latency = 0;
  bit cfg_exhaust = 0;
  int cfg_strip_mode = 2;
  int cfg_store_places = 0;
  int cfg_first_period = 0;
  int cfg_bound = 320;
  bit cfg_clear = 0;
  int cfg_reset_after = 100;
  lw_random rnd;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int rst_cycles;
  bit reset_pending;

  logic bin_valid;
  copy_t bin_copy;
  pass_t bin_pass;
  logic hits_valid, hits_ready;
  bin_hits_t hits;
  logic [1:0] req_valid, req_ready;
  mem_wreq_t [1:0] req;
  logic [1:0] data_valid, data_ready;
  mem_wdata_t [1:0] wdata;
  logic ack_valid;
  logic [7:0] ack_tag;
  logic domain_valid;
  wire domain_ready;
  domain_t domain;
  logic rel_valid;
  release_t rel;
  logic bin_done, pool_exhausted;
  slot_count_t slots_idle;
  logic strip_opened;
  logic [2:0] perf_hits;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bkn_list_writer #(
      .TILES         (TILES),
      .WAYS          (WAYS),
      .LINES         (LINES),
      .RETIRE_ENTRIES(RETIRE_ENTRIES),
      .WRITE_TAGS    (WRITE_TAGS),
      .DIRTY_CAP     (DIRTY_CAP)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_bin_valid        (bin_valid),
      .i_bin_copy         (bin_copy),
      .i_bin_pass         (bin_pass),
      .i_bin_hits_valid   (hits_valid),
      .o_bin_hits_ready   (hits_ready),
      .i_bin_hits         (hits),
      .o_bin_wr_req_valid (req_valid),
      .i_bin_wr_req_ready (req_ready),
      .o_bin_wr_req       (req),
      .o_bin_wr_data_valid(data_valid),
      .i_bin_wr_data_ready(data_ready),
      .o_bin_wr_data      (wdata),
      .i_bin_wr_ack_valid (ack_valid),
      .i_bin_wr_ack_tag   (ack_tag),
      .o_domain_valid     (domain_valid),
      .i_domain_ready     (domain_ready),
      .o_domain           (domain),
      .i_release_valid    (rel_valid),
      .i_release          (rel),
      .o_bin_done         (bin_done),
      // verilator lint_off PINCONNECTEMPTY
      .o_strip_binning    (),
      // verilator lint_on PINCONNECTEMPTY
      .o_slots_idle       (slots_idle),
      .o_strip_opened     (strip_opened),
      .o_pool_exhausted   (pool_exhausted),
      .o_perf_hits        (perf_hits)
  );

  function automatic void fail(string why);
    $display("[%0d] error: %s", cycle, why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Passes: beats and the expected lists, written from the specification

  lw_pass cur;
  int cur_number;
  int cursor_x, cursor_y;

  function automatic int tile_of(lw_pass p, int x, int y);
    return y * p.tiles_x + x;
  endfunction

  // Pick distinct tiles of one domain, near a wandering cursor when the test wants locality
  function automatic void pick_tiles(lw_pass p, lw_domain d, int k, ref int tiles[$]);
    int row0, rows, x, y, t, tries;
    bit seen[int];
    row0 = d.first_tile / p.tiles_x;
    rows = d.tiles / p.tiles_x;
    if (k > d.tiles) k = d.tiles;
    tiles.delete();
    if (cfg_rate) begin
      // A mesh walks across the screen: the cursor steps to a neighbouring tile now and then
      if (rnd.percent(10)) begin
        case (rnd.below(
            4
        ))
          0: cursor_x = (cursor_x + 1 < p.tiles_x) ? cursor_x + 1 : cursor_x - 1;
          1: cursor_x = (cursor_x > 0) ? cursor_x - 1 : cursor_x + 1;
          2: cursor_y = (cursor_y + 1 < rows) ? cursor_y + 1 : cursor_y - 1;
          default: cursor_y = (cursor_y > 0) ? cursor_y - 1 : cursor_y + 1;
        endcase
      end
      if (cursor_x < 0 || cursor_x >= p.tiles_x) cursor_x = 0;
      if (cursor_y < 0 || cursor_y >= rows) cursor_y = 0;
      x = cursor_x;
      y = row0 + cursor_y;
      tiles.push_back(tile_of(p, x, y));
      if (k > 1) begin
        if (x + 1 < p.tiles_x) tiles.push_back(tile_of(p, x + 1, y));
        else if (y + 1 < row0 + rows) tiles.push_back(tile_of(p, x, y + 1));
        else if (x > 0) tiles.push_back(tile_of(p, x - 1, y));
      end
      return;
    end
    tries = 0;
    while (tiles.size() < k && tries < 1000) begin
      tries++;
      if (rnd.percent(cfg_hot)) begin
        if (rnd.percent(5)) begin
          cursor_x = int'(rnd.below(p.tiles_x));
          cursor_y = int'(rnd.below(rows));
        end
        if (cursor_y >= rows) cursor_y = int'(rnd.below(rows));
        x = cursor_x + int'(rnd.below(3)) - 1;
        y = cursor_y + int'(rnd.below(3)) - 1;
        if (x < 0) x = 0;
        if (x >= p.tiles_x) x = p.tiles_x - 1;
        if (y < 0) y = 0;
        if (y >= rows) y = rows - 1;
      end else begin
        x = int'(rnd.below(p.tiles_x));
        y = int'(rnd.below(rows));
      end
      t = tile_of(p, x, row0 + y);
      if (!seen.exists(t)) begin
        seen[t] = 1'b1;
        tiles.push_back(t);
      end
    end
  endfunction

  // Put the first triangles of a clear test on low tiles and the next one on the
  // pass's last tile, which the clear reaches last
  function automatic void pick_clear_tiles(lw_pass p, lw_domain d, int tri_index, ref int tiles[$]);
    int span;
    span = (d.tiles < CLEAR_LOW_TILES) ? d.tiles : CLEAR_LOW_TILES;
    if (tri_index < CLEAR_LOW_TRIS) begin
      foreach (tiles[i]) tiles[i] = d.first_tile + (tiles[i] - d.first_tile) % span;
      tiles.sort();
      for (int i = tiles.size() - 1; i > 0; i--) if (tiles[i] == tiles[i-1]) tiles.delete(i);
    end else if (tri_index == CLEAR_LOW_TRIS && !p.strip) begin
      tiles = '{p.tiles - 1};
    end
  endfunction

  function automatic void add_beat(lw_pass p, bin_hits_t beat, int tri_index);
    p.beats.push_back(beat);
    p.beat_tri.push_back(tri_index);
  endfunction

  function automatic void add_token(lw_pass p, bin_kind_e kind);
    bin_hits_t beat;
    beat       = '0;
    beat.kind  = kind;
    beat.first = 1'b1;
    beat.last  = 1'b1;
    add_beat(p, beat, -1);
  endfunction

  function automatic void add_triangle(lw_pass p, lw_domain d);
    int tri_index, k, nbeats;
    int tiles[$];
    bin_hits_t beat;
    record_t record;
    prim_id_t prim;
    tri_index = p.triangles++;
    record    = record_t'(rnd.wide());
    prim      = {8'(p.number), 24'(tri_index)};
    p.tri_record.push_back(record);
    p.tri_prim.push_back(prim);
    beat         = '0;
    beat.kind    = BIN_TRIANGLE;
    beat.record  = record;
    beat.prim_id = prim;
    if (!cfg_rate && rnd.percent(cfg_large_pct)) begin
      beat.first      = 1'b1;
      beat.last       = 1'b1;
      beat.large_prim = 1'b1;
      add_beat(p, beat, tri_index);
      d.large_list.tris.push_back(tri_index);
      d.recorded.push_back(tri_index);
      p.large_entries++;
      d.last_hit_beat = p.beats.size() - 1;
      return;
    end
    k = cfg_rate ? 2 : 1 + int'(rnd.below(cfg_max_hits));
    pick_tiles(p, d, k, tiles);
    if (cfg_clear) pick_clear_tiles(p, d, tri_index, tiles);
    if (tiles.size() == 0) return;
    d.recorded.push_back(tri_index);
    p.tile_hits += tiles.size();
    foreach (tiles[i]) begin
      lw_list l;
      l = d.list(tiles[i]);
      l.tris.push_back(tri_index);
    end

    // Now and then an empty first beat, as the type allows
    if (!cfg_rate && rnd.percent(2)) begin
      beat.first = 1'b1;
      beat.last  = 1'b0;
      add_beat(p, beat, tri_index);
      beat.first = 1'b0;
    end else begin
      beat.first = 1'b1;
    end
    nbeats = (tiles.size() + 3) / 4;
    for (int b = 0; b < nbeats; b++) begin
      beat.hit_valid = '0;
      beat.hit_tile  = '0;
      for (int j = 0; j < 4; j++) begin
        if (4 * b + j < tiles.size()) begin
          beat.hit_valid[j] = 1'b1;
          beat.hit_tile[j]  = tile_index_t'(tiles[4*b+j]);
        end
      end
      beat.last = (b == nbeats - 1);
      add_beat(p, beat, tri_index);
      d.last_hit_beat = p.beats.size() - 1;
      beat.first = 1'b0;
    end

    // A walk whose last block has no hit closes with an empty beat
    if (!cfg_rate && rnd.percent(5)) begin
      p.beats[p.beats.size()-1].last = 1'b0;
      beat.hit_valid                 = '0;
      beat.last                      = 1'b1;
      add_beat(p, beat, tri_index);
    end
  endfunction

  function automatic lw_pass build_pass(int number, bit strip);
    lw_pass p;
    int ended, per_strip;
    p            = new();
    p.number     = number;
    p.copy       = copy_t'(number % 2);
    p.strip      = strip;
    p.tiles_x    = (cfg_tiles_x != 0) ? cfg_tiles_x : 1 + int'(rnd.below(cfg_grid_max));
    p.tiles_y    = (cfg_tiles_y != 0) ? cfg_tiles_y : 1 + int'(rnd.below(cfg_grid_max));
    p.strip_rows = (cfg_strip_rows != 0) ? cfg_strip_rows : 1 + int'(rnd.below(3));
    if (p.strip_rows > p.tiles_y) p.strip_rows = p.tiles_y;
    p.strips = (p.tiles_y + p.strip_rows - 1) / p.strip_rows;
    p.tiles = p.tiles_x * p.tiles_y;
    p.stride = ((32 + 8 * p.tiles_x * p.strip_rows) + 255) / 256 * 256;
    p.header_bytes = strip ? longint'(p.strips) * p.stride : 32 + 8 * p.tiles;
    p.pool_units = cfg_pool_units;
    p.pool_base = (p.copy ? 40'h20_0000_0000 : 40'h10_0000_0000) + 40'(rnd.below(64)) * 512;
    p.header_base = (p.copy ? 40'h38_0000_0000 : 40'h30_0000_0000) + 40'(rnd.below(64)) * 256;
    cursor_x = 0;
    cursor_y = 0;

    if (!strip) begin
      lw_domain d;
      d = new(0, 0, p.tiles);
      p.domains.push_back(d);
      for (int t = 0; t < cfg_tris; t++) begin
        add_triangle(p, p.domains[0]);
        // Leave stray strip ends out of the rate run, because bin setup sends
        // none in frame binning and each one takes a beat of its own
        if (!cfg_rate && rnd.percent(1)) add_token(p, BIN_END_STRIP);
      end
    end else begin
      for (int s = 0; s < p.strips; s++) begin
        int first;
        lw_domain d;
        first = s * p.strip_rows * p.tiles_x;
        d = new(
            s,
            first,
            (p.tiles - first < p.strip_rows * p.tiles_x) ? p.tiles - first : p.strip_rows * p.tiles_x
        );
        p.domains.push_back(d);
      end
      ended = p.strips;
      if (!cfg_rate && !cfg_latency && !cfg_clear && rnd.percent(cfg_early_end))
        ended = int'(rnd.below(p.strips + 1));
      per_strip = cfg_tris / p.strips;
      if (per_strip < 1) per_strip = 1;
      for (int s = 0; s < p.strips; s++) begin
        if (s < ended || (s == ended && ended < p.strips)) begin
          int n;
          n = (cfg_latency || cfg_clear) ? per_strip : int'(rnd.below(2 * per_strip + 1));
          for (int t = 0; t < n; t++) add_triangle(p, p.domains[s]);
        end
        if (s < ended) begin
          add_token(p, BIN_END_STRIP);
          p.domains[s].end_beat = p.beats.size() - 1;
        end else begin
          break;
        end
      end
      if (ended == p.strips && rnd.percent(20)) add_token(p, BIN_END_STRIP);
    end
    p.domains[p.domains.size()-1].final_domain = 1'b1;
    add_token(p, BIN_END_PASS);
    foreach (p.domains[s])
    if (p.domains[s].end_beat < 0) p.domains[s].end_beat = p.beats.size() - 1;
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat driver and reset

  bit driving;
  int drive_index;
  int accept_index;
  longint unsigned accept_cycle[int];
  longint unsigned first_tri_cycle, last_tri_cycle;
  int tris_accepted;
  longint unsigned run_start_cycle;
  int tris_before_run;
  longint unsigned last_progress;

  // Note where the unit starts the pass
  always @(posedge clk) begin
    if (rst_n && dut.start && run_start_cycle == 0) run_start_cycle = cycle;
  end

  always @(posedge clk) begin
    if (rst_cycles > 0) begin
      rst_n      <= (rst_cycles == 1);
      rst_cycles <= rst_cycles - 1;
      hits_valid <= 1'b0;
      // Present a beat in the very first clock after reset
      if (rst_cycles == 1 && driving && drive_index < cur.beats.size()) begin
        hits        <= cur.beats[drive_index];
        hits_valid  <= 1'b1;
        drive_index <= drive_index + 1;
      end
    end else begin
      if (rst_n && hits_valid && hits_ready) begin
        accept_cycle[accept_index] = cycle;
        if (cur.beat_tri[accept_index] >= 0 && hits.first) begin
          if (tris_accepted == 0) first_tri_cycle = cycle;
          if (run_start_cycle == 0) tris_before_run++;
          last_tri_cycle = cycle;
          tris_accepted++;
        end
        accept_index  <= accept_index + 1;
        last_progress <= cycle;
      end
      if (!hits_valid || hits_ready) begin
        if (driving && drive_index < cur.beats.size() && !rnd.percent(cfg_gap)) begin
          hits        <= cur.beats[drive_index];
          hits_valid  <= 1'b1;
          drive_index <= drive_index + 1;
        end else begin
          hits_valid <= 1'b0;
        end
      end
    end
  end

  // Entries that earlier segments of the frame took from each expected list
  int tile_taken[int];
  int large_taken;
  bit found_in_segment[int];
  int segments_checked, pass_segments, exhaust_pulses;

  // Trace the strip flush steps on request
  logic [3:0][2:0] trace_state;
  always @(posedge clk) begin
    if (rst_n && $test$plusargs("flush_trace")) begin
      if (hits_valid && hits_ready && hits.kind == BIN_END_STRIP)
        $display("[%0d] flush end beat accepted", cycle);
      if (dut.token_close) $display("[%0d] flush update stage closes slot %0d", cycle, dut.cur_slot_r);
      for (int d = 0; d < 4; d++) begin
        if (dut.dom_state_r[d] != trace_state[d])
          $display("[%0d] flush slot %0d state %0d", cycle, d, dut.dom_state_r[d]);
        trace_state[d] = dut.dom_state_r[d];
      end
      for (int m = 0; m < 2; m++) begin
        if (dut.u_cache.clean_valid && dut.u_cache.w_class[dut.u_cache.clean_pick[5:0]] == 1'(m))
          $display("[%0d] flush m%0d cap write-back flagged dirty %0d", cycle, m, dut.u_cache.dirty_count_r[m]);
      end
      if (dut.u_cache.u_valid_r && dut.u_cache.hard_cap) $display("[%0d] flush hard cap stall", cycle);
    end
  end

  // Internal events, counted to show which paths a test reached
  int
      ev_evict,
      ev_retire,
      ev_retire_blocked,
      ev_orphan,
      ev_clean,
      ev_split,
      ev_hard_cap,
      ev_pool_wait,
      ev_close,
      ev_mid_triangle;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_cache.s1_go && dut.u_cache.any_miss && dut.u_cache.victim_evicts) ev_evict++;
      if (dut.u_cache.s1_go && dut.u_cache.both_miss && !dut.u_cache.dual) ev_split++;
      if (dut.u_cache.u_commit)
        ev_retire += int'(dut.u_cache.retire[0]) + int'(dut.u_cache.retire[1]);
      if (dut.u_cache.u_retire.valid_r != '0 && dut.u_cache.u_retire.ready == '0)
        ev_retire_blocked++;
      if (dut.u_cache.o_orphan) ev_orphan++;
      if (dut.u_cache.clean_valid) ev_clean++;
      if (dut.u_cache.u_valid_r && dut.u_cache.hard_cap) ev_hard_cap++;
      if (dut.pass_active_r && !dut.pool_ok) ev_pool_wait++;
      if (dut.u_cache.wb_valid) ev_close++;
      if (dut.segment_end && (!dut.head.first || dut.s0_part_r)) ev_mid_triangle++;
      if (pool_exhausted) exhaust_pulses++;
    end
  end

  // Note when each triangle first reaches the update stage and is entered in its lists,
  // counted from the last clock edge with reset asserted
  longint unsigned reset_edge_cycle;
  longint unsigned commit_cycle[prim_id_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edge_cycle <= cycle;
      commit_cycle.delete();
    end else if (dut.u_cache.u_commit && dut.u_cache.u_slice_r.kind == BIN_TRIANGLE &&
                 dut.u_cache.u_slice_r.valid != '0 && !commit_cycle.exists(dut.u_cache.u_slice_r.prim_id)) begin
      commit_cycle[dut.u_cache.u_slice_r.prim_id] = cycle - reset_edge_cycle;
    end
  end

  // Check the clear test's bounds for a pass that started right after reset
  function automatic void check_clear(lw_pass p);
    int worst_low, high_tile;
    longint unsigned high_bound;
    worst_low = 0;
    for (int t = 0; t < CLEAR_LOW_TRIS && t < p.triangles; t++) begin
      prim_id_t prim;
      prim = p.tri_prim[t];
      if (!commit_cycle.exists(prim))
        fail($sformatf("pass %0d: low-tile triangle %0d not entered in its lists", p.number, t));
      if (int'(commit_cycle[prim]) > worst_low) worst_low = int'(commit_cycle[prim]);
    end
    $display("[%0d] pass %0d: first %0d triangles, on tiles below %0d, entered %0d clocks after reset at the latest (bound %0d)",
             cycle, p.number, CLEAR_LOW_TRIS, CLEAR_LOW_TILES, worst_low, CLEAR_LOW_BOUND);
    if (worst_low >= CLEAR_LOW_BOUND)
      fail($sformatf("pass %0d: a low-tile triangle waited %0d clocks after reset, bound %0d", p.number,
                     worst_low, CLEAR_LOW_BOUND));
    if (p.strip || p.triangles <= CLEAR_LOW_TRIS) return;
    high_tile  = p.tiles - 1;
    high_bound = longint'(high_tile / 4 + CLEAR_LOW_BOUND);
    if (!commit_cycle.exists(p.tri_prim[CLEAR_LOW_TRIS]))
      fail($sformatf("pass %0d: triangle on tile %0d not entered in its list", p.number, high_tile));
    $display("[%0d] pass %0d: triangle on tile %0d entered %0d clocks after reset (bound %0d)", cycle,
             p.number, high_tile, commit_cycle[p.tri_prim[CLEAR_LOW_TRIS]], high_bound);
    if (commit_cycle[p.tri_prim[CLEAR_LOW_TRIS]] > high_bound)
      fail($sformatf("pass %0d: triangle on tile %0d waited %0d clocks after reset, bound %0d", p.number,
                     high_tile, commit_cycle[p.tri_prim[CLEAR_LOW_TRIS]], high_bound));
  endfunction

  // Pool accounting, on request
  always @(posedge clk) begin
    if (rst_n && $test$plusargs("pool_trace") && (dut.slice_fire || dut.alloc_commit || dut.segment_end))
      $display("[%0d] pool: fire %0d valid %b record %0d commit %0d taken %0d free %0d reserved %0d segment end %0d",
               cycle, dut.slice_fire, dut.slice.valid, dut.slice.assign_record, dut.alloc_commit,
               dut.u_alloc.taken, dut.u_alloc.free_r, dut.reserve_r, dut.segment_end);
  end

  // Outputs stay low while reset is held
  logic rst_seen;
  always @(posedge clk) begin
    if (!rst_n) reset_pending = 1'b0;
    rst_seen <= !rst_n;
    // A beat offered in the first clock after reset is taken in that clock
    if (rst_n && rst_seen && hits_valid && !hits_ready)
      fail("beat refused in the first clock after reset");
    if (!rst_n && rst_seen) begin
      if (|req_valid || |data_valid || domain_valid || bin_done || hits_ready)
        fail("a valid or ready output is high during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: one request and data channel per manager, data in request order on each,
  // acknowledgements after a latency

  typedef struct packed {
    logic [39:0] addr;
    logic [3:0]  beats;
    logic [3:0]  got;
    logic [7:0]  tag;
    logic [63:0] req_cycle;
    logic [63:0] due;
    logic        done;
  } write_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [63:0] at;
    logic        urgent;
  } pool_write_t;

  byte unsigned mem[longint unsigned];
  pool_write_t pool_writes[$];
  write_t writes[$];
  int manager_out[2];
  int data_expected[2];
  logic [1:0] req_allow, data_allow;
  int stat_bursts, stat_beats, stat_empty_beats;
  int pass_bursts, pass_beats;

  int   manager_out_q  [2];
  int   data_expected_q[2];
  logic domain_allow;

  // Tile stores of the memory port, as place holders only: 8-beat bursts that take
  // up to cfg_store_places of each manager's places, never while a flush write waits,
  // and a tile's first burst every cfg_first_period clocks, which may also take one of
  // two kept places while a flush write waits
  typedef struct {
    longint unsigned due;
    bit              first;
  } store_t;
  store_t stores[2][$];
  int store_out[2];
  int first_out[2];
  int first_pending[2];
  int store_out_q[2];
  longint unsigned store_bursts, first_bursts;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < 2; m++) stores[m].delete();
      store_out     = '{0, 0};
      first_out     = '{0, 0};
      first_pending = '{0, 0};
    end else if (cfg_store_places > 0) begin
      for (int m = 0; m < 2; m++) begin
        bit flush_waiting;
        bit bin_waiting;
        bit room;
        for (int i = stores[m].size() - 1; i >= 0; i--) begin
          if (stores[m][i].due <= cycle) begin
            store_out[m]--;
            if (stores[m][i].first) first_out[m]--;
            stores[m].delete(i);
          end
        end
        if (cfg_first_period > 0 && cycle % cfg_first_period == 0 && (cycle / cfg_first_period) % 2 == m)
          first_pending[m]++;
        flush_waiting = req_valid[m] && req[m].urgent;
        bin_waiting = req_valid[m] && cur.strip;
        room = manager_out_q[m] + store_out[m] + int'(req_valid[m] && req_ready[m]) < MANAGER_WRITES &&
            store_out[m] < cfg_store_places;
        if (room && first_pending[m] > 0 && (!flush_waiting || first_out[m] < 2)) begin
          first_pending[m]--;
          first_out[m]++;
          store_out[m]++;
          first_bursts++;
          stores[m].push_back('{due: cycle + 8 + cfg_lat_max + 2, first: 1'b1});
        end else if (room && !bin_waiting) begin
          store_out[m]++;
          store_bursts++;
          stores[m].push_back('{due: cycle + 8 + cfg_lat_max + 2, first: 1'b0});
        end
      end
    end
    store_out_q <= store_out;
  end

  // Readies come from registered copies, so that the unit samples them without a race
  for (genvar m = 0; m < 2; m++) begin : g_ready
    assign req_ready[m]  = rst_n && !reset_pending && req_allow[m] &&
        manager_out_q[m] + store_out_q[m] < MANAGER_WRITES;
    assign data_ready[m] = rst_n && !reset_pending && data_allow[m] && data_expected_q[m] > 0;
  end
  assign domain_ready = rst_n && !reset_pending && domain_allow;

  function automatic bit in_region(longint unsigned a, longint unsigned base,
                                   longint unsigned bytes);
    return a >= base && a < base + bytes;
  endfunction

  function automatic bit outstanding_overlap(longint unsigned a, int bytes);
    foreach (writes[i]) begin
      longint unsigned w0, w1;
      w0 = writes[i].addr;
      w1 = w0 + 32 * longint'(writes[i].beats);
      if (a < w1 && w0 < a + longint'(bytes)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    ack_valid <= 1'b0;
    if (!rst_n) begin
      writes.delete();
      manager_out   = '{0, 0};
      data_expected = '{0, 0};
      req_allow  <= '0;
      data_allow <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        // Request: burst rules and one write per address
        if (req_valid[m] && req_ready[m]) begin
          write_t w;
          longint unsigned a;
          a = req[m].addr;
          if (req[m].addr[8] != 1'(m))
            fail($sformatf("burst at %h on the channel of manager %0d", a, m));
          if (req[m].beats_m1 > 3'd7) fail("burst longer than eight beats");
          if ((a & 31) != 0) fail("burst not beat aligned");
          if ((a >> 8) != ((a + 32 * (req[m].beats_m1 + 1) - 1) >> 8))
            fail("burst crosses a 256-byte boundary");
          if (outstanding_overlap(a, 32 * (int'(req[m].beats_m1) + 1)))
            fail($sformatf("write to %h while an earlier write there is outstanding", a));
          if (in_region(a, cur.header_base, cur.header_bytes)) begin
            if (!req[m].urgent) fail("header write without flush priority");
          end else if (in_region(
                  a, cur.pool_base, longint'(cur.pool_units) * POOL_UNIT_BYTES
              )) begin
            if (!cur.strip && req[m].urgent)
              fail("frame binning chunk or record write with flush priority");
            pool_writes.push_back('{addr: req[m].addr, at: cycle, urgent: req[m].urgent});
          end else begin
            fail($sformatf("write at %h outside the pool and header regions", a));
          end
          w           = '0;
          w.addr      = req[m].addr;
          w.beats     = 4'(req[m].beats_m1) + 1'b1;
          w.tag       = req[m].tag;
          w.req_cycle = cycle;
          foreach (writes[i]) if (writes[i].tag == req[m].tag) fail("tag reused while outstanding");
          writes.push_back(w);
          if ($test$plusargs("trace"))
            $display("[%0d] req %h beats %0d tag %0d", cycle, w.addr, w.beats, w.tag);
          if ($test$plusargs("flush_trace"))
            $display("[%0d] flush m%0d req %h beats %0d urgent %0d %0s writes %0d stores %0d", cycle, m,
                     w.addr, w.beats, req[m].urgent,
                     in_region(a, cur.header_base, cur.header_bytes) ? "header" : "pool",
                     manager_out[m], store_out[m]);
          manager_out[m]++;
          data_expected[m] += int'(w.beats);
          stat_bursts++;
          pass_bursts++;
          last_progress <= cycle;
        end

        // Data: the oldest request of this manager still missing beats
        if (data_valid[m] && data_ready[m]) begin
          int i;
          longint unsigned a;
          i = -1;
          foreach (writes[j])
          if (i < 0 && writes[j].addr[8] == 1'(m) && writes[j].got < writes[j].beats) i = j;
          if (i < 0) begin
            $display("writes %0d expected %0d on manager %0d", writes.size(), data_expected[m], m);
            foreach (writes[j])
            $display(
                "  %h beats %0d got %0d tag %0d",
                writes[j].addr,
                writes[j].beats,
                writes[j].got,
                writes[j].tag
            );
            fail("data beat with no request");
          end
          a = writes[i].addr + 32 * longint'(writes[i].got);
          if (wdata[m].strb == '0) stat_empty_beats++;
          for (int b = 0; b < 32; b++) begin
            if (wdata[m].strb[b]) begin
              if (!in_region(
                      a + b, cur.header_base, cur.header_bytes
                  ) && !in_region(
                      a + b, cur.pool_base, longint'(cur.pool_units) * POOL_UNIT_BYTES
                  ))
                fail("strobed byte outside the regions");
              mem[a+b] = wdata[m].data[8*b+:8];
            end
          end
          writes[i].got++;
          if ($test$plusargs("trace"))
            $display(
                "[%0d] data to %0d got %0d last %0d addr %h data %h strb %h",
                cycle,
                i,
                writes[i].got,
                wdata[m].last,
                a,
                wdata[m].data[127:0],
                wdata[m].strb
            );
          if (wdata[m].last != (writes[i].got == writes[i].beats))
            fail("last flag does not close the burst");
          if (writes[i].got == writes[i].beats) begin
            int lat;
            lat = cfg_lat_min + int'(rnd.below(cfg_lat_max - cfg_lat_min + 1));
            writes[i].done = 1'b1;
            writes[i].due  = (writes[i].req_cycle + lat > cycle + 1) ? writes[i].req_cycle + lat : cycle + 1;
          end
          data_expected[m]--;
          stat_beats++;
          pass_beats++;
          last_progress <= cycle;
        end
      end

      // One acknowledgement a clock, any due write
      begin
        int due[$];
        due.delete();
        foreach (writes[j]) if (writes[j].done && writes[j].due <= cycle) due.push_back(j);
        if (due.size() > 0) begin
          int k;
          k = due[rnd.below(due.size())];
          ack_valid <= 1'b1;
          ack_tag   <= writes[k].tag;
          manager_out[writes[k].addr[8]]--;
          writes.delete(k);
        end
      end

      for (int m = 0; m < 2; m++) begin
        req_allow[m]  <= !rnd.percent(cfg_req_bp);
        data_allow[m] <= !rnd.percent(cfg_data_bp);
      end
    end
    manager_out_q   <= manager_out;
    data_expected_q <= data_expected;
  end

  // ---------------------------------------------------------------------------
  // Domains: read the lists back from memory and compare with the model

  int domains_checked;
  int next_domain;
  bit pass_done;
  int perf_sum;
  int strip_opens;
  longint unsigned domain_first_valid;
  bit domain_waiting;
  longint unsigned max_strip_latency, sum_strip_latency;
  int strip_latency_count;
  int unit_owner[int];
  int units_of_domain[int][$];
  int domain_uid;
  int expected_pool_start;
  int urgent_writes;
  localparam int unsigned URGENT_SLACK = 12;

  typedef struct packed {
    logic [63:0] due;
    copy_t       copy;
    logic [31:0] pool_end;
    logic [31:0] uid;
  } release_item_t;
  release_item_t releases[$];

  function automatic longint unsigned read32(longint unsigned a);
    longint unsigned v;
    v = 0;
    if (outstanding_overlap(a, 4))
      fail($sformatf("domain read at %h while a write there is outstanding", a));
    for (int b = 0; b < 4; b++) begin
      if (!mem.exists(a + b)) fail($sformatf("domain read of unwritten byte at %h", a + b));
      v = v | (longint'(mem[a+b]) << (8 * b));
    end
    return v;
  endfunction

  function automatic int ring(lw_pass p, longint unsigned a, longint unsigned b);
    longint d;
    d = longint'(a) - longint'(b);
    if (d < 0) d = d + p.pool_units;
    return int'(d);
  endfunction

  function automatic void claim_unit(lw_pass p, domain_t dom, int unit, int uid);
    int span;
    span = ring(p, dom.pool_end, dom.pool_start);
    if (ring(p, unit, dom.pool_start) >= span)
      fail($sformatf("unit %0d outside its domain's range", unit));
    if (unit_owner.exists(unit) && unit_owner[unit] != uid)
      fail($sformatf("unit %0d used by two live domains", unit));
    if (!unit_owner.exists(unit)) begin
      unit_owner[unit] = uid;
      units_of_domain[uid].push_back(unit);
    end
  endfunction

  // Follow one list from its header and compare every record. A segment holds the
  // part of the expected list that starts at the entries earlier segments took.
  function automatic int check_list(lw_pass p, domain_t dom, int uid, longint unsigned header,
                                    lw_list wanted, bit cls, string name, int skip,
                                    ref longint key_of[int], ref int block_max[int]);
    longint unsigned pointer, count, chunk, entry, rec_addr, prev_key, key;
    int n, block, slot, want, left;
    pointer = read32(header);
    count   = read32(header + 4);
    left    = ((wanted == null) ? 0 : wanted.tris.size()) - skip;
    want    = left;
    if (dom.segment) begin
      if (count > longint'(left))
        fail($sformatf("%s: count %0d in a segment, only %0d entries left", name, count, left));
      want = int'(count);
    end
    if (count != longint'(want)) fail($sformatf("%s: count %0d, expected %0d", name, count, want));
    if (want == 0) begin
      if (pointer != 0) fail($sformatf("%s: empty list with a head pointer", name));
      return 0;
    end
    if (pointer[31] != 1'b1) fail($sformatf("%s: head pointer not valid", name));
    chunk    = pointer & 32'h7fff_ffff;
    n        = 0;
    prev_key = 0;
    while (1) begin
      longint unsigned base;
      base = p.pool_base + 128 * chunk;
      if (chunk[1] != cls) fail($sformatf("%s: chunk %0d on the wrong manager", name, chunk));
      claim_unit(p, dom, int'(chunk >> 2), uid);
      for (int s = 0; s < ENTRIES_PER_CHUNK && n < want; s++) begin
        int triangle;
        entry = read32(base + 4 * s);
        if (entry[31:28] != 0) fail($sformatf("%s: entry flags not zero", name));
        block = int'(entry[27:4]);
        slot = int'(entry[3:0]);
        triangle = wanted.tris[skip+n];
        if (slot >= RECORDS_PER_BLOCK) fail($sformatf("%s: record slot %0d", name, slot));
        claim_unit(p, dom, block, uid);
        rec_addr = p.pool_base + 512 * longint'(block);
        for (int w = 0; w < 8; w++) begin
          if (read32(rec_addr + 32 * slot + 4 * w) != longint'(p.tri_record[triangle][32*w+:32]))
            fail($sformatf("%s: entry %0d record differs from triangle %0d", name, n, triangle));
        end
        if (read32(rec_addr + 448 + 4 * slot) != longint'(p.tri_prim[triangle]))
          fail($sformatf("%s: entry %0d primitive ID differs", name, n));
        key = longint'(ring(p, block, dom.pool_start)) * 16 + slot;
        if (n > 0 && key <= prev_key)
          fail($sformatf("%s: ordering key does not grow at entry %0d", name, n));
        if (key_of.exists(triangle) && key_of[triangle] != key)
          fail($sformatf("triangle %0d has two records", triangle));
        key_of[triangle] = key;
        if (!block_max.exists(block) || block_max[block] < slot) block_max[block] = slot;
        prev_key = key;
        n++;
      end
      pointer = read32(base + 124);
      if (n == want) begin
        if (pointer != 0) fail($sformatf("%s: last chunk's pointer is not 0", name));
        break;
      end
      if (pointer[31] != 1'b1)
        fail($sformatf("%s: chain ends after %0d of %0d entries", name, n, want));
      chunk = pointer & 32'h7fff_ffff;
    end
    return want;
  endfunction

  function automatic void check_domain(domain_t dom);
    lw_domain d;
    longint unsigned area;
    longint key_of[int];
    int block_max[int];
    longint prev;
    int last_block;
    longint last_key;
    int uid;
    if (next_domain >= cur.domains.size()) fail("more domains than the pass has");
    d = cur.domains[next_domain];
    if (dom.copy != cur.copy) fail("domain copy");
    if (int'(dom.index) != d.index)
      fail($sformatf("domain index %0d, expected %0d", dom.index, d.index));
    if (dom.strip != cur.strip) fail("domain strip flag");
    if (dom.segment && dom.final_segment) fail("segment flag on a final domain");
    if (!dom.segment && dom.final_segment != d.final_domain) fail("domain final flag");
    if (dom.pool_start >= cur.pool_units || dom.pool_end >= cur.pool_units)
      fail("domain pool range");
    if (dom.pool_start != expected_pool_start)
      fail("domain range does not follow the previous one");
    expected_pool_start = dom.pool_end;
    uid = domain_uid++;
    area = cur.area(d.index);
    large_taken += check_list(cur, dom, uid, area, d.large_list, 1'b0,
                              $sformatf("domain %0d large list", d.index), large_taken, key_of,
                              block_max);
    for (int b = 8; b < 32; b += 4) if (read32(area + b) != 0) fail("header area padding not zero");
    for (int i = 0; i < d.tiles; i++) begin
      int tile, taken;
      tile  = d.first_tile + i;
      taken = tile_taken.exists(tile) ? tile_taken[tile] : 0;
      taken += check_list(cur, dom, uid, area + 32 + 8 * i,
                          d.lists.exists(tile) ? d.lists[tile] : null, 1'(tile % 2),
                          $sformatf("domain %0d tile %0d", d.index, tile), taken, key_of, block_max);
      tile_taken[tile] = taken;
    end

    // Records follow submission order across the domain, and across the segments of a
    // frame every recorded triangle is found in one of them
    prev = -1;
    foreach (d.recorded[i]) begin
      int triangle;
      triangle = d.recorded[i];
      if (key_of.exists(triangle)) begin
        if (key_of[triangle] <= prev)
          fail($sformatf("triangle %0d record out of submission order", triangle));
        prev = key_of[triangle];
        found_in_segment[triangle] = 1'b1;
      end else if (!dom.segment && !found_in_segment.exists(triangle)) begin
        fail($sformatf("triangle %0d not found in any list", triangle));
      end
    end

    // Every block but the last is full; unused slots of the last are 0
    last_block = -1;
    last_key   = -1;
    foreach (block_max[b]) begin
      longint k;
      k = ring(cur, b, dom.pool_start);
      if (k > last_key) begin
        last_key   = k;
        last_block = b;
      end
    end
    foreach (block_max[b]) begin
      longint unsigned rec_addr;
      rec_addr = cur.pool_base + 512 * longint'(b);
      if (read32(rec_addr + 504) != 0 || read32(rec_addr + 508) != 0)
        fail("record block tail not zero");
      if (b != last_block && block_max[b] != RECORDS_PER_BLOCK - 1)
        fail($sformatf("block %0d closed early", b));
      for (int s = block_max[b] + 1; s < RECORDS_PER_BLOCK; s++) begin
        for (int w = 0; w < 8; w++)
        if (read32(rec_addr + 32 * s + 4 * w) != 0) fail("unused record slot not zero");
        if (read32(rec_addr + 448 + 4 * s) != 0) fail("unused primitive ID not zero");
      end
    end

    // Writes of an ended strip leave with flush priority
    if (cur.strip && accept_cycle.exists(d.end_beat)) begin
      bit mine[int];
      foreach (units_of_domain[uid][i]) mine[units_of_domain[uid][i]] = 1'b1;
      foreach (pool_writes[i]) begin
        int unit;
        unit = int'((pool_writes[i].addr - cur.pool_base) >> 9);
        if (mine.exists(
                unit
            ) && pool_writes[i].at >= accept_cycle[d.end_beat] + URGENT_SLACK &&
                !pool_writes[i].urgent)
          fail($sformatf(
               "write at %h (clock %0d) of ended strip %0d without flush priority, end accepted at %0d",
               pool_writes[i].addr,
               pool_writes[i].at,
               d.index,
               accept_cycle[d.end_beat]
               ));
        if (mine.exists(unit) && pool_writes[i].urgent) urgent_writes++;
      end
    end

    releases.push_back('{due: cycle + 1 + rnd.below(cfg_release_max + 1), copy: dom.copy,
                       pool_end: dom.pool_end, uid: 32'(uid)});
    domains_checked++;
    if (dom.segment) begin
      // A segment ends only when a step's record and two hits could not fit beside one free unit
      int unsigned used;
      used = (dom.pool_end + cur.pool_units - dom.pool_start) % cur.pool_units;
      if (used + 3 < cur.pool_units)
        fail($sformatf("segment ended with %0d of %0d pool units in use", used, cur.pool_units));
      segments_checked++;
      pass_segments++;
    end else begin
      tile_taken.delete();
      found_in_segment.delete();
      large_taken = 0;
      next_domain++;
    end
  endfunction

  always @(posedge clk) begin
    rel_valid <= 1'b0;
    if (!rst_n) begin
      domain_allow   <= 1'b0;
      domain_waiting <= 1'b0;
      releases.delete();
    end else begin
      if (domain_valid && !domain_waiting) begin
        domain_first_valid = cycle;
        if (cfg_latency && int'(domain.index) < cur.domains.size()) begin
          int lb;
          longint unsigned latency;
          lb = cur.domains[domain.index].last_hit_beat;
          if (lb >= 0 && accept_cycle.exists(lb)) begin
            latency = cycle - accept_cycle[lb];
            if ($test$plusargs("flush_trace"))
              $display("[%0d] flush domain %0d complete, last hit accepted at %0d, %0d clocks", cycle,
                       domain.index, accept_cycle[lb], latency);
            sum_strip_latency += latency;
            strip_latency_count++;
            if (latency > max_strip_latency) max_strip_latency = latency;
          end
        end
      end
      domain_waiting <= domain_valid && !domain_ready;
      if (domain_valid && domain_ready) begin
        check_domain(domain);
        last_progress <= cycle;
        if (domain.final_segment != bin_done)
          fail("pass done pulse does not match the final domain");
      end else if (bin_done) begin
        fail("pass done pulse without a domain");
      end
      if (bin_done) pass_done <= 1'b1;
      domain_allow <= !rnd.percent(cfg_dom_bp);

      // Give units back once the renderer would have read them
      if (releases.size() > 0 && releases[0].due <= cycle) begin
        rel_valid    <= 1'b1;
        rel.copy     <= releases[0].copy;
        rel.pool_end <= releases[0].pool_end;
        foreach (units_of_domain[releases[0].uid][i])
        unit_owner.delete(units_of_domain[releases[0].uid][i]);
        units_of_domain.delete(releases[0].uid);
        void'(releases.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !reset_pending) perf_sum <= perf_sum + int'(perf_hits);
  end

  // Count strip opens, and check that an open comes with a slot taken and that every slot is
  // idle while no pass is in the unit
  always @(posedge clk) begin
    if (rst_n && !reset_pending) begin
      if (strip_opened) begin
        strip_opens <= strip_opens + 1;
        if (slots_idle == slot_count_t'(DOMAIN_SLOTS)) fail("strip open pulse with every slot idle");
      end
      if (!bin_valid && slots_idle != slot_count_t'(DOMAIN_SLOTS))
        fail($sformatf("%0d slots idle with no pass in the unit", slots_idle));
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence, stepped on the falling edge so that it never races the clocked models

  task automatic start_pass(int number, bit strip, bit after_reset);
    cur             = build_pass(number, strip);
    next_domain     = 0;
    pass_done       = 1'b0;
    accept_index    = 0;
    drive_index     = 0;
    tris_accepted   = 0;
    run_start_cycle = 0;
    tris_before_run = 0;
    pass_bursts     = 0;
    pass_beats      = 0;
    perf_sum        = 0;
    strip_opens     = 0;
    accept_cycle.delete();
    pool_writes.delete();
    expected_pool_start = 0;
    pass_segments = 0;
    exhaust_pulses = 0;
    tile_taken.delete();
    found_in_segment.delete();
    large_taken = 0;
    bin_pass  <= cur.descriptor();
    bin_copy  <= cur.copy;
    bin_valid <= 1'b1;
    driving = 1'b1;
    $display(
        "[%0d] pass %0d: %s binning, %0dx%0d tiles, %0d strip rows, %0d triangles, %0d hits, %0d beats%s",
        cycle, number, strip ? "strip" : "frame", cur.tiles_x, cur.tiles_y, cur.strip_rows,
        cur.triangles, cur.tile_hits, cur.beats.size(),
        after_reset ? ", first beat in the first clock after reset" : "");
  endtask

  // State of the unit when it stops making progress
  function automatic void dump_state();
    $display(
        "stall: u_valid %0d token %0d stall %0d pool_ok %0d record_ready %0d spares %b retire_room %0d hard_cap %0d",
        dut.u_cache.u_valid_r, dut.u_cache.u_token, dut.u_cache.u_stall, dut.pool_ok,
        dut.record_ready, dut.u_cache.spare_valid, dut.u_cache.retire_room, dut.u_cache.hard_cap);
    $display("       pool: free %0d reserved %0d room %0d waiting %0d releases queued %0d",
             dut.u_alloc.free_r, dut.reserve_r, dut.pool_room, dut.pool_waiting, releases.size());
    $display("       dirty %0d/%0d flagged %0d/%0d chunk_valid %0d job_active %0d writes %0d",
             dut.u_cache.dirty_count_r[0], dut.u_cache.dirty_count_r[1],
             dut.u_cache.flag_count_r[0], dut.u_cache.flag_count_r[1], dut.chunk_valid,
             dut.u_launch.job_active_r, writes.size());
    $display("       domains: state %h cur %0d hdr %0d out %0d busy %b rec %b idle %b token %0d",
             dut.dom_state_r, dut.cur_slot_r, dut.hdr_slot_r, dut.out_slot_r, dut.cache_busy,
             dut.rec_pending, dut.domain_idle, dut.token_kind);
    for (int i = 0; i < WAYS; i++)
    if (dut.u_cache.w_valid_r[i])
      $display(
          "       way %0d list %h dom %0d fill %0d written %0d flag %0d closing %0d inflight %0d tag %0d inst %0d",
          i,
          dut.u_cache.w_list_r[i],
          dut.u_cache.w_domain_r[i],
          dut.u_cache.w_fill_r[i],
          dut.u_cache.w_written_r[i],
          dut.u_cache.w_flag_r[i],
          dut.u_cache.w_closing_r[i],
          dut.u_cache.w_inflight_r[i],
          dut.u_cache.w_tag_r[i],
          dut.u_cache.w_installing_r[i]
      );
  endfunction

  task automatic do_reset(int length);
    driving    = 1'b0;
    reset_pending = 1'b1;
    rst_cycles = length;
    unit_owner.delete();
    units_of_domain.delete();
  endtask

  function automatic bit pick_strip();
    if (cfg_strip_mode == 2) return rnd.percent(50);
    return cfg_strip_mode == 1;
  endfunction

  int resets_done;
  int clear_checks;
  bit cut_short;
  bit pass_after_reset;
  longint unsigned reset_at;
  real rate, steady_rate, bursts_per_tri, beats_per_tri;

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "list_writer";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($value$plusargs("passes=%d", cfg_passes));
    void'($value$plusargs("tris=%d", cfg_tris));
    void'($value$plusargs("max_hits=%d", cfg_max_hits));
    void'($value$plusargs("large_pct=%d", cfg_large_pct));
    void'($value$plusargs("grid_max=%d", cfg_grid_max));
    void'($value$plusargs("tiles_x=%d", cfg_tiles_x));
    void'($value$plusargs("tiles_y=%d", cfg_tiles_y));
    void'($value$plusargs("strip_rows=%d", cfg_strip_rows));
    void'($value$plusargs("pool_units=%d", cfg_pool_units));
    void'($value$plusargs("lat_min=%d", cfg_lat_min));
    void'($value$plusargs("lat_max=%d", cfg_lat_max));
    void'($value$plusargs("req_bp=%d", cfg_req_bp));
    void'($value$plusargs("data_bp=%d", cfg_data_bp));
    void'($value$plusargs("dom_bp=%d", cfg_dom_bp));
    void'($value$plusargs("gap=%d", cfg_gap));
    void'($value$plusargs("release_max=%d", cfg_release_max));
    void'($value$plusargs("resets=%d", cfg_resets));
    void'($value$plusargs("hot=%d", cfg_hot));
    void'($value$plusargs("strip=%d", cfg_strip_mode));
    void'($value$plusargs("max_cycles=%d", cfg_max_cycles));
    void'($value$plusargs("store_places=%d", cfg_store_places));
    void'($value$plusargs("first_period=%d", cfg_first_period));
    void'($value$plusargs("bound=%d", cfg_bound));
    void'($value$plusargs("reset_after=%d", cfg_reset_after));
    cfg_rate    = mode == "rate";
    cfg_clear   = mode == "clear";
    cfg_latency = mode == "latency";
    cfg_exhaust = mode == "exhaust";
    rnd = new(seed_name);
    $display("list writer test: mode %s, seed %s, %0d passes of %0d triangles, latency %0d..%0d",
             mode, seed_name, cfg_passes, cfg_tris, cfg_lat_min, cfg_lat_max);

    cycle         = 0;
    rst_n         = 1'b0;
    rst_seen      = 1'b0;
    hits_valid    = 1'b0;
    bin_valid     = 1'b0;
    bin_pass      = '0;
    bin_copy      = '0;
    rel_valid     = 1'b0;
    rel           = '0;
    ack_valid     = 1'b0;
    ack_tag       = '0;
    driving       = 1'b0;
    cur           = new();
    last_progress = 0;


    for (int number = 0; number < cfg_passes; number++) begin
      pass_after_reset = number == 0 || cut_short;
      if (number == 0 || cut_short) begin
        if (number == 0) do_reset(2 + int'(rnd.below(4)));
        cut_short = 1'b0;
        start_pass(number, pick_strip(), 1'b1);
        driving = 1'b1;
      end else begin
        // Deliver releases of older passes before a new pass takes their copy
        while (releases.size() > 0) @(negedge clk);
        @(negedge clk);
        start_pass(number, pick_strip(), 1'b0);
      end

      // Reset tests cut a pass short at a random clock, except the last
      reset_at = 0;
      if (resets_done < cfg_resets && number < cfg_passes - 1)
        reset_at = cycle + longint'(cfg_reset_after) + rnd.below(cur.beats.size() * 3 + 400);

      while (!(pass_done && next_domain == cur.domains.size())) begin
        @(negedge clk);
        if (reset_at != 0 && cycle >= reset_at) begin
          $display("[%0d] reset in the middle of pass %0d after %0d of %0d beats and %0d domains",
                   cycle, number, accept_index, cur.beats.size(), next_domain);
          resets_done++;
          cut_short = 1'b1;
          if (cfg_clear && pass_after_reset) check_clear(cur);
          do_reset(2 + int'(rnd.below(4)));
          break;
        end
        if (cycle > cfg_max_cycles) fail("cycle limit reached");
        if (cycle - last_progress > STALL_LIMIT) begin
          dump_state();
          fail("no progress");
        end
        if (rst_n && pool_exhausted && !cfg_exhaust)
          fail("pool exhausted in a test that does not expect it");
      end
      if (cut_short) continue;
      bin_valid <= 1'b0;
      driving = 1'b0;
      if (cfg_clear && pass_after_reset) begin
        check_clear(cur);
        clear_checks++;
      end

      if (cfg_exhaust) begin
        $display("[%0d] pass %0d: %0d segments ended by pool exhaustion on %0d units, %0d inside a triangle's hits",
                 cycle, number, pass_segments, cur.pool_units, ev_mid_triangle);
        if (pass_segments == 0) fail("no segment ended on an exhausted pool");
        if (exhaust_pulses != pass_segments)
          fail($sformatf("%0d exhaustion pulses for %0d segments", exhaust_pulses, pass_segments));
      end

      // A strip pass opens each of its strips once, a frame pass none
      $display("[%0d] pass %0d: %0d strip opens for %0d strips", cycle, number, strip_opens,
               cur.strip ? cur.strips : 0);
      if (strip_opens != (cur.strip ? cur.strips : 0))
        fail($sformatf("%0d strip opens, expected %0d", strip_opens, cur.strip ? cur.strips : 0));

      // PERF_HITS counts every entry written, in tile lists and large lists alike
      $display("[%0d] pass %0d: hit count %0d for %0d tile-list and %0d large-list entries", cycle,
               number, perf_sum, cur.tile_hits, cur.large_entries);
      if (perf_sum != cur.tile_hits + cur.large_entries)
        fail($sformatf("hit count %0d, expected %0d tile-list and %0d large-list entries", perf_sum,
                       cur.tile_hits, cur.large_entries));
      rate = (tris_accepted > 1) ? real'(tris_accepted) / real'(last_tri_cycle - first_tri_cycle + 1) : 0.0;
      bursts_per_tri = real'(pass_bursts) / real'(cur.triangles);
      beats_per_tri = real'(pass_beats) / real'(cur.triangles);
      $display("[%0d] pass %0d done: %0d domains checked, %0d bursts and %0d beats written", cycle,
               number, cur.domains.size(), pass_bursts, pass_beats);
      $display(
          "      %0.3f triangles per clock, %0.3f write bursts and %0.3f data beats per triangle",
          rate, bursts_per_tri, beats_per_tri);
    end

    if (cfg_latency) begin
      $display(
          "strip flush latency, last hit accepted to domain complete, 100-clock memory: max %0d, mean %0.1f over %0d strips",
          max_strip_latency, real'(sum_strip_latency) / real'(strip_latency_count),
          strip_latency_count);
      if (cfg_store_places > 0)
        $display("  beside tile stores on up to %0d places per manager: %0d store bursts, %0d first bursts",
                 cfg_store_places, store_bursts, first_bursts);
      if (strip_latency_count == 0) fail("no strip latency measured");
      if (max_strip_latency > cfg_bound)
        bkn_tb_pkg::target_miss("strip_latency", $sformatf("strip flush took %0d clocks, over the list writer's share of %0d",
                                max_strip_latency, cfg_bound));
    end
    if (cfg_rate) begin
      $display(
          "binning rate with two tiles per triangle and 100-clock memory: %0.3f triangles per clock",
          rate);
      $display("data channels bound at two beats per clock: %0.3f triangles per clock",
               2.0 / beats_per_tri);
      // Judge the rate from the pass start as well, which leaves out the clocks before it
      steady_rate = real'(tris_accepted - tris_before_run) / real'(last_tri_cycle - run_start_cycle + 1);
      $display("from the pass start: %0.3f triangles per clock",
               steady_rate);
      if (steady_rate < 0.99)
        bkn_tb_pkg::target_miss("bin_rate", $sformatf("binning rate %0.3f triangles per clock from the pass start, below 1",
                                steady_rate));
    end
    $display(
        "%0d domains checked, %0d bursts and %0d beats in all (%0d with no strobe), %0d resets in traffic",
        domains_checked, stat_bursts, stat_beats, stat_empty_beats, resets_done);
    $display(
        "events: %0d evictions, %0d write-backs over the cap, %0d full chunks (%0d clocks all blocked), %0d orphaned lines",
        ev_evict, ev_clean, ev_retire, ev_retire_blocked, ev_orphan);
    $display(
        "        %0d close write-backs, %0d split slices, %0d clocks at the hard cap, %0d clocks waiting for pool units",
        ev_close, ev_split, ev_hard_cap, ev_pool_wait);
    if (cur.strip || cfg_strip_mode != 0)
      $display("        %0d flush-priority chunk and record writes of ended strips", urgent_writes);
    if (cfg_exhaust) begin
      $display("        %0d segments checked, %0d of them ended inside a triangle's hits",
               segments_checked, ev_mid_triangle);
      if (ev_mid_triangle == 0) fail("no segment ended inside a triangle's hits");
    end
    if (resets_done < cfg_resets)
      fail($sformatf("%0d resets in traffic, expected %0d", resets_done, cfg_resets));
    if (cfg_clear && clear_checks == 0) fail("no complete pass after reset checked");
    if (domains_checked == 0) fail("no domain checked");
    bkn_tb_pkg::finish_test();
  end

endmodule
