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
    // Chunk writes
    input  logic                                 i_chunk_valid,
    input  chunk_job_t                           i_chunk,
    output logic                                 o_chunk_take,
    output lw_tag_t                              o_chunk_tag,
    output logic                                 o_image_read_valid,
    output line_t                                o_image_read_line,
    output logic        [             1:0]       o_image_read_beat,
    input  logic        [BEAT_ENTRIES-1:0][31:0] i_image_read_data,
    output logic                                 o_active_valid,
    output way_t                                 o_active_way,
    input  logic                                 i_orphan,
    output logic                                 o_line_free_valid,
    output line_t                                o_line_free,
    // Header walk of the tail table
    output logic                                 o_walk_valid,
    output tile_index_t [  TAIL_BANKS-1:0]       o_walk_tile,
    input  tail_t       [  TAIL_BANKS-1:0]       i_walk_data,
    output logic        [  TAIL_BANKS-1:0]       o_clear_valid,
    output tile_index_t [  TAIL_BANKS-1:0]       o_clear_tile,
    output logic                                 o_walk_busy,
    // Write tags
    input  logic                                 i_ack_valid,
    input  logic        [             7:0]       i_ack_tag,
    input  lw_tag_t     [         HIT_LANES-1:0] i_lookup_tag,
    input  chunk_t      [         HIT_LANES-1:0] i_lookup_chunk,
    output logic        [         HIT_LANES-1:0] o_lookup_busy,
    output logic        [DOMAIN_SLOTS-1:0]       o_domain_idle,
    // Memory write client, one request and data channel per manager
    input  logic        [             1:0]       i_issued,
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
  // Bursts queued here, plus one in the port's address stage
  localparam int unsigned ISSUE_DEPTH = REQ_DEPTH + 2;
  localparam int unsigned UNISSUED_WIDTH = $clog2(2 * ISSUE_DEPTH + 1);

  typedef enum logic [1:0] {
    JOB_HEADER = 2'd0,
    JOB_RECORD = 2'd1,
    JOB_CHUNK  = 2'd2
  } job_kind_e;

  typedef logic [BEAT_WIDTH-1:0] hdr_beat_t;
  typedef logic [OUT_WIDTH-1:0] outstanding_t;
  typedef logic [UNISSUED_WIDTH-1:0] unissued_t;

  typedef struct packed {
    dslot_t domain;
    logic   header;
  } issue_entry_t;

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

  // Hold the job of each manager
  logic [1:0] job_active_r;
  job_kind_e [1:0] job_kind_r;
  logic [1:0][2:0] job_beat_r;
  logic [1:0][2:0] job_beats_m1_r;
  logic [1:0] job_buffer_r;

  // Headers and chunks read shared ports, so one of them runs at a time, on either manager
  logic excl_slot_r;
  chunk_keep_t job_chunk_r;
  logic job_orphan_r;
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
  logic [1:0] l1_record_r;
  logic [1:0] l1_last_r;
  logic l1_excl_valid_r;
  job_kind_e l1_kind_r;
  logic [1:0] l1_chunk_beat_r;
  fill_t l1_first_r;
  fill_t l1_end_r;
  chunk_pointer_t l1_pointer_r;
  logic l1_pointer_on_r;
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
  axi_data_t excl_data;
  axi_strb_t excl_strb;
  logic [1:0][DATA_COUNT_WIDTH-1:0] data_count;

  // Issue beats and select the next jobs
  logic [1:0] issue, issue_last, finish, can_select, select;
  logic [1:0] excl_ok;
  logic excl_active, excl_issue, excl_last;
  job_kind_e excl_kind;
  logic [1:0] excl_beat;
  job_kind_e [1:0] select_kind;
  logic [1:0][2:0] select_beats_m1;
  addr_t [1:0] select_addr;
  dslot_t [1:0] select_domain;
  logic [1:0] select_urgent;
  logic [1:0] select_excl;
  logic [1:0] chunk_first_beat, chunk_last_beat;
  logic chunk_pointer;
  logic [2:0] hdr_beats_m1;
  addr_t hdr_addr, chunk_addr;
  logic hdr_slot, chunk_slot;

  for (genvar m = 0; m < 2; m++) begin : g_issue
    assign issue[m] = job_active_r[m] &&
        (DATA_COUNT_WIDTH'(DATA_DEPTH) - data_count[m] > DATA_COUNT_WIDTH'(l1_valid_r[m]));
    assign issue_last[m] = job_beat_r[m] == job_beats_m1_r[m];
    assign finish[m] = issue[m] && issue_last[m];
    assign can_select[m] = (!job_active_r[m] || finish[m]) && req_push_ready[m];
  end

  // Place the header or chunk job only while the other manager runs none
  assign excl_active = job_active_r[excl_slot_r] && job_kind_r[excl_slot_r] != JOB_RECORD;
  assign excl_kind = job_kind_r[excl_slot_r];
  assign excl_beat = job_beat_r[excl_slot_r][1:0];
  assign excl_last = issue_last[excl_slot_r];
  assign excl_issue = excl_active && issue[excl_slot_r];
  assign excl_ok = {!excl_active || finish[excl_slot_r], !excl_active || finish[excl_slot_r]};

  // Size the header burst of the current granule
  assign hdr_total = hdr_beat_t'(1) + hdr_beat_t'((i_hdr.tiles + tile_count_t'(3)) >> 2);
  assign hdr_left = hdr_total - {hdr_granule_r[BEAT_WIDTH-4:0], 3'b000};
  assign hdr_last = hdr_left <= hdr_beat_t'(HALF_BEATS);
  assign hdr_beats_m1 = hdr_last ? 3'(hdr_left - 1'b1) : 3'd7;
  assign hdr_addr = i_hdr.area + addr_t'({hdr_granule_r, 8'b0});
  assign hdr_slot = hdr_addr[8];

  // Hold a domain's first header burst until every other burst of the domain
  // has passed its AW handshake, because the two managers issue independently
  // and a header must not reach memory ahead of its entries
  logic [1:0] issue_pop_valid;
  issue_entry_t [1:0] issue_head;
  unissued_t [DOMAIN_SLOTS-1:0] unissued_r;
  logic hdr_clear;

  assign hdr_clear = hdr_granule_r != '0 || unissued_r[i_hdr.domain] == '0;

  // The pointer word goes with a chunk's first write and with its next pointer,
  // so later write-backs cover only the beats with new entries
  assign chunk_pointer = i_chunk.next_valid || i_chunk.first == '0;
  assign chunk_first_beat = i_chunk.first[4:3];
  assign chunk_last_beat = chunk_pointer ? 2'd3 : 2'(5'(i_chunk.last - 1'b1) >> 3);
  assign chunk_addr = i_pool_base + addr_t'({i_chunk.chunk, chunk_first_beat, 5'b0});
  assign chunk_slot = chunk_addr[8];

  // Pick a header, then a record half, then a chunk for each manager
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      select[m]          = 1'b0;
      select_excl[m]     = 1'b0;
      select_kind[m]     = JOB_CHUNK;
      select_beats_m1[m] = {1'b0, chunk_last_beat - chunk_first_beat};
      select_addr[m]     = chunk_addr;
      select_domain[m]   = i_chunk.domain;
      select_urgent[m]   = 1'b0;
      if (i_hdr_valid && hdr_clear && hdr_slot == 1'(m) && excl_ok[m]) begin
        select[m]          = 1'b1;
        select_excl[m]     = 1'b1;
        select_kind[m]     = JOB_HEADER;
        select_beats_m1[m] = hdr_beats_m1;
        select_addr[m]     = hdr_addr;
        select_domain[m]   = i_hdr.domain;
        select_urgent[m]   = 1'b1;
      end else if (i_rec_valid[m]) begin
        select[m]          = 1'b1;
        select_kind[m]     = JOB_RECORD;
        select_beats_m1[m] = 3'd7;
        select_addr[m]     = i_pool_base + addr_t'({i_rec_unit[m], 1'(m), 8'b0});
        select_domain[m]   = i_rec_domain[m];
      end else if (i_chunk_valid && !i_hdr_valid && chunk_slot == 1'(m) && excl_ok[m]) begin
        select[m]      = 1'b1;
        select_excl[m] = 1'b1;
      end
    end
    select[0] = select[0] && can_select[0] && tag_free;
    select[1] = select[1] && can_select[1] && (tag_two || (tag_free && !select[0]));
  end

  assign o_hdr_done   = select[hdr_slot] && select_kind[hdr_slot] == JOB_HEADER && hdr_last;
  assign o_chunk_take = select[chunk_slot] && select_kind[chunk_slot] == JOB_CHUNK;
  assign o_chunk_tag  = free_tag[chunk_slot];

  always_comb begin
    for (int m = 0; m < 2; m++) begin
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
      excl_slot_r   <= 1'b0;
      hdr_granule_r <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (finish[m]) job_active_r[m] <= 1'b0;
        if (select[m]) job_active_r[m] <= 1'b1;
        if (select[m] && select_excl[m]) excl_slot_r <= 1'(m);
      end
      if (o_hdr_done) hdr_granule_r <= '0;
      else if (select[hdr_slot] && select_kind[hdr_slot] == JOB_HEADER)
        hdr_granule_r <= hdr_granule_r + 1'b1;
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_orphan) job_orphan_r <= 1'b1;
    if (|(select & select_excl)) begin
      job_chunk_r <= '{
          first: i_chunk.first,
          last: i_chunk.last,
          pointer: chunk_pointer,
          next_valid: i_chunk.next_valid,
          next: i_chunk.next,
          line_valid: i_chunk.line_valid,
          line: i_chunk.line,
          release_line: i_chunk.release_line,
          from_way: i_chunk.from_way,
          way: i_chunk.way
      };
      job_orphan_r <= 1'b0;
      job_hdr_large_r <= hdr_granule_r == '0;
      job_hdr_r <= '{
          first_bank: i_hdr.first[BANK_WIDTH-1:0],
          tiles: i_hdr.tiles,
          gen: i_hdr.gen,
          large_head: i_hdr.large_tail.head,
          large_count: i_hdr.large_tail.count
      };
    end else if (excl_issue && excl_kind == JOB_HEADER) job_hdr_large_r <= 1'b0;
  end

  // Step the walk by four tiles a beat
  always_ff @(posedge i_clk) begin
    if (select[hdr_slot] && select_kind[hdr_slot] == JOB_HEADER && hdr_granule_r == '0) begin
      hdr_rel_r <= '0;
      for (int b = 0; b < TAIL_BANKS; b++) begin
        walk_tile_r[b] <= i_hdr.first + tile_index_t'(BANK_WIDTH'(BANK_WIDTH'(b) - i_hdr.first[BANK_WIDTH-1:0]));
      end
    end else if (excl_issue && excl_kind == JOB_HEADER && !job_hdr_large_r) begin
      hdr_rel_r <= hdr_rel_r + hdr_beat_t'(TAIL_BANKS);
      for (int b = 0; b < TAIL_BANKS; b++)
      walk_tile_r[b] <= walk_tile_r[b] + tile_index_t'(TAIL_BANKS);
    end
  end

  // Read the beats being issued
  assign o_walk_valid = excl_issue && excl_kind == JOB_HEADER && !job_hdr_large_r;
  assign o_walk_tile = walk_tile_r;
  assign o_image_read_valid = excl_issue && excl_kind == JOB_CHUNK && job_chunk_r.line_valid;
  assign o_image_read_line = job_chunk_r.line;
  assign o_image_read_beat = job_chunk_r.first[4:3] + excl_beat;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      o_rec_read_valid[m]  = issue[m] && job_kind_r[m] == JOB_RECORD;
      o_rec_read_buffer[m] = job_buffer_r[m];
      o_rec_read_beat[m]   = job_beat_r[m];
      o_rec_read_last[m]   = issue_last[m];
    end
  end

  // Give a chunk line back once its last beat has been read
  assign o_line_free_valid = excl_issue && excl_last && excl_kind == JOB_CHUNK && job_chunk_r.line_valid &&
      (job_chunk_r.release_line || job_orphan_r || i_orphan);
  assign o_line_free = job_chunk_r.line;
  assign o_active_valid = excl_active && excl_kind == JOB_CHUNK && job_chunk_r.from_way &&
      !job_chunk_r.release_line;
  assign o_active_way = job_chunk_r.way;

  // Capture the issued beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r      <= '0;
      l1_excl_valid_r <= 1'b0;
    end else begin
      l1_valid_r      <= issue;
      l1_excl_valid_r <= excl_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      if (issue[m]) begin
        l1_record_r[m] <= job_kind_r[m] == JOB_RECORD;
        l1_last_r[m]   <= issue_last[m];
      end
    end
    if (excl_issue) begin
      l1_kind_r       <= excl_kind;
      l1_chunk_beat_r <= o_image_read_beat;
      l1_first_r      <= job_chunk_r.first;
      l1_end_r        <= job_chunk_r.last;
      l1_pointer_r    <= '0;
      l1_pointer_on_r <= job_chunk_r.pointer;
      if (job_chunk_r.next_valid) l1_pointer_r <= {1'b1, CHUNK_INDEX_WIDTH'(job_chunk_r.next)};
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

  // Format the header or chunk beat
  always_comb begin
    hdr_beat_t rel;
    int unsigned bank_index;
    logic listed;
    fill_t slot;
    slot          = '0;
    rel           = '0;
    bank_index    = 0;
    listed        = 1'b0;
    excl_data     = '0;
    excl_strb     = '0;
    o_clear_valid = '0;
    o_clear_tile  = l1_walk_tile_r;
    if (l1_kind_r == JOB_HEADER) begin
      if (l1_large_r) begin
        excl_data[63:0] = header_of(l1_hdr_r.large_head, l1_hdr_r.large_count, 1'b1);
        excl_strb       = '1;
      end else begin
        for (int j = 0; j < TAIL_BANKS; j++) begin
          rel = l1_rel_r + hdr_beat_t'(j);
          bank_index = int'(BANK_WIDTH'(l1_hdr_r.first_bank + BANK_WIDTH'(j)));
          listed = rel < hdr_beat_t'(l1_hdr_r.tiles);
          excl_data[64*j+:64] = header_of(
            i_walk_data[bank_index].head,
            i_walk_data[bank_index].count,
            listed && i_walk_data[bank_index].gen == l1_hdr_r.gen
          );
          excl_strb[8*j+:8] = {8{listed}};
          o_clear_valid[bank_index] = l1_excl_valid_r && listed && i_walk_data[bank_index].gen == l1_hdr_r.gen;
        end
      end
    end else begin
      for (int j = 0; j < BEAT_ENTRIES; j++) begin
        slot = {l1_chunk_beat_r, 3'(j)};
        if (slot == POINTER_SLOT) begin
          excl_data[32*j+:32] = l1_pointer_r;
          excl_strb[4*j+:4]   = {4{l1_pointer_on_r}};
        end else begin
          excl_data[32*j+:32] = i_image_read_data[j];
          excl_strb[4*j+:4]   = {4{slot >= l1_first_r && slot < l1_end_r}};
        end
      end
    end
  end

  // Format each manager's beat
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      if (l1_record_r[m]) begin
        data_push[m].data = i_rec_read_data[m];
        data_push[m].strb = '1;
      end else begin
        data_push[m].data = excl_data;
        data_push[m].strb = excl_strb;
      end
      data_push[m].last = l1_last_r[m];
    end
  end

  assign o_walk_busy = (excl_active && excl_kind == JOB_HEADER) || (l1_excl_valid_r && l1_kind_r == JOB_HEADER);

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
        tag_chunk_r[free_tag[m]]  <= i_chunk.chunk;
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

  // Count bursts of each domain between selection and the AW handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unissued_r <= '0;
    end else begin
      for (int d = 0; d < DOMAIN_SLOTS; d++) begin
        unissued_r[d] <= unissued_r[d]
            + UNISSUED_WIDTH'(select[0] && select_kind[0] != JOB_HEADER && select_domain[0] == dslot_t'(d))
            + UNISSUED_WIDTH'(select[1] && select_kind[1] != JOB_HEADER && select_domain[1] == dslot_t'(d))
            - UNISSUED_WIDTH'(i_issued[0] && !issue_head[0].header && issue_head[0].domain == dslot_t'(d))
            - UNISSUED_WIDTH'(i_issued[1] && !issue_head[1].header && issue_head[1].domain == dslot_t'(d));
      end
    end
  end

  // Send requests and data through their own buffers, data in request order per manager
  for (genvar m = 0; m < 2; m++) begin : g_manager
    issue_entry_t issue_push;
    /* verilator lint_off UNUSEDSIGNAL */
    // Room is implied: the queue holds no more than the request buffer and one AW stage
    logic issue_push_ready;
    logic [$clog2(ISSUE_DEPTH+1)-1:0] issue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign issue_push = '{domain: select_domain[m], header: select_kind[m] == JOB_HEADER};

    bkn_fifo #(
        .WIDTH($bits(issue_entry_t)),
        .DEPTH(ISSUE_DEPTH)
    ) u_issue_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(req_push[m]),
        .o_push_ready(issue_push_ready),
        .i_push_data (issue_push),
        .o_pop_valid (issue_pop_valid[m]),
        .i_pop_ready (i_issued[m]),
        .o_pop_data  (issue_head[m]),
        .o_count     (issue_count)
    );

`ifdef BKN_ASSERT
    a_issue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push[m] |-> issue_push_ready);
    a_issue_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued[m] |-> issue_pop_valid[m]);
`endif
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

    a_rec_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_take[m] |-> i_rec_valid[m]);
  end

  // Headers and chunks never run on both managers at once
  a_excl_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(job_active_r[0] && job_active_r[1] && job_kind_r[0] != JOB_RECORD && job_kind_r[1] != JOB_RECORD));
  a_excl_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&(select & select_excl)));

  // The two managers never take the same tag
  a_tags_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &select |-> free_tag[0] != free_tag[1]);

  // Acknowledgements name a tag in flight
  a_ack_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_valid |-> 32'(i_ack_tag) < WRITE_TAGS && tag_busy_r[ack_tag]);

  // Only offered jobs are taken
  a_chunk_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_take |-> i_chunk_valid);
  a_hdr_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_done |-> i_hdr_valid);

  // A chunk write covers its pointer word and at least one word
  a_chunk_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_take |-> i_chunk.first <= i_chunk.last && (i_chunk.first < i_chunk.last || i_chunk.next_valid));

`endif

endmodule
