// List reader

module bkn_list_reader
  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned TILE_CONTEXTS = 16,
    parameter int unsigned DOMAINS = 4,
    parameter int unsigned SEGMENTS = 64,
    parameter int unsigned LARGE_SEGMENTS = 32,
    parameter int unsigned SEGMENT_CAP = 8,
    parameter int unsigned LARGE_SEGMENT_CAP = 4,
    parameter int unsigned OUTSTANDING = 64,
    parameter int unsigned GROUPS = 64,
    parameter int unsigned RECORD_BEATS = 256,
    parameter int unsigned ID_BEATS = 128,
    parameter int unsigned PAIR_QUEUE = 256,
    parameter int unsigned OPEN_TILES = 16,
    parameter int unsigned OPEN_GROUPS = 16,
    parameter int unsigned KEY_WINDOW = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Rendering copies of the pass state
    input  logic       [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t      [PASS_COPIES-1:0] i_rnd_pass,
    // Domains from the scheduler, each ahead of its jobs
    input  logic                         i_reader_domain_valid,
    output logic                         o_reader_domain_ready,
    input  domain_t                      i_reader_domain,
    // Tiles in visit order
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  tile_job_t                    i_job,
    input  job_mark_t                    i_job_mark,
    // Slots cleared or loaded: a tile joins the rotation only once its slot is ready
    input  logic          [TILE_SLOTS-1:0] i_slot_ready,
    // Header scan of the scheduler, sharing the read client
    input  logic                         i_scan_req_valid,
    output logic                         o_scan_req_ready,
    input  mem_req_t                     i_scan_req,
    output logic                         o_scan_data_valid,
    output logic       [  HEADER_LANES-1:0] o_scan_entries,
    // Read client list
    output logic                         o_list_rd_req_valid,
    input  logic                         i_list_rd_req_ready,
    output mem_req_t                     o_list_rd_req,
    input  logic                         i_list_rd_data_valid,
    output logic                         o_list_rd_data_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // An error response starts an abort elsewhere, and its data is read as it comes
    input  mem_rdata_t                   i_list_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Triangle-tile pairs
    output logic                         o_pair_valid,
    input  logic                         i_pair_ready,
    output pair_t                        o_pair,
    // Pool range of each domain once it has been read
    output logic                         o_release_valid,
    output release_t                     o_release
);

  localparam int unsigned CONTEXT_INDEX_WIDTH = $clog2(TILE_CONTEXTS);
  localparam int unsigned DOMAIN_INDEX_WIDTH = (DOMAINS > 1) ? $clog2(DOMAINS) : 1;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SOURCE_HEADER = 0;
  localparam int unsigned SOURCE_TILE = 1;
  localparam int unsigned SOURCE_LARGE = 2;
  localparam int unsigned SOURCE_RECORD = 3;
  localparam int unsigned SOURCE_SCAN = 4;
  localparam int unsigned HEADER_BEATS = GRANULE_BYTES / 32;
  localparam int unsigned HEADER_SHIFT = $clog2(TILE_HEADER_BYTES);
  localparam int unsigned CHUNK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int unsigned UNIT_SHIFT = $clog2(POOL_UNIT_BYTES);

  if (TILE_CONTEXTS > MAX_CONTEXTS || (TILE_CONTEXTS & (TILE_CONTEXTS - 1)) != 0 || TILE_CONTEXTS < 2)
  begin : g_context_check
    $error("bkn_list_reader: TILE_CONTEXTS must be a power of two from 2 to MAX_CONTEXTS");
  end
  if (DOMAINS > MAX_DOMAINS || (DOMAINS & (DOMAINS - 1)) != 0 || DOMAINS < 2) begin : g_domain_check
    $error("bkn_list_reader: DOMAINS must be a power of two from 2 to MAX_DOMAINS");
  end
  if ((1 << HEADER_GEN_WIDTH) <= TILE_CONTEXTS + 1) begin : g_gen_check
    $error("bkn_list_reader: header generations must outnumber the contexts");
  end

  typedef logic [CONTEXT_INDEX_WIDTH:0] context_pointer_t;
  typedef logic [CONTEXT_INDEX_WIDTH-1:0] context_index_t;
  typedef logic [DOMAIN_INDEX_WIDTH-1:0] domain_index_t;

  // -------------------------------------------------------------------------
  // Domain table

  logic [DOMAINS-1:0] dom_valid, dom_known;
  domain_info_t [DOMAINS-1:0] dom_info;
  chunk_t [DOMAINS-1:0] dom_large_chunk;
  count_t [DOMAINS-1:0] dom_large_count;
  logic dom_job_valid;
  domain_index_t dom_job;
  logic dom_ask_valid, dom_ask;
  domain_index_t dom_ask_index;
  logic dom_large_write;
  domain_index_t dom_large_index;
  chunk_t dom_large_chunk_in;
  count_t dom_large_count_in;
  logic domain_done_valid;
  domain_index_t dom_oldest;
  domain_slot_t domain_done;
  logic job_fire;

  bkn_list_reader_domains #(
      .DOMAINS(DOMAINS)
  ) u_domains (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rnd_pass       (i_rnd_pass),
      .i_domain_valid   (i_reader_domain_valid),
      .o_domain_ready   (o_reader_domain_ready),
      .i_domain         (i_reader_domain),
      .o_valid          (dom_valid),
      .o_info           (dom_info),
      .o_large_known    (dom_known),
      .o_large_chunk    (dom_large_chunk),
      .o_large_count    (dom_large_count),
      .o_job_valid      (dom_job_valid),
      .o_job_domain     (dom_job),
      .i_job_domain_last(job_fire && i_job_mark.domain_last),
      .o_ask_valid      (dom_ask_valid),
      .o_ask_domain     (dom_ask_index),
      .i_ask_taken      (dom_ask),
      .i_large_valid    (dom_large_write),
      .i_large_domain   (dom_large_index),
      .i_large_chunk    (dom_large_chunk_in),
      .i_large_count    (dom_large_count_in),
      .i_done_valid     (domain_done_valid),
      .i_done_domain    (domain_index_t'(domain_done)),
      .o_release_valid  (o_release_valid),
      .o_release        (o_release),
      .o_oldest         (dom_oldest)
  );

  // -------------------------------------------------------------------------
  // Contexts, one per tile from its job to the end of its merge. Tiles end out of order, so a
  // context is taken from a free mask, and a ring of positions keeps the job order for the
  // header reads, the list starts and the admission to the rotation.

  context_pointer_t alloc_r, header_r, tile_start_r, large_start_r, admit_r;
  logic [TILE_CONTEXTS-1:0] busy_r;
  context_index_t [TILE_CONTEXTS-1:0] position_r;
  tile_job_t [TILE_CONTEXTS-1:0] ctx_job_r;
  job_mark_t [TILE_CONTEXTS-1:0] ctx_mark_r;
  domain_slot_t [TILE_CONTEXTS-1:0] ctx_domain_r;
  addr_t [TILE_CONTEXTS-1:0] ctx_header_r;
  logic [TILE_CONTEXTS-1:0] hdr_wait_r, hdr_known_r;
  header_gen_t [TILE_CONTEXTS-1:0] hdr_gen_r;
  logic [TILE_CONTEXTS-1:0][2:0] hdr_offset_r;
  chunk_t [TILE_CONTEXTS-1:0] tile_chunk_r;
  count_t [TILE_CONTEXTS-1:0] tile_count_r;

  context_index_t alloc_index;
  addr_t job_area;
  tile_index_t job_first;

  // Lowest free context
  always_comb begin
    alloc_index = '0;
    for (int c = TILE_CONTEXTS - 1; c >= 0; c--) begin
      if (!busy_r[c]) alloc_index = context_index_t'(c);
    end
  end

  assign job_area = dom_info[dom_job].area;
  assign job_first = dom_info[dom_job].first;
  assign o_job_ready = i_rst_n && busy_r != '1 && dom_job_valid;
  assign job_fire = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (job_fire) begin
      position_r[context_index_t'(alloc_r)] <= alloc_index;
      ctx_job_r[alloc_index] <= i_job;
      ctx_mark_r[alloc_index] <= i_job_mark;
      ctx_domain_r[alloc_index] <= domain_slot_t'(dom_job);
      ctx_header_r[alloc_index] <= job_area + addr_t'(HEADER_ARRAY_OFFSET) +
          (addr_t'(tile_index_t'(i_job.tile - job_first)) << HEADER_SHIFT);
    end
  end

  // -------------------------------------------------------------------------
  // Tile headers: bursts in raster order, shared beats otherwise

  logic win_valid_r;
  header_gen_t win_gen_r;
  beat_addr_t win_first_r;
  logic [3:0] win_beats_r, win_arrived_r;

  context_index_t header_index;
  logic header_pending, attach;
  beat_addr_t header_beat;
  beat_addr_t header_offset;
  logic [3:0] header_burst;
  logic [3:0] arrived_now;
  logic header_data_now;
  domain_index_t header_domain;

  assign header_index = position_r[context_index_t'(header_r)];
  assign header_pending = header_r != alloc_r;
  assign header_beat = ctx_header_r[header_index][AXI_ADDR_WIDTH-1:BEAT_SHIFT];
  assign header_offset = header_beat - win_first_r;
  assign header_domain = domain_index_t'(ctx_domain_r[header_index]);
  assign arrived_now = win_arrived_r + 4'(header_data_now);
  assign attach = header_pending && win_valid_r && header_beat >= win_first_r &&
      header_offset < beat_addr_t'(win_beats_r) && header_offset >= beat_addr_t'(arrived_now);

  always_comb begin
    beat_addr_t to_last;
    logic [3:0] to_granule;
    to_granule   = 4'(HEADER_BEATS) - 4'(header_beat[2:0]);
    to_last      = dom_info[header_domain].last_beat - header_beat;
    header_burst = 4'd1;
    if (dom_info[header_domain].raster)
      header_burst = (to_last < beat_addr_t'(to_granule)) ? 4'(to_last) + 4'd1 : to_granule;
  end

  // -------------------------------------------------------------------------
  // Chains of the tile lists and of the large list

  logic tile_start, large_start;
  context_index_t tile_start_index, large_start_index;
  domain_index_t large_start_domain;

  assign tile_start_index = position_r[context_index_t'(tile_start_r)];
  assign large_start_index = position_r[context_index_t'(large_start_r)];
  assign large_start_domain = domain_index_t'(ctx_domain_r[large_start_index]);
  assign tile_start = tile_start_r != alloc_r && hdr_known_r[tile_start_index];
  assign large_start = large_start_r != alloc_r && dom_known[large_start_domain];

  logic [1:0] chain_request_valid, chain_grant;
  context_t [1:0] chain_request_context;
  logic [1:0][SEGMENT_WIDTH-1:0] chain_request_segment;
  chunk_t [1:0] chain_request_chunk;
  logic [1:0] chain_data_valid;
  context_t [1:0] chain_key_context;
  unit_t [1:0] chain_key_start, chain_key_units;
  logic [1:0][TILE_CONTEXTS-1:0] head_valid, head_end;
  keyed_entry_t [1:0][TILE_CONTEXTS-1:0] head;
  logic [1:0] head_pop;
  context_t head_pop_context;
  context_t data_context;
  segment_t data_segment;
  logic [1:0] data_beat_low;

  for (genvar l = 0; l < 2; l++) begin : g_chain
    localparam int unsigned CHAIN_SEGMENT_WIDTH = $clog2((l == 0) ? SEGMENTS : LARGE_SEGMENTS);
    logic [CHAIN_SEGMENT_WIDTH-1:0] request_segment;
    logic start_valid;
    context_t start_context;
    chunk_t start_chunk;
    count_t start_count;
    domain_index_t key_domain;

    // Tile lists start from the tile's header, the large list from its domain's
    if (l == 0) begin : g_tile
      assign start_valid   = tile_start;
      assign start_context = context_t'(tile_start_index);
      assign start_chunk   = tile_chunk_r[tile_start_index];
      assign start_count   = tile_count_r[tile_start_index];
    end else begin : g_large
      assign start_valid   = large_start;
      assign start_context = context_t'(large_start_index);
      assign start_chunk   = dom_large_chunk[large_start_domain];
      assign start_count   = dom_large_count[large_start_domain];
    end

    assign chain_request_segment[l] = SEGMENT_WIDTH'(request_segment);
    assign key_domain = domain_index_t'(ctx_domain_r[context_index_t'(chain_key_context[l])]);
    assign chain_key_start[l] = dom_info[key_domain].pool_start;
    assign chain_key_units[l] = dom_info[key_domain].pool_units;

    bkn_list_reader_chain #(
        .CONTEXTS   (TILE_CONTEXTS),
        .SEGMENTS   ((l == 0) ? SEGMENTS : LARGE_SEGMENTS),
        .SEGMENT_CAP((l == 0) ? SEGMENT_CAP : LARGE_SEGMENT_CAP)
    ) u_chain (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_start_valid    (start_valid),
        .i_start_context  (start_context),
        .i_start_chunk    (start_chunk),
        .i_start_count    (start_count),
        .o_request_valid  (chain_request_valid[l]),
        .i_request_grant  (chain_grant[l]),
        .o_request_context(chain_request_context[l]),
        .o_request_segment(request_segment),
        .o_request_chunk  (chain_request_chunk[l]),
        .i_data_valid     (chain_data_valid[l]),
        .i_data_context   (data_context),
        .i_data_segment   (CHAIN_SEGMENT_WIDTH'(data_segment)),
        .i_data_beat      (data_beat_low),
        .i_data           (i_list_rd_data.data),
        .o_key_context    (chain_key_context[l]),
        .i_key_start      (chain_key_start[l]),
        .i_key_units      (chain_key_units[l]),
        .o_head_valid     (head_valid[l]),
        .o_head_end       (head_end[l]),
        .o_head           (head[l]),
        .i_head_pop       (head_pop[l]),
        .i_head_pop_context(head_pop_context)
    );
  end

  // -------------------------------------------------------------------------
  // Merge, grouping and output

  logic merge_item_push, merge_item_room;
  pair_item_t merge_item;
  logic group_read_push, group_read_room;
  group_read_t group_read;
  logic group_write;
  group_id_t group_write_id;
  group_t group_write_data;
  logic [GROUP_WIDTH:0] group_free;
  ring_pos_t record_free, id_free;
  logic admit_valid, admit;
  context_index_t admit_index;
  out_job_t admit_job;
  logic context_done;
  context_t done_context;
  logic record_write, id_write;

  // The next tile in job order joins the rotation once both its lists have started and its
  // slot is ready
  assign admit_index = position_r[context_index_t'(admit_r)];
  assign admit_valid = admit_r != tile_start_r && admit_r != large_start_r && i_slot_ready[ctx_job_r[admit_index].slot];
  assign admit_job.job = ctx_job_r[admit_index];
  assign admit_job.domain_last = ctx_mark_r[admit_index].domain_last;
  assign admit_job.domain = ctx_domain_r[admit_index];

  bkn_list_reader_merge #(
      .CONTEXTS    (TILE_CONTEXTS),
      .DOMAINS     (DOMAINS),
      .OPEN_TILES  (OPEN_TILES),
      .GROUPS      (GROUPS),
      .OPEN_GROUPS (OPEN_GROUPS),
      .KEY_WINDOW  (KEY_WINDOW),
      .RECORD_BEATS(RECORD_BEATS),
      .ID_BEATS    (ID_BEATS)
  ) u_merge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_admit_valid      (admit_valid),
      .i_admit_context    (context_t'(admit_index)),
      .i_admit_job        (admit_job),
      .o_admit            (admit),
      .i_oldest_domain   (domain_slot_t'(dom_oldest)),
      .i_tile_valid      (head_valid[0]),
      .i_tile_end        (head_end[0]),
      .i_tile            (head[0]),
      .i_large_valid     (head_valid[1]),
      .i_large_end       (head_end[1]),
      .i_large           (head[1]),
      .o_tile_pop        (head_pop[0]),
      .o_large_pop       (head_pop[1]),
      .o_pop_context     (head_pop_context),
      .o_context_done    (context_done),
      .o_done_context    (done_context),
      .o_item_push       (merge_item_push),
      .i_item_room       (merge_item_room),
      .o_item            (merge_item),
      .o_group_read_push (group_read_push),
      .i_group_read_room (group_read_room),
      .o_group_read      (group_read),
      .o_group_write     (group_write),
      .o_group_write_id  (group_write_id),
      .o_group_write_data(group_write_data),
      .i_group_free      (group_free),
      .i_record_free     (record_free),
      .i_id_free         (id_free)
  );

  bkn_list_reader_out #(
      .GROUPS      (GROUPS),
      .RECORD_BEATS(RECORD_BEATS),
      .ID_BEATS    (ID_BEATS),
      .PAIR_QUEUE  (PAIR_QUEUE),
      .DOMAINS     (DOMAINS)
  ) u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rnd_pass         (i_rnd_pass),
      .i_item_push        (merge_item_push),
      .o_item_room        (merge_item_room),
      .i_item             (merge_item),
      .i_group_write      (group_write),
      .i_group_write_id   (group_write_id),
      .i_group_write_data (group_write_data),
      .o_group_free       (group_free),
      .o_record_free      (record_free),
      .o_id_free          (id_free),
      .i_record_write     (record_write),
      .i_id_write         (id_write),
      .i_beat             (i_list_rd_data.data),
      .o_pair_valid       (o_pair_valid),
      .i_pair_ready       (i_pair_ready),
      .o_pair             (o_pair),
      .o_domain_done_valid(domain_done_valid),
      .o_domain_done      (domain_done)
  );

  // Groups waiting for their reads
  logic group_read_valid, group_read_pop;
  group_read_t group_head;
  slot_mask_t record_issued_r, record_run_mask;
  logic record_done;

  bkn_fifo #(
      .WIDTH($bits(group_read_t)),
      .DEPTH(4)
  ) u_group_reads (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(group_read_push),
      .o_push_ready(group_read_room),
      .i_push_data (group_read),
      .o_pop_valid (group_read_valid),
      .i_pop_ready (group_read_pop),
      .o_pop_data  (group_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces this queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // -------------------------------------------------------------------------
  // Read requests: one source a clock, round robin

  logic [SOURCES-1:0] source_valid, source_grant;
  mem_req_t [SOURCES-1:0] source_req;
  read_t [SOURCES-1:0] source_read;
  logic [$clog2(SOURCES)-1:0] grant_index;
  logic req_valid_r;
  mem_req_t req_r;
  logic order_ready, load;
  read_t order_push_data;

  assign source_valid[SOURCE_HEADER] = dom_ask_valid || (header_pending && !attach);
  assign source_valid[SOURCE_TILE]   = chain_request_valid[0];
  assign source_valid[SOURCE_LARGE]  = chain_request_valid[1];
  assign source_valid[SOURCE_RECORD] = group_read_valid;
  assign source_valid[SOURCE_SCAN]   = i_scan_req_valid;

  always_comb begin
    domain_index_t chunk_domain;
    source_req  = '0;
    source_read = '0;

    // Large-list header first, then the next tile header
    if (dom_ask_valid) begin
      source_req[SOURCE_HEADER].addr    = dom_info[dom_ask_index].area;
      source_read[SOURCE_HEADER].kind   = READ_LARGE_HEADER;
      source_read[SOURCE_HEADER].domain = domain_slot_t'(dom_ask_index);
    end else begin
      source_req[SOURCE_HEADER].addr      = addr_t'(header_beat) << BEAT_SHIFT;
      source_req[SOURCE_HEADER].beats_m1  = 3'(header_burst - 4'd1);
      source_read[SOURCE_HEADER].kind     = READ_HEADER;
      source_read[SOURCE_HEADER].gen      = win_gen_r + 1'b1;
      source_read[SOURCE_HEADER].beats_m1 = 3'(header_burst - 4'd1);
    end

    for (int l = 0; l < 2; l++) begin
      int unsigned s;
      s = (l == 0) ? SOURCE_TILE : SOURCE_LARGE;
      chunk_domain = domain_index_t'(ctx_domain_r[context_index_t'(chain_request_context[l])]);
      source_req[s].addr = dom_info[chunk_domain].pool_base + (addr_t'(chain_request_chunk[l]) << CHUNK_SHIFT);
      source_req[s].beats_m1 = 3'(CHUNK_BEATS - 1);
      source_read[s].kind = READ_CHUNK;
      source_read[s].tile_context = chain_request_context[l];
      source_read[s].large_list = l[0];
      source_read[s].segment = chain_request_segment[l];
      source_read[s].beats_m1 = 3'(CHUNK_BEATS - 1);
    end

    // One burst per run of slots within a granule, the last high run carrying the IDs along,
    // then the ID beats if no run has brought them
    begin
      slot_mask_t left;
      block_beat_t first, last;
      logic high, any_low, any_high, run;
      left     = group_head.mask & ~record_issued_r;
      any_low  = group_head.mask[LOW_SLOTS-1:0] != '0;
      any_high = group_head.mask[RECORDS_PER_BLOCK-1:LOW_SLOTS] != '0;
      run      = left != '0;
      first    = any_low ? block_beat_t'(LOW_ID_BEAT) : block_beat_t'(HIGH_ID_BEAT);
      for (int slot = RECORDS_PER_BLOCK - 1; slot >= 0; slot--) begin
        if (left[slot]) first = block_beat_t'(slot);
      end
      high = 32'(first) >= LOW_SLOTS;
      last = first;
      for (int slot = 1; slot < RECORDS_PER_BLOCK; slot++) begin
        if (32'(slot) > 32'(first) && 32'(last) + 1 == 32'(slot) && left[slot] && (32'(slot) >= LOW_SLOTS) == high)
          last = block_beat_t'(slot);
      end
      if (!run) last = any_high ? block_beat_t'(HIGH_ID_BEAT) : block_beat_t'(LOW_ID_BEAT);
      else if (32'(last) == RECORDS_PER_BLOCK - 1) last = block_beat_t'(HIGH_ID_BEAT);
      record_run_mask = '0;
      for (int slot = 0; slot < RECORDS_PER_BLOCK; slot++) begin
        record_run_mask[slot] = run && 32'(slot) >= 32'(first) && 32'(slot) <= 32'(last);
      end
      record_done = !run || (32'(last) == HIGH_ID_BEAT && (left & ~record_run_mask) == '0);
      source_read[SOURCE_RECORD].kind = READ_RECORD;
      source_read[SOURCE_RECORD].first = first;
      source_read[SOURCE_RECORD].beats_m1 = 3'(last - first);
      source_read[SOURCE_RECORD].low_ids = any_low;
    end
    source_req[SOURCE_RECORD].addr = dom_info[domain_index_t'(group_head.domain)].pool_base +
        (addr_t'(group_head.block) << UNIT_SHIFT) +
        (addr_t'(source_read[SOURCE_RECORD].first) << BEAT_SHIFT);
    source_req[SOURCE_RECORD].beats_m1 = source_read[SOURCE_RECORD].beats_m1;

    source_req[SOURCE_SCAN]           = i_scan_req;
    source_read[SOURCE_SCAN].kind     = READ_SCAN;
    source_read[SOURCE_SCAN].beats_m1 = i_scan_req.beats_m1;
  end

  assign load = (!req_valid_r || i_list_rd_req_ready) && order_ready && source_valid != '0;

  bkn_arb_rr #(
      .N(SOURCES)
  ) u_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (source_valid),
      .i_accept     (load),
      .o_grant      (source_grant),
      .o_grant_index(grant_index)
  );

  assign order_push_data = source_read[grant_index];
  assign chain_grant[0]  = load && source_grant[SOURCE_TILE];
  assign chain_grant[1]  = load && source_grant[SOURCE_LARGE];
  assign dom_ask         = load && source_grant[SOURCE_HEADER] && dom_ask_valid;
  assign group_read_pop  = load && source_grant[SOURCE_RECORD] && record_done;
  assign o_scan_req_ready = load && source_grant[SOURCE_SCAN];

  logic header_grant;
  assign header_grant = load && source_grant[SOURCE_HEADER] && !dom_ask_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      record_issued_r <= '0;
    end else begin
      if (load) req_valid_r <= 1'b1;
      else if (i_list_rd_req_ready) req_valid_r <= 1'b0;
      if (load && source_grant[SOURCE_RECORD])
        record_issued_r <= record_done ? '0 : record_issued_r | record_run_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) req_r <= source_req[grant_index];
  end

  assign o_list_rd_req_valid = req_valid_r;
  assign o_list_rd_req       = req_r;

  // -------------------------------------------------------------------------
  // Reads in flight and their data

  logic order_valid;
  read_t order_head;
  logic [2:0] data_count_r;
  logic data_fire, data_last;
  block_beat_t record_beat;

  bkn_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(OUTSTANDING)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(load),
      .o_push_ready(order_ready),
      .i_push_data (order_push_data),
      .o_pop_valid (order_valid),
      .i_pop_ready (data_fire && data_last),
      .o_pop_data  (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces this queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_list_rd_data_ready = i_rst_n;
  assign data_fire = i_list_rd_data_valid && o_list_rd_data_ready;
  assign data_last = data_count_r == order_head.beats_m1;
  assign data_context = order_head.tile_context;
  assign data_segment = order_head.segment;
  assign data_beat_low = data_count_r[1:0];
  assign record_beat = order_head.first + block_beat_t'(data_count_r);

  assign chain_data_valid[0] = data_fire && order_head.kind == READ_CHUNK && !order_head.large_list;
  assign chain_data_valid[1] = data_fire && order_head.kind == READ_CHUNK && order_head.large_list;
  assign record_write        = data_fire && order_head.kind == READ_RECORD && 32'(record_beat) < LOW_ID_BEAT;
  // A group without low slots keeps only the high ID beat, also when a run brings both
  assign id_write = data_fire && order_head.kind == READ_RECORD &&
      (32'(record_beat) == HIGH_ID_BEAT || (32'(record_beat) == LOW_ID_BEAT && order_head.low_ids));
  assign dom_large_write = data_fire && order_head.kind == READ_LARGE_HEADER;
  assign dom_large_index = domain_index_t'(order_head.domain);
  assign dom_large_chunk_in = i_list_rd_data.data[CHUNK_WIDTH-1:0];
  assign dom_large_count_in = i_list_rd_data.data[32+:COUNT_WIDTH];
  assign header_data_now     = data_fire && order_head.kind == READ_HEADER && order_head.gen == win_gen_r;

  // Give the scan one flag per header of the beat: the tile has entries
  assign o_scan_data_valid = data_fire && order_head.kind == READ_SCAN;
  always_comb begin
    for (int k = 0; k < HEADER_LANES; k++) o_scan_entries[k] = i_list_rd_data.data[64*k+32+:32] != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_count_r <= '0;
    end else if (data_fire) begin
      data_count_r <= data_last ? '0 : data_count_r + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Context and header state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r       <= '0;
      header_r      <= '0;
      tile_start_r  <= '0;
      large_start_r <= '0;
      admit_r        <= '0;
      busy_r        <= '0;
      hdr_wait_r    <= '0;
      hdr_known_r   <= '0;
      win_valid_r   <= 1'b0;
      win_gen_r     <= '0;
      win_arrived_r <= '0;
    end else begin
      if (job_fire) begin
        alloc_r                  <= alloc_r + 1'b1;
        busy_r[alloc_index]      <= 1'b1;
        hdr_wait_r[alloc_index]  <= 1'b0;
        hdr_known_r[alloc_index] <= 1'b0;
      end
      if (admit) admit_r <= admit_r + 1'b1;
      if (context_done) busy_r[context_index_t'(done_context)] <= 1'b0;

      // Join the open burst or start a new one
      if (attach || header_grant) begin
        header_r                 <= header_r + 1'b1;
        hdr_wait_r[header_index] <= 1'b1;
      end
      if (header_grant) begin
        win_valid_r   <= 1'b1;
        win_gen_r     <= win_gen_r + 1'b1;
        win_arrived_r <= '0;
      end else if (header_data_now) begin
        win_arrived_r <= win_arrived_r + 1'b1;
      end

      // Capture each waiting context's header from its beat
      for (int c = 0; c < TILE_CONTEXTS; c++) begin
        if (data_fire && order_head.kind == READ_HEADER && hdr_wait_r[c] && hdr_gen_r[c] == order_head.gen &&
            hdr_offset_r[c] == data_count_r) begin
          hdr_wait_r[c]  <= 1'b0;
          hdr_known_r[c] <= 1'b1;
        end
      end

      if (tile_start) begin
        tile_start_r                  <= tile_start_r + 1'b1;
        hdr_known_r[tile_start_index] <= 1'b0;
      end
      if (large_start) large_start_r <= large_start_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_grant) begin
      win_first_r <= header_beat;
      win_beats_r <= header_burst;
    end
    if (attach || header_grant) begin
      hdr_gen_r[header_index]    <= header_grant ? win_gen_r + 1'b1 : win_gen_r;
      hdr_offset_r[header_index] <= header_grant ? 3'd0 : 3'(header_offset);
    end
    for (int c = 0; c < TILE_CONTEXTS; c++) begin
      if (data_fire && order_head.kind == READ_HEADER && hdr_wait_r[c] && hdr_gen_r[c] == order_head.gen &&
          hdr_offset_r[c] == data_count_r) begin
        tile_header_t header;
        header = tile_header_t'(i_list_rd_data.data[64*ctx_header_r[c][4:3]+:64]);
        tile_chunk_r[c] <= chunk_t'(header.head.chunk);
        tile_count_r[c] <= count_t'(header.count);
      end
    end
  end

`ifdef BKN_ASSERT
  // Jobs follow their domain, and their domain has come
  a_job_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_fire |-> dom_valid[dom_job] && i_job.copy == dom_info[dom_job].copy && i_job.tile >= job_first);
  a_job_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> i_rnd_valid[i_job.copy]);

  // A context is taken only when free, and a tile joins only with its slot ready
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> !busy_r[alloc_index]);
  a_join_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> i_slot_ready[ctx_job_r[admit_index].slot] && busy_r[admit_index]);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      context_done |-> busy_r[context_index_t'(done_context)]);

  // Data comes only for reads in flight, and bursts end where the request said
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_list_rd_data_valid |-> order_valid);
  a_data_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_fire |-> i_list_rd_data.last == data_last);

  // A header read is never longer than its granule allows
  a_header_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_grant |-> 32'(header_burst) + 32'(header_beat[2:0]) <= HEADER_BEATS && header_burst != '0);

  // A large list with entries has a first chunk
  a_large_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_fire && order_head.kind == READ_LARGE_HEADER && i_list_rd_data.data[63:32] != '0 |->
      i_list_rd_data.data[31]);

  // Requests stay put until taken and never cross a granule
  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_rd_req_valid && !i_list_rd_req_ready |=> o_list_rd_req_valid && $stable(
      o_list_rd_req
  ));
  a_request_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_rd_req_valid |-> 32'(o_list_rd_req.addr[7:5]) + 32'(o_list_rd_req.beats_m1) < HEADER_BEATS);
`endif

endmodule
