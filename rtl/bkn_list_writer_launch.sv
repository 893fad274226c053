// List writer write launcher

module bkn_list_writer_launch
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned WRITE_TAGS = MAX_WRITE_TAGS,
    parameter int unsigned DATA_DEPTH = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Pass
    input  addr_t                                i_pool_base,
    input  logic                                 i_strip_mode,
    input  logic        [DOMAIN_SLOTS-1:0]       i_domain_ended,
    input  logic        [DOMAIN_SLOTS-1:0]       i_domain_launching,
    // Header area of the domain being completed
    input  logic                                 i_hdr_valid,
    input  header_job_t                          i_hdr,
    output logic                                 o_hdr_done,
    // Record block halves, one offer and one read port per half
    input  logic        [             1:0]       i_rec_valid,
    input  logic        [             1:0]       i_rec_buffer,
    input  unit_t       [             1:0]       i_rec_unit,
    input  dslot_t      [             1:0]       i_rec_domain,
    output logic        [             1:0]       o_rec_take,
    output logic        [             1:0]       o_rec_read_valid,
    output logic        [             1:0]       o_rec_read_buffer,
    output logic        [             1:0][ 2:0] o_rec_read_beat,
    output logic        [             1:0]       o_rec_read_last,
    input  axi_data_t   [             1:0]       i_rec_read_data,
    // Chunk writes, one offer and one image read port per manager
    input  logic        [             1:0]                   i_chunk_valid,
    input  chunk_job_t  [             1:0]                   i_chunk,
    output logic        [             1:0]                   o_chunk_take,
    output lw_tag_t     [             1:0]                   o_chunk_tag,
    output logic        [             1:0]                   o_image_read_valid,
    output line_t       [             1:0]                   o_image_read_line,
    output logic        [             1:0][             1:0] o_image_read_beat,
    input  logic        [             1:0][BEAT_ENTRIES-1:0][31:0] i_image_read_data,
    output logic        [             1:0]                   o_active_valid,
    output way_t        [             1:0]                   o_active_way,
    input  logic        [             1:0]                   i_orphan,
    output logic        [             1:0]                   o_line_free_valid,
    output line_t       [             1:0]                   o_line_free,
    // Header walk of the tail table
    output logic                                 o_walk_valid,
    output tile_index_t [  TAIL_BANKS-1:0]       o_walk_tile,
    input  tail_t       [  TAIL_BANKS-1:0]       i_walk_data,
    output logic        [  TAIL_BANKS-1:0]       o_clear_valid,
    output tile_index_t [  TAIL_BANKS-1:0]       o_clear_tile,
    output logic                                 o_walk_busy,
    input  logic                                 i_tail_ready,
    input  tile_count_t                          i_tail_cleared,
    // Write tags
    input  logic                                 i_ack_valid,
    input  logic        [             7:0]       i_ack_tag,
    input  lw_tag_t     [         HIT_LANES-1:0] i_lookup_tag,
    input  chunk_t      [         HIT_LANES-1:0] i_lookup_chunk,
    output logic        [         HIT_LANES-1:0] o_lookup_busy,
    output logic        [DOMAIN_SLOTS-1:0]       o_domain_idle,
    // Memory write client, one request and data channel per manager
    output logic        [             1:0]       o_req_valid,
    input  logic        [             1:0]       i_req_ready,
    output mem_wreq_t   [             1:0]       o_req,
    output logic        [             1:0]       o_data_valid,
    input  logic        [             1:0]       i_data_ready,
    output mem_wdata_t  [             1:0]       o_data
);

  localparam int unsigned TAG_INDEX_WIDTH = $clog2(WRITE_TAGS);
  localparam int unsigned OUT_WIDTH = TAG_INDEX_WIDTH + 1;
  localparam int unsigned BEAT_WIDTH = TILE_INDEX_WIDTH + 1;
  localparam int unsigned BANK_WIDTH = $clog2(TAIL_BANKS);
  localparam int unsigned DATA_COUNT_WIDTH = $clog2(DATA_DEPTH + 1);
  localparam int unsigned REQ_DEPTH = 4;

  typedef enum logic [1:0] {
    JOB_HEADER = 2'd0,
    JOB_RECORD = 2'd1,
    JOB_CHUNK  = 2'd2
  } job_kind_e;

  typedef logic [BEAT_WIDTH-1:0] hdr_beat_t;
  typedef logic [OUT_WIDTH-1:0] outstanding_t;

  typedef struct packed {
    dslot_t    domain;
    mem_wreq_t req;
  } req_entry_t;

  // Keep what a job's beats still need
  typedef struct packed {
    fill_t  first;
    fill_t  last;
    logic   pointer;
    logic   next_valid;
    chunk_t next;
    logic   line_valid;
    line_t  line;
    logic   release_line;
    logic   from_way;
    way_t   way;
  } chunk_keep_t;

  typedef struct packed {
    logic [BANK_WIDTH-1:0] first_bank;
    tile_count_t           tiles;
    gen_t                  gen;
    chunk_t                large_head;
    count_t                large_count;
  } hdr_keep_t;

  // Track tags in flight
  logic [WRITE_TAGS-1:0] tag_busy_r;
  dslot_t [WRITE_TAGS-1:0] tag_domain_r;
  chunk_t [WRITE_TAGS-1:0] tag_chunk_r;
  outstanding_t [DOMAIN_SLOTS-1:0] outstanding_r;

  // Find the lowest and the highest free tag, one for each manager
  logic tag_free, tag_two;
  lw_tag_t [1:0] free_tag;

  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int t = WRITE_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_r[t]) begin
        tag_free    = 1'b1;
        free_tag[0] = lw_tag_t'(t);
      end
    end
    for (int t = 0; t < WRITE_TAGS; t++) begin
      if (!tag_busy_r[t]) free_tag[1] = lw_tag_t'(t);
    end
    tag_two = tag_free && free_tag[0] != free_tag[1];
  end

  // Hold the job of each manager. Chunks run on both managers at once, each
  // reading its own image port; headers share the walk, so one runs at a time.
  logic [1:0] job_active_r;
  job_kind_e [1:0] job_kind_r;
  logic [1:0][2:0] job_beat_r;
  logic [1:0][2:0] job_beats_m1_r;
  logic [1:0] job_buffer_r;
  chunk_keep_t [1:0] job_chunk_r;
  logic [1:0] job_orphan_r;
  logic job_hdr_large_r;
  hdr_keep_t job_hdr_r;

  // Walk header granules
  hdr_beat_t hdr_granule_r;
  hdr_beat_t hdr_total;
  hdr_beat_t hdr_left;
  logic hdr_last;
  hdr_beat_t hdr_rel_r;
  tile_index_t [TAIL_BANKS-1:0] walk_tile_r;

  // Format one clock behind the reads
  logic [1:0] l1_valid_r;
  job_kind_e [1:0] l1_kind_r;
  logic [1:0] l1_last_r;
  logic [1:0][1:0] l1_chunk_beat_r;
  fill_t [1:0] l1_first_r;
  fill_t [1:0] l1_end_r;
  chunk_pointer_t [1:0] l1_pointer_r;
  logic [1:0] l1_pointer_on_r;
  logic l1_hdr_valid_r;
  logic l1_large_r;
  hdr_beat_t l1_rel_r;
  tile_index_t [TAIL_BANKS-1:0] l1_walk_tile_r;
  hdr_keep_t l1_hdr_r;

  // Buffer requests and data per manager
  logic [1:0] req_push, req_push_ready;
  req_entry_t [1:0] req_push_data, req_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The request buffers' fill levels are not needed
  logic [1:0][$clog2(REQ_DEPTH+1)-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] data_push_ready;
  mem_wdata_t [1:0] data_push;
  axi_data_t hdr_data;
  axi_strb_t hdr_strb;
  logic [1:0][DATA_COUNT_WIDTH-1:0] data_count;

  // Issue beats and select the next jobs
  logic [1:0] issue, issue_last, finish, can_select, select;
  logic [1:0] hdr_job, chunk_job;
  logic hdr_issue;
  job_kind_e [1:0] select_kind;
  logic [1:0][2:0] select_beats_m1;
  addr_t [1:0] select_addr;
  dslot_t [1:0] select_domain;
  logic [1:0] select_urgent;
  logic [1:0][1:0] chunk_first_beat, chunk_last_beat;
  logic [1:0] chunk_pointer;
  logic [2:0] hdr_beats_m1;
  addr_t hdr_addr;
  addr_t [1:0] chunk_addr;
  logic hdr_slot, hdr_free;

  for (genvar m = 0; m < 2; m++) begin : g_issue
    assign issue[m] = job_active_r[m] &&
        (DATA_COUNT_WIDTH'(DATA_DEPTH) - data_count[m] > DATA_COUNT_WIDTH'(l1_valid_r[m]));
    assign issue_last[m] = job_beat_r[m] == job_beats_m1_r[m];
    assign finish[m] = issue[m] && issue_last[m];
    assign can_select[m] = (!job_active_r[m] || finish[m]) && req_push_ready[m];
    assign hdr_job[m] = job_active_r[m] && job_kind_r[m] == JOB_HEADER;
    assign chunk_job[m] = job_active_r[m] && job_kind_r[m] == JOB_CHUNK;
  end

  assign hdr_issue = (issue[0] && hdr_job[0]) || (issue[1] && hdr_job[1]);

  // Size the header burst of the current granule
  assign hdr_total = hdr_beat_t'(1) + hdr_beat_t'((i_hdr.tiles + tile_count_t'(3)) >> 2);
  assign hdr_left = hdr_total - {hdr_granule_r[BEAT_WIDTH-4:0], 3'b000};
  assign hdr_last = hdr_left <= hdr_beat_t'(HALF_BEATS);
  assign hdr_beats_m1 = hdr_last ? 3'(hdr_left - 1'b1) : 3'd7;
  assign hdr_addr = i_hdr.area + addr_t'({hdr_granule_r, 8'b0});
  assign hdr_slot = hdr_addr[8];

  // The next header granule goes on its manager once the other manager's header
  // job, if any, is issuing its last beat
  assign hdr_free = !hdr_job[!hdr_slot] || finish[!hdr_slot];

  // Start a granule only once the table's clear has passed every tile that it walks,
  // which ends 28 tiles into the first granule and 32 into each later one. The flag
  // is registered and dropped for the clock after a granule starts, whose tiles it
  // did not see.
  logic [TILE_INDEX_WIDTH+1:0] hdr_reach;
  logic hdr_cleared_r, hdr_start;

  assign hdr_reach = (TILE_INDEX_WIDTH + 2)'(i_hdr.first) +
      ((TILE_INDEX_WIDTH + 2)'(hdr_granule_r) << $clog2(HALF_BEATS * TAIL_BANKS)) +
      (TILE_INDEX_WIDTH + 2)'((HALF_BEATS - 1) * TAIL_BANKS);
  assign hdr_start = select[hdr_slot] && select_kind[hdr_slot] == JOB_HEADER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hdr_cleared_r <= 1'b0;
    else hdr_cleared_r <= !hdr_start && i_tail_ready && hdr_reach <= (TILE_INDEX_WIDTH + 2)'(i_tail_cleared);
  end

  // The pointer word goes with a chunk's first write and with its next pointer,
  // so later write-backs cover only the beats with new entries
  for (genvar m = 0; m < 2; m++) begin : g_chunk_burst
    assign chunk_pointer[m] = i_chunk[m].next_valid || i_chunk[m].first == '0;
    assign chunk_first_beat[m] = i_chunk[m].first[4:3];
    assign chunk_last_beat[m] = chunk_pointer[m] ? 2'd3 : 2'(5'(i_chunk[m].last - 1'b1) >> 3);
    assign chunk_addr[m] = i_pool_base + addr_t'({i_chunk[m].chunk, chunk_first_beat[m], 5'b0});
  end

  // Pick a header, then a record half, then a chunk for each manager, writes of
  // ended domains ahead of the others. The strip flush budget leaves no place to
  // the next strip's writes, so they wait until the ended strip's last write has
  // been launched.
  logic next_hold;
  assign next_hold = i_strip_mode && i_domain_launching != '0;

  always_comb begin
    logic rec_ended, chunk_ended, rec_ok, chunk_ok;
    for (int m = 0; m < 2; m++) begin
      rec_ended          = i_rec_valid[m] && i_domain_ended[i_rec_domain[m]];
      chunk_ended        = i_chunk_valid[m] && i_domain_ended[i_chunk[m].domain];
      rec_ok             = rec_ended || (i_rec_valid[m] && !next_hold);
      chunk_ok           = chunk_ended || (i_chunk_valid[m] && !next_hold);
      select[m]          = 1'b0;
      select_kind[m]     = JOB_CHUNK;
      select_beats_m1[m] = {1'b0, chunk_last_beat[m] - chunk_first_beat[m]};
      select_addr[m]     = chunk_addr[m];
      select_domain[m]   = i_chunk[m].domain;
      select_urgent[m]   = 1'b0;
      if (i_hdr_valid && hdr_slot == 1'(m) && hdr_free && hdr_cleared_r) begin
        select[m]          = 1'b1;
        select_kind[m]     = JOB_HEADER;
        select_beats_m1[m] = hdr_beats_m1;
        select_addr[m]     = hdr_addr;
        select_domain[m]   = i_hdr.domain;
        select_urgent[m]   = 1'b1;
      end else if (rec_ok && (rec_ended || !chunk_ended)) begin
        select[m]          = 1'b1;
        select_kind[m]     = JOB_RECORD;
        select_beats_m1[m] = 3'd7;
        select_addr[m]     = i_pool_base + addr_t'({i_rec_unit[m], 1'(m), 8'b0});
        select_domain[m]   = i_rec_domain[m];
      end else if (chunk_ok) begin
        select[m] = 1'b1;
      end
    end
    select[0] = select[0] && can_select[0] && tag_free;
    select[1] = select[1] && can_select[1] && (tag_two || (tag_free && !select[0]));
  end

  assign o_hdr_done = hdr_start && hdr_last;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      o_chunk_take[m]               = select[m] && select_kind[m] == JOB_CHUNK;
      o_chunk_tag[m]                = free_tag[m];
      o_rec_take[m]                 = select[m] && select_kind[m] == JOB_RECORD;
      req_push_data[m]              = '0;
      req_push_data[m].domain       = select_domain[m];
      req_push_data[m].req.addr     = select_addr[m];
      req_push_data[m].req.beats_m1 = select_beats_m1[m];
      req_push_data[m].req.urgent   = select_urgent[m];
      req_push_data[m].req.tag      = 8'(free_tag[m]);
    end
  end
  assign req_push = select;

  // Load and run jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r  <= '0;
      hdr_granule_r <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (finish[m]) job_active_r[m] <= 1'b0;
        if (select[m]) job_active_r[m] <= 1'b1;
      end
      if (o_hdr_done) hdr_granule_r <= '0;
      else if (hdr_start) hdr_granule_r <= hdr_granule_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      if (issue[m]) job_beat_r[m] <= job_beat_r[m] + 1'b1;
      if (select[m]) begin
        job_kind_r[m]     <= select_kind[m];
        job_beat_r[m]     <= '0;
        job_beats_m1_r[m] <= select_beats_m1[m];
        job_buffer_r[m]   <= i_rec_buffer[m];
      end
      if (i_orphan[m]) job_orphan_r[m] <= 1'b1;
      if (select[m] && select_kind[m] == JOB_CHUNK) begin
        job_chunk_r[m] <= '{
            first: i_chunk[m].first,
            last: i_chunk[m].last,
            pointer: chunk_pointer[m],
            next_valid: i_chunk[m].next_valid,
            next: i_chunk[m].next,
            line_valid: i_chunk[m].line_valid,
            line: i_chunk[m].line,
            release_line: i_chunk[m].release_line,
            from_way: i_chunk[m].from_way,
            way: i_chunk[m].way
        };
        job_orphan_r[m] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_start) begin
      job_hdr_large_r <= hdr_granule_r == '0;
      job_hdr_r <= '{
          first_bank: i_hdr.first[BANK_WIDTH-1:0],
          tiles: i_hdr.tiles,
          gen: i_hdr.gen,
          large_head: i_hdr.large_tail.head,
          large_count: i_hdr.large_tail.count
      };
    end else if (hdr_issue) job_hdr_large_r <= 1'b0;
  end

  // Step the walk by four tiles a beat
  always_ff @(posedge i_clk) begin
    if (hdr_start && hdr_granule_r == '0) begin
      hdr_rel_r <= '0;
      for (int b = 0; b < TAIL_BANKS; b++) begin
        walk_tile_r[b] <= i_hdr.first + tile_index_t'(BANK_WIDTH'(BANK_WIDTH'(b) - i_hdr.first[BANK_WIDTH-1:0]));
      end
    end else if (hdr_issue && !job_hdr_large_r) begin
      hdr_rel_r <= hdr_rel_r + hdr_beat_t'(TAIL_BANKS);
      for (int b = 0; b < TAIL_BANKS; b++)
      walk_tile_r[b] <= walk_tile_r[b] + tile_index_t'(TAIL_BANKS);
    end
  end

  // Read the beats being issued
  assign o_walk_valid = hdr_issue && !job_hdr_large_r;
  assign o_walk_tile = walk_tile_r;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      o_rec_read_valid[m]   = issue[m] && job_kind_r[m] == JOB_RECORD;
      o_rec_read_buffer[m]  = job_buffer_r[m];
      o_rec_read_beat[m]    = job_beat_r[m];
      o_rec_read_last[m]    = issue_last[m];
      o_image_read_valid[m] = issue[m] && chunk_job[m] && job_chunk_r[m].line_valid;
      o_image_read_line[m]  = job_chunk_r[m].line;
      o_image_read_beat[m]  = job_chunk_r[m].first[4:3] + job_beat_r[m][1:0];

      // Give a chunk line back once its last beat has been read
      o_line_free_valid[m]  = issue[m] && issue_last[m] && chunk_job[m] && job_chunk_r[m].line_valid &&
          (job_chunk_r[m].release_line || job_orphan_r[m] || i_orphan[m]);
      o_line_free[m]        = job_chunk_r[m].line;
      o_active_valid[m]     = chunk_job[m] && job_chunk_r[m].from_way && !job_chunk_r[m].release_line;
      o_active_way[m]       = job_chunk_r[m].way;
    end
  end

  // Capture the issued beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r     <= '0;
      l1_hdr_valid_r <= 1'b0;
    end else begin
      l1_valid_r     <= issue;
      l1_hdr_valid_r <= hdr_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      if (issue[m]) begin
        l1_kind_r[m]       <= job_kind_r[m];
        l1_last_r[m]       <= issue_last[m];
        l1_chunk_beat_r[m] <= o_image_read_beat[m];
        l1_first_r[m]      <= job_chunk_r[m].first;
        l1_end_r[m]        <= job_chunk_r[m].last;
        l1_pointer_r[m]    <= '0;
        l1_pointer_on_r[m] <= job_chunk_r[m].pointer;
        if (job_chunk_r[m].next_valid) l1_pointer_r[m] <= {1'b1, CHUNK_INDEX_WIDTH'(job_chunk_r[m].next)};
      end
    end
    if (hdr_issue) begin
      l1_large_r     <= job_hdr_large_r;
      l1_rel_r       <= hdr_rel_r;
      l1_walk_tile_r <= walk_tile_r;
      l1_hdr_r       <= job_hdr_r;
    end
  end

  function automatic logic [63:0] header_of(chunk_t head, count_t count, logic valid);
    tile_header_t header;
    header = '0;
    if (valid && count != '0) begin
      header.count      = 32'(count);
      header.head.valid = 1'b1;
      header.head.chunk = CHUNK_INDEX_WIDTH'(head);
    end
    return header;
  endfunction

  // Format the header beat
  always_comb begin
    hdr_beat_t rel;
    int unsigned bank_index;
    logic listed;
    rel           = '0;
    bank_index    = 0;
    listed        = 1'b0;
    hdr_data      = '0;
    hdr_strb      = '0;
    o_clear_valid = '0;
    o_clear_tile  = l1_walk_tile_r;
    if (l1_large_r) begin
      hdr_data[63:0] = header_of(l1_hdr_r.large_head, l1_hdr_r.large_count, 1'b1);
      hdr_strb       = '1;
    end else begin
      for (int j = 0; j < TAIL_BANKS; j++) begin
        rel = l1_rel_r + hdr_beat_t'(j);
        bank_index = int'(BANK_WIDTH'(l1_hdr_r.first_bank + BANK_WIDTH'(j)));
        listed = rel < hdr_beat_t'(l1_hdr_r.tiles);
        hdr_data[64*j+:64] = header_of(
          i_walk_data[bank_index].head,
          i_walk_data[bank_index].count,
          listed && i_walk_data[bank_index].gen == l1_hdr_r.gen
        );
        hdr_strb[8*j+:8] = {8{listed}};
        o_clear_valid[bank_index] = l1_hdr_valid_r && listed && i_walk_data[bank_index].gen == l1_hdr_r.gen;
      end
    end
  end

  // Format each manager's beat
  always_comb begin
    fill_t slot;
    for (int m = 0; m < 2; m++) begin
      slot = '0;
      data_push[m].data = '0;
      data_push[m].strb = '0;
      data_push[m].last = l1_last_r[m];
      case (l1_kind_r[m])
        JOB_RECORD: begin
          data_push[m].data = i_rec_read_data[m];
          data_push[m].strb = '1;
        end
        JOB_HEADER: begin
          data_push[m].data = hdr_data;
          data_push[m].strb = hdr_strb;
        end
        default: begin
          for (int j = 0; j < BEAT_ENTRIES; j++) begin
            slot = {l1_chunk_beat_r[m], 3'(j)};
            if (slot == POINTER_SLOT) begin
              data_push[m].data[32*j+:32] = l1_pointer_r[m];
              data_push[m].strb[4*j+:4]   = {4{l1_pointer_on_r[m]}};
            end else begin
              data_push[m].data[32*j+:32] = i_image_read_data[m][j];
              data_push[m].strb[4*j+:4]   = {4{slot >= l1_first_r[m] && slot < l1_end_r[m]}};
            end
          end
        end
      endcase
    end
  end

  // Hold the table from the update pipeline only in the clocks of a walk read and
  // of its clears, so that binning goes on beside the header walk
  assign o_walk_busy = o_walk_valid || l1_hdr_valid_r;

  // Count writes per domain and free tags on acknowledgement
  logic ack;
  lw_tag_t ack_tag;
  assign ack     = i_ack_valid;
  assign ack_tag = lw_tag_t'(i_ack_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r    <= '0;
      outstanding_r <= '0;
    end else begin
      for (int d = 0; d < DOMAIN_SLOTS; d++) begin
        outstanding_r[d] <= outstanding_r[d]
            + OUT_WIDTH'(select[0] && select_domain[0] == dslot_t'(d))
            + OUT_WIDTH'(select[1] && select_domain[1] == dslot_t'(d))
            - OUT_WIDTH'(ack && tag_domain_r[ack_tag] == dslot_t'(d));
      end
      if (ack) tag_busy_r[ack_tag] <= 1'b0;
      for (int m = 0; m < 2; m++) begin
        if (select[m]) tag_busy_r[free_tag[m]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      if (select[m]) begin
        tag_domain_r[free_tag[m]] <= select_domain[m];
        tag_chunk_r[free_tag[m]]  <= i_chunk[m].chunk;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      o_lookup_busy[k] = tag_busy_r[i_lookup_tag[k]] && tag_chunk_r[i_lookup_tag[k]] == i_lookup_chunk[k] &&
          !(ack && ack_tag == i_lookup_tag[k]);
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) o_domain_idle[d] = outstanding_r[d] == '0;
  end

  // Send requests and data through their own buffers, data in request order per manager
  for (genvar m = 0; m < 2; m++) begin : g_manager
    bkn_fifo #(
        .WIDTH($bits(req_entry_t)),
        .DEPTH(REQ_DEPTH)
    ) u_req_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(req_push[m]),
        .o_push_ready(req_push_ready[m]),
        .i_push_data (req_push_data[m]),
        .o_pop_valid (o_req_valid[m]),
        .i_pop_ready (i_req_ready[m]),
        .o_pop_data  (req_head[m]),
        .o_count     (req_count[m])
    );

    // Raise writes of a strip whose end has been accepted to flush priority
    always_comb begin
      o_req[m] = req_head[m].req;
      o_req[m].urgent = req_head[m].req.urgent || (i_strip_mode && i_domain_ended[req_head[m].domain]);
    end

    bkn_fifo #(
        .WIDTH($bits(mem_wdata_t)),
        .DEPTH(DATA_DEPTH)
    ) u_data_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(l1_valid_r[m]),
        .o_push_ready(data_push_ready[m]),
        .i_push_data (data_push[m]),
        .o_pop_valid (o_data_valid[m]),
        .i_pop_ready (i_data_ready[m]),
        .o_pop_data  (o_data[m]),
        .o_count     (data_count[m])
    );
  end

`ifdef BKN_ASSERT
  for (genvar m = 0; m < 2; m++) begin : g_assert_manager
    // A beat is issued only with room for it
    a_data_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) l1_valid_r[m] |-> data_push_ready[m]);

    // Bursts stay inside one granule, on their own manager
    a_req_granule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[m] |-> 9'(o_req[m].addr[7:5]) + 9'(o_req[m].beats_m1) < 9'd8 && o_req[m].addr[8] == 1'(m));

    // Request channel handshake
    a_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[m] && !i_req_ready[m] |=> o_req_valid[m] && $stable(
        o_req[m].addr
    ) && $stable(
        o_req[m].tag
    ));
    a_data_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid[m] && !i_data_ready[m] |=> o_data_valid[m] && $stable(
        o_data[m]
    ));

    // Only offered jobs are taken
    a_rec_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_take[m] |-> i_rec_valid[m]);
    a_chunk_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_take[m] |-> i_chunk_valid[m]);

    // A chunk write covers its pointer word and at least one word, on its own manager
    a_chunk_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_take[m] |-> i_chunk[m].first <= i_chunk[m].last &&
        (i_chunk[m].first < i_chunk[m].last || i_chunk[m].next_valid) && chunk_addr[m][8] == 1'(m));
  end

  // Header granules never run on both managers at once
  a_header_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&hdr_job));

  // The two managers never take the same tag
  a_tags_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &select |-> free_tag[0] != free_tag[1]);

  // Acknowledgements name a tag in flight
  a_ack_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_valid |-> 32'(i_ack_tag) < WRITE_TAGS && tag_busy_r[ack_tag]);

  a_hdr_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_done |-> i_hdr_valid);

`endif

endmodule
