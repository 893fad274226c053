// Tile list writer proof wrapper in simulation

module tb_formal_list_writer;

  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;

  parameter int unsigned POOL_UNITS = 8;

  localparam int unsigned UNIT_BITS = $clog2(POOL_UNITS);
  localparam int unsigned WRITE_TAGS = 4;
  localparam int unsigned TAG_BITS = $clog2(WRITE_TAGS);
  localparam int unsigned PASS_TILES = 4;
  localparam int unsigned HEADER_BASE = 32'h8000;
  localparam int unsigned STRIP_STRIDE = 256;

  // Clock and reset
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  // Inputs of one clock, recorded so that the pass can be replayed with other symbolic choices
  typedef struct packed {
    logic                hits_valid;
    bin_kind_e           hits_kind;
    logic                hits_first;
    logic                hits_last;
    logic                hits_large;
    logic [3:0]          hits_mask;
    logic [3:0][1:0]     hits_tile;
    logic [1:0]          req_ready;
    logic [1:0]          data_ready;
    logic                ack_valid;
    logic [TAG_BITS-1:0] ack_tag;
    logic                domain_ready;
    logic                release_valid;
  } drive_t;

  drive_t drive;
  logic strip_mode;
  logic [1:0] sym_tile;
  logic sym_second;
  logic [4:0] sym_slot;
  logic [UNIT_BITS+1:0] sym_chunk;
  logic [UNIT_BITS+1:0] sym_next_chunk;
  logic [UNIT_BITS-1:0] sym_block;
  logic [3:0] sym_record;
  logic [UNIT_BITS-1:0] sym_unit;

  formal_list_writer #(
      .POOL_UNITS(POOL_UNITS)
  ) u_wrap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_strip_mode    (strip_mode),
      .i_hits_valid    (drive.hits_valid),
      .i_hits_kind     (drive.hits_kind),
      .i_hits_first    (drive.hits_first),
      .i_hits_last     (drive.hits_last),
      .i_hits_large    (drive.hits_large),
      .i_hits_mask     (drive.hits_mask),
      .i_hits_tile     (drive.hits_tile),
      .i_req_ready     (drive.req_ready),
      .i_data_ready    (drive.data_ready),
      .i_ack_valid     (drive.ack_valid),
      .i_ack_tag       (drive.ack_tag),
      .i_domain_ready  (drive.domain_ready),
      .i_release_valid (drive.release_valid),
      .i_sym_tile      (sym_tile),
      .i_sym_second    (sym_second),
      .i_sym_slot      (sym_slot),
      .i_sym_chunk     (sym_chunk),
      .i_sym_next_chunk(sym_next_chunk),
      .i_sym_block     (sym_block),
      .i_sym_record    (sym_record),
      .i_sym_unit      (sym_unit)
  );

  // Settings
  string seed_name;
  int    triangles;
  int    large_percent;
  int    wide_percent;
  bit    second_chunk;
  int    ready_percent;
  int    ack_percent;
  int    release_percent;
  int    max_cycles;

  // Beats of the pass, in order
  typedef struct {
    bin_kind_e       kind;
    logic            first;
    logic            last;
    logic            large_prim;
    logic [3:0]      mask;
    logic [3:0][1:0] tile;
  } beat_t;

  beat_t         beats        [         $];
  int            expected     [PASS_TILES] [$];
  drive_t        recorded     [         $];

  // Memory image and write tags
  logic   [31:0] memory       [int];
  int            burst_addr   [         2] [$];
  int            burst_beats  [         2] [$];
  int            burst_tag    [         2] [$];
  int            beat_index   [         2];
  int            complete     [         $];
  int            ends_pending;

  longint        cycle;
  int            checks_fired;
  int            segments;

  // Outputs of the clock that is ending, captured away from the edge
  typedef struct packed {
    logic             hits_ready;
    logic [1:0]       req_take;
    logic [1:0][15:0] req_addr;
    logic [1:0][2:0]  req_beats_m1;
    logic [1:0][7:0]  req_tag;
    logic [1:0]       data_take;
    mem_wdata_t [1:0] data;
    logic             domain_take;
    logic             domain_final;
    logic             check_fired;
    logic             bin_done;
  } seen_t;

  seen_t seen;

  always @(negedge i_clk) begin
    seen.hits_ready <= u_wrap.hits_ready;
    seen.req_take   <= u_wrap.req_take;
    for (int m = 0; m < 2; m++) begin
      seen.req_addr[m]     <= u_wrap.req[m].addr[15:0];
      seen.req_beats_m1[m] <= u_wrap.req[m].beats_m1;
      seen.req_tag[m]      <= u_wrap.req[m].tag;
    end
    seen.data_take    <= u_wrap.data_take;
    seen.data         <= u_wrap.data;
    seen.domain_take  <= u_wrap.domain_take;
    seen.domain_final <= u_wrap.domain.final_segment;
    seen.check_fired  <= u_wrap.check && (u_wrap.first_chunk_case || u_wrap.second_chunk_case);
    seen.bin_done     <= u_wrap.bin_done;
  end

  task automatic fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Make the pass: triangles in submission order, strip ends, and the pass end
  function automatic void make_pass();
    int strips;
    int prim;
    strips = strip_mode ? 2 : 1;
    prim   = 0;
    beats.delete();
    for (int tile = 0; tile < PASS_TILES; tile++) expected[tile].delete();
    for (int strip = 0; strip < strips; strip++) begin
      for (int index = 0; index < triangles; index++) begin
        int tiles [$];
        int count;
        for (int tile = 0; tile < PASS_TILES; tile++) begin
          if (!strip_mode || tile / 2 == strip) tiles.push_back(tile);
        end
        tiles.shuffle();
        if (chance(large_percent)) begin
          beats.push_back('{kind: BIN_TRIANGLE, first: 1'b1, last: 1'b1, large_prim: 1'b1,
                          mask: '0, tile: '0});
        end else begin
          logic first;
          count = chance(wide_percent) ? tiles.size() : $urandom_range(tiles.size(), 1);
          first = 1'b1;
          // Split the hits over beats of up to four, with the first beat never empty
          forever begin
            beat_t beat;
            int take;
            take = first ? $urandom_range(count > 4 ? 4 : count, 1) :
                $urandom_range(count > 4 ? 4 : count, 0);
            beat = '{
                kind: BIN_TRIANGLE,
                first: first,
                last: 1'b0,
                large_prim: 1'b0,
                mask: '0,
                tile: '0
            };
            for (int hit = 0; hit < take; hit++) begin
              int lane;
              do lane = $urandom_range(3); while (beat.mask[lane]);
              beat.mask[lane] = 1'b1;
              beat.tile[lane] = 2'(tiles[0]);
              expected[tiles[0]].push_back(prim);
              void'(tiles.pop_front());
            end
            count -= take;
            beat.last = count == 0 && chance(70);
            beats.push_back(beat);
            if (count == 0 && !beat.last) begin
              beats.push_back('{kind: BIN_TRIANGLE, first: 1'b0, last: 1'b1, large_prim: 1'b0,
                              mask: '0, tile: '0});
            end
            if (count == 0) break;
            first = 1'b0;
          end
        end
        prim++;
      end
      if (strip_mode)
        beats.push_back('{kind: BIN_END_STRIP, first: 1'b1, last: 1'b1, large_prim: 1'b0,
                        mask: '0, tile: '0});
    end
    beats.push_back('{kind: BIN_END_PASS, first: 1'b1, last: 1'b1, large_prim: 1'b0, mask: '0,
                    tile: '0});
  endfunction

  // Track the write channel in the memory image, and choose the next inputs
  task automatic step(bit replay);
    logic hits_taken;
    hits_taken = drive.hits_valid && seen.hits_ready;
    if (hits_taken && beats.size() != 0) void'(beats.pop_front());

    // Requests, data beats and acknowledgements of the clock that ends now
    for (int m = 0; m < 2; m++) begin
      if (seen.req_take[m]) begin
        burst_addr[m].push_back(int'(seen.req_addr[m]));
        burst_beats[m].push_back(int'(seen.req_beats_m1[m]) + 1);
        burst_tag[m].push_back(int'(seen.req_tag[m]));
      end
      if (seen.data_take[m]) begin
        int addr;
        addr = burst_addr[m][0] + 32 * beat_index[m];
        for (int word = 0; word < 8; word++) begin
          if (seen.data[m].strb[4*word+:4] == 4'hF)
            memory[(addr>>2)+word] = seen.data[m].data[32*word+:32];
        end
        beat_index[m]++;
        if (beat_index[m] == burst_beats[m][0]) begin
          complete.push_back(burst_tag[m][0]);
          void'(burst_addr[m].pop_front());
          void'(burst_beats[m].pop_front());
          void'(burst_tag[m].pop_front());
          beat_index[m] = 0;
        end
      end
    end
    if (drive.ack_valid) begin
      foreach (complete[index]) begin
        if (complete[index] == int'(drive.ack_tag)) begin
          complete.delete(index);
          break;
        end
      end
    end
    if (seen.domain_take && !seen.domain_final) ends_pending++;
    if (drive.release_valid) ends_pending--;
    if (seen.check_fired) checks_fired++;
    if (u_wrap.pool_exhausted) segments++;

    if (replay) begin
      drive <= recorded.pop_front();
      return;
    end

    begin
      drive_t next;
      next = drive;
      if (!drive.hits_valid || hits_taken) begin
        next.hits_valid = 1'b0;
        if (beats.size() != 0 && chance(80)) begin
          next.hits_valid = 1'b1;
          next.hits_kind  = beats[0].kind;
          next.hits_first = beats[0].first;
          next.hits_last  = beats[0].last;
          next.hits_large = beats[0].large_prim;
          next.hits_mask  = beats[0].mask;
          next.hits_tile  = beats[0].tile;
        end
      end
      for (int m = 0; m < 2; m++) begin
        next.req_ready[m]  = 1'(chance(ready_percent)) && burst_addr[m].size() < 4;
        next.data_ready[m] = 1'(chance(ready_percent)) && burst_addr[m].size() != 0;
      end
      next.domain_ready = 1'(chance(ready_percent));
      next.ack_valid    = 1'b0;
      // A burst completed in this clock is acknowledged from the next clock on
      if (complete.size() != 0 && chance(ack_percent)) begin
        int pick;
        pick = $urandom_range(complete.size() - 1);
        next.ack_valid = 1'b1;
        next.ack_tag = TAG_BITS'(complete[pick]);
      end
      next.release_valid = ends_pending > 0 && chance(release_percent);
      drive <= next;
      recorded.push_back(next);
    end
  endtask

  // Set the symbolic choices of a first pass, which draws its pool unit after the tile
  task automatic start_choices(logic [1:0] first_tile);
    sym_tile       = first_tile;
    sym_second     = 1'b0;
    sym_slot       = '0;
    sym_chunk      = '0;
    sym_next_chunk = '0;
    sym_block      = '0;
    sym_record     = '0;
    sym_unit       = UNIT_BITS'($urandom_range(POOL_UNITS - 1));
    cycle          = 0;
  endtask

  task automatic run_pass(bit replay);
    i_rst_n <= 1'b0;
    drive   <= '0;
    repeat (3) begin
      @(posedge i_clk);
      cycle++;
    end
    memory.delete();
    for (int m = 0; m < 2; m++) begin
      burst_addr[m].delete();
      burst_beats[m].delete();
      burst_tag[m].delete();
      beat_index[m] = 0;
    end
    complete.delete();
    ends_pending = 0;
    i_rst_n <= 1'b1;
    if (!replay) begin
      make_pass();
      recorded.delete();
    end
    @(posedge i_clk);
    cycle++;
    while (!seen.bin_done) begin
      @(posedge i_clk);
      cycle++;
      if (replay && recorded.size() == 0) fail("replay ran out of recorded clocks");
      step(replay);
      if (cycle > max_cycles) begin
        $display(
            "formal_sva_list_writer: at the watchdog hits ready %0d, pass active %0d, pool ok %0d, free %0d, domains %h",
            u_wrap.hits_ready, u_wrap.u_lw.pass_active_r, u_wrap.u_lw.pool_ok,
            u_wrap.u_lw.u_alloc.free_r, u_wrap.u_lw.dom_state_r);
        fail($sformatf("watchdog: %0d beats left in the pass", beats.size()));
      end
    end
  endtask

  // Read a list from the memory image and compare it with the tile's hits
  task automatic check_lists();
    for (int tile = 0; tile < PASS_TILES; tile++) begin
      int area;
      int header;
      int count;
      int chunk;
      area   = HEADER_BASE + (strip_mode ? (tile / 2) * STRIP_STRIDE : 0);
      header = (area + 32 + 8 * (strip_mode ? tile % 2 : tile)) >> 2;
      if (!memory.exists(header) || !memory.exists(header + 1))
        fail($sformatf("tile %0d has no header", tile));
      count = int'(memory[header+1]);
      if (count != expected[tile].size())
        fail($sformatf("tile %0d lists %0d entries for %0d hits", tile, count, expected[tile].size()
             ));
      chunk = int'(memory[header][30:0]);
      if (memory[header][31] != (count != 0))
        fail($sformatf("tile %0d head pointer %h", tile, memory[header]));
      for (int entry = 0; entry < count; entry++) begin
        int word;
        int block;
        int slot;
        int id;
        if (entry != 0 && entry % ENTRIES_PER_CHUNK == 0) begin
          word = (chunk * CHUNK_BYTES + 124) >> 2;
          if (!memory.exists(word) || !memory[word][31])
            fail($sformatf("tile %0d chunk %0d has no next pointer", tile, chunk));
          chunk = int'(memory[word][30:0]);
        end
        word = (chunk * CHUNK_BYTES + 4 * (entry % ENTRIES_PER_CHUNK)) >> 2;
        if (!memory.exists(word)) fail($sformatf("tile %0d entry %0d not written", tile, entry));
        block = int'(memory[word][27:4]);
        slot  = int'(memory[word][3:0]);
        id    = (block * RECORD_BLOCK_BYTES + 448 + 4 * slot) >> 2;
        if (!memory.exists(id) || int'(memory[id]) != expected[tile][entry]) begin
          fail($sformatf(
               "tile %0d entry %0d names block %0d slot %0d, not triangle %0d",
               tile,
               entry,
               block,
               slot,
               expected[tile][entry]
               ));
        end
      end
    end
  endtask

  initial begin
    int tile;
    int position;
    int chunk;
    int word;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("strip=%d", strip_mode)) strip_mode = 1'b0;
    if (!$value$plusargs("tris=%d", triangles)) triangles = 20;
    if (!$value$plusargs("large_percent=%d", large_percent)) large_percent = 5;
    if (!$value$plusargs("wide_percent=%d", wide_percent)) wide_percent = 0;
    second_chunk = $test$plusargs("second_chunk");
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("ack_percent=%d", ack_percent)) ack_percent = 40;
    if (!$value$plusargs("release_percent=%d", release_percent)) release_percent = 20;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_formal_list_writer.vcd");
      $dumpvars(0, tb_formal_list_writer);
    end
    $display("formal_sva_list_writer: seed %s, %s binning, %0d triangles per domain", seed_name,
             strip_mode ? "strip" : "frame", triangles);

`ifdef FORMAL_SEGMENTS
    // Run one pass on a small pool, so that segments end, and check the pool properties only
    start_choices('0);
    segments = 0;
    run_pass(1'b0);
    if (segments == 0) fail("no segment ended on the exhausted pool");
    $display("formal_sva_list_writer: %0d segments ended, pass done in %0d clocks", segments, cycle);
    $display("TEST PASSED");
    $finish;
`else
    // Observe the pass once with arbitrary choices
    start_choices(2'($urandom_range(3)));
    checks_fired = 0;
    run_pass(1'b0);
    $display("formal_sva_list_writer: pass observed in %0d clocks, %0d writes in the memory image",
             recorded.size(), memory.num());
    check_lists();
    $display("formal_sva_list_writer: every list matches its hits in the memory image");

    // Choose the longest list and a position in its first two chunks, and read what the properties need.
    // The choices change only while reset is held.
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    cycle++;
    tile = 0;
    for (int other = 1; other < PASS_TILES; other++) begin
      if (expected[other].size() > expected[tile].size()) tile = other;
    end
    if (expected[tile].size() == 0) fail("no tile has a hit");
    if (second_chunk) begin
      if (expected[tile].size() <= int'(ENTRIES_PER_CHUNK))
        fail($sformatf("the longest list has %0d entries, one chunk", expected[tile].size()));
      position = $urandom_range(expected[tile].size() > 62 ? 61 : expected[tile].size() - 1,
                                ENTRIES_PER_CHUNK);
    end else begin
      position = $urandom_range(expected[tile].size() > 62 ? 61 : expected[tile].size() - 1);
    end
    word = (HEADER_BASE + (strip_mode ? (tile / 2) * STRIP_STRIDE : 0) + 32 + 8 * (strip_mode ? tile % 2 : tile)) >> 2;
    chunk = int'(memory[word][30:0]);
    sym_tile = 2'(tile);
    sym_second = position >= int'(ENTRIES_PER_CHUNK);
    sym_slot = 5'(position % ENTRIES_PER_CHUNK);
    sym_chunk = (UNIT_BITS + 2)'(chunk);
    if (sym_second) chunk = int'(memory[(chunk*CHUNK_BYTES+124)>>2][30:0]);
    sym_next_chunk = (UNIT_BITS + 2)'(chunk);
    word           = (chunk * CHUNK_BYTES + 4 * (position % ENTRIES_PER_CHUNK)) >> 2;
    sym_block      = UNIT_BITS'(memory[word][27:4]);
    sym_record     = 4'(memory[word][3:0]);
    $display(
        "formal_sva_list_writer: replaying with tile %0d position %0d (chunk %0d slot %0d, record block %0d slot %0d)",
        tile, position, chunk, sym_slot, sym_block, sym_record);

    // Replay the same clocks, so that the properties see the chosen list
    beats.delete();
    run_pass(1'b1);
    if (checks_fired == 0) fail("the list check of the chosen position never fired");
    $display("formal_sva_list_writer: list check fired %0d times, %0d clocks in all", checks_fired,
             cycle);
    $display("TEST PASSED");
    $finish;
`endif
  end

endmodule
