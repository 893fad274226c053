// Tile list writer proof wrapper

`include "formal_defs.svh"

module formal_list_writer
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned TILES = 8,
    parameter int unsigned WAYS = 2,
    parameter int unsigned LINES = 8,
    parameter int unsigned RETIRE_ENTRIES = 2,
    parameter int unsigned WRITE_TAGS = 4,
    parameter int unsigned DIRTY_CAP = 0,
    parameter int unsigned FRAME_RESERVE = 2,
    // 0 makes memory and renderer always ready, with acknowledgements as soon as a burst is complete
    parameter bit FREE_HANDSHAKES = 1'b1,
    // Pool size in 512-byte units, a power of two
    parameter int unsigned POOL_UNITS = 8,
    localparam int unsigned UNIT_BITS = $clog2(POOL_UNITS)
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    // Pass mode, held for the whole run
    input logic                                    i_strip_mode,
    // Tile hits from tile overlap
    input logic                                    i_hits_valid,
    input bin_kind_e                               i_hits_kind,
    input logic                                    i_hits_first,
    input logic                                    i_hits_last,
    input logic                                    i_hits_large,
    input logic      [                   3:0]      i_hits_mask,
    input logic      [                   3:0][1:0] i_hits_tile,
    // Memory and renderer handshakes
    input logic      [                   1:0]      i_req_ready,
    input logic      [                   1:0]      i_data_ready,
    input logic                                    i_ack_valid,
    input logic      [$clog2(WRITE_TAGS)-1:0]      i_ack_tag,
    input logic                                    i_domain_ready,
    input logic                                    i_release_valid,
    // Symbolic tile, list position, chunks, record slot and pool unit, held for the whole run
    input logic      [                   1:0]      i_sym_tile,
    input logic                                    i_sym_second,
    input logic      [                   4:0]      i_sym_slot,
    input logic      [         UNIT_BITS+1:0]      i_sym_chunk,
    input logic      [         UNIT_BITS+1:0]      i_sym_next_chunk,
    input logic      [         UNIT_BITS-1:0]      i_sym_block,
    input logic      [                   3:0]      i_sym_record,
    input logic      [         UNIT_BITS-1:0]      i_sym_unit
);

  // Pass geometry: 2 x 2 tiles, one tile row per strip
  localparam int unsigned TILES_X = 2;
  localparam int unsigned PASS_TILES = 4;
  localparam logic [15:0] HEADER_BASE = 16'h8000;
  localparam int unsigned STRIP_STRIDE = 256;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned TAG_BITS = $clog2(WRITE_TAGS);
  localparam int unsigned HOLD_BITS = 2 + 1 + 1 + 1 + 4 + 8;

  typedef logic [UNIT_BITS-1:0] unit_index_t;
  typedef logic [UNIT_BITS+1:0] chunk_index_t;
  localparam int unsigned CHOICE_BITS = 1 + 2 + 1 + 5 + 2 * (UNIT_BITS + 2) + UNIT_BITS + 4 + UNIT_BITS;

  // First clock is in reset
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;
`else
  logic init_r;

  assign init_r = 1'b0;
`endif

  `FORMAL_ASSUME(as_init_reset, !init_r || !i_rst_n)

  // Hold the mode and the symbolic choices
  logic [CHOICE_BITS-1:0] held_r;
  logic [CHOICE_BITS-1:0] choice;

  assign choice = {
    i_strip_mode,
    i_sym_tile,
    i_sym_second,
    i_sym_slot,
    i_sym_chunk,
    i_sym_next_chunk,
    i_sym_block,
    i_sym_record,
    i_sym_unit
  };

  always_ff @(posedge i_clk) held_r <= choice;

  `FORMAL_ASSUME(as_choice_held, !i_rst_n || choice == held_r)
  `FORMAL_ASSUME(as_choice_range,
                 i_sym_slot < 5'(ENTRIES_PER_CHUNK) && i_sym_record < 4'(RECORDS_PER_BLOCK))

  // Build the unit inputs
  pass_t                     bin_pass;
  bin_hits_t                 hits;
  logic                      hits_ready;
  logic       [         1:0] req_valid;
  mem_wreq_t  [         1:0] req;
  logic       [         1:0] data_valid;
  mem_wdata_t [         1:0] data;
  logic                      domain_valid;
  domain_t                   domain;
  release_t                  release_info;
  logic                      bin_done;
  logic                      pool_exhausted;
  logic       [         2:0] perf_hits;
  logic       [         7:0] triangles_r;

  // Handshakes of the memory and the renderer
  logic       [         1:0] req_ready;
  logic       [         1:0] req_take;
  logic       [         1:0] data_ready;
  logic                      ack_valid;
  logic       [TAG_BITS-1:0] ack_tag;
  logic                      domain_ready;
  logic                      release_valid;

  always_comb begin
    bin_pass = '0;
    bin_pass.desc.pool_base = '0;
    bin_pass.desc.pool_bytes = 32'(POOL_UNITS * POOL_UNIT_BYTES);
    bin_pass.desc.strip_mode = i_strip_mode;
    bin_pass.desc.strip_rows = 8'd1;
    bin_pass.desc.header_base = addr_t'(HEADER_BASE);
    bin_pass.derived.tiles_x = (TILE_COORD_WIDTH + 1)'(TILES_X);
    bin_pass.derived.tiles_y = (TILE_COORD_WIDTH + 1)'(PASS_TILES / TILES_X);
    bin_pass.derived.tiles = (TILE_INDEX_WIDTH + 1)'(PASS_TILES);
    bin_pass.derived.strips              = i_strip_mode ? (TILE_COORD_WIDTH + 1)'(2) : (TILE_COORD_WIDTH + 1)'(1);
    bin_pass.derived.strip_header_stride = 32'(STRIP_STRIDE);
    hits = '0;
    hits.kind = i_hits_kind;
    hits.first = i_hits_first;
    hits.last = i_hits_last;
    hits.large_prim = i_hits_large;
    hits.hit_valid = i_hits_mask;
    for (int hit = 0; hit < 4; hit++) hits.hit_tile[hit] = tile_index_t'(i_hits_tile[hit]);
    // Number triangles in submission order, so that a record names its triangle
    hits.prim_id = prim_id_t'(triangles_r);
  end

  bkn_list_writer #(
      .TILES         (TILES),
      .WAYS          (WAYS),
      .LINES         (LINES),
      .RETIRE_ENTRIES(RETIRE_ENTRIES),
      .WRITE_TAGS    (WRITE_TAGS),
      .DIRTY_CAP     (DIRTY_CAP),
      .FRAME_RESERVE (FRAME_RESERVE)
  ) u_lw (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bin_valid        (1'b1),
      .i_bin_copy         ('0),
      .i_bin_pass         (bin_pass),
      .i_bin_hits_valid   (i_hits_valid),
      .o_bin_hits_ready   (hits_ready),
      .i_bin_hits         (hits),
      .o_bin_wr_req_valid (req_valid),
      .i_bin_wr_req_ready (req_ready),
      .o_bin_wr_req       (req),
      .o_bin_wr_data_valid(data_valid),
      .i_bin_wr_data_ready(data_ready),
      .o_bin_wr_data      (data),
      .i_bin_wr_ack_valid (ack_valid),
      .i_bin_wr_ack_tag   (8'(ack_tag)),
      .o_domain_valid     (domain_valid),
      .i_domain_ready     (domain_ready),
      .o_domain           (domain),
      .i_release_valid    (release_valid),
      .i_release          (release_info),
      .o_bin_done         (bin_done),
      // verilator lint_off PINCONNECTEMPTY
      .o_strip_binning    (),
      .o_slots_idle       (),
      .o_strip_opened     (),
      // verilator lint_on PINCONNECTEMPTY
      .o_pool_exhausted   (pool_exhausted),
      .o_perf_hits        (perf_hits)
  );

  // -------------------------------------------------------------------------
  // Tile overlap side: one pass of whole triangles, each tile hit once

  logic hits_take;
  logic in_triangle_r;
  logic [PASS_TILES-1:0] triangle_tiles_r;
  logic [1:0] strip_r;
  logic pass_end_r;
  logic held_hits_r;
  logic [HOLD_BITS-1:0] held_hits_data_r;
  logic [HOLD_BITS-1:0] hits_data;
  logic [PASS_TILES-1:0] beat_tiles;
  logic beat_tiles_apart;
  logic beat_tiles_in_strip;
  logic [7:0] triangle_r;
  logic [7:0] hit_triangle;

  assign hits_take = i_hits_valid && hits_ready;
  assign hits_data = {
    i_hits_kind, i_hits_first, i_hits_last, i_hits_large, i_hits_mask, i_hits_tile
  };
  assign hit_triangle = i_hits_first ? triangles_r : triangle_r;

  always_comb begin
    beat_tiles          = '0;
    beat_tiles_apart    = 1'b1;
    beat_tiles_in_strip = 1'b1;
    for (int hit = 0; hit < 4; hit++) begin
      if (i_hits_mask[hit]) begin
        if (beat_tiles[i_hits_tile[hit]] || triangle_tiles_r[i_hits_tile[hit]])
          beat_tiles_apart = 1'b0;
        if (i_strip_mode && i_hits_tile[hit][1] != strip_r[0]) beat_tiles_in_strip = 1'b0;
        beat_tiles[i_hits_tile[hit]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_triangle_r    <= 1'b0;
      triangle_tiles_r <= '0;
      strip_r          <= '0;
      pass_end_r       <= 1'b0;
      triangles_r      <= '0;
      held_hits_r      <= 1'b0;
    end else begin
      held_hits_r <= i_hits_valid && !hits_ready;
      if (hits_take) begin
        if (i_hits_kind == BIN_TRIANGLE) begin
          in_triangle_r <= !i_hits_last;
          triangle_tiles_r <= i_hits_last ? '0 : (i_hits_first ? '0 : triangle_tiles_r) | beat_tiles;
          if (i_hits_first) triangles_r <= triangles_r + 1'b1;
        end
        if (i_hits_kind == BIN_END_STRIP) strip_r <= strip_r + 1'b1;
        if (i_hits_kind == BIN_END_PASS) pass_end_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    held_hits_data_r <= hits_data;
    if (hits_take && i_hits_first) triangle_r <= triangles_r;
  end

  `FORMAL_ASSUME(as_hits_hold, !held_hits_r || (i_hits_valid && hits_data == held_hits_data_r))
  `FORMAL_ASSUME(as_hits_kind, !i_hits_valid || i_hits_kind != bin_kind_e'(2'd3))
  `FORMAL_ASSUME(
      as_token_shape,
      !i_hits_valid || i_hits_kind == BIN_TRIANGLE || (i_hits_first && i_hits_last && !i_hits_large && i_hits_mask == '0 && !in_triangle_r))
  `FORMAL_ASSUME(as_triangle_first,
                 !i_hits_valid || i_hits_kind != BIN_TRIANGLE || i_hits_first != in_triangle_r)
  `FORMAL_ASSUME(
      as_large_shape,
      !i_hits_valid || !i_hits_large || (i_hits_kind == BIN_TRIANGLE && i_hits_first && i_hits_last && i_hits_mask == '0))
  `FORMAL_ASSUME(
      as_first_has_hits,
      !i_hits_valid || i_hits_kind != BIN_TRIANGLE || !i_hits_first || i_hits_large || i_hits_mask != '0)
  `FORMAL_ASSUME(as_tiles_apart, !i_hits_valid || beat_tiles_apart)
  `FORMAL_ASSUME(as_tiles_in_strip, !i_hits_valid || beat_tiles_in_strip)
  `FORMAL_ASSUME(as_strip_live,
                 !i_hits_valid || i_hits_kind == BIN_END_PASS || !i_strip_mode || strip_r < 2'd2)
  `FORMAL_ASSUME(as_end_strip, !i_hits_valid || i_hits_kind != BIN_END_STRIP || i_strip_mode)
  `FORMAL_ASSUME(as_end_pass,
                 !i_hits_valid || i_hits_kind != BIN_END_PASS || !i_strip_mode || strip_r == 2'd2)
  `FORMAL_ASSUME(as_one_pass, !i_hits_valid || !pass_end_r)

  // -------------------------------------------------------------------------
  // Memory side: one request and data channel per manager, data in request
  // order on each, acknowledgements in any order

  typedef struct packed {
    logic [15:0]         addr;
    logic [2:0]          beats_m1;
    logic [TAG_BITS-1:0] tag;
  } request_t;

  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);

  request_t [1:0][QUEUE_DEPTH-1:0] queue_r;
  logic [1:0][QUEUE_COUNT_WIDTH-1:0] queue_count_r;
  logic [1:0][2:0] beat_r;
  logic [WRITE_TAGS-1:0] complete_r;
  logic [1:0] data_take;
  logic [1:0] data_end;
  logic [1:0][15:0] beat_addr;
  logic [1:0] burst_last;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      burst_last[m] = beat_r[m] == queue_r[m][0].beats_m1;
      req_take[m]   = req_valid[m] && req_ready[m];
      data_take[m]  = data_valid[m] && data_ready[m];
      data_end[m]   = data_take[m] && burst_last[m];
      beat_addr[m]  = queue_r[m][0].addr + {8'd0, beat_r[m], 5'd0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      beat_r        <= '0;
      complete_r    <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (data_end[m]) begin
          for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++)
          queue_r[m][entry] <= queue_r[m][entry+1];
          complete_r[queue_r[m][0].tag] <= 1'b1;
        end
        if (req_take[m]) begin
          queue_r[m][queue_count_r[m]-QUEUE_COUNT_WIDTH'(data_end[m])] <= '{
              addr: req[m].addr[15:0],
              beats_m1: req[m].beats_m1,
              tag: TAG_BITS'(req[m].tag)
          };
        end
        queue_count_r[m] <= queue_count_r[m] + QUEUE_COUNT_WIDTH'(req_take[m]) - QUEUE_COUNT_WIDTH'(data_end[m]);
        if (data_take[m]) beat_r[m] <= data_end[m] ? 3'd0 : beat_r[m] + 3'd1;
      end
      if (ack_valid) complete_r[ack_tag] <= 1'b0;
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_channel
    `FORMAL_ASSUME(as_req_room, !req_ready[m] || 32'(queue_count_r[m]) < QUEUE_DEPTH)
    `FORMAL_ASSUME(as_data_after_req, !data_ready[m] || queue_count_r[m] != '0)
  end
  `FORMAL_ASSUME(as_ack_complete, !ack_valid || (i_rst_n && complete_r[ack_tag]))

  // -------------------------------------------------------------------------
  // Renderer side: release each completed domain's units, in order

  logic domain_take;
  unit_index_t [3:0] ends_r;
  logic [2:0] ends_count_r;
  unit_index_t release_ptr_r;
  logic release_take;

  assign domain_take  = domain_valid && domain_ready;
  assign release_take = release_valid && i_rst_n;

  always_comb begin
    release_info          = '0;
    release_info.pool_end = 32'(ends_r[0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_count_r  <= '0;
      release_ptr_r <= '0;
    end else begin
      if (release_take) begin
        for (int entry = 0; entry < 3; entry++) ends_r[entry] <= ends_r[entry+1];
        release_ptr_r <= ends_r[0];
      end
      if (domain_take && !domain.final_segment)
        ends_r[ends_count_r-3'(release_take)] <= unit_index_t'(domain.pool_end);
      ends_count_r <= ends_count_r + 3'(domain_take && !domain.final_segment) - 3'(release_take);
    end
  end

  `FORMAL_ASSUME(as_release_after_domain, !release_valid || ends_count_r != '0)

  // Drive the handshakes freely, or always ready with acknowledgements as soon as a burst is complete
  logic [TAG_BITS-1:0] first_complete;

  always_comb begin
    first_complete = '0;
    for (int tag = WRITE_TAGS - 1; tag >= 0; tag--) begin
      if (complete_r[tag]) first_complete = TAG_BITS'(tag);
    end
    if (FREE_HANDSHAKES) begin
      req_ready     = i_req_ready;
      data_ready    = i_data_ready;
      ack_valid     = i_ack_valid;
      ack_tag       = i_ack_tag;
      domain_ready  = i_domain_ready;
      release_valid = i_release_valid;
    end else begin
      for (int m = 0; m < 2; m++) begin
        req_ready[m]  = 32'(queue_count_r[m]) < QUEUE_DEPTH;
        data_ready[m] = queue_count_r[m] != '0;
      end
      ack_valid     = complete_r != '0;
      ack_tag       = first_complete;
      domain_ready  = 1'b1;
      release_valid = ends_count_r != '0;
    end
  end

  // -------------------------------------------------------------------------
  // Hits of the symbolic tile, and the triangle of the symbolic list position

  logic [6:0] position;
  logic [6:0] tile_hits_r;
  logic [7:0] position_triangle_r;
  logic       tile_hit;

  assign position = i_sym_second ? 7'(i_sym_slot) + 7'(ENTRIES_PER_CHUNK) : 7'(i_sym_slot);

  always_comb begin
    tile_hit = 1'b0;
    for (int hit = 0; hit < 4; hit++) begin
      if (i_hits_mask[hit] && i_hits_tile[hit] == i_sym_tile) tile_hit = 1'b1;
    end
    tile_hit = tile_hit && hits_take && i_hits_kind == BIN_TRIANGLE && !i_hits_large;
  end

  // Count hits per pass, so the list check is held to passes that never end a
  // segment on an exhausted pool. The segment task drops the list check instead.
`ifndef FORMAL_SEGMENTS
  `FORMAL_ASSUME(as_no_segment, !i_rst_n || !pool_exhausted)
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_hits_r <= '0;
    end else if (tile_hit) begin
      tile_hits_r <= tile_hits_r + 1'b1;
      if (tile_hits_r == position) position_triangle_r <= hit_triangle;
    end
  end

  // -------------------------------------------------------------------------
  // Pool units handed out and given back

  logic record_out;
  logic [HIT_LANES-1:0] chunk_out;
  unit_index_t record_unit;
  chunk_index_t [HIT_LANES-1:0] chunk_given;
  logic unit_record_r;
  logic [3:0] unit_chunks_r;
  logic unit_released;
  logic pass_start;

  assign pass_start  = u_lw.start;
  assign record_out  = u_lw.u_alloc.i_commit && u_lw.u_alloc.i_record_need;
  assign record_unit = unit_index_t'(u_lw.u_alloc.o_record_unit);

  chunk_t [HIT_LANES-1:0] chunk_raw;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) begin
      chunk_out[k]   = u_lw.u_alloc.i_commit && u_lw.u_alloc.i_chunk_need[k];
      chunk_raw[k]   = u_lw.u_alloc.o_chunk[k];
      chunk_given[k] = chunk_index_t'(chunk_raw[k]);
    end
  end

  // A release gives back every unit from the previous release end up to its own end
  assign unit_released = release_take &&
      unit_index_t'(i_sym_unit - release_ptr_r) < unit_index_t'(ends_r[0] - release_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start || unit_released) begin
      unit_record_r <= 1'b0;
      unit_chunks_r <= '0;
    end else begin
      if (record_out && record_unit == i_sym_unit) unit_record_r <= 1'b1;
      for (int k = 0; k < HIT_LANES; k++) begin
        if (chunk_out[k] && chunk_given[k][UNIT_BITS+1:2] == i_sym_unit)
          unit_chunks_r[chunk_given[k][1:0]] <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Memory image of the words that the properties read

  localparam int unsigned WORDS = 6;
  localparam int unsigned HEAD_WORD = 0;
  localparam int unsigned COUNT_WORD = 1;
  localparam int unsigned ENTRY_WORD = 2;
  localparam int unsigned POINTER_WORD = 3;
  localparam int unsigned NEXT_ENTRY_WORD = 4;
  localparam int unsigned ID_WORD = 5;

  logic [WORDS-1:0][15:0] word_addr;
  logic [WORDS-1:0][31:0] word_r;
  logic [WORDS-1:0] written_r;
  logic [WORDS-1:0] word_hit;
  logic [WORDS-1:0] word_clear;
  logic [WORDS-1:0] word_strobe_whole;
  logic [WORDS-1:0][31:0] word_data;
  logic [15:0] header_area;
  logic [1:0] header_index;

  assign header_area  = HEADER_BASE + (i_strip_mode ? 16'(i_sym_tile[1]) * 16'(STRIP_STRIDE) : 16'd0);
  assign header_index = i_strip_mode ? 2'(i_sym_tile[0]) : i_sym_tile;

  always_comb begin
    word_addr[HEAD_WORD]       = header_area + 16'(HEADER_ARRAY_OFFSET) + 16'(TILE_HEADER_BYTES) * 16'(header_index);
    word_addr[COUNT_WORD] = word_addr[HEAD_WORD] + 16'd4;
    word_addr[ENTRY_WORD] = 16'(CHUNK_BYTES) * 16'(i_sym_chunk) + 16'd4 * 16'(i_sym_slot);
    word_addr[POINTER_WORD] = 16'(CHUNK_BYTES) * 16'(i_sym_chunk) + 16'd4 * 16'(ENTRIES_PER_CHUNK);
    word_addr[NEXT_ENTRY_WORD] = 16'(CHUNK_BYTES) * 16'(i_sym_next_chunk) + 16'd4 * 16'(i_sym_slot);
    word_addr[ID_WORD]         = 16'(RECORD_BLOCK_BYTES) * 16'(i_sym_block) + 16'd448 + 16'd4 * 16'(i_sym_record);
    word_clear = '0;
    for (int k = 0; k < HIT_LANES; k++) begin
      if (chunk_out[k] && chunk_given[k] == i_sym_chunk) word_clear[POINTER_WORD:ENTRY_WORD] = '1;
      if (chunk_out[k] && chunk_given[k] == i_sym_next_chunk) word_clear[NEXT_ENTRY_WORD] = 1'b1;
    end
    if (record_out && record_unit == i_sym_block) word_clear[ID_WORD] = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      word_hit[word]          = 1'b0;
      word_data[word]         = '0;
      word_strobe_whole[word] = 1'b1;
      for (int m = 0; m < 2; m++) begin
        if (data_take[m] && beat_addr[m][15:5] == word_addr[word][15:5]) begin
          if (data[m].strb[4*word_addr[word][4:2]+:4] == 4'hF) begin
            word_hit[word]  = 1'b1;
            word_data[word] = data[m].data[32*word_addr[word][4:2]+:32];
          end else if (data[m].strb[4*word_addr[word][4:2]+:4] != 4'h0) begin
            word_strobe_whole[word] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      written_r <= '0;
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        if (word_hit[word]) begin
          written_r[word] <= 1'b1;
          word_r[word]    <= word_data[word];
        end else if (word_clear[word]) begin
          written_r[word] <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties

  logic check;
  logic [31:0] head_expected;
  logic [31:0] next_expected;
  logic [31:0] entry_expected;
  logic first_chunk_case;
  logic second_chunk_case;

  // Check the list once its domain is complete, every write acknowledged
  assign check = i_rst_n && domain_take && (!i_strip_mode || domain.index == (TILE_COORD_WIDTH + 1)'(i_sym_tile[1]));
  assign head_expected = {1'b1, (29 - UNIT_BITS)'(0), i_sym_chunk};
  assign next_expected = {1'b1, (29 - UNIT_BITS)'(0), i_sym_next_chunk};
  assign entry_expected = {4'd0, (24 - UNIT_BITS)'(0), i_sym_block, i_sym_record};
  assign first_chunk_case = !i_sym_second && 7'(i_sym_slot) < tile_hits_r && word_r[HEAD_WORD] == head_expected;
  assign second_chunk_case = i_sym_second && position < tile_hits_r && word_r[HEAD_WORD] == head_expected &&
      written_r[POINTER_WORD] && word_r[POINTER_WORD] == next_expected;

`ifndef FORMAL_SEGMENTS
  `FORMAL_ASSERT(a_header_written, !check || written_r[COUNT_WORD:HEAD_WORD] == 2'b11)
  `FORMAL_ASSERT(a_header_count, !check || word_r[COUNT_WORD] == 32'(tile_hits_r))
  `FORMAL_ASSERT(a_header_head, !check || word_r[HEAD_WORD][31] == (tile_hits_r != '0))
  `FORMAL_ASSERT(
      a_pointer_written,
      !check || !(i_sym_second && position < tile_hits_r && word_r[HEAD_WORD] == head_expected) || (written_r[POINTER_WORD] && word_r[POINTER_WORD][31]))
  `FORMAL_ASSERT(a_entry_written, !check || !first_chunk_case || written_r[ENTRY_WORD])
  `FORMAL_ASSERT(a_next_entry_written, !check || !second_chunk_case || written_r[NEXT_ENTRY_WORD])

  // The entry at the symbolic position names a record of the triangle of that hit
  `FORMAL_ASSERT(
      a_entry_record,
      !check || !first_chunk_case || word_r[ENTRY_WORD] != entry_expected || (written_r[ID_WORD] && word_r[ID_WORD] == 32'(position_triangle_r)))
  `FORMAL_ASSERT(
      a_next_entry_record,
      !check || !second_chunk_case || word_r[NEXT_ENTRY_WORD] != entry_expected || (written_r[ID_WORD] && word_r[ID_WORD] == 32'(position_triangle_r)))
  `FORMAL_ASSERT(
      a_entry_slot,
      !check || !first_chunk_case || (word_r[ENTRY_WORD][31:28] == '0 && word_r[ENTRY_WORD][3:0] < 4'(RECORDS_PER_BLOCK)))
`endif

  // No pool unit or chunk is handed out twice before its release
  `FORMAL_ASSERT(
      a_record_unit_fresh,
      !i_rst_n || !record_out || record_unit != i_sym_unit || (!unit_record_r && unit_chunks_r == '0))
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_chunk
    `FORMAL_ASSERT(a_chunk_fresh,
                   !i_rst_n || !chunk_out[k] || chunk_given[k][UNIT_BITS+1:2] != i_sym_unit ||
        (!unit_record_r && !unit_chunks_r[chunk_given[k][1:0]]))
    `FORMAL_ASSERT(
        a_chunk_not_record,
        !i_rst_n || !chunk_out[k] || !record_out || chunk_given[k][UNIT_BITS+1:2] != record_unit)
    `FORMAL_ASSERT(a_chunk_in_pool,
                   !i_rst_n || !chunk_out[k] || chunk_raw[k] < chunk_t'(4 * POOL_UNITS))
  end
  `FORMAL_ASSERT(a_chunks_apart, !i_rst_n || chunk_out != 2'b11 || chunk_given[0] != chunk_given[1])

  // Every pool write lands in a unit or chunk that is handed out, in the pool or the header areas,
  // on the channel of its manager, in whole words at the tracked addresses
  for (genvar m = 0; m < 2; m++) begin : g_write
    `FORMAL_ASSERT(a_write_in_use,
                   !i_rst_n || !data_take[m] || beat_addr[m] >= 16'(POOL_UNITS * POOL_UNIT_BYTES) ||
        beat_addr[m][9+UNIT_BITS-1:9] != i_sym_unit || unit_record_r || unit_chunks_r[beat_addr[m][8:7]])
    `FORMAL_ASSERT(a_write_region,
                   !i_rst_n || !data_take[m] || beat_addr[m] < 16'(POOL_UNITS * POOL_UNIT_BYTES) ||
        (beat_addr[m] >= HEADER_BASE && beat_addr[m] < HEADER_BASE + 16'(2 * STRIP_STRIDE)))
    `FORMAL_ASSERT(a_write_channel, !i_rst_n || !req_take[m] || req[m].addr[8] == 1'(m))
    `FORMAL_ASSERT(a_data_last, !i_rst_n || !data_take[m] || data[m].last == burst_last[m])
  end
  `FORMAL_ASSERT(a_strobe_whole, !i_rst_n || word_strobe_whole == '1)

  // The list writer keeps the allocator's side of the pool contract, which the allocator proof assumes
  unit_index_t [3:0] bumps_r;
  logic [2:0] bumps_count_r;
  logic alloc_end;
  logic alloc_commit;

  assign alloc_end    = u_lw.u_alloc.i_domain_end;
  assign alloc_commit = u_lw.u_alloc.i_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      bumps_count_r <= '0;
    end else begin
      if (domain_take) begin
        for (int entry = 0; entry < 3; entry++) bumps_r[entry] <= bumps_r[entry+1];
      end
      if (alloc_end) bumps_r[bumps_count_r-3'(domain_take)] <= unit_index_t'(u_lw.u_alloc.o_bump);
      bumps_count_r <= bumps_count_r + 3'(alloc_end) - 3'(domain_take);
    end
  end

  `FORMAL_ASSERT(a_alloc_end_alone, !i_rst_n || !(alloc_end && (alloc_commit || pass_start)))
  `FORMAL_ASSERT(a_alloc_room,
                 !i_rst_n || !alloc_commit || !(record_out || chunk_out != '0) || u_lw.u_alloc.o_ok)
  `FORMAL_ASSERT(a_alloc_record_in_step, !i_rst_n || !u_lw.u_alloc.i_record_need || alloc_commit)
  `FORMAL_ASSERT(a_alloc_reserved,
                 !i_rst_n || !alloc_commit || RESERVE_WIDTH'(u_lw.u_alloc.i_record_need) +
                     RESERVE_WIDTH'(u_lw.u_alloc.i_chunk_need[0]) +
                     RESERVE_WIDTH'(u_lw.u_alloc.i_chunk_need[1]) <= u_lw.reserve_r)
  `FORMAL_ASSERT(a_alloc_start_alone,
                 !i_rst_n || !pass_start || (!alloc_commit && !u_lw.u_alloc.i_release_valid))
  `FORMAL_ASSERT(
      a_domain_end_bump,
      !i_rst_n || !domain_take || (bumps_count_r != '0 && unit_index_t'(domain.pool_end) == bumps_r[0] && domain.pool_end < 32'(POOL_UNITS)))

  // Reachability within the bounded run: units handed out and pool words written
  `FORMAL_COVER(c_record_handed_out, i_rst_n && record_out)
  `FORMAL_COVER(c_chunk_handed_out, i_rst_n && chunk_out != '0)
  `FORMAL_COVER(c_pool_written, i_rst_n && (data_take[0] || data_take[1]))
`ifdef FORMAL_SEGMENTS
  `FORMAL_COVER(c_segment_end, i_rst_n && pool_exhausted)
`else
  `FORMAL_COVER(c_domain_checked, check)
`endif

endmodule

`undef FORMAL_ASSERT
`undef FORMAL_ASSUME
`undef FORMAL_COVER
