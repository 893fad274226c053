// Quad dispatch and order proof wrapper in simulation

module tb_formal_quad_order;

  import bkn_pkg::*;

  localparam int unsigned TAGS = 4;
  localparam int unsigned TILE_SLOT_COUNT = 4;
  localparam int unsigned TAG_BITS = $clog2(TAGS);
  localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned FRAME_OPEN = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;

  // Clock and reset
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  // Wrapper inputs
  logic          [      LANES-1:0]                  zs_valid;
  pair_kind_e    [      LANES-1:0]                  zs_kind;
  logic          [      LANES-1:0][  SLOT_BITS-1:0] zs_slot;
  logic          [      LANES-1:0]                  zs_copy;
  logic          [      LANES-1:0][            3:0] zs_mask;
  logic          [      LANES-1:0][            7:0] zs_sequence;
  logic          [      LANES-1:0]                  zs_late;
  logic                                             token_valid;
  logic          [            7:0]                  token_sequence;
  logic          [      LANES-1:0]                  quad_ready;
  logic                                             prim_ready;
  samples_e      [            1:0]                  pass_samples;
  logic          [            1:0][            1:0] pass_targets_m1;
  color_format_e [            1:0][MAX_TARGETS-1:0] pass_format;
  logic                                             state_valid;
  logic                                             state_bin_copy;
  logic                                             state_copy;
  logic          [MAX_TARGETS-1:0]                  state_blend;
  logic                                             state_writes_depth;
  logic                                             state_may_discard;
  logic          [      LANES-1:0]                  ret_valid;
  logic          [      LANES-1:0][   TAG_BITS-1:0] ret_tag;
  logic          [      LANES-1:0][            1:0] ret_target;
  logic          [      LANES-1:0]                  ret_last;

  formal_quad_order #(
      .TAGS           (TAGS),
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT)
  ) u_wrap (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_zs_valid          (zs_valid),
      .i_zs_kind           (zs_kind),
      .i_zs_slot           (zs_slot),
      .i_zs_copy           (zs_copy),
      .i_zs_mask           (zs_mask),
      .i_zs_sequence       (zs_sequence),
      .i_zs_late           (zs_late),
      .i_token_valid       (token_valid),
      .i_token_sequence    (token_sequence),
      .i_quad_ready        (quad_ready),
      .i_prim_ready        (prim_ready),
      .i_pass_samples      (pass_samples),
      .i_pass_targets_m1   (pass_targets_m1),
      .i_pass_format       (pass_format),
      .i_state_valid       (state_valid),
      .i_state_bin_copy    (state_bin_copy),
      .i_state_copy        (state_copy),
      .i_state_blend       (state_blend),
      .i_state_writes_depth(state_writes_depth),
      .i_state_may_discard (state_may_discard),
      .i_ret_valid         (ret_valid),
      .i_ret_tag           (ret_tag),
      .i_ret_target        (ret_target),
      .i_ret_last          (ret_last)
  );

  // Settings
  string seed_name;
  int    tile_target;
  int    max_cycles;
  int    return_percent;
  int    ready_percent;
  int    resets;

  // Rasterizer side: per-lane streams and tokens in order
  typedef struct {
    pair_kind_e kind;
    int         slot;
    int         prim;
    logic [3:0] mask;
    logic       late;
    logic       copy;
  } item_t;

  item_t lane_items[LANES][$];
  int    token_items[$];
  int    next_prim;
  int    tokens_taken;
  int    slot_busy[TILE_SLOT_COUNT];
  int    tiles_made;
  int    tiles_done;

  // Shader array side: quads in flight per lane
  typedef struct {
    int targets_m1;
    int interval;
    int next;
    longint ready_cycle;
  } flight_t;

  flight_t                    flight               [LANES] [int];
  int                         since                [LANES];
  int                         last_interval        [LANES];
  int                         frame_position;

  // Counts
  longint                     cycle;
  int                         quads_made;
  int                         quads_dispatched;
  int                         quads_retired;
  int                         parked_retired;
  int                         beats_returned;
  int                         beats_retired;

  // Outputs of the clock that is ending, captured away from the edge
  logic           [LANES-1:0] seen_zs_ready;
  logic                       seen_token_ready;
  logic           [LANES-1:0] seen_quad_take;
  quad_dispatch_t [LANES-1:0] seen_quad;
  logic           [LANES-1:0] seen_beat_valid;
  logic           [LANES-1:0] seen_retire_valid;
  retire_t        [LANES-1:0] seen_retire;
  logic                       seen_slot_done_valid;
  tile_slot_t                 seen_slot_done;

  always @(negedge i_clk) begin
    seen_zs_ready        <= u_wrap.zs_ready;
    seen_token_ready     <= u_wrap.token_ready;
    seen_quad_take       <= u_wrap.quad_take;
    seen_quad            <= u_wrap.quad;
    seen_beat_valid      <= u_wrap.beat_valid;
    seen_retire_valid    <= u_wrap.retire_valid;
    seen_retire          <= u_wrap.retire;
    seen_slot_done_valid <= u_wrap.slot_done_valid;
    seen_slot_done       <= u_wrap.slot_done;
  end

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Make one tile of a 4x4-pixel tile slot: one quad position per lane
  function automatic void make_tile(int slot);
    int   prims;
    logic copy;
    // Keep a tile's tokens below the proof size's open-token limit, because a lane without
    // quads is closed only by its tile end
    prims = $urandom_range(3, 1);
    copy  = 1'($urandom_range(1));
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].push_back('{kind: PAIR_TILE_START, slot: slot, prim: -1, mask: '0,
                                 late: 1'b0, copy: copy});
    end
    for (int index = 0; index < prims; index++) begin
      int lanes;
      lanes = $urandom_range(15, 1);
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes[lane]) begin
          lane_items[lane].push_back('{kind: PAIR_TRIANGLE, slot: slot, prim: next_prim,
                                     mask: 4'($urandom_range(15, 1)), late: 1'($urandom_range(1)),
                                     copy: copy});
          quads_made++;
        end
      end
      token_items.push_back(next_prim);
      next_prim++;
      // Mark lanes left out now and then, as the rasterizer does for idle lanes
      for (int lane = 0; lane < LANES; lane++) begin
        if (!lanes[lane] && chance(20)) begin
          lane_items[lane].push_back('{kind: PAIR_MARKER, slot: slot, prim: next_prim - 1,
                                     mask: '0, late: 1'b0, copy: copy});
        end
      end
    end
    // A tile end follows the tile's last token
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].push_back('{kind: PAIR_TILE_END, slot: slot, prim: next_prim - 1,
                                 mask: '0, late: 1'b0, copy: copy});
    end
    slot_busy[slot] = 1;
    tiles_made++;
  endfunction

  // A tile token names the next token, or the next quad's token on its lane if that is older
  function automatic int tile_token_prim(int lane);
    int named;
    named = tokens_taken;
    foreach (lane_items[lane][index]) begin
      if (lane_items[lane][index].kind == PAIR_TRIANGLE) begin
        if (lane_items[lane][index].prim < named) named = lane_items[lane][index].prim;
        break;
      end
    end
    return named;
  endfunction

  function automatic void clear_models();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].delete();
      flight[lane].delete();
      since[lane] = 7;
      last_interval[lane] = 1;
    end
    token_items.delete();
    tokens_taken = 0;
    next_prim = 0;
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) slot_busy[slot] = 0;
    // Position 0 is the clock after the last reset edge, in which this runs
    frame_position = 0;
  endfunction

  task automatic fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  // Drive one clock: record handshakes of this clock, then choose the next inputs
  task automatic step();
    logic [LANES-1:0] zs_taken;
    logic             token_taken;
    zs_taken    = zs_valid & seen_zs_ready;
    token_taken = token_valid && seen_token_ready;

    // Handshakes of the clock that ends now
    if (token_taken) begin
      void'(token_items.pop_front());
      tokens_taken++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (zs_taken[lane]) void'(lane_items[lane].pop_front());
      if (seen_quad_take[lane]) begin
        int tag;
        tag = int'(seen_quad[lane].tag);
        if (flight[lane].exists(tag))
          fail($sformatf("lane %0d tag %0d dispatched twice", lane, tag));
        flight[lane][tag] = '{
            targets_m1: int'(seen_quad[lane].targets_m1),
            interval: int'(seen_quad[lane].interval),
            next: 0,
            ready_cycle: cycle + 1 + longint'($urandom_range(30))
        };
        quads_dispatched++;
      end
      if (ret_valid[lane]) begin
        int tag;
        tag = int'(ret_tag[lane]);
        beats_returned++;
        last_interval[lane] = flight[lane][tag].interval;
        since[lane] = 1;
        flight[lane][tag].next++;
      end else if (since[lane] < 7) begin
        since[lane]++;
      end
      if (seen_beat_valid[lane]) beats_retired++;
      if (seen_retire_valid[lane]) begin
        int tag;
        tag = int'(seen_retire[lane].tag);
        if (!flight[lane].exists(tag))
          fail($sformatf("lane %0d retired tag %0d that is not in flight", lane, tag));
        flight[lane].delete(tag);
        quads_retired++;
        if (seen_retire[lane].credits != '0) parked_retired++;
      end
    end
    if (seen_slot_done_valid) begin
      slot_busy[int'(seen_slot_done)] = 0;
      tiles_done++;
    end
    frame_position = (frame_position + 1) % RETURN_FRAME_CLOCKS;

    // New tiles on free slots
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      if (!slot_busy[slot] && tiles_made < tile_target && chance(30)) make_tile(slot);
    end

    // Tokens, held until taken
    if (!token_valid || token_taken) begin
      token_valid <= 1'b0;
      if (token_items.size() != 0 && chance(70)) begin
        token_valid    <= 1'b1;
        token_sequence <= 8'(token_items[0]);
      end
    end

    // Lane streams, held until taken
    for (int lane = 0; lane < LANES; lane++) begin
      if (zs_valid[lane] && !zs_taken[lane]) continue;
      zs_valid[lane] <= 1'b0;
      if (lane_items[lane].size() != 0 && chance(75)) begin
        item_t item;
        item = lane_items[lane][0];
        if (item.kind == PAIR_TILE_START || item.kind == PAIR_MARKER || item.prim < tokens_taken) begin
          zs_valid[lane] <= 1'b1;
          zs_kind[lane] <= item.kind;
          zs_slot[lane] <= SLOT_BITS'(item.slot);
          zs_copy[lane] <= item.copy;
          zs_mask[lane] <= item.mask;
          zs_late[lane] <= item.late;
          zs_sequence[lane] <= 8'((item.kind == PAIR_TRIANGLE) ? item.prim : tile_token_prim(lane));
        end
      end
    end

    // Shader array: ready, and one beat per lane when the interval and the frame allow
    for (int lane = 0; lane < LANES; lane++) begin
      int candidates[$];
      quad_ready[lane] <= 1'(chance(ready_percent));
      ret_valid[lane]  <= 1'b0;
      if (since[lane] < last_interval[lane] || !chance(return_percent)) continue;
      foreach (flight[lane][tag]) begin
        if (flight[lane][tag].ready_cycle <= cycle && flight[lane][tag].next <= flight[lane][tag].targets_m1 &&
            frame_position + flight[lane][tag].interval <= FRAME_OPEN) begin
          candidates.push_back(tag);
        end
      end
      if (candidates.size() != 0) begin
        int tag;
        tag = candidates[$urandom_range(candidates.size()-1)];
        ret_valid[lane]  <= 1'b1;
        ret_tag[lane]    <= TAG_BITS'(tag);
        ret_target[lane] <= 2'(flight[lane][tag].next);
        ret_last[lane]   <= (flight[lane][tag].next == flight[lane][tag].targets_m1);
      end
    end
    prim_ready <= 1'(chance(ready_percent));

    // Modes and states change now and then
    if (chance(2)) begin
      for (int copy = 0; copy < 2; copy++) begin
        pass_samples[copy]    <= samples_e'($urandom_range(2));
        pass_targets_m1[copy] <= 2'($urandom_range(3));
        for (int target = 0; target < MAX_TARGETS; target++)
        pass_format[copy][target] <= color_format_e'($urandom_range(3));
      end
    end
    state_valid        <= 1'(chance(5));
    state_bin_copy     <= 1'($urandom_range(1));
    state_copy         <= 1'($urandom_range(1));
    state_blend        <= 4'($urandom_range(15));
    state_writes_depth <= 1'($urandom_range(1));
    state_may_discard  <= 1'($urandom_range(1));
  endtask

  task automatic hold_reset(int clocks);
    i_rst_n <= 1'b0;
    zs_valid <= '0;
    token_valid <= 1'b0;
    ret_valid <= '0;
    quad_ready <= '0;
    repeat (clocks) begin
      @(posedge i_clk);
      cycle++;
    end
    clear_models();
    i_rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("tiles=%d", tile_target)) tile_target = 200;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("return_percent=%d", return_percent)) return_percent = 60;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("resets=%d", resets)) resets = 1;
    $display("formal_sva_quad_order: seed %s, %0d tiles, %0d tags per lane, %0d tile slots",
             seed_name, tile_target, TAGS, TILE_SLOT_COUNT);

    pass_samples[0]    = SAMPLES_1;
    pass_samples[1]    = SAMPLES_2;
    pass_targets_m1[0] = 2'd0;
    pass_targets_m1[1] = 2'd1;
    pass_format        = '0;
    state_valid        = 1'b0;
    state_bin_copy     = 1'b0;
    state_copy         = 1'b0;
    state_blend        = '0;
    state_writes_depth = 1'b0;
    state_may_discard  = 1'b0;
    zs_valid           = '0;
    for (int lane = 0; lane < LANES; lane++) zs_kind[lane] = PAIR_TRIANGLE;
    zs_slot        = '0;
    zs_copy        = '0;
    zs_mask        = '0;
    zs_sequence    = '0;
    zs_late        = '0;
    token_valid    = 1'b0;
    token_sequence = '0;
    quad_ready     = '0;
    prim_ready     = 1'b0;
    ret_valid      = '0;
    ret_tag        = '0;
    ret_target     = '0;
    ret_last       = '0;
    cycle          = 0;
    clear_models();
    hold_reset(4);

    // Traffic, with a reset in the middle of it
    while (tiles_done < tile_target || quads_retired < quads_dispatched) begin
      @(posedge i_clk);
      cycle++;
      step();
      if (resets > 0 && tiles_done >= tile_target / 2) begin
        $display("formal_sva_quad_order: reset in traffic at cycle %0d, %0d quads in flight",
                 cycle, quads_dispatched - quads_retired);
        resets--;
        hold_reset(3);
        tiles_made = tiles_done;
        quads_dispatched = quads_retired;
        beats_returned = beats_retired;
        quads_made = 0;
      end
      if (cycle % 20000 == 0) begin
        $display("formal_sva_quad_order: cycle %0d, %0d tiles done, %0d quads retired", cycle,
                 tiles_done, quads_retired);
      end
      if (cycle > max_cycles)
        fail($sformatf("watchdog: %0d of %0d tiles done", tiles_done, tile_target));
    end

    repeat (20) begin
      @(posedge i_clk);
      cycle++;
      step();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (flight[lane].size() != 0)
        fail($sformatf("lane %0d ends with %0d quads in flight", lane, flight[lane].size()));
    end
    if (beats_retired != beats_returned)
      fail($sformatf("%0d beats returned, %0d retired", beats_returned, beats_retired));
    $display("formal_sva_quad_order: %0d tiles, %0d quads retired (%0d with credits), %0d beats, %0d cycles",
             tiles_done, quads_retired, parked_retired, beats_retired, cycle);
    // The parked-quad bound must have been exercised
    if (parked_retired == 0) fail("no quad with parking credits retired");
    $display("TEST PASSED");
    $finish;
  end

endmodule
