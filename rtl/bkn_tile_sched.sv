// Tile scheduler

module bkn_tile_sched
  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Rendering copies of the pass state
    input  logic       [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t      [PASS_COPIES-1:0] i_rnd_pass,
    // Completed domains from the list writer
    input  logic                         i_domain_valid,
    output logic                         o_domain_ready,
    input  domain_t                      i_domain,
    // The same domains, ahead of their jobs, to the list reader
    output logic                         o_reader_domain_valid,
    input  logic                         i_reader_domain_ready,
    output domain_t                      o_reader_domain,
    // Header scan of a segment, through the list reader's read client
    output logic                         o_scan_req_valid,
    input  logic                         i_scan_req_ready,
    output mem_req_t                     o_scan_req,
    input  logic                         i_scan_data_valid,
    input  logic      [HEADER_LANES-1:0] i_scan_entries,
    // Tiles to the list reader
    output logic                         o_job_valid,
    input  logic                         i_job_ready,
    output tile_job_t                    o_job,
    output job_mark_t                    o_job_mark,
    // Clear or load of each slot
    output logic                         o_prep_valid,
    input  logic                         i_prep_ready,
    output tile_job_t                    o_prep,
    // Store work of each slot, and the end of each pass copy's store jobs
    output logic                         o_store_job_valid,
    input  logic                         i_store_job_ready,
    output tile_job_t                    o_store_job,
    output logic                         o_store_end_valid,
    output copy_t                        o_store_end,
    // Slots given back after their store
    input  logic                         i_slot_free_valid,
    input  tile_slot_t                   i_slot_free,
    // Finished slots on their way from the order unit to the store
    input  logic                         i_slot_done_valid,
    input  tile_slot_t                   i_slot_done,
    output logic                         o_slot_done_valid,
    output tile_slot_t                   o_slot_done,
    // Depth-stencil slots whose tile has ended in the depth unit, and their free
    input  logic                         i_zs_end_valid,
    input  tile_slot_t                   i_zs_end,
    output logic                         o_zs_free_valid,
    output tile_slot_t                   o_zs_free
);

  localparam int unsigned BANK_SLOTS = TILE_SLOT_COUNT / BANKS;
  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned TILE_QUEUE = 4;
  localparam int unsigned END_DELAY = 8;

  if (TILE_SLOT_COUNT < 2 || TILE_SLOT_COUNT > TILE_SLOTS || (TILE_SLOT_COUNT & (TILE_SLOT_COUNT - 1)) != 0)
  begin : g_slot_check
    $error("bkn_tile_sched: TILE_SLOT_COUNT must be a power of two from 2 to TILE_SLOTS");
  end

  typedef logic [TILE_COORD_WIDTH:0] row_t;
  typedef logic [SLOT_WIDTH-1:0] slot_index_t;
  typedef slot_layout_t [SLOT_KINDS-1:0] layouts_t;

  // Tile on its way from the walk to slot allocation
  typedef struct packed {
    logic [TILE_COORD_WIDTH-1:0] x;
    logic [TILE_COORD_WIDTH-1:0] y;
    row_t                        width;
    copy_t                       copy;
    row_t                        domain;
    logic                        segment_final;
    logic                        loaded;
    logic                        domain_last;
    logic                        pass_last;
    layouts_t                    layout;
  } walk_tile_t;

  typedef struct packed {
    tile_job_t job;
    job_mark_t mark;
  } marked_job_t;

  typedef struct packed {
    tile_job_t job;
    logic      pass_last;
  } store_entry_t;

  typedef struct packed {
    tile_job_t job;
    logic      loads;
  } prep_entry_t;

  // Layout of one kind from its slots per bank
  function automatic slot_layout_t layout_of(logic [4:0] slots_per_bank);
    slot_layout_t layout;
    layout = '0;
    for (int i = 1; i <= 4; i++) begin
      if (slots_per_bank >= 5'(1 << i) && (1 << i) <= BANK_SLOTS) layout = slot_layout_t'(i);
    end
    return layout;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Only the slot counts of the pass are read
  function automatic layouts_t layouts_of(pass_t pass);
    layouts_t layouts;
    layouts[KIND_COLOR] = layout_of(pass.derived.slots_per_bank);
    layouts[KIND_ZS]    = layout_of(pass.derived.zs_slots_per_bank);
    return layouts;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // -------------------------------------------------------------------------
  // Domain intake and walk setup

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_ROWS,
    SETUP_END,
    SETUP_COUNT,
    SETUP_SCAN,
    SETUP_WALK
  } setup_e;

  setup_e setup_r;
  copy_t  domain_copy_r;
  row_t   domain_index_r;
  logic domain_strip_r, domain_final_r;
  tile_order_e order_r;
  row_t tiles_x_r, tiles_y_r;
  logic [7:0] strip_rows_r;
  layouts_t domain_layout_r;
  logic [PASS_COPIES-1:0] continuing_r;
  logic loaded_r;
  logic scan_r;
  addr_t header_base_r, area_r;
  logic [31:0] header_stride_r;
  logic [39:0] header_offset_r;
  tile_index_t first_tile_r;
  tile_coord_t [3:0] large_box_r;
  logic scan_busy;
  logic [TILE_INDEX_WIDTH:0] scan_kept;
  row_t row_first_r, row_end_r;
  logic walk_busy, walk_start, filter_busy;
  logic reader_push_ready;
  logic domain_fire;

  // Take domains through a skid buffer, so that the domain ready is a register
  logic domain_valid;
  logic domain_ready;
  domain_t domain;

  bkn_skid #(
      .WIDTH($bits(domain_t))
  ) u_domain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_domain_valid),
      .o_ready(o_domain_ready),
      .i_data (i_domain),
      .o_valid(domain_valid),
      .i_ready(domain_ready),
      .o_data (domain)
  );

  assign domain_ready = setup_r == SETUP_IDLE && reader_push_ready && i_rnd_valid[domain.copy];
  assign domain_fire = domain_valid && domain_ready;
  assign walk_start = (setup_r == SETUP_COUNT && !scan_r) || (setup_r == SETUP_SCAN && !scan_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r      <= SETUP_IDLE;
      continuing_r <= '0;
    end else begin
      case (setup_r)
        SETUP_IDLE: begin
          if (domain_fire) begin
            setup_r <= SETUP_ROWS;
            // The domain after a segment loads the tiles that the segment rendered
            continuing_r[domain.copy] <= domain.segment;
          end
        end
        SETUP_ROWS:  setup_r <= SETUP_END;
        SETUP_END:   setup_r <= SETUP_COUNT;
        SETUP_COUNT: setup_r <= scan_r ? SETUP_SCAN : SETUP_WALK;
        SETUP_SCAN:  if (!scan_busy) setup_r <= SETUP_WALK;
        default:     if (!walk_busy && !filter_busy) setup_r <= SETUP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    logic [8:0] strip_end;
    case (setup_r)
      SETUP_IDLE: begin
        if (domain_fire) begin
          domain_copy_r <= domain.copy;
          domain_index_r <= domain.index;
          domain_strip_r <= domain.strip;
          domain_final_r <= domain.final_segment;
          order_r <= i_rnd_pass[domain.copy].desc.tile_order;
          tiles_x_r <= i_rnd_pass[domain.copy].derived.tiles_x;
          tiles_y_r <= i_rnd_pass[domain.copy].derived.tiles_y;
          strip_rows_r <= i_rnd_pass[domain.copy].desc.strip_rows;
          domain_layout_r <= layouts_of(i_rnd_pass[domain.copy]);
          loaded_r <= continuing_r[domain.copy];
          scan_r <= domain.segment;
          header_base_r <= i_rnd_pass[domain.copy].desc.header_base;
          header_stride_r <= i_rnd_pass[domain.copy].derived.strip_header_stride;
          large_box_r <= {domain.large_y1, domain.large_x1, domain.large_y0, domain.large_x0};
        end
      end
      SETUP_ROWS: begin
        // A strip's first row lies inside the grid, so the product fits a row number
        row_first_r <= domain_strip_r ? row_t'(domain_index_r * row_t'(strip_rows_r)) : '0;
        header_offset_r <= domain_strip_r ? 40'(domain_index_r) * 40'(header_stride_r) : '0;
      end
      SETUP_END: begin
        area_r <= header_base_r + addr_t'(header_offset_r);
        first_tile_r <= tile_index_t'(row_first_r) * tile_index_t'(tiles_x_r);
        strip_end = 9'(row_first_r) + 9'(strip_rows_r);
        row_end_r <= (domain_strip_r && strip_end < 9'(tiles_y_r)) ? row_t'(strip_end) : tiles_y_r;
      end
      default: ;
    endcase
  end

  // Forward the domain to the list reader
  bkn_fifo #(
      .WIDTH($bits(domain_t)),
      .DEPTH(2)
  ) u_reader_domain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(domain_fire),
      .o_push_ready(reader_push_ready),
      .i_push_data (domain),
      .o_pop_valid (o_reader_domain_valid),
      .i_pop_ready (i_reader_domain_ready),
      .o_pop_data  (o_reader_domain),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // -------------------------------------------------------------------------
  // Walk

  logic walk_valid, walk_ready, walk_last;
  logic [TILE_COORD_WIDTH-1:0] walk_x, walk_y;
  logic [TILE_INDEX_WIDTH:0] walk_tiles;
  logic [TILE_INDEX_WIDTH:0] walk_left;

  // Tile count of the domain, taken by the walk at its start
  always_comb begin
    logic [TILE_COORD_WIDTH:0] rows;
    rows       = row_end_r - row_first_r;
    walk_tiles = (TILE_INDEX_WIDTH + 1)'(rows) * (TILE_INDEX_WIDTH + 1)'(tiles_x_r);
  end

  bkn_tile_sched_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_order     (order_r),
      .i_width     (tiles_x_r),
      .i_row_first (row_first_r),
      .i_row_end   (row_end_r),
      .i_strip_rows(strip_rows_r),
      .i_tiles     (walk_tiles),
      .o_busy      (walk_busy),
      .o_left      (walk_left),
      .o_tile_valid(walk_valid),
      .i_tile_ready(walk_ready),
      .o_tile_x    (walk_x),
      .o_tile_y    (walk_y),
      .o_tile_last (walk_last)
  );

  // -------------------------------------------------------------------------
  // Segment scan and tile filter

  logic lookup_keep, lookup_loaded;
  logic f1_valid_r, f2_valid_r;
  logic f1_last_r, f2_last_r;
  logic [TILE_COORD_WIDTH-1:0] f1_x_r, f1_y_r, f2_x_r, f2_y_r;
  logic [TILE_INDEX_WIDTH:0] kept_r;
  tile_index_t f1_index;

  bkn_tile_sched_scan u_scan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (setup_r == SETUP_COUNT && scan_r),
      .i_copy           (domain_copy_r),
      .i_area           (area_r),
      .i_row_first      (row_first_r),
      .i_width          (tiles_x_r),
      .i_tiles          (walk_tiles),
      .i_large_box      (large_box_r),
      .i_continuing     (loaded_r),
      .o_busy           (scan_busy),
      .o_kept           (scan_kept),
      .o_scan_req_valid (o_scan_req_valid),
      .i_scan_req_ready (i_scan_req_ready),
      .o_scan_req       (o_scan_req),
      .i_scan_data_valid(i_scan_data_valid),
      .i_scan_entries   (i_scan_entries),
      .i_lookup_valid   (f1_valid_r),
      .i_lookup_copy    (domain_copy_r),
      .i_lookup_tile    (f1_index - first_tile_r),
      .o_lookup_keep    (lookup_keep),
      .o_lookup_loaded  (lookup_loaded),
      .i_mark           (f2_valid_r && scan_r && scan_kept == '0 && f2_last_r)
  );

  // Take a walk tile only with room for every tile in the filter
  logic tile_valid, tile_pop;
  logic [2:0] tile_count;
  walk_tile_t tile;

  assign walk_ready  = 32'(tile_count) + 32'(f1_valid_r) + 32'(f2_valid_r) < TILE_QUEUE;
  assign filter_busy = f1_valid_r || f2_valid_r;
  assign f1_index    = tile_index_t'(f1_y_r) * tile_index_t'(tiles_x_r) + tile_index_t'(f1_x_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f2_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= walk_valid && walk_ready;
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f1_x_r    <= walk_x;
    f1_y_r    <= walk_y;
    f1_last_r <= walk_last;
    f2_x_r    <= f1_x_r;
    f2_y_r    <= f1_y_r;
    f2_last_r <= f1_last_r;
  end

  // A segment keeps the tiles that its scan marked, and the walk's last tile when it
  // marked none, so that the domain still ends and is released. That tile is marked in
  // the map, because later segments must load it.
  logic filter_keep, filter_loaded, filter_domain_last;
  walk_tile_t walk_tile;

  always_comb begin
    filter_keep        = 1'b1;
    filter_loaded      = 1'b0;
    filter_domain_last = f2_last_r;
    if (scan_r) begin
      filter_keep   = lookup_keep || (scan_kept == '0 && f2_last_r);
      filter_loaded = lookup_loaded;
      if (scan_kept != '0) filter_domain_last = kept_r + 1'b1 == scan_kept;
    end else if (loaded_r) begin
      filter_loaded = lookup_keep || lookup_loaded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_start) kept_r <= '0;
    else if (f2_valid_r && filter_keep) kept_r <= kept_r + 1'b1;
  end

  always_comb begin
    walk_tile               = '0;
    walk_tile.x             = f2_x_r;
    walk_tile.y             = f2_y_r;
    walk_tile.width         = tiles_x_r;
    walk_tile.copy          = domain_copy_r;
    walk_tile.domain        = domain_index_r;
    walk_tile.segment_final = domain_strip_r ? !scan_r : domain_final_r;
    walk_tile.loaded        = filter_loaded;
    walk_tile.domain_last   = filter_domain_last;
    walk_tile.pass_last     = filter_domain_last && domain_final_r;
    walk_tile.layout        = domain_layout_r;
  end

  bkn_fifo #(
      .WIDTH($bits(walk_tile_t)),
      .DEPTH(TILE_QUEUE)
  ) u_tiles (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(f2_valid_r && filter_keep),
      // verilator lint_off PINCONNECTEMPTY
      // The filter takes walk tiles only against room, counted here
      .o_push_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_push_data (walk_tile),
      .o_pop_valid (tile_valid),
      .i_pop_ready (tile_pop),
      .o_pop_data  (tile),
      .o_count     (tile_count)
  );

  // -------------------------------------------------------------------------
  // Slot allocation

  // A tile opens with a colour slot and a depth-stencil slot, each taken by its own footprint
  layouts_t pending_layout;
  logic [SLOT_KINDS-1:0] switch_ahead;
  logic [SLOT_KINDS-1:0] few_left;
  logic [SLOT_KINDS-1:0] found;
  tile_slot_t [SLOT_KINDS-1:0] kind_slot;
  logic [SLOT_KINDS-1:0] free_valid;
  tile_slot_t [SLOT_KINDS-1:0] free_slot;
  logic [SLOT_KINDS-1:0][TILE_SLOT_COUNT-1:0] used;
  logic allocate;

  assign pending_layout = layouts_of(i_rnd_pass[domain.copy]);

  for (genvar kind = 0; kind < SLOT_KINDS; kind++) begin : g_kind
    assign switch_ahead[kind] = (domain_valid && (pending_layout[kind] != tile.layout[kind]))
        || ((setup_r != SETUP_IDLE) && (domain_layout_r[kind] != tile.layout[kind]));
    assign few_left[kind] = (domain_layout_r[kind] != tile.layout[kind])
        || (walk_left <= (TILE_INDEX_WIDTH + 1)'(1 << tile.layout[kind]));

    bkn_tile_sched_slots #(
        .TILE_SLOT_COUNT(TILE_SLOT_COUNT)
    ) u_slots (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_tile_valid  (tile_valid),
        .i_layout      (tile.layout[kind]),
        .i_switch_ahead(switch_ahead[kind]),
        .i_few_left    (few_left[kind]),
        .o_found       (found[kind]),
        .o_slot        (kind_slot[kind]),
        .i_allocate    (allocate),
        .i_free_valid  (free_valid[kind]),
        .i_free        (free_slot[kind]),
        .o_used        (used[kind])
    );
  end

  logic job_push_ready, prep_push_ready, store_push_ready;
  tile_slot_t slot;
  tile_job_t job;
  marked_job_t marked_job;
  store_entry_t store_entry;

  assign allocate = tile_valid && (found == '1) && job_push_ready && prep_push_ready
      && store_push_ready;
  assign tile_pop = allocate;
  assign slot = kind_slot[KIND_COLOR];

  always_comb begin
    job = '0;
    job.copy = tile.copy;
    job.slot = slot;
    job.zs_slot = kind_slot[KIND_ZS];
    job.tile = tile_index_t'(tile.y) * tile_index_t'(tile.width) + tile_index_t'(tile.x);
    job.tile_x = tile.x;
    job.tile_y = tile.y;
    job.domain = tile.domain;
    job.segment_final = tile.segment_final;
    job.loaded = tile.loaded;
    marked_job.job = job;
    marked_job.mark.domain_last = tile.domain_last;
    marked_job.mark.pass_last = tile.pass_last;
    store_entry.job = job;
    store_entry.pass_last = tile.pass_last;
  end

  // Give a colour slot back when its store has read it out
  assign free_valid[KIND_COLOR] = i_slot_free_valid;
  assign free_slot[KIND_COLOR]  = i_slot_free;

  // Give a depth-stencil slot back once its tile has ended in the depth unit, and for a tile that
  // stores depth once its store has read it out. The end is taken END_DELAY clocks late, so that
  // the last hierarchical-Z writes and count falls of the tile land before its blocks turn fresh.
  logic [END_DELAY-1:0] end_valid_r;
  tile_slot_t [END_DELAY-1:0] end_slot_r;
  logic [TILE_SLOT_COUNT-1:0] zs_ended_r;
  logic [TILE_SLOT_COUNT-1:0] zs_store_wait_r;
  logic [TILE_SLOT_COUNT-1:0] color_stores_depth_r;
  tile_slot_t [TILE_SLOT_COUNT-1:0] zs_of_color_r;
  logic [TILE_SLOT_COUNT-1:0] zs_free_ready;
  tile_slot_t zs_free_index;
  logic stores_depth;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the depth fields of the pass are read here
    pass_t pass;
    // verilator lint_on UNUSEDSIGNAL
    pass = i_rnd_pass[tile.copy];
    stores_depth = (pass.desc.depth_format != DEPTH_NONE)
        && (!tile.segment_final || !pass.desc.depth_discard);
  end

  always_comb begin
    zs_free_ready = used[KIND_ZS] & zs_ended_r & ~zs_store_wait_r;
    zs_free_index = lowest_slot(TILE_SLOTS'(zs_free_ready));
  end

  assign free_valid[KIND_ZS] = (zs_free_ready != '0);
  assign free_slot[KIND_ZS]  = zs_free_index;
  assign o_zs_free_valid     = free_valid[KIND_ZS];
  assign o_zs_free           = zs_free_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= '0;
    end else begin
      end_valid_r <= {end_valid_r[END_DELAY-2:0], i_zs_end_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    end_slot_r <= {end_slot_r[END_DELAY-2:0], i_zs_end};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zs_ended_r      <= '0;
      zs_store_wait_r <= '0;
    end else begin
      if (free_valid[KIND_ZS]) zs_ended_r[slot_index_t'(zs_free_index)] <= 1'b0;
      if (end_valid_r[END_DELAY-1]) zs_ended_r[slot_index_t'(end_slot_r[END_DELAY-1])] <= 1'b1;
      // A tile that stores depth holds its depth-stencil slot until its colour slot is freed
      if (i_slot_free_valid && color_stores_depth_r[slot_index_t'(i_slot_free)]) begin
        zs_store_wait_r[slot_index_t'(zs_of_color_r[slot_index_t'(i_slot_free)])] <= 1'b0;
      end
      if (allocate) begin
        zs_ended_r[slot_index_t'(kind_slot[KIND_ZS])]      <= 1'b0;
        zs_store_wait_r[slot_index_t'(kind_slot[KIND_ZS])] <= stores_depth;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      zs_of_color_r[slot_index_t'(slot)]        <= kind_slot[KIND_ZS];
      color_stores_depth_r[slot_index_t'(slot)] <= stores_depth;
    end
  end

  // -------------------------------------------------------------------------
  // Jobs out

  marked_job_t  job_out;
  store_entry_t store_out;

  bkn_fifo #(
      .WIDTH($bits(marked_job_t)),
      .DEPTH(2)
  ) u_job (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(job_push_ready),
      .i_push_data (marked_job),
      .o_pop_valid (o_job_valid),
      .i_pop_ready (i_job_ready),
      .o_pop_data  (job_out),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_job      = job_out.job;
  assign o_job_mark = job_out.mark;

  // Hold loads and stores of a pass until the previous pass is stored when the two share a
  // target or depth region
  logic [PASS_COPIES-1:0] hold;
  logic prep_valid;
  logic prep_loads;
  logic prep_held;

  bkn_tile_sched_hold #(
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT)
  ) u_hold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rnd_valid      (i_rnd_valid),
      .i_rnd_pass       (i_rnd_pass),
      .i_domain_fire    (domain_fire),
      .i_domain_copy    (domain.copy),
      .i_allocate       (allocate),
      .i_allocate_slot  (slot),
      .i_allocate_copy  (tile.copy),
      .i_slot_done_valid(i_slot_done_valid),
      .i_slot_done      (i_slot_done),
      .o_slot_done_valid(o_slot_done_valid),
      .o_slot_done      (o_slot_done),
      .o_hold           (hold)
  );

  // Find at allocation whether the prep loads, so that the prep outputs do not hang on the pass
  // state inputs
  prep_entry_t prep_entry;
  prep_entry_t prep_out;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the load actions of the pass are read here
    pass_t pass;
    // verilator lint_on UNUSEDSIGNAL
    pass = i_rnd_pass[tile.copy];
    prep_loads = tile.loaded || ((pass.desc.depth_format != DEPTH_NONE) && pass.desc.depth_load);
    for (int target = 0; target < MAX_TARGETS; target++) begin
      if ((2'(target) <= pass.desc.targets_m1) && pass.desc.target[target].load) prep_loads = 1'b1;
    end
    prep_entry.job   = job;
    prep_entry.loads = prep_loads;
  end

  assign o_prep = prep_out.job;
  assign prep_held = prep_out.loads && hold[o_prep.copy];
  assign o_prep_valid = prep_valid && !prep_held;

  bkn_fifo #(
      .WIDTH($bits(prep_entry_t)),
      .DEPTH(2)
  ) u_prep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(prep_push_ready),
      .i_push_data (prep_entry),
      .o_pop_valid (prep_valid),
      .i_pop_ready (i_prep_ready && !prep_held),
      .o_pop_data  (prep_out),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  bkn_fifo #(
      .WIDTH($bits(store_entry_t)),
      .DEPTH(2)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(store_push_ready),
      .i_push_data (store_entry),
      .o_pop_valid (o_store_job_valid),
      .i_pop_ready (i_store_job_ready),
      .o_pop_data  (store_out),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_store_job = store_out.job;

  // Send the end of a copy's store jobs one clock after the handshake of its last job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_store_end_valid <= 1'b0;
    end else begin
      o_store_end_valid <= o_store_job_valid && i_store_job_ready && store_out.pass_last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_store_end <= store_out.job.copy;
  end

`ifdef BKN_ASSERT
  // Domains arrive for live copies
  a_domain_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) domain_fire |-> i_rnd_valid[domain.copy]);

  // A tile end names a depth-stencil slot in use that has not ended yet
  a_end_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid_r[END_DELAY-1] |-> used[KIND_ZS][slot_index_t'(end_slot_r[END_DELAY-1])]
      && !zs_ended_r[slot_index_t'(end_slot_r[END_DELAY-1])]);

  // A colour slot outlives the depth-stencil slot of a tile that stores depth
  a_depth_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_free_valid && color_stores_depth_r[slot_index_t'(i_slot_free)]
      |-> used[KIND_ZS][slot_index_t'(zs_of_color_r[slot_index_t'(i_slot_free)])]);

  // Outputs hold until taken
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      {o_job, o_job_mark}
  ));
  a_prep_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prep_valid && !i_prep_ready |=> o_prep_valid && $stable(
      o_prep
  ));
  a_store_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_job_valid && !i_store_job_ready |=> o_store_job_valid && $stable(
      o_store_job
  ));
  a_reader_domain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reader_domain_valid && !i_reader_domain_ready |=> o_reader_domain_valid && $stable(
      o_reader_domain
  ));

  // A segment's walk keeps exactly the tiles that its scan counted
  a_kept_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f2_valid_r && f2_last_r && scan_r && scan_kept != '0 |-> kept_r + (TILE_INDEX_WIDTH + 1)'(filter_keep) == scan_kept);

  // The filter never pushes into a full tile queue
  a_tile_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f2_valid_r |-> 32'(tile_count) < TILE_QUEUE);

  // A strip domain lies inside the grid
  a_strip_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_r == SETUP_COUNT |-> row_first_r < row_end_r && row_end_r <= tiles_y_r);
`endif

endmodule
