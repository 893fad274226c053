// Segment header scan and tile map

module bkn_tile_sched_scan
  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Scan of a segment's header area
    input  logic                                  i_start,
    input  copy_t                                 i_copy,
    input  addr_t                                 i_area,
    input  logic        [  TILE_COORD_WIDTH:0]    i_row_first,
    input  logic        [  TILE_COORD_WIDTH:0]    i_width,
    input  logic        [  TILE_INDEX_WIDTH:0]    i_tiles,
    input  tile_coord_t [                 3:0]    i_large_box,
    input  logic                                  i_continuing,
    output logic                                  o_busy,
    output logic        [  TILE_INDEX_WIDTH:0]    o_kept,
    // Header reads through the list reader
    output logic                                  o_scan_req_valid,
    input  logic                                  i_scan_req_ready,
    output mem_req_t                              o_scan_req,
    input  logic                                  i_scan_data_valid,
    input  logic        [      HEADER_LANES-1:0]  i_scan_entries,
    // Map lookup of one tile, answered in the next clock
    input  logic                                  i_lookup_valid,
    input  copy_t                                 i_lookup_copy,
    input  tile_index_t                           i_lookup_tile,
    output logic                                  o_lookup_keep,
    output logic                                  o_lookup_loaded,
    // Mark the tile looked up in the clock before as kept
    input  logic                                  i_mark
);

  localparam int unsigned WORD_TILES = 32;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_TILES);
  localparam int unsigned WORD_BEATS = WORD_TILES / HEADER_LANES;
  localparam int unsigned WORDS = (1 << TILE_INDEX_WIDTH) / WORD_TILES;
  localparam int unsigned WORD_INDEX_WIDTH = TILE_INDEX_WIDTH - WORD_SHIFT;
  localparam int unsigned MAP_DEPTH = PASS_COPIES * WORDS;
  localparam int unsigned MAP_ADDR_WIDTH = $clog2(MAP_DEPTH);
  localparam int unsigned BEAT_WIDTH = TILE_INDEX_WIDTH;
  localparam int unsigned GRANULE_BEATS = GRANULE_BYTES / 32;

  typedef logic [TILE_COORD_WIDTH:0] row_t;
  typedef logic [BEAT_WIDTH-1:0] beat_t;
  typedef logic [WORD_INDEX_WIDTH-1:0] word_index_t;
  typedef logic [WORD_TILES-1:0] word_t;

  // Map word: tiles the segment renders, and tiles rendered in an earlier segment
  typedef struct packed {
    word_t keep;
    word_t loaded;
  } map_word_t;

  copy_t copy_r;
  addr_t area_r;
  row_t width_r;
  logic [TILE_INDEX_WIDTH:0] tiles_r;
  tile_coord_t [3:0] box_r;
  logic continuing_r;
  beat_t last_beat_r;

  // -------------------------------------------------------------------------
  // Header bursts, one granule each

  logic req_active_r;
  beat_t req_beat_r;
  beat_t req_left;

  assign req_left = last_beat_r - req_beat_r;
  assign o_scan_req_valid = req_active_r;

  always_comb begin
    o_scan_req = '0;
    o_scan_req.addr = area_r + (addr_t'(req_beat_r) << 5);
    o_scan_req.beats_m1 = (req_left < beat_t'(GRANULE_BEATS)) ? 3'(req_left) : 3'(GRANULE_BEATS - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_active_r <= 1'b0;
    end else if (i_start) begin
      req_active_r <= 1'b1;
    end else if (o_scan_req_valid && i_scan_req_ready && req_left < beat_t'(GRANULE_BEATS)) begin
      req_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      req_beat_r <= '0;
    end else if (o_scan_req_valid && i_scan_req_ready) begin
      req_beat_r <= req_beat_r + beat_t'(GRANULE_BEATS);
    end
  end

  // -------------------------------------------------------------------------
  // Header beats: beat 0 holds the large list, beat b the tiles 4b-4 to 4b-1

  logic busy_r;
  beat_t data_beat_r;
  row_t tile_x_r, tile_y_r;
  word_t gather_r;
  logic [HEADER_LANES-1:0] beat_keep;
  row_t next_x, next_y;
  logic [TILE_INDEX_WIDTH:0] beat_first;
  logic tile_beat, word_end;
  logic [$clog2(WORD_BEATS)-1:0] beat_place;

  assign tile_beat  = i_scan_data_valid && data_beat_r != '0;
  assign beat_first = (TILE_INDEX_WIDTH + 1)'(data_beat_r - 1'b1) << 2;
  assign beat_place = ($clog2(WORD_BEATS))'(data_beat_r - 1'b1);
  assign word_end   = tile_beat && (beat_place == '1 || data_beat_r == last_beat_r);

  // Step the four tiles of the beat along the rows, and test them
  always_comb begin
    row_t x, y;
    x = tile_x_r;
    y = tile_y_r;
    for (int k = 0; k < HEADER_LANES; k++) begin
      logic in_box;
      in_box = row_t'(box_r[0]) <= x && x <= row_t'(box_r[2]) && row_t'(box_r[1]) <= y && y <= row_t'(box_r[3]);
      beat_keep[k] = (beat_first + (TILE_INDEX_WIDTH + 1)'(k) < tiles_r) && (i_scan_entries[k] || in_box);
      if (x + 1'b1 == width_r) begin
        x = '0;
        y = y + 1'b1;
      end else begin
        x = x + 1'b1;
      end
    end
    next_x = x;
    next_y = y;
  end

  word_t gathered;
  always_comb begin
    gathered = gather_r;
    gathered[HEADER_LANES*beat_place+:HEADER_LANES] = beat_keep;
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      copy_r       <= i_copy;
      area_r       <= i_area;
      width_r      <= i_width;
      tiles_r      <= i_tiles;
      box_r        <= i_large_box;
      continuing_r <= i_continuing;
      last_beat_r  <= beat_t'((i_tiles + (TILE_INDEX_WIDTH + 1)'(HEADER_LANES - 1)) >> 2);
      data_beat_r  <= '0;
      tile_x_r     <= '0;
      tile_y_r     <= i_row_first;
      gather_r     <= '0;
    end else if (i_scan_data_valid) begin
      data_beat_r <= data_beat_r + 1'b1;
      if (tile_beat) begin
        tile_x_r <= next_x;
        tile_y_r <= next_y;
        gather_r <= word_end ? '0 : gathered;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Map words: the old word is read once the word before it ends, and the new one
  // written in the clock after its own end

  logic done_valid_r, done_last_r, old_capture_r;
  word_index_t done_index_r;
  word_t done_keep_r;
  map_word_t old_r, done_word;
  logic [TILE_INDEX_WIDTH:0] kept_r;
  logic scan_read;
  word_index_t scan_read_index;

  assign scan_read = i_start || (word_end && data_beat_r != last_beat_r);
  assign scan_read_index = i_start ? '0 : word_index_t'(beat_first >> WORD_SHIFT) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      done_valid_r  <= 1'b0;
      done_last_r   <= 1'b0;
      old_capture_r <= 1'b0;
    end else begin
      done_valid_r  <= word_end;
      done_last_r   <= word_end && data_beat_r == last_beat_r;
      old_capture_r <= scan_read;
      if (i_start) busy_r <= 1'b1;
      else if (done_valid_r && done_last_r) busy_r <= 1'b0;
    end
  end

  map_word_t map_read;

  always_ff @(posedge i_clk) begin
    if (old_capture_r) old_r <= map_read;
    if (word_end) begin
      done_index_r <= word_index_t'(beat_first >> WORD_SHIFT);
      done_keep_r  <= gathered;
    end
    if (i_start) kept_r <= '0;
    else if (done_valid_r) kept_r <= kept_r + (TILE_INDEX_WIDTH + 1)'($countones(done_keep_r));
  end

  // A tile was rendered before this segment if an earlier segment of the pass kept it
  assign done_word.keep   = done_keep_r;
  assign done_word.loaded = continuing_r ? (old_r.keep | old_r.loaded) : '0;

  assign o_busy = busy_r;
  assign o_kept = kept_r;

  logic [WORD_SHIFT-1:0] lookup_bit_r;
  word_index_t lookup_word_r;
  copy_t lookup_copy_r;
  map_word_t map_write;
  logic [MAP_ADDR_WIDTH-1:0] map_write_addr;

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      lookup_bit_r  <= i_lookup_tile[WORD_SHIFT-1:0];
      lookup_word_r <= i_lookup_tile[TILE_INDEX_WIDTH-1:WORD_SHIFT];
      lookup_copy_r <= i_lookup_copy;
    end
  end

  // Write the looked-up word back with its tile marked, or the scan's word
  always_comb begin
    map_write      = done_word;
    map_write_addr = MAP_ADDR_WIDTH'({copy_r, done_index_r});
    if (i_mark) begin
      map_write = map_read;
      map_write.keep[lookup_bit_r] = 1'b1;
      map_write_addr = MAP_ADDR_WIDTH'({lookup_copy_r, lookup_word_r});
    end
  end

  bkn_ram_1r1w #(
      .WIDTH($bits(map_word_t)),
      .DEPTH(MAP_DEPTH)
  ) u_map (
      .i_clk    (i_clk),
      .i_rd_en  (scan_read || i_lookup_valid),
      .i_rd_addr(scan_read ? MAP_ADDR_WIDTH'({i_start ? i_copy : copy_r, scan_read_index}) :
                             MAP_ADDR_WIDTH'({i_lookup_copy, i_lookup_tile[TILE_INDEX_WIDTH-1:WORD_SHIFT]})),
      .o_rd_data(map_read),
      .i_wr_en  (done_valid_r || i_mark),
      .i_wr_addr(map_write_addr),
      .i_wr_data(map_write)
  );

  assign o_lookup_keep   = map_read.keep[lookup_bit_r];
  assign o_lookup_loaded = map_read.loaded[lookup_bit_r];

`ifdef BKN_ASSERT
  // The walk looks tiles up only while no scan runs
  a_lookup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> !busy_r && !i_start);

  // A mark follows its lookup and never meets a scan write
  a_mark_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark |-> $past(i_lookup_valid) && !done_valid_r);

  // Header beats come only for a scan, and never past its area
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_data_valid |-> busy_r);
  a_data_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_data_valid |-> data_beat_r <= last_beat_r);

  // Requests hold until taken and stay inside their granule
  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scan_req_valid && !i_scan_req_ready |=> o_scan_req_valid && $stable(
      o_scan_req
  ));
  a_request_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scan_req_valid |-> 32'(o_scan_req.addr[7:5]) + 32'(o_scan_req.beats_m1) < GRANULE_BEATS);
`endif

endmodule
