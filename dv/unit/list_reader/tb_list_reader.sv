// List reader unit testbench

module tb_list_reader;

  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
  import tb_list_reader_pkg::*;

  parameter int unsigned TILE_CONTEXTS = 16;
  parameter int unsigned DOMAINS = 4;
  parameter int unsigned SEGMENTS = 64;
  parameter int unsigned LARGE_SEGMENTS = 32;
  parameter int unsigned SEGMENT_CAP = 8;
  parameter int unsigned LARGE_SEGMENT_CAP = 4;
  parameter int unsigned GROUPS = 64;
  parameter int unsigned RECORD_BEATS = 256;
  parameter int unsigned ID_BEATS = 128;
  parameter int unsigned PAIR_QUEUE = 256;
  parameter int unsigned OPEN_TILES = 16;
  parameter int unsigned OPEN_GROUPS = 16;
  parameter int unsigned KEY_WINDOW = 8;

  localparam int unsigned STALL_LIMIT = 30000;
  localparam int unsigned OUTPUT_PIPE = 14;
  localparam longint POOL_REGION = 64'h10_0000_0000;
  localparam longint HEADER_REGION = 64'h20_0000_0000;

  // ---------------------------------------------------------------------------
  // Configuration

  string seed_name;
  string mode;
  int cfg_passes = 6;
  int cfg_tris_min = 20;
  int cfg_tris_max = 300;
  int cfg_tiles_max = 10;
  int cfg_large_pm = 50;
  int cfg_max_hits = 4;
  int cfg_lat_min = 1;
  int cfg_lat_max = 150;
  int cfg_req_bp = 20;
  int cfg_data_gap = 15;
  int cfg_pair_bp = 20;
  int cfg_job_gap = 20;
  int cfg_dom_gap = 30;
  int cfg_outstanding = 64;
  int cfg_manager_outstanding = 0;
  int cfg_rate_tiles = 8;
  int cfg_rate_need = 500;
  int cfg_pool_units = 0;
  int cfg_strip = 2;
  int cfg_segments = 3;
  int cfg_resets = 0;
  int cfg_reset_gap = 20000;
  int cfg_locality = 0;
  int cfg_slots = TILE_SLOTS;
  int cfg_prep_min = 1;
  int cfg_prep_max = 40;
  int cfg_store_min = 1;
  int cfg_store_max = 60;
  int cfg_load_wait_pm = 0;
  int cfg_long_pm = 0;
  longint unsigned cfg_max_cycles = 4000000;
  bit cfg_rate = 0;
  lr_random rnd;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic [PASS_COPIES-1:0] rnd_valid;
  pass_t [PASS_COPIES-1:0] rnd_pass;
  logic dom_valid, dom_ready;
  domain_t dom;
  logic job_valid, job_ready;
  tile_job_t job;
  job_mark_t job_mark;
  logic [TILE_SLOTS-1:0] slot_ready;
  logic req_valid, req_ready;
  mem_req_t req;
  logic data_valid, data_ready;
  mem_rdata_t rdata;
  logic pair_valid, pair_ready;
  pair_t pair;
  logic release_valid;
  release_t release_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bkn_list_reader #(
      .TILE_CONTEXTS    (TILE_CONTEXTS),
      .DOMAINS          (DOMAINS),
      .SEGMENTS         (SEGMENTS),
      .LARGE_SEGMENTS   (LARGE_SEGMENTS),
      .SEGMENT_CAP      (SEGMENT_CAP),
      .LARGE_SEGMENT_CAP(LARGE_SEGMENT_CAP),
      .GROUPS           (GROUPS),
      .RECORD_BEATS     (RECORD_BEATS),
      .ID_BEATS         (ID_BEATS),
      .PAIR_QUEUE       (PAIR_QUEUE),
      .OPEN_TILES       (OPEN_TILES),
      .OPEN_GROUPS      (OPEN_GROUPS),
      .KEY_WINDOW       (KEY_WINDOW)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_rnd_valid          (rnd_valid),
      .i_rnd_pass           (rnd_pass),
      .i_reader_domain_valid(dom_valid),
      .o_reader_domain_ready(dom_ready),
      .i_reader_domain      (dom),
      .i_job_valid          (job_valid),
      .o_job_ready          (job_ready),
      .i_job                (job),
      .i_job_mark           (job_mark),
      .i_slot_ready         (slot_ready),
      // The scheduler's header scan is exercised at the top level
      .i_scan_req_valid     (1'b0),
      .i_scan_req           ('0),
      // verilator lint_off PINCONNECTEMPTY
      .o_scan_req_ready     (),
      .o_scan_data_valid    (),
      .o_scan_entries       (),
      // verilator lint_on PINCONNECTEMPTY
      .o_list_rd_req_valid  (req_valid),
      .i_list_rd_req_ready  (req_ready),
      .o_list_rd_req        (req),
      .i_list_rd_data_valid (data_valid),
      .o_list_rd_data_ready (data_ready),
      .i_list_rd_data       (rdata),
      .o_pair_valid         (pair_valid),
      .i_pair_ready         (pair_ready),
      .o_pair               (pair),
      .o_release_valid      (release_valid),
      .o_release            (release_out)
  );

  function automatic void fail(string why);
    $display("[%0d] error: %s", cycle, why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image, pool ownership and live header areas

  logic [255:0] mem[longint];
  int unit_owner[longint];
  int unit_reads[longint];
  longint header_low[int];
  longint header_high[int];

  function automatic longint unit_key(copy_t copy, int unit);
    return (longint'(copy) << 32) | longint'(unit);
  endfunction

  function automatic longint pool_base_of(copy_t copy);
    return POOL_REGION + longint'(copy) * 64'h1_0000_0000;
  endfunction

  function automatic void write_beat(longint addr, logic [255:0] data);
    if (addr[4:0] != 0) fail("testbench wrote an unaligned beat");
    mem[addr>>5] = data;
  endfunction

  // ---------------------------------------------------------------------------
  // Passes, domains and expectations

  lr_pass passes[$];
  lr_pass build_pass;
  lr_domain pending;
  int passes_started;
  int passes_done;
  int domain_ids;
  longint unsigned header_next;

  domain_t dom_queue[$];
  lr_tile tile_queue[$];
  lr_domain release_queue[$];

  // Slots: a tile takes a free slot when its job is offered, the slot becomes ready after a
  // clear or load delay, and it is free again a store delay after the tile's end
  lr_tile live[int];
  bit slot_used[TILE_SLOTS];
  longint unsigned slot_free_at[TILE_SLOTS];
  lr_tile offer_tile;
  lr_tile last_offered;
  int tiles_numbered;
  int open_now;

  // Statistics
  longint unsigned
      stat_pairs, stat_tris, stat_large_sent, stat_large_dropped, stat_tiles, stat_domains;
  longint unsigned
      stat_requests, stat_beats, stat_header_requests, stat_record_requests, stat_chunk_requests;
  longint unsigned first_pair_cycle, last_pair_cycle, last_progress;
  longint unsigned rate_beats;
  longint unsigned open_sum, long_tiles_checked, tiles_waited;
  int open_max;
  int resets_done, resets_open;

  function automatic lr_pass new_pass(int number);
    lr_pass p;
    int tile_size;
    p = new();
    p.number = number;
    p.copy = copy_t'(number % 2);
    if (cfg_rate) begin
      tile_size  = 0;
      p.tiles_x  = cfg_rate_tiles;
      p.tiles_y  = cfg_rate_tiles;
      p.strip    = 1'b0;
      p.order    = "raster";
      p.segments = 1;
    end else begin
      tile_size = rnd.below(3);
      p.tiles_x = rnd.between(1, cfg_tiles_max);
      p.tiles_y = rnd.between(1, cfg_tiles_max);
      p.strip   = (cfg_strip == 2) ? rnd.percent(50) : (cfg_strip == 1);
      case (rnd.below(
          5
      ))
        0: p.order = "raster";
        1: p.order = "reverse";
        2: p.order = "morton";
        3: p.order = "columns";
        default: p.order = "random";
      endcase
      p.segments = p.strip ? 1 : rnd.between(1, cfg_segments);
    end
    p.width = (tile_size == 0) ? 16 : 32;
    p.height = (tile_size == 2) ? 32 : 16;
    p.strip_rows = rnd.between(1, (p.tiles_y > 3) ? p.tiles_y / 2 : 2);
    p.strips = p.strip ? (p.tiles_y + p.strip_rows - 1) / p.strip_rows : 1;
    p.stride = p.strip ? ((32 + 8 * longint'(p.tiles_x) * p.strip_rows + 255) / 256) * 256 : 0;
    p.pool_base = pool_base_of(p.copy);
    p.pool_units = (cfg_pool_units != 0) ? cfg_pool_units : rnd.between(24, 200);
    p.header_base = HEADER_REGION + longint'(header_next) * 64'h10_0000;
    header_next = (header_next + 1) % 4096;
    p.domains_total = p.strip ? p.strips : p.segments;

    p.pass = '0;
    p.pass.desc.tile_size = tile_size_e'(tile_size);
    p.pass.desc.tile_order  = (p.order == "raster") ? ORDER_RASTER : ((p.order == "morton") ? ORDER_MORTON :
                                                                      ORDER_STRIP);
    p.pass.desc.strip_mode = p.strip;
    p.pass.desc.strip_rows = 8'(p.strip_rows);
    p.pass.desc.pool_base = addr_t'(p.pool_base);
    p.pass.desc.pool_bytes = 32'(p.pool_units) * 512;
    p.pass.desc.header_base = addr_t'(p.header_base);
    p.pass.derived.tile_width = 6'(p.width);
    p.pass.derived.tile_height = 6'(p.height);
    p.pass.derived.tile_width_log2 = (p.width == 16) ? 3'd4 : 3'd5;
    p.pass.derived.tile_height_log2 = (p.height == 16) ? 3'd4 : 3'd5;
    p.pass.derived.tiles_x = 8'(p.tiles_x);
    p.pass.derived.tiles_y = 8'(p.tiles_y);
    p.pass.derived.tiles = 15'(p.tiles_x * p.tiles_y);
    p.pass.derived.strips = 8'(p.strips);
    p.pass.derived.strip_header_stride = 32'(p.stride);
    return p;
  endfunction

  // Triangle vertices: anywhere for tile lists, spread around the grid for large ones
  function automatic void make_vertices(lr_pass p, lr_domain d, lr_triangle t, int near_x,
                                        int near_y);
    longint extent_x, extent_y, area;
    extent_x = 256 * longint'(p.tiles_x) * p.width;
    extent_y = 256 * longint'(p.tiles_y) * p.height;
    do begin
      for (int v = 0; v < 3; v++) begin
        if (t.is_large) begin
          t.vx[v] = longint'(rnd.below(32'(extent_x * 2 + 1))) - extent_x / 2;
          t.vy[v] = longint'(256 * d.first_row * p.height) +
              longint'(rnd.below(32'(256 * longint'(d.rows) * p.height * 2 + 1))) -
              256 * longint'(d.rows) * p.height / 2;
        end else begin
          t.vx[v] = 256 * longint'(near_x) * p.width + longint'(rnd.below(256 * 48)) - 256 * 8;
          t.vy[v] = 256 * longint'(near_y) * p.height + longint'(rnd.below(256 * 48)) - 256 * 8;
        end
      end
      area = (t.vx[1] - t.vx[0]) * (t.vy[2] - t.vy[0]) - (t.vx[2] - t.vx[0]) * (t.vy[1] - t.vy[0]);
      if (area < 0) begin
        longint swap;
        swap = t.vx[1];
        t.vx[1] = t.vx[2];
        t.vx[2] = swap;
        swap = t.vy[1];
        t.vy[1] = t.vy[2];
        t.vy[2] = swap;
      end
    end while (area == 0);
    t.record = '0;
    for (int v = 0; v < 3; v++) begin
      t.record[80*v+:24]    = 24'(t.vx[v]);
      t.record[80*v+24+:24] = 24'(t.vy[v]);
      t.record[80*v+48+:32] = 32'(rnd.next());
    end
    t.record[245:240] = 6'(rnd.below(64));
    t.record[246]     = rnd.below(2) == 1;
    t.prim_id         = 32'(rnd.next());
  endfunction

  // Build the content of a domain, with units counted from the domain's first unit
  function automatic lr_domain new_domain(lr_pass p, int index, bit final_segment);
    lr_domain d;
    int block_unit, block_slot, chunk_unit, chunk_left, taken;
    int tris, cursor_x, cursor_y;
    d = new();
    d.id = domain_ids++;
    d.pass_number = p.number;
    d.copy = p.copy;
    d.index = p.strip ? index : 0;
    d.strip = p.strip;
    d.final_segment = final_segment;
    d.first_row = p.strip ? index * p.strip_rows : 0;
    d.rows          = p.strip ? ((p.tiles_y - d.first_row < p.strip_rows) ? p.tiles_y - d.first_row : p.strip_rows) :
                                p.tiles_y;
    d.first_tile = d.first_row * p.tiles_x;
    d.tiles = d.rows * p.tiles_x;
    d.area = p.header_base + longint'(d.index) * p.stride;
    taken = 0;
    block_unit = -1;
    block_slot = RECORDS_PER_BLOCK;
    chunk_unit = -1;
    chunk_left = 0;
    cursor_x = rnd.below(p.tiles_x);
    cursor_y = d.first_row + rnd.below(d.rows);
    tris = cfg_rate ? cfg_tris_max : rnd.between(cfg_tris_min, cfg_tris_max);
    d.long_tile = (cfg_long_pm > 0) ? d.first_tile + rnd.below(d.tiles) : -1;

    for (int n = 0; n < tris; n++) begin
      lr_triangle t;
      int hits[$];
      // Stop well short of the pool so that domains can be in flight together
      if (taken + 4 > p.pool_units / 2) break;
      t = new();
      t.number = n;
      t.is_large = rnd.below(1000) < cfg_large_pm;

      // Mesh-like runs stay around a cursor that moves now and then
      if (rnd.percent(cfg_locality > 0 ? 100 - cfg_locality : 100)) begin
        cursor_x = rnd.below(p.tiles_x);
        cursor_y = d.first_row + rnd.below(d.rows);
      end
      make_vertices(p, d, t, cursor_x, cursor_y);

      if (block_slot == RECORDS_PER_BLOCK) begin
        block_unit = taken++;
        block_slot = 0;
      end
      t.unit = block_unit;
      t.slot = block_slot++;
      d.tris.push_back(t);

      if (t.is_large) begin
        hits.push_back(-1);
      end else begin
        int k;
        k = rnd.between(1, cfg_max_hits);
        for (int j = 0; j < k; j++) begin
          int x, y, tile;
          bit seen;
          x = cursor_x + ((j % 2 == 1) ? 1 : 0);
          y = cursor_y + ((j >= 2) ? 1 : 0);
          if (cfg_locality == 0 && j > 0) begin
            x = rnd.below(p.tiles_x);
            y = d.first_row + rnd.below(d.rows);
          end
          if (x >= p.tiles_x || y >= d.first_row + d.rows) continue;
          tile = y * p.tiles_x + x;
          seen = 1'b0;
          foreach (hits[h]) if (hits[h] == tile) seen = 1'b1;
          if (!seen) hits.push_back(tile);
        end
        // One tile far longer than its neighbours
        if (d.long_tile >= 0 && rnd.below(1000) < cfg_long_pm) begin
          bit seen;
          seen = 1'b0;
          foreach (hits[h]) if (hits[h] == d.long_tile) seen = 1'b1;
          if (!seen) begin
            hits.push_back(d.long_tile);
            hits.sort();
          end
        end
      end

      // Append the entry to each list, taking a new chunk when the last is full
      foreach (hits[h]) begin
        lr_list l;
        l = (hits[h] < 0) ? d.large_list : d.list(hits[h]);
        if (l.tris.size() % ENTRIES_PER_CHUNK == 0) begin
          if (chunk_left == 0) begin
            chunk_unit = taken++;
            chunk_left = 4;
          end
          l.chunks.push_back(4 * chunk_unit + 4 - chunk_left);
          chunk_left--;
        end
        l.tris.push_back(n);
      end
    end
    d.units_needed = taken;

    // Visit order of the domain's tiles
    for (int i = 0; i < d.tiles; i++) d.order.push_back(d.first_tile + i);
    if (p.order == "reverse") begin
      d.order.reverse();
    end else if (p.order == "random") begin
      d.order.shuffle();
    end else if (p.order == "morton") begin
      d.order.sort() with (morton_code(item % p.tiles_x, item / p.tiles_x));
    end else if (p.order == "columns") begin
      d.order.sort() with ((item % p.tiles_x) * 4096 + item / p.tiles_x);
    end
    return d;
  endfunction

  // Write the domain into memory at its units and queue its token, jobs and pairs
  function automatic void commit_domain(lr_pass p, lr_domain d);
    longint header_bytes;
    logic [255:0] beats[$];
    d.pool_start = p.bump;
    d.pool_end   = (p.bump + d.units_needed) % p.pool_units;
    for (int u = 0; u < d.units_needed; u++)
    unit_owner[unit_key(p.copy, (d.pool_start+u)%p.pool_units)] = d.id;

    // Record blocks: 14 records, the IDs from byte 448, zero elsewhere
    begin
      logic [255:0] block[longint];
      bit used[int];
      foreach (d.tris[i]) begin
        lr_triangle t;
        longint key;
        t   = d.tris[i];
        key = 16 * longint'(t.unit);
        if (!used.exists(t.unit)) begin
          used[t.unit] = 1'b1;
          for (int b = 0; b < 16; b++) block[key+b] = '0;
        end
        block[key+t.slot] = t.record;
        block[key+14+t.slot/8][32*(t.slot%8)+:32] = t.prim_id;
      end
      foreach (used[u]) begin
        longint base;
        base = p.pool_base + 512 * longint'((d.pool_start + u) % p.pool_units);
        for (int b = 0; b < 16; b++) write_beat(base + 32 * b, block[16*longint'(u)+b]);
      end
    end

    // Chunks: 31 entries and the next pointer; entries past the list's end are noise
    begin
      lr_list all_lists[$];
      foreach (d.lists[tile]) all_lists.push_back(d.lists[tile]);
      all_lists.push_back(d.large_list);
      foreach (all_lists[k]) begin
        lr_list l;
        l = all_lists[k];
        foreach (l.chunks[c]) begin
          logic [1023:0] image;
          int chunk;
          image = {rnd.wide(), rnd.wide(), rnd.wide(), rnd.wide()};
          for (int e = 0; e < ENTRIES_PER_CHUNK; e++) begin
            int number;
            lr_triangle t;
            if (c * ENTRIES_PER_CHUNK + e >= l.tris.size()) break;
            number = l.tris[c*ENTRIES_PER_CHUNK+e];
            t = d.tris[number];
            image[32*e+:32] = {4'd0, 24'((d.pool_start + t.unit) % p.pool_units), 4'(t.slot)};
          end
          if (c + 1 < l.chunks.size()) begin
            chunk = l.chunks[c+1];
            image[1023:992] = {
              1'b1, 31'(4 * ((d.pool_start + chunk / 4) % p.pool_units) + chunk % 4)
            };
          end else begin
            image[1023:992] = '0;
          end
          chunk = l.chunks[c];
          for (int b = 0; b < 4; b++) begin
            write_beat(
                p.pool_base + 128 * longint'(4 * ((d.pool_start + chunk / 4) % p.pool_units) + chunk % 4) +
                       32 * b,
                image[256*b+:256]);
          end
        end
      end
    end

    // Header area: the large-list header, 24 bytes of zero, one header per tile
    header_bytes = 32 + 8 * longint'(d.tiles);
    for (int b = 0; b < (header_bytes + 31) / 32; b++) beats.push_back('0);
    for (int i = -1; i < d.tiles; i++) begin
      lr_list l;
      logic [63:0] header;
      longint offset;
      l = (i < 0) ?
          d.large_list : (d.lists.exists(d.first_tile + i) ? d.lists[d.first_tile+i] : null);
      header = '0;
      if (l != null && l.tris.size() > 0) begin
        int chunk;
        chunk = l.chunks[0];
        header[31:0] = {1'b1, 31'(4 * ((d.pool_start + chunk / 4) % p.pool_units) + chunk % 4)};
        header[63:32] = 32'(l.tris.size());
      end
      offset = (i < 0) ? 0 : 32 + 8 * longint'(i);
      beats[offset/32][64*((offset%32)/8)+:64] = header;
    end
    foreach (beats[b]) write_beat(d.area + 32 * b, beats[b]);
    header_low[d.id]  = d.area;
    header_high[d.id] = d.area + header_bytes;

    p.bump            = d.pool_end;
    p.units_in_use += d.units_needed;
    p.domains_built++;
    d.committed = 1'b1;
    stat_domains++;

    // Token, jobs and the pairs each job must produce
    begin
      domain_t token;
      token               = '0;
      token.copy          = d.copy;
      token.index         = 8'(d.index);
      token.strip         = d.strip;
      token.final_segment = d.final_segment;
      token.pool_start    = 32'(d.pool_start);
      token.pool_end      = 32'(d.pool_end);
      dom_queue.push_back(token);
    end
    foreach (d.order[k]) begin
      tile_job_t j;
      job_mark_t m;
      pair_t expected;
      int tile, tile_x, tile_y, a, b;
      lr_list l;
      lr_tile t;
      tile            = d.order[k];
      tile_x          = tile % p.tiles_x;
      tile_y          = tile / p.tiles_x;
      j               = '0;
      j.copy          = d.copy;
      j.tile          = tile_index_t'(tile);
      j.tile_x        = 7'(tile_x);
      j.tile_y        = 7'(tile_y);
      j.domain        = 8'(d.index);
      j.segment_final = rnd.below(2) == 1;
      j.loaded        = rnd.below(2) == 1;
      m.domain_last   = k == d.order.size() - 1;
      m.pass_last     = m.domain_last && d.final_segment;
      t               = new();
      t.job           = j;
      t.mark          = m;
      t.owner         = p;
      t.domain        = d;
      t.number        = tiles_numbered++;
      t.is_long       = tile == d.long_tile;
      p.jobs_total++;

      // The slot is filled in when the job is offered
      expected      = '0;
      expected.kind = PAIR_TILE_START;
      expected.job  = j;
      t.expect_pairs.push_back(expected);

      // Merge the tile list with the large list in submission order
      l = d.lists.exists(tile) ? d.lists[tile] : null;
      a = 0;
      b = 0;
      while ((l != null && a < l.tris.size()) || b < d.large_list.tris.size()) begin
        int number;
        lr_triangle triangle;
        if (l != null && a < l.tris.size() && (b >= d.large_list.tris.size() || l.tris[a] < d.large_list.tris[b]))
          number = l.tris[a++];
        else number = d.large_list.tris[b++];
        triangle = d.tris[number];
        if (triangle.is_large && !tile_test(triangle.vx, triangle.vy, tile_x, tile_y, p.width, p.height)) begin
          stat_large_dropped++;
          continue;
        end
        if (triangle.is_large) stat_large_sent++;
        expected         = '0;
        expected.kind    = PAIR_TRIANGLE;
        expected.job     = j;
        expected.prim_id = triangle.prim_id;
        expected.record  = triangle.record;
        t.expect_pairs.push_back(expected);
      end

      expected      = '0;
      expected.kind = PAIR_TILE_END;
      expected.job  = j;
      t.expect_pairs.push_back(expected);
      tile_queue.push_back(t);
    end
    release_queue.push_back(d);
  endfunction

  // Build the next domain once the pool has room for it, and start passes in order
  function automatic void build_step();
    if (build_pass == null || build_pass.domains_built == build_pass.domains_total) begin
      copy_t copy;
      if (passes_started == cfg_passes) return;
      copy = copy_t'(passes_started % 2);
      if (rnd_valid[copy]) return;
      build_pass = new_pass(passes_started++);
      passes.push_back(build_pass);
      rnd_valid[copy] = 1'b1;
      rnd_pass[copy] = build_pass.pass;
      pending = null;
    end
    if (pending == null) begin
      int index;
      index   = build_pass.domains_built;
      pending = new_domain(build_pass, index, index == build_pass.domains_total - 1);
    end
    // Segments of a frame pass share one header area, so the next one is binned after the last is released
    if (!build_pass.strip && build_pass.domains_released < build_pass.domains_built) return;
    if (build_pass.pool_units - build_pass.units_in_use >= pending.units_needed) begin
      commit_domain(build_pass, pending);
      pending = null;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model: in-order data after a random latency, one beat a clock

  typedef struct {
    logic [255:0] data;
    bit last;
    bit manager;
    longint unsigned due;
    longint key;
  } beat_t;

  beat_t beat_queue[$];
  int requests_in_flight;
  int manager_in_flight[2];
  longint unsigned next_due;

  function automatic void take_request(mem_req_t r);
    longint addr;
    int beats;
    longint unsigned due;
    addr  = longint'(r.addr);
    beats = int'(r.beats_m1) + 1;
    stat_requests++;
    if (addr[4:0] != 0) fail($sformatf("read address %h not beat aligned", addr));
    if (int'(addr[7:5]) + beats > 8)
      fail($sformatf("read at %h of %0d beats crosses a granule", addr, beats));
    due = cycle + longint'(rnd.between(cfg_lat_min, cfg_lat_max));
    if (due < next_due) due = next_due;
    for (int b = 0; b < beats; b++) begin
      beat_t  beat;
      longint a;
      longint key;
      a   = addr + 32 * b;
      key = -1;
      if (!mem.exists(a >> 5)) fail($sformatf("read of unwritten memory at %h", a));
      if (a >= POOL_REGION && a < HEADER_REGION) begin
        copy_t copy;
        int unit;
        copy = copy_t'((a - POOL_REGION) >> 32);
        unit = int'(((a - pool_base_of(copy)) >> 9));
        key  = unit_key(copy, unit);
        if (!unit_owner.exists(key))
          fail($sformatf("read at %h of pool unit %0d that no live domain owns", a, unit));
        unit_reads[key] = unit_reads.exists(key) ? unit_reads[key] + 1 : 1;
      end else begin
        bit live;
        live = 1'b0;
        foreach (header_low[id])
        if (a >= header_low[id] - (header_low[id] % 32) && a < header_high[id]) live = 1'b1;
        if (!live) fail($sformatf("read at %h outside every live header area", a));
      end
      beat.data = mem[a>>5];
      beat.last = b == beats - 1;
      beat.manager = addr[8];
      beat.due  = due;
      beat.key  = key;
      beat_queue.push_back(beat);
    end
    next_due = due + longint'(beats);
    requests_in_flight++;
    manager_in_flight[addr[8]]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of pairs and releases

  function automatic string pair_text(pair_t p);
    return $sformatf(
        "kind %0d tile %0d (%0d,%0d) copy %0d slot %0d domain %0d prim %h record %h",
        p.kind,
        p.job.tile,
        p.job.tile_x,
        p.job.tile_y,
        p.job.copy,
        p.job.slot,
        p.job.domain,
        p.prim_id,
        p.record[63:0]
    );
  endfunction

  function automatic void finish_pass_if_done(lr_pass p);
    if (p.domains_released == p.domains_total && p.ends_seen == p.jobs_total && p.domains_built == p.domains_total)
    begin
      rnd_valid[p.copy] = 1'b0;
      passes_done++;
      foreach (passes[i]) begin
        if (passes[i] == p) begin
          passes.delete(i);
          break;
        end
      end
      $display(
          "[%0d] pass %0d done: %0d domains, %0d tiles, %0s order, %0dx%0d tiles of %0dx%0d, %0s binning",
          cycle, p.number, p.domains_total, p.jobs_total, p.order, p.tiles_x, p.tiles_y, p.width,
          p.height, p.strip ? "strip" : "frame");
    end
  endfunction

  // Pairs of each tile come in the tile's own order, only while its slot is ready, between
  // its start and its end; tiles interleave freely
  function automatic void check_pair(pair_t p);
    pair_t  e;
    lr_tile t;
    int slot;
    slot = int'(p.job.slot);
    if (!live.exists(slot)) fail($sformatf("pair for a slot with no live tile: %s", pair_text(p)));
    t = live[slot];
    if (!slot_ready[slot]) fail($sformatf("pair before its slot is ready: %s", pair_text(p)));
    e = t.expect_pairs.pop_front();
    if (p !== e) begin
      $display("expected %s", pair_text(e));
      $display("seen     %s", pair_text(p));
      $display("tile %0d of domain %0d pass %0d, %0d pairs still expected", t.number, t.domain.id,
               t.owner.number, t.expect_pairs.size());
      foreach (mem[a]) begin
        for (int w = 0; w < 8; w++) begin
          if (mem[a][32*w+:32] == e.prim_id) $display("expected ID at beat %h word %0d", a << 5, w);
          if (mem[a][32*w+:32] == p.prim_id) $display("seen ID at beat %h word %0d", a << 5, w);
        end
      end
      fail("pair differs from the expected one");
    end
    stat_pairs++;
    if (p.kind == PAIR_TRIANGLE) begin
      stat_tris++;
      open_sum += longint'(open_now);
    end
    if (first_pair_cycle == 0) first_pair_cycle = cycle;
    last_pair_cycle = cycle;
    last_progress   = cycle;
    if (p.kind == PAIR_TILE_START) begin
      t.started    = 1'b1;
      t.started_at = cycle;
      open_now++;
      if (open_now > open_max) open_max = open_now;
    end
    if (p.kind == PAIR_TILE_END) begin
      t.ended = 1'b1;
      open_now--;
      foreach (live[k]) if (live[k] != t && live[k].started && !live[k].ended) live[k].ends_while_open++;
      // A tile far longer than its neighbours must not hold them back
      if (t.is_long && t.domain.order.size() >= 4 && t.owner.jobs_total > 3 && cfg_slots > 2) begin
        long_tiles_checked++;
        $display("[%0d] long tile %0d: %0d triangle pairs, %0d other tiles ended while it was open",
                 cycle, p.job.tile, t.domain.lists.exists(int'(p.job.tile)) ?
                 t.domain.lists[int'(p.job.tile)].tris.size() : 0, t.ends_while_open);
        if (t.ends_while_open == 0) fail("no other tile ended while the long tile was open");
      end
      live.delete(slot);
      slot_used[slot] = 1'b0;
      slot_free_at[slot] = cycle + longint'(rnd.between(cfg_store_min, cfg_store_max));
      stat_tiles++;
      t.domain.tiles_ended++;
      t.owner.ends_seen++;
      finish_pass_if_done(t.owner);
    end
  endfunction

  function automatic void check_release(release_t r);
    lr_domain d;
    lr_pass   p;
    if (release_queue.size() == 0) fail("release with no domain in flight");
    d = release_queue.pop_front();
    if (r.copy != d.copy || r.pool_end != 32'(d.pool_end))
      fail($sformatf(
           "release copy %0d end %0d, expected copy %0d end %0d",
           r.copy,
           r.pool_end,
           d.copy,
           d.pool_end
           ));
    p = null;
    foreach (passes[i]) if (passes[i].number == d.pass_number) p = passes[i];
    if (p == null) fail("release for a pass that is not live");
    // A domain is released once every tile of it has issued its end into the output pipeline,
    // which holds at most OUTPUT_PIPE pairs
    begin
      int left;
      left = 0;
      foreach (live[k]) if (live[k].domain == d) left += live[k].expect_pairs.size();
      foreach (tile_queue[k]) if (tile_queue[k].domain == d) left += tile_queue[k].expect_pairs.size();
      if (left > OUTPUT_PIPE)
        fail($sformatf("domain %0d released with %0d of its pairs still to come", d.id, left));
    end
    // Every read of the domain's units has delivered its data, and the units are scribbled over
    for (int u = 0; u < d.units_needed; u++) begin
      longint key;
      key = unit_key(d.copy, (d.pool_start + u) % p.pool_units);
      if (unit_reads.exists(key) && unit_reads[key] != 0)
        fail($sformatf(
             "domain %0d released with reads of unit %0d in flight",
             d.id,
             (d.pool_start + u) % p.pool_units
             ));
      unit_owner.delete(key);
      for (int b = 0; b < 16; b++)
      write_beat(p.pool_base + 512 * longint'((d.pool_start + u) % p.pool_units) + 32 * b,
                 rnd.wide());
    end
    header_low.delete(d.id);
    header_high.delete(d.id);
    p.units_in_use -= d.units_needed;
    p.domains_released++;
    last_progress = cycle;
    finish_pass_if_done(p);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers and monitors

  bit dom_taken, job_taken, data_taken, in_reset;
  bit first_after_reset;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    dom_taken  = 1'b0;
    job_taken  = 1'b0;
    data_taken = 1'b0;
    if (rst_n) begin
      if (first_after_reset && !dom_ready)
        fail("domain input not ready in the first clock after reset");
      first_after_reset = 1'b0;
      if (dom_valid && dom_ready) dom_taken = 1'b1;
      if (job_valid && job_ready) job_taken = 1'b1;
      if (req_valid && req_ready) take_request(req);
      if (data_valid && data_ready) begin
        beat_t beat;
        beat = beat_queue.pop_front();
        data_taken = 1'b1;
        stat_beats++;
        if (beat.key >= 0) unit_reads[beat.key] = unit_reads[beat.key] - 1;
        if (beat.last) begin
          requests_in_flight--;
          manager_in_flight[beat.manager]--;
        end
        last_progress = cycle;
      end
      if (pair_valid && pair_ready) check_pair(pair);
      if (release_valid) check_release(release_out);
      if (!data_ready) fail("read data not accepted outside reset");
    end else if (in_reset) begin
      // Every valid and ready output is low once reset has been sampled
      if (dom_ready || job_ready || req_valid || data_ready || pair_valid || release_valid)
        fail("a valid or ready output is high during reset");
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      build_step();

      // Domain tokens
      if (!dom_valid || dom_taken) begin
        dom_valid = 1'b0;
        if (dom_queue.size() > 0 && !rnd.percent(cfg_dom_gap)) begin
          dom_valid = 1'b1;
          dom       = dom_queue.pop_front();
        end
      end

      // Jobs, offered as soon as their domain is built and a slot is free
      if (!job_valid || job_taken) begin
        job_valid = 1'b0;
        if (tile_queue.size() > 0 && !rnd.percent(cfg_job_gap)) offer_job();
      end

      // Slots become ready after their clear or load, some only after an earlier tile's end
      for (int slot = 0; slot < TILE_SLOTS; slot++) begin
        lr_tile t;
        slot_ready[slot] = 1'b0;
        if (live.exists(slot)) begin
          t = live[slot];
          slot_ready[slot] = cycle >= t.ready_at && (t.wait_for == null || t.wait_for.ended);
        end
      end

      // Read data
      if (!data_valid || data_taken) begin
        data_valid = 1'b0;
        if (beat_queue.size() > 0 && beat_queue[0].due <= cycle && !rnd.percent(cfg_data_gap)) begin
          data_valid  = 1'b1;
          rdata.data  = beat_queue[0].data;
          rdata.last  = beat_queue[0].last;
          rdata.error = 1'b0;
        end
      end

      // Each manager of the memory port takes a limited number of reads by address bit 8
      req_ready  = requests_in_flight < cfg_outstanding && !rnd.percent(cfg_req_bp) &&
          (cfg_manager_outstanding == 0 || manager_in_flight[req.addr[8]] < cfg_manager_outstanding);
      pair_ready = !rnd.percent(cfg_pair_bp);
    end
  end

  // Take a free slot for the next tile and offer its job
  function automatic void offer_job();
    int free_slots[$];
    int slot;
    lr_tile t;
    for (int s = 0; s < cfg_slots; s++) begin
      if (!slot_used[s] && cycle >= slot_free_at[s]) free_slots.push_back(s);
    end
    if (free_slots.size() == 0) return;
    slot = free_slots[rnd.below(free_slots.size())];
    t = tile_queue.pop_front();
    t.job.slot = tile_slot_t'(slot);
    foreach (t.expect_pairs[i]) t.expect_pairs[i].job.slot = tile_slot_t'(slot);
    t.ready_at = cycle + longint'(rnd.between(cfg_prep_min, cfg_prep_max));
    // A load that waits for the store of an earlier tile still open
    if (last_offered != null && !last_offered.ended && rnd.below(1000) < cfg_load_wait_pm) begin
      t.wait_for = last_offered;
      tiles_waited++;
    end
    last_offered    = t;
    slot_used[slot] = 1'b1;
    live[slot]      = t;
    job_valid       = 1'b1;
    job             = t.job;
    job_mark        = t.mark;
  endfunction

  // Reset in the middle of traffic: forget every pass and start again
  task automatic do_reset(int length);
    @(negedge clk);
    rst_n      = 1'b0;
    in_reset   = 1'b0;
    dom_valid  = 1'b0;
    job_valid  = 1'b0;
    data_valid = 1'b0;
    req_ready  = 1'b0;
    pair_ready = 1'b0;
    rnd_valid  = '0;
    passes.delete();
    build_pass = null;
    pending    = null;
    dom_queue.delete();
    tile_queue.delete();
    live.delete();
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      slot_used[slot]    = 1'b0;
      slot_free_at[slot] = 0;
    end
    slot_ready   = '0;
    last_offered = null;
    open_now     = 0;
    release_queue.delete();
    beat_queue.delete();
    unit_owner.delete();
    unit_reads.delete();
    header_low.delete();
    header_high.delete();
    requests_in_flight = 0;
    manager_in_flight = '{0, 0};
    next_due = 0;
    // Outputs are checked from the clock after the first edge that sampled reset
    @(negedge clk);
    in_reset = 1'b1;
    repeat (length) @(negedge clk);
    // The first pass is ready to go in the first clock out of reset
    build_step();
    if (dom_queue.size() > 0) begin
      dom_valid = 1'b1;
      dom       = dom_queue.pop_front();
    end
    if (tile_queue.size() > 0) offer_job();
    pair_ready        = 1'b1;
    req_ready         = 1'b1;
    in_reset          = 1'b0;
    rst_n             = 1'b1;
    first_after_reset = 1'b1;
    last_progress     = cycle;
  endtask

  function automatic void dump_state();
    $display(
        "contexts: alloc %0d header %0d tile start %0d large start %0d admit %0d busy %b; wait %b known %b",
        dut.alloc_r, dut.header_r, dut.tile_start_r, dut.large_start_r, dut.admit_r, dut.busy_r,
        dut.hdr_wait_r, dut.hdr_known_r);
    $display("domains: valid %b asked %b known %b write %0d job %0d free %0d intake %0d",
             dut.u_domains.valid_r, dut.u_domains.asked_r, dut.u_domains.known_r,
             dut.u_domains.write_r, dut.u_domains.job_r, dut.u_domains.free_r,
             dut.u_domains.intake_r);
    $display(
        "window: valid %0d gen %0d first %h beats %0d arrived %0d; request valid %0d, sources %b",
        dut.win_valid_r, dut.win_gen_r, dut.win_first_r, dut.win_beats_r, dut.win_arrived_r,
        dut.req_valid_r, dut.source_valid);
    $display("tile chain: started %b inflight %b words %b pending %b free %0d",
             dut.g_chain[0].u_chain.started_r, dut.g_chain[0].u_chain.inflight_r,
             dut.g_chain[0].u_chain.word_valid_r, dut.g_chain[0].u_chain.word_pending_r,
             dut.g_chain[0].u_chain.free_count_r);
    for (int c = 0; c < TILE_CONTEXTS; c++)
    $display(
        "  ctx %0d: held %0d head %0d beats %0d fetch left %0d seq left %0d word %0d",
        c,
        dut.g_chain[0].u_chain.held_r[c],
        dut.g_chain[0].u_chain.queue_head_r[c],
        dut.g_chain[0].u_chain.beats_r[dut.g_chain[0].u_chain.queue_head_r[c]],
        dut.g_chain[0].u_chain.fetch_left_r[c],
        dut.g_chain[0].u_chain.seq_left_r[c],
        dut.g_chain[0].u_chain.seq_word_r[c]
    );
    $display("large chain: started %b inflight %b words %b pending %b free %0d",
             dut.g_chain[1].u_chain.started_r, dut.g_chain[1].u_chain.inflight_r,
             dut.g_chain[1].u_chain.word_valid_r, dut.g_chain[1].u_chain.word_pending_r,
             dut.g_chain[1].u_chain.free_count_r);
    $display("merge: open %b valid %0d groups %0d; out: item %0d issue %0d closed %b done %b",
             dut.u_merge.open_r, dut.u_merge.merge_valid_r, dut.u_merge.count_r,
             dut.u_out.item_valid, dut.u_out.issue, dut.u_out.closed_r, dut.u_out.done_r);
    $display("slots ready %b", slot_ready);
  endfunction

  longint unsigned beats_record, beats_id, beats_chunk, groups_closed, group_members;
  longint unsigned header_requests, header_joins;
  always @(posedge clk)
    if (rst_n) begin
      if (dut.record_write) beats_record++;
      if (dut.id_write) beats_id++;
      if (dut.chain_data_valid != 0) beats_chunk++;
      if (dut.header_grant) header_requests++;
      if (dut.attach) header_joins++;
      if (dut.group_write) begin
        groups_closed++;
        group_members += dut.group_write_data.members;
      end
    end

  // ---------------------------------------------------------------------------
  // Test sequence

  real rate, all_rate, beat_rate;
  longint unsigned reset_at;

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "list_reader";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($value$plusargs("passes=%d", cfg_passes));
    void'($value$plusargs("tris_min=%d", cfg_tris_min));
    void'($value$plusargs("tris_max=%d", cfg_tris_max));
    void'($value$plusargs("tiles_max=%d", cfg_tiles_max));
    void'($value$plusargs("large_pm=%d", cfg_large_pm));
    void'($value$plusargs("max_hits=%d", cfg_max_hits));
    void'($value$plusargs("lat_min=%d", cfg_lat_min));
    void'($value$plusargs("lat_max=%d", cfg_lat_max));
    void'($value$plusargs("req_bp=%d", cfg_req_bp));
    void'($value$plusargs("data_gap=%d", cfg_data_gap));
    void'($value$plusargs("pair_bp=%d", cfg_pair_bp));
    void'($value$plusargs("job_gap=%d", cfg_job_gap));
    void'($value$plusargs("dom_gap=%d", cfg_dom_gap));
    void'($value$plusargs("outstanding=%d", cfg_outstanding));
    void'($value$plusargs("manager_outstanding=%d", cfg_manager_outstanding));
    void'($value$plusargs("rate_tiles=%d", cfg_rate_tiles));
    void'($value$plusargs("rate_need=%d", cfg_rate_need));
    void'($value$plusargs("pool_units=%d", cfg_pool_units));
    void'($value$plusargs("strip=%d", cfg_strip));
    void'($value$plusargs("segments=%d", cfg_segments));
    void'($value$plusargs("resets=%d", cfg_resets));
    void'($value$plusargs("reset_gap=%d", cfg_reset_gap));
    void'($value$plusargs("locality=%d", cfg_locality));
    void'($value$plusargs("max_cycles=%d", cfg_max_cycles));
    void'($value$plusargs("slots=%d", cfg_slots));
    void'($value$plusargs("prep_min=%d", cfg_prep_min));
    void'($value$plusargs("prep_max=%d", cfg_prep_max));
    void'($value$plusargs("store_min=%d", cfg_store_min));
    void'($value$plusargs("store_max=%d", cfg_store_max));
    void'($value$plusargs("load_wait_pm=%d", cfg_load_wait_pm));
    void'($value$plusargs("long_pm=%d", cfg_long_pm));
    if (cfg_slots < 1 || cfg_slots > TILE_SLOTS) fail("slots out of range");
    cfg_rate = mode == "rate";
    rnd = new(seed_name);
    $display(
        "list reader test: mode %s, seed %s, %0d passes of %0d to %0d triangles a domain, latency %0d..%0d",
        mode, seed_name, cfg_passes, cfg_tris_min, cfg_tris_max, cfg_lat_min, cfg_lat_max);
    $display(
        "  backpressure: request %0d%%, data gaps %0d%%, pair %0d%%; %0d reads outstanding at most, %0d per manager (0: no limit)",
        cfg_req_bp, cfg_data_gap, cfg_pair_bp, cfg_outstanding, cfg_manager_outstanding);

    cycle      = 0;
    rst_n      = 1'b0;
    rnd_valid  = '0;
    rnd_pass   = '0;
    dom_valid  = 1'b0;
    dom        = '0;
    job_valid  = 1'b0;
    job        = '0;
    job_mark   = '0;
    slot_ready = '0;
    req_ready  = 1'b0;
    data_valid = 1'b0;
    rdata      = '0;
    pair_ready = 1'b0;
    do_reset(3);

    while (passes_done < cfg_passes) begin
      @(negedge clk);
      if (resets_done < cfg_resets && reset_at == 0)
        reset_at = cycle + 500 + rnd.below(cfg_reset_gap);
      if (reset_at != 0 && cycle >= reset_at) begin
        $display(
            "[%0d] reset in traffic: %0d tiles open, %0d releases outstanding, %0d beats in flight",
            cycle, live.size(), release_queue.size(), beat_queue.size());
        resets_done++;
        if (open_now >= 2) resets_open++;
        reset_at = 0;
        passes_started = passes_done;
        do_reset(2 + rnd.below(5));
        continue;
      end
      if (cycle > cfg_max_cycles) fail("cycle limit reached");
      if (cycle - last_progress > STALL_LIMIT) begin
        $display(
            "state: %0d tiles live, %0d jobs and %0d domains queued, %0d beats in flight, %0d releases due",
            live.size(), tile_queue.size(), dom_queue.size(), beat_queue.size(),
            release_queue.size());
        dump_state();
        fail("no progress");
      end
    end
    if (tile_queue.size() != 0 || live.size() != 0 || release_queue.size() != 0)
      fail("work left after the last pass");
    if (cfg_long_pm > 0 && long_tiles_checked == 0) fail("no long tile was checked");
    if (cfg_resets > 0 && resets_open == 0) fail("no reset came while two or more tiles were open");
    if (cfg_load_wait_pm > 0 && tiles_waited == 0) fail("no tile waited for an earlier tile's end");

    rate      = real'(stat_tris) / real'(last_pair_cycle - first_pair_cycle + 1);
    all_rate  = real'(stat_pairs) / real'(last_pair_cycle - first_pair_cycle + 1);
    beat_rate = real'(stat_beats) / real'(last_pair_cycle - first_pair_cycle + 1);
    $display(
        "%0d domains, %0d tiles, %0d pairs, %0d triangle pairs (%0d large kept, %0d large dropped by the tile test)",
        stat_domains, stat_tiles, stat_pairs, stat_tris, stat_large_sent, stat_large_dropped);
    $display(
        "%0d reads of %0d beats, %0.2f beats per triangle pair, %0d resets in traffic (%0d with tiles open)",
        stat_requests, stat_beats, real'(stat_beats) / real'(stat_tris > 0 ? stat_tris : 1),
        resets_done, resets_open);
    $display(
        "beats: %0d records, %0d IDs, %0d chunks, the rest headers; %0d groups of %0.2f entries",
        beats_record, beats_id, beats_chunk, groups_closed,
        real'(group_members) / real'(groups_closed > 0 ? groups_closed : 1));
    $display("tile headers: %0d reads, %0d tiles joined a read already open", header_requests,
             header_joins);
    $display("interleave: %0.2f tiles open at a triangle pair on average, %0d at most, %0d slots",
             real'(open_sum) / real'(stat_tris > 0 ? stat_tris : 1), open_max, cfg_slots);
    $display(
        "throughput: %0.3f triangle pairs per clock, %0.3f pairs per clock with tile tokens, %0.3f read beats per clock",
        rate, all_rate, beat_rate);
    if (cfg_rate) begin
      $display(
          "rate conditions: %0dx%0d tiles of 16x16, %0d-clock memory, no backpressure, mean list length %0.1f",
          cfg_rate_tiles, cfg_rate_tiles, cfg_lat_min, real'(stat_tris) / real'(stat_tiles));
      // The need is given in pairs per 1,000 clocks. Half a pair per clock is the floor of a working
      // reader. The raster target at 16-pixel triangles on 16x16 tiles takes about four quads
      // from a pair, so it needs about 0.85 pairs per clock.
      if (rate * 1000.0 < real'(cfg_rate_need))
        bkn_tb_pkg::target_miss("list_reader_rate", $sformatf(
                                "%0.3f triangle pairs per clock, below %0.3f", rate,
                                real'(cfg_rate_need) / 1000.0));
    end
    if (stat_tris == 0) fail("no triangle checked");
    bkn_tb_pkg::finish_test();
  end

endmodule
