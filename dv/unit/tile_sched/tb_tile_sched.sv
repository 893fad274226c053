// Tile scheduler unit testbench

module tb_tile_sched;

  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;

  parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS;

  localparam int unsigned BANK_SLOTS = TILE_SLOT_COUNT / 2;
  localparam int unsigned STALL_LIMIT = 20000;

  // Deterministic generator seeded from the test's seed name
  class ts_random;
    longint unsigned state;

    function new(string name);
      state = 64'hd1b54a32d192ed03;
      for (int i = 0; i < name.len(); i++) state = (state ^ longint'(name[i])) * 64'h100000001b3;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next() % longint'(n));
    endfunction

    function int between(int low, int high);
      if (high <= low) return low;
      return low + int'(below(high - low + 1));
    endfunction

    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction
  endclass

  // Expected job of one tile
  typedef struct {
    tile_job_t job;
    job_mark_t mark;
    int pass_number;
    int layout_slots;
    int zs_layout_slots;
    bit stores_depth;
    int domain_number;
  } expect_t;

  // One pass as the command queue would publish it
  class ts_pass;
    int number;
    copy_t copy;
    pass_t pass;
    int tiles_x;
    int tiles_y;
    int slots;
    int zs_slots;
    int domains;
    int jobs;
    int stores_seen;
    int frees_done;
    int zs_frees_done;
    bit end_seen;
    string name;
    // Segments: tiles with entries, large box, and tiles rendered so far
    bit entries[$][int];
    int box[$][4];
    bit rendered[int];
    int scanning;
    int strip_of[$];
    bit segment_of[$];
  endclass

  // ---------------------------------------------------------------------------
  // Configuration

  string seed_name;
  string mode;
  int cfg_passes = 12;
  int cfg_width_max = 640;
  int cfg_height_max = 480;
  int cfg_job_bp = 20;
  int cfg_prep_bp = 20;
  int cfg_store_bp = 20;
  int cfg_reader_bp = 20;
  int cfg_domain_gap = 30;
  int cfg_store_min = 1;
  int cfg_store_max = 200;
  int cfg_resets = 0;
  int cfg_min_layout_changes = 0;
  int cfg_reset_gap = 20000;
  int cfg_segments_max = 3;
  string cfg_order = "any";
  string cfg_binning = "any";
  longint unsigned cfg_max_cycles = 3000000;
  bit cfg_rate = 0;
  bit cfg_largest = 0;
  ts_random rnd;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic [PASS_COPIES-1:0] rnd_valid;
  pass_t [PASS_COPIES-1:0] rnd_pass;
  logic domain_valid, domain_ready;
  domain_t domain;
  logic reader_valid, reader_ready;
  domain_t reader_domain;
  logic job_valid, job_ready;
  tile_job_t job;
  job_mark_t job_mark;
  logic prep_valid, prep_ready;
  tile_job_t prep;
  logic store_valid, store_ready;
  tile_job_t store_job;
  logic store_end_valid;
  copy_t store_end;
  logic free_valid;
  tile_slot_t free_slot;
  logic zs_end_valid;
  tile_slot_t zs_end;
  logic zs_free_valid;
  tile_slot_t zs_free;
  logic scan_req_valid, scan_req_ready;
  mem_req_t scan_req;
  logic scan_data_valid;
  logic [HEADER_LANES-1:0] scan_entries;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bkn_tile_sched #(
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_rnd_valid          (rnd_valid),
      .i_rnd_pass           (rnd_pass),
      .i_domain_valid       (domain_valid),
      .o_domain_ready       (domain_ready),
      .i_domain             (domain),
      .o_reader_domain_valid(reader_valid),
      .i_reader_domain_ready(reader_ready),
      .o_reader_domain      (reader_domain),
      .o_scan_req_valid     (scan_req_valid),
      .i_scan_req_ready     (scan_req_ready),
      .o_scan_req           (scan_req),
      .i_scan_data_valid    (scan_data_valid),
      .i_scan_entries       (scan_entries),
      .o_job_valid          (job_valid),
      .i_job_ready          (job_ready),
      .o_job                (job),
      .o_job_mark           (job_mark),
      .o_prep_valid         (prep_valid),
      .i_prep_ready         (prep_ready),
      .o_prep               (prep),
      .o_store_job_valid    (store_valid),
      .i_store_job_ready    (store_ready),
      .o_store_job          (store_job),
      .o_store_end_valid    (store_end_valid),
      .o_store_end          (store_end),
      .i_slot_free_valid    (free_valid),
      .i_slot_free          (free_slot),
      .i_slot_done_valid    (1'b0),
      .i_slot_done          ('0),
      // verilator lint_off PINCONNECTEMPTY
      .o_slot_done_valid    (),
      .o_slot_done          (),
      .i_zs_end_valid       (zs_end_valid),
      .i_zs_end             (zs_end),
      .o_zs_free_valid      (zs_free_valid),
      .o_zs_free            (zs_free)
      // verilator lint_on PINCONNECTEMPTY
  );

  function automatic void fail(string why);
    $display("[%0d] error: %s", cycle, why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  // ---------------------------------------------------------------------------
  // Passes from the specification: footprints, slots per bank, tile grid

  ts_pass passes[$];
  int passes_started, passes_done;
  domain_t domain_queue [$];
  domain_t reader_expect[$];
  expect_t expect_tiles [$];
  int job_index, prep_index, store_index;
  int domains_queued, tokens_taken;
  int layout_changes, shared_banks;

  function automatic int morton_code(int x, int y);
    int code;
    code = 0;
    for (int i = 0; i < 8; i++) begin
      code |= ((x >> i) & 1) << (2 * i);
      code |= ((y >> i) & 1) << (2 * i + 1);
    end
    return code;
  endfunction

  function automatic int floor_pow2(int value);
    int result;
    result = 1;
    while (result * 2 <= value) result *= 2;
    return result;
  endfunction

  function automatic ts_pass new_pass(int number);
    ts_pass p;
    int
        tile_size,
        samples,
        targets,
        depth,
        width,
        height,
        tw,
        th,
        bytes,
        color,
        ds,
        slots,
        zs_slots,
        order,
        rows;
    p = new();
    p.scanning = -1;
    p.number = number;
    p.copy = copy_t'(number % 2);

    // Pick modes until both footprints fit; the rate test takes the smallest tile
    do begin
      tile_size = rnd.below(3);
      samples   = rnd.below(3);
      targets   = rnd.between(1, 4);
      depth     = rnd.below(3);
      tw        = (tile_size == 0) ? 16 : 32;
      th        = (tile_size == 2) ? 32 : 16;
      bytes     = 0;
      for (int t = 0; t < targets; t++) bytes += rnd.percent(30) ? 8 : 4;
      // The largest footprint fills a bank: 32x32 at 4x with four 32-bit targets and D24S8
      if (cfg_largest) begin
        tile_size = 2;
        samples   = 2;
        targets   = 4;
        depth     = 1;
        tw        = 32;
        th        = 32;
        bytes     = 16;
      end
      if (cfg_rate) begin
        tile_size = 0;
        samples   = 0;
        targets   = 1;
        depth     = 1;
        tw        = 16;
        th        = 16;
        bytes     = 4;
      end
      color = tw * th * (1 << samples) * bytes;
      ds    = tw * th * (1 << samples) * ((depth == 0) ? 0 : ((depth == 1) ? 4 : 8));
    end while (color > 65536 || ds > 16384);

    // Colour and depth-stencil slots are counted apart
    slots = 16;
    if (65536 / color < slots) slots = 65536 / color;
    slots = floor_pow2(slots);
    p.slots = (slots > BANK_SLOTS) ? BANK_SLOTS : slots;
    zs_slots = 16;
    if (ds != 0 && 16384 / ds < zs_slots) zs_slots = 16384 / ds;
    zs_slots = floor_pow2(zs_slots);
    p.zs_slots = (zs_slots > BANK_SLOTS) ? BANK_SLOTS : zs_slots;

    width = cfg_rate ? 1920 : rnd.between(1, cfg_width_max);
    height = cfg_rate ? 1080 : rnd.between(1, cfg_height_max);
    p.tiles_x = (width + tw - 1) / tw;
    p.tiles_y = (height + th - 1) / th;
    order = (cfg_order == "raster") ? 0 : ((cfg_order == "strip") ? 1 : ((cfg_order == "morton") ? 2 : rnd.below(
        3)));

    p.pass = '0;
    p.pass.desc.tile_size = tile_size_e'(tile_size);
    p.pass.desc.samples = samples_e'(samples);
    p.pass.desc.targets_m1 = 2'(targets - 1);
    p.pass.desc.depth_format = depth_format_e'(depth);
    p.pass.desc.tile_order = tile_order_e'(order);
    p.pass.desc.strip_mode = (cfg_binning == "strip") ? 1'b1 : ((cfg_binning == "frame") ? 1'b0 : rnd.percent(
        40));
    rows = rnd.between(p.pass.desc.strip_mode ? 1 : 0, (p.tiles_y > 2) ? p.tiles_y / 2 : 2);
    if (cfg_rate) rows = 4;
    p.pass.desc.strip_rows = 8'(rows);
    p.pass.desc.header_base = addr_t'(number + 1) << 28;
    p.pass.desc.width = 13'(width);
    p.pass.desc.height = 13'(height);
    p.pass.derived.tile_width = 6'(tw);
    p.pass.derived.tile_height = 6'(th);
    p.pass.derived.tile_width_log2 = (tw == 16) ? 3'd4 : 3'd5;
    p.pass.derived.tile_height_log2 = (th == 16) ? 3'd4 : 3'd5;
    p.pass.derived.tiles_x = 8'(p.tiles_x);
    p.pass.derived.tiles_y = 8'(p.tiles_y);
    p.pass.derived.tiles = 15'(p.tiles_x * p.tiles_y);
    p.pass.derived.strips = p.pass.desc.strip_mode ? 8'((p.tiles_y + rows - 1) / rows) : 8'd1;
    p.pass.derived.strip_header_stride = 32'((32 + 8 * p.tiles_x * rows + 255) / 256 * 256);
    p.pass.derived.color_footprint = 17'(color);
    p.pass.derived.ds_footprint = 15'(ds);
    p.pass.derived.slots_per_bank = 5'(slots);
    p.pass.derived.zs_slots_per_bank = 5'(zs_slots);
    p.pass.desc.depth_discard = rnd.percent(50);
    p.pass.derived.tile_slot_stride = 17'(65536 / slots);
    p.domains = p.pass.desc.strip_mode ?
        int'(p.pass.derived.strips) : (cfg_rate ? 1 : rnd.between(1, cfg_segments_max));
    p.name = $sformatf(
        "%0dx%0d tiles of %0dx%0d, %0s order, %0s binning%0s, %0d colour and %0d depth-stencil slots a bank",
        p.tiles_x,
        p.tiles_y,
        tw,
        th,
        (order == 0) ? "raster" : ((order == 1) ? "strip" : "Morton"),
        p.pass.desc.strip_mode ? "strip" : "frame",
        p.pass.desc.strip_mode ? $sformatf(
            " of %0d rows", rows
        ) : "",
        slots,
        zs_slots
    );
    return p;
  endfunction

  // Visit order of a domain's rows, as the specification lists the orders
  function automatic void expect_domain(ts_pass p, int index, int number, bit final_segment, bit segment);
    int first, last, tiles[$], strip_rows, kept[$];
    first = p.pass.desc.strip_mode ? index * int'(p.pass.desc.strip_rows) : 0;
    last  = p.pass.desc.strip_mode ? first + int'(p.pass.desc.strip_rows) : p.tiles_y;
    if (last > p.tiles_y) last = p.tiles_y;
    case (p.pass.desc.tile_order)
      ORDER_RASTER: begin
        for (int y = first; y < last; y++)
        for (int x = 0; x < p.tiles_x; x++) tiles.push_back(y * p.tiles_x + x);
      end
      ORDER_STRIP: begin
        strip_rows = (p.pass.desc.strip_rows == 0) ? last - first : int'(p.pass.desc.strip_rows);
        for (int s = first; s < last; s += strip_rows) begin
          for (int x = 0; x < p.tiles_x; x++) begin
            for (int y = s; y < s + strip_rows && y < last; y++) tiles.push_back(y * p.tiles_x + x);
          end
        end
      end
      default: begin
        for (int y = first; y < last; y++)
        for (int x = 0; x < p.tiles_x; x++) tiles.push_back(y * p.tiles_x + x);
        tiles.sort() with (morton_code(item % p.tiles_x, item / p.tiles_x));
      end
    endcase
    // A segment renders its tiles with entries and those in its large box, and the
    // walk's last tile when that leaves none
    foreach (tiles[k]) begin
      int x, y;
      x = tiles[k] % p.tiles_x;
      y = tiles[k] / p.tiles_x;
      if (!segment || p.entries[number].exists(tiles[k]) ||
          (x >= p.box[number][0] && x <= p.box[number][2] && y >= p.box[number][1] && y <= p.box[number][3]))
        kept.push_back(tiles[k]);
    end
    if (kept.size() == 0) kept.push_back(tiles[tiles.size()-1]);
    tiles = kept;
    foreach (tiles[k]) begin
      expect_t e;
      e.job               = '0;
      e.job.copy          = p.copy;
      e.job.tile          = tile_index_t'(tiles[k]);
      e.job.tile_x        = 7'(tiles[k] % p.tiles_x);
      e.job.tile_y        = 7'(tiles[k] / p.tiles_x);
      e.job.domain        = 8'(p.pass.desc.strip_mode ? index : 0);
      e.job.segment_final = p.pass.desc.strip_mode ? !segment : final_segment;
      e.job.loaded        = p.rendered.exists(tiles[k]);
      e.mark.domain_last  = k == tiles.size() - 1;
      e.mark.pass_last    = e.mark.domain_last && final_segment;
      e.pass_number       = p.number;
      e.layout_slots      = p.slots;
      e.zs_layout_slots   = p.zs_slots;
      e.stores_depth      = (p.pass.desc.depth_format != DEPTH_NONE)
          && (!e.job.segment_final || !p.pass.desc.depth_discard);
      e.domain_number     = domains_queued;
      expect_tiles.push_back(e);
      p.jobs++;
    end
    foreach (tiles[k]) p.rendered[tiles[k]] = 1;
  endfunction

  // Start the next pass once its copy is free and queue its domains
  function automatic void start_step();
    ts_pass p;
    copy_t  copy;
    if (passes_started == cfg_passes) return;
    copy = copy_t'(passes_started % 2);
    if (rnd_valid[copy]) return;
    // Domains come in order, so a pass starts only after the last one's domains are queued
    p = new_pass(passes_started++);
    passes.push_back(p);
    rnd_valid[copy] = 1'b1;
    rnd_pass[copy]  = p.pass;
    // Frame passes end segments, and some strips do too before their last domain
    if (p.pass.desc.strip_mode) begin
      for (int strip = 0; strip < int'(p.pass.derived.strips); strip++) begin
        int segments;
        segments = rnd.percent(30) ? rnd.between(1, 2) : 0;
        for (int k = 0; k <= segments; k++) begin
          p.strip_of.push_back(strip);
          p.segment_of.push_back(k < segments);
        end
      end
    end else begin
      for (int d = 0; d < p.domains; d++) begin
        p.strip_of.push_back(0);
        p.segment_of.push_back(d < p.domains - 1);
      end
    end
    p.domains = p.strip_of.size();
    for (int d = 0; d < p.domains; d++) begin
      domain_t token;
      bit final_segment, segment;
      bit entries[int];
      int box[4], row_first, row_end;
      final_segment = d == p.domains - 1;
      segment       = p.segment_of[d];
      row_first     = p.pass.desc.strip_mode ? p.strip_of[d] * int'(p.pass.desc.strip_rows) : 0;
      row_end       = p.pass.desc.strip_mode ? row_first + int'(p.pass.desc.strip_rows) : p.tiles_y;
      if (row_end > p.tiles_y) row_end = p.tiles_y;
      // Entries of a segment: none, sparse or dense, and a large box in half of them
      if (segment) begin
        int density;
        density = rnd.percent(10) ? 0 : (rnd.percent(50) ? 5 : 60);
        for (int t = row_first * p.tiles_x; t < row_end * p.tiles_x; t++) if (rnd.percent(density)) entries[t] = 1;
      end
      box = '{127, 127, 0, 0};
      if (segment && rnd.percent(50)) begin
        box[0] = rnd.below(p.tiles_x);
        box[1] = rnd.between(row_first, row_end - 1);
        box[2] = rnd.between(box[0], p.tiles_x - 1);
        box[3] = rnd.between(box[1], row_end - 1);
      end
      p.entries.push_back(entries);
      p.box.push_back(box);
      token               = '0;
      token.segment       = segment;
      token.large_x0      = 7'(box[0]);
      token.large_y0      = 7'(box[1]);
      token.large_x1      = 7'(box[2]);
      token.large_y1      = 7'(box[3]);
      token.copy          = p.copy;
      token.index         = 8'(p.strip_of[d]);
      token.strip         = p.pass.desc.strip_mode;
      token.final_segment = final_segment;
      token.pool_start    = 32'(rnd.next());
      token.pool_end      = 32'(rnd.next());
      domain_queue.push_back(token);
      reader_expect.push_back(token);
      expect_domain(p, p.strip_of[d], d, final_segment, segment);
      domains_queued++;
    end
  endfunction

  function automatic ts_pass pass_of(int number);
    foreach (passes[i]) if (passes[i].number == number) return passes[i];
    return null;
  endfunction

  function automatic void finish_pass_if_done(ts_pass p);
    if (p.end_seen && p.frees_done == p.jobs && p.zs_frees_done == p.jobs) begin
      rnd_valid[p.copy] = 1'b0;
      passes_done++;
      foreach (passes[i])
      if (passes[i] == p) begin
        passes.delete(i);
        break;
      end
      $display("[%0d] pass %0d stored: %0d tiles, %s", cycle, p.number, p.jobs, p.name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on the three job outputs

  function automatic string job_text(tile_job_t j);
    return $sformatf(
        "copy %0d slot %0d depth-stencil slot %0d tile %0d (%0d,%0d) domain %0d final %0d loaded %0d",
        j.copy,
        j.slot,
        j.zs_slot,
        j.tile,
        j.tile_x,
        j.tile_y,
        j.domain,
        j.segment_final,
        j.loaded
    );
  endfunction

  function automatic void compare_job(string channel, int index, tile_job_t seen);
    tile_job_t expected;
    if (index >= expect_tiles.size())
      fail($sformatf("%s: unexpected job %s", channel, job_text(seen)));
    expected         = expect_tiles[index].job;
    expected.slot    = seen.slot;
    expected.zs_slot = seen.zs_slot;
    if (seen !== expected) begin
      $display("expected %s", job_text(expected));
      $display("seen     %s", job_text(seen));
      fail($sformatf("%s job %0d differs", channel, index));
    end
  endfunction

  // Slots of one kind: a slot is taken by the first output that shows it, and must be free and
  // fit its bank's layout
  class slot_book;
    string kind;
    int tile_slot[int];
    int slot_tile[int];
    int slot_layout[int];
    int slot_pass[int];
    int bank_layout[2];
    int bank_pass[2];

    function new(string name);
      kind = name;
      clear();
    endfunction

    function void clear();
      tile_slot.delete();
      slot_tile.delete();
      slot_layout.delete();
      slot_pass.delete();
      bank_layout = '{0, 0};
      bank_pass   = '{-1, -1};
    endfunction

    function void take(int index, int slot, int layout_slots, int pass_number);
      int bank, position;
      if (tile_slot.exists(index)) begin
        if (tile_slot[index] != slot)
          fail($sformatf("tile %0d has %s slot %0d on one output and %0d on another", index, kind,
                         tile_slot[index], slot));
        return;
      end
      bank     = slot / BANK_SLOTS;
      position = slot % BANK_SLOTS;
      if (slot >= TILE_SLOT_COUNT) fail($sformatf("%s slot %0d does not exist", kind, slot));
      if (position >= layout_slots)
        fail($sformatf("%s slot %0d lies past the %0d slots a bank of its pass", kind, slot,
                       layout_slots));
      if (slot_tile.exists(slot))
        fail($sformatf("%s slot %0d given to job %0d while job %0d holds it", kind, slot, index,
                       slot_tile[slot]));
      foreach (slot_layout[other]) begin
        if (other / BANK_SLOTS == bank && slot_layout[other] != layout_slots)
          fail($sformatf("%s bank %0d holds slots of %0d a bank and takes one of %0d", kind, bank,
                         slot_layout[other], layout_slots));
      end
      if (bank_layout[bank] != layout_slots) begin
        if (bank_layout[bank] != 0) layout_changes++;
        bank_layout[bank] = layout_slots;
      end
      if (bank_pass[bank] != pass_number) begin
        foreach (slot_pass[other])
        if (other / BANK_SLOTS == bank && slot_pass[other] != pass_number) shared_banks++;
        bank_pass[bank] = pass_number;
      end
      tile_slot[index]  = slot;
      slot_tile[slot]   = index;
      slot_layout[slot] = layout_slots;
      slot_pass[slot]   = pass_number;
    endfunction

    // Give a slot back and return the tile that held it
    function int give(int slot);
      int index;
      if (!slot_tile.exists(slot)) fail($sformatf("%s slot %0d freed while not in use", kind, slot));
      index = slot_tile[slot];
      slot_tile.delete(slot);
      slot_layout.delete(slot);
      slot_pass.delete(slot);
      return index;
    endfunction
  endclass

  slot_book color_book = new("colour");
  slot_book zs_book = new("depth-stencil");

  function automatic void take_slot(int index, tile_job_t seen);
    color_book.take(index, int'(seen.slot), expect_tiles[index].layout_slots,
                    expect_tiles[index].pass_number);
    zs_book.take(index, int'(seen.zs_slot), expect_tiles[index].zs_layout_slots,
                 expect_tiles[index].pass_number);
  endfunction

  // The depth unit ends each tile after a random time, and the tile's depth-stencil slot comes back
  // no earlier than END_DELAY clocks later, and for a tile that stores depth only after its colour
  // slot
  localparam int unsigned END_DELAY = 8;
  typedef struct {
    int slot;
    longint unsigned due;
  } end_t;
  end_t ends[$];
  longint unsigned tile_ended[int];
  bit tile_color_freed[int];

  // Stores finish after a random time and give their slot back
  typedef struct {
    int slot;
    longint unsigned due;
  } free_t;
  free_t frees[$];

  // Header beats owed to the scan, in request order
  typedef struct {
    logic [HEADER_LANES-1:0] entries;
    longint unsigned due;
  } scan_beat_t;
  scan_beat_t scan_beats[$];
  int scan_bursts;
  int stats_tiles;
  longint unsigned first_job_cycle, last_job_cycle, last_progress;

  // ---------------------------------------------------------------------------
  // Monitors and drivers

  bit domain_taken, in_reset, first_after_reset;

  // The store end follows the handshake of its store job by one clock
  bit end_due;
  copy_t end_copy;
  ts_pass end_pass;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    domain_taken = 1'b0;
    if (rst_n) begin
      if (first_after_reset && domain_valid && !domain_ready)
        fail("domain not taken in the first clock after reset");
      first_after_reset = 1'b0;
      if (domain_valid && domain_ready) domain_taken = 1'b1;

      // Follow the domain that the scheduler starts, which can sit in its input buffer for a while
      if (dut.domain_fire) begin
        ts_pass p;
        foreach (passes[i]) if (passes[i].copy == dut.domain.copy) p = passes[i];
        if (p == null) fail("domain of a copy without a live pass");
        p.scanning++;
      end

      // Answer each header burst with the entry flags of the scanned segment
      if (scan_req_valid && scan_req_ready) begin
        ts_pass p;
        int first, tiles, first_tile, row_first, row_end;
        addr_t area;
        longint unsigned due;
        p = pass_of(int'(scan_req.addr >> 28) - 1);
        if (p == null) fail("header read outside every live pass's area");
        if (!p.segment_of[p.scanning]) fail("header scan of a domain that is not a segment");
        area = p.pass.desc.header_base;
        row_first = 0;
        row_end = p.tiles_y;
        if (p.pass.desc.strip_mode) begin
          area += addr_t'(p.strip_of[p.scanning]) * addr_t'(p.pass.derived.strip_header_stride);
          row_first = p.strip_of[p.scanning] * int'(p.pass.desc.strip_rows);
          row_end = row_first + int'(p.pass.desc.strip_rows);
          if (row_end > p.tiles_y) row_end = p.tiles_y;
        end
        first = int'(scan_req.addr - area) / 32;
        tiles = (row_end - row_first) * p.tiles_x;
        first_tile = row_first * p.tiles_x;
        if (scan_req.addr < area || first + int'(scan_req.beats_m1) > (tiles + 3) / 4)
          fail($sformatf("header scan reads beat %0d outside the area of %0d tiles", first + int'(scan_req.beats_m1),
                         tiles));
        due = cycle + longint'(rnd.between(4, 80));
        if (scan_beats.size() > 0 && scan_beats[$].due > due) due = scan_beats[$].due;
        for (int b = first; b <= first + int'(scan_req.beats_m1); b++) begin
          scan_beat_t beat;
          beat.due = due;
          beat.entries = 4'(rnd.next());
          for (int k = 0; k < HEADER_LANES; k++) begin
            int t;
            t = 4 * (b - 1) + k;
            if (b > 0 && t < tiles) beat.entries[k] = p.entries[p.scanning].exists(first_tile + t);
          end
          scan_beats.push_back(beat);
        end
        scan_bursts++;
      end

      if (reader_valid && reader_ready) begin
        domain_t e;
        tokens_taken++;
        if (reader_expect.size() == 0)
          fail("domain forwarded to the list reader that was never given");
        e = reader_expect.pop_front();
        if (reader_domain !== e) fail("domain forwarded to the list reader differs");
      end

      if (job_valid && job_ready) begin
        compare_job("job", job_index, job);
        take_slot(job_index, job);
        if (job_mark !== expect_tiles[job_index].mark)
          fail($sformatf(
               "job %0d mark %b, expected %b", job_index, job_mark, expect_tiles[job_index].mark));
        // The list reader sees a domain no later than its first job
        if (tokens_taken + (reader_valid ? 1 : 0) <= expect_tiles[job_index].domain_number)
          fail($sformatf("job %0d offered before its domain reached the list reader", job_index));
        if (first_job_cycle == 0) first_job_cycle = cycle;
        last_job_cycle = cycle;
        begin
          end_t e;
          e.slot = int'(job.zs_slot);
          e.due  = cycle + longint'(rnd.between(1, cfg_store_max));
          ends.push_back(e);
        end
        job_index++;
        stats_tiles++;
        last_progress = cycle;
      end
      if (prep_valid && prep_ready) begin
        compare_job("prep", prep_index, prep);
        take_slot(prep_index, prep);
        prep_index++;
      end
      // Check the store end of the previous clock's store job
      if (store_end_valid != end_due)
        fail($sformatf("store end %0d, expected %0d", store_end_valid, end_due));
      if (end_due) begin
        if (store_end != end_copy) fail("store end names another copy");
        end_pass.end_seen = 1'b1;
        finish_pass_if_done(end_pass);
      end
      end_due = 1'b0;

      if (store_valid && store_ready) begin
        free_t  f;
        ts_pass p;
        compare_job("store", store_index, store_job);
        take_slot(store_index, store_job);
        p = pass_of(expect_tiles[store_index].pass_number);
        if (p == null) fail("store job of a pass that is not live");
        p.stores_seen++;
        if (expect_tiles[store_index].mark.pass_last) begin
          end_due  = 1'b1;
          end_copy = store_job.copy;
          end_pass = p;
        end
        f.slot = int'(store_job.slot);
        f.due  = cycle + longint'(rnd.between(cfg_store_min, cfg_store_max));
        frees.push_back(f);
        store_index++;
      end

      // A depth-stencil slot comes back only after its tile's end, and after its colour slot when
      // the tile stores depth
      if (zs_free_valid) begin
        int index;
        ts_pass p;
        if (!zs_book.slot_tile.exists(int'(zs_free)))
          fail($sformatf("depth-stencil slot %0d freed while not in use", zs_free));
        index = zs_book.slot_tile[int'(zs_free)];
        if (!tile_ended.exists(index) || cycle < tile_ended[index] + END_DELAY)
          fail($sformatf("depth-stencil slot %0d of tile %0d freed before its end", zs_free, index));
        if (expect_tiles[index].stores_depth && !tile_color_freed.exists(index))
          fail($sformatf("depth-stencil slot %0d of tile %0d freed before its depth is stored",
                         zs_free, index));
        void'(zs_book.give(int'(zs_free)));
        p = pass_of(expect_tiles[index].pass_number);
        p.zs_frees_done++;
        finish_pass_if_done(p);
      end

      if (zs_end_valid) begin
        if (!zs_book.slot_tile.exists(int'(zs_end))) fail("testbench ended a slot that is not in use");
        tile_ended[zs_book.slot_tile[int'(zs_end)]] = cycle;
      end

      if (free_valid) begin
        int index;
        ts_pass p;
        if (!color_book.slot_tile.exists(int'(free_slot)))
          fail("testbench freed a slot that is not in use");
        index = color_book.give(int'(free_slot));
        tile_color_freed[index] = 1'b1;
        p = pass_of(expect_tiles[index].pass_number);
        p.frees_done++;
        finish_pass_if_done(p);
      end
    end else if (in_reset) begin
      if (domain_ready || reader_valid || job_valid || prep_valid || store_valid || store_end_valid ||
          scan_req_valid)
        fail("a valid or ready output is high during reset");
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      start_step();

      // End the tile of the oldest due depth-stencil slot, one a clock
      zs_end_valid = 1'b0;
      if (ends.size() > 0 && ends[0].due <= cycle) begin
        zs_end_valid = 1'b1;
        zs_end       = tile_slot_t'(ends[0].slot);
        void'(ends.pop_front());
      end

      if (!domain_valid || domain_taken) begin
        domain_valid = 1'b0;
        if (domain_queue.size() > 0 && rnd_valid[domain_queue[0].copy] && !rnd.percent(
                cfg_domain_gap
            )) begin
          domain_valid = 1'b1;
          domain       = domain_queue.pop_front();
        end
      end

      // Free the oldest store that is due, one a clock, in store order
      free_valid = 1'b0;
      if (frees.size() > 0 && frees[0].due <= cycle) begin
        free_t f;
        int pick;
        pick = 0;
        // Stores of different slots may finish out of order
        if (frees.size() > 1 && frees[1].due <= cycle && rnd.percent(30)) pick = 1;
        f = frees[pick];
        frees.delete(pick);
        free_valid = 1'b1;
        free_slot  = tile_slot_t'(f.slot);
      end

      scan_data_valid = 1'b0;
      if (scan_beats.size() > 0 && scan_beats[0].due <= cycle) begin
        scan_data_valid = 1'b1;
        scan_entries    = scan_beats[0].entries;
        void'(scan_beats.pop_front());
      end
      scan_req_ready = !rnd.percent(cfg_reader_bp);

      job_ready    = !rnd.percent(cfg_job_bp);
      prep_ready   = !rnd.percent(cfg_prep_bp);
      store_ready  = !rnd.percent(cfg_store_bp);
      reader_ready = !rnd.percent(cfg_reader_bp);
    end
  end

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n        = 1'b0;
    in_reset     = 1'b0;
    domain_valid = 1'b0;
    free_valid   = 1'b0;
    zs_end_valid = 1'b0;
    scan_data_valid = 1'b0;
    scan_req_ready  = 1'b0;
    scan_beats.delete();
    job_ready    = 1'b0;
    prep_ready   = 1'b0;
    store_ready  = 1'b0;
    reader_ready = 1'b0;
    rnd_valid    = '0;
    passes.delete();
    domain_queue.delete();
    reader_expect.delete();
    expect_tiles.delete();
    color_book.clear();
    zs_book.clear();
    ends.delete();
    tile_ended.delete();
    tile_color_freed.delete();
    frees.delete();
    domains_queued = 0;
    tokens_taken   = 0;
    job_index      = 0;
    prep_index     = 0;
    store_index    = 0;
    @(negedge clk);
    in_reset = 1'b1;
    end_due  = 1'b0;
    repeat (length) @(negedge clk);
    // A domain is offered in the first clock out of reset
    start_step();
    if (domain_queue.size() > 0) begin
      domain_valid = 1'b1;
      domain       = domain_queue.pop_front();
    end
    job_ready         = 1'b1;
    scan_req_ready    = 1'b1;
    prep_ready        = 1'b1;
    store_ready       = 1'b1;
    reader_ready      = 1'b1;
    in_reset          = 1'b0;
    rst_n             = 1'b1;
    first_after_reset = 1'b1;
    last_progress     = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  int resets_done;
  longint unsigned reset_at;
  real rate;

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "tile_sched";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($value$plusargs("passes=%d", cfg_passes));
    void'($value$plusargs("width_max=%d", cfg_width_max));
    void'($value$plusargs("height_max=%d", cfg_height_max));
    void'($value$plusargs("job_bp=%d", cfg_job_bp));
    void'($value$plusargs("prep_bp=%d", cfg_prep_bp));
    void'($value$plusargs("store_bp=%d", cfg_store_bp));
    void'($value$plusargs("reader_bp=%d", cfg_reader_bp));
    void'($value$plusargs("domain_gap=%d", cfg_domain_gap));
    void'($value$plusargs("store_min=%d", cfg_store_min));
    void'($value$plusargs("store_max=%d", cfg_store_max));
    void'($value$plusargs("resets=%d", cfg_resets));
    void'($value$plusargs("min_layout_changes=%d", cfg_min_layout_changes));
    void'($value$plusargs("reset_gap=%d", cfg_reset_gap));
    void'($value$plusargs("segments_max=%d", cfg_segments_max));
    void'($value$plusargs("order=%s", cfg_order));
    void'($value$plusargs("binning=%s", cfg_binning));
    void'($value$plusargs("max_cycles=%d", cfg_max_cycles));
    cfg_largest = $test$plusargs("largest");
    cfg_rate = mode == "rate";
    rnd = new(seed_name);
    $display(
        "tile scheduler test: mode %s, seed %s, %0d passes, %0d slots, store time %0d..%0d, order %s",
        mode, seed_name, cfg_passes, TILE_SLOT_COUNT, cfg_store_min, cfg_store_max, cfg_order);

    cycle     = 0;
    rst_n     = 1'b0;
    rnd_valid = '0;
    rnd_pass  = '0;
    domain    = '0;
    free_slot = '0;
    zs_end    = '0;
    do_reset(3);

    while (passes_done < cfg_passes) begin
      @(negedge clk);
      if (resets_done < cfg_resets && reset_at == 0)
        reset_at = cycle + 200 + rnd.below(cfg_reset_gap);
      if (reset_at != 0 && cycle >= reset_at) begin
        $display("[%0d] reset in traffic: %0d of %0d jobs out, %0d stores pending", cycle,
                 job_index, expect_tiles.size(), frees.size());
        resets_done++;
        reset_at = 0;
        passes_started = passes_done;
        do_reset(2 + rnd.below(4));
        continue;
      end
      if (cycle > cfg_max_cycles) fail("cycle limit reached");
      if (cycle - last_progress > STALL_LIMIT) begin
        $display(
            "state: %0d of %0d jobs, %0d preps, %0d stores, %0d frees pending, %0d domains queued",
            job_index, expect_tiles.size(), prep_index, store_index, frees.size(),
            domain_queue.size());
        fail("no progress");
      end
    end
    if (job_index != expect_tiles.size() || reader_expect.size() != 0)
      fail("work left after the last pass");

    rate = real'(stats_tiles) / real'(last_job_cycle - first_job_cycle + 1);
    $display("%0d tiles scheduled, %0d header bursts scanned, %0d resets in traffic, %0.3f tiles per clock",
             stats_tiles, scan_bursts, resets_done, rate);
    $display(
        "%0d bank layout changes, %0d slots taken in a bank that still held another pass's tiles",
        layout_changes, shared_banks);
    if (layout_changes < cfg_min_layout_changes)
      fail($sformatf(
           "%0d bank layout changes, the test wants %0d", layout_changes, cfg_min_layout_changes));
    if (cfg_rate) begin
      $display(
          "rate conditions: 1920x1080 in 16x16 tiles, %s order, %s binning, no backpressure, stores of %0d to %0d clocks",
          cfg_order, cfg_binning, cfg_store_min, cfg_store_max);
      // A tile takes at least its start and end pairs at the list reader, so half a tile a clock keeps it busy
      if (rate < 0.5) bkn_tb_pkg::target_miss("tile_rate", $sformatf("%0.3f tiles per clock, below 0.5", rate));
    end
    if (stats_tiles == 0) fail("no tile checked");
    bkn_tb_pkg::finish_test();
  end

endmodule
