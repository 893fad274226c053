// Quad dispatch and order testbench

module tb_quad_order;

  import bkn_pkg::*;
  import tb_quad_order_pkg::*;

  parameter int unsigned TB_TAGS = TAGS_PER_LANE;
  parameter int unsigned TB_PRIM_SLOTS = PRIM_SLOTS;

  localparam int unsigned FRAME_END = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;
  localparam int unsigned STATES_USED = 8;
  localparam int unsigned RETIRE_BOUND = 10;
  localparam int unsigned ORDER_BOUND = 3;
  localparam int unsigned ORDER_STRAIGHT = 3;
  localparam int unsigned BLEND_WRITE = 5;
  localparam int unsigned SPACING_HOLD = 3;

  // Idle lane markers as the rasterizer makes them: a lane gets a marker with a token that is
  // marker_span after its last item, and the marker can lead the token channel by no more than
  // the rasterizer's token queue. The span is 64 from the rasterizer and up to 127 behind the
  // early test, which sends failed quads on as markers.
  int marker_span = 64;
  localparam int MARKER_LEAD = 4;

  // Clock, reset and the two units
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  logic           [      LANES-1:0] zs_valid;
  logic           [      LANES-1:0] zs_ready;
  zs_quad_t       [      LANES-1:0] zs_quad;
  logic                             token_valid;
  logic                             token_ready;
  prim_token_t                      token;
  logic           [      LANES-1:0] issue_valid;
  issue_t         [      LANES-1:0] issue;
  logic           [      LANES-1:0] retire_valid;
  retire_t        [      LANES-1:0] retire;
  credit_count_t  [      LANES-1:0] credit_return;
  logic           [      LANES-1:0] quad_valid;
  logic           [      LANES-1:0] quad_ready;
  quad_dispatch_t [      LANES-1:0] quad;
  logic                             prim_valid;
  logic                             prim_ready;
  prim_planes_t                     prim;
  logic           [PASS_COPIES-1:0] rnd_valid;
  pass_t          [PASS_COPIES-1:0] rnd_pass;
  logic                             state_write_valid;
  state_write_t                     state_write;
  logic           [      LANES-1:0] ret_valid;
  quad_return_t   [      LANES-1:0] ret;
  logic           [      LANES-1:0] beat_valid;
  retire_beat_t   [      LANES-1:0] beat;
  logic                             slot_done_valid;
  tile_slot_t                       slot_done;
  logic                             protocol_error;
  abort_t                           abort_seq;
  logic                             order_quiet;
  bit                               cancelling;

  bkn_quad_dispatch #(
      .TAGS           (TB_TAGS),
      .PRIM_SLOT_COUNT(TB_PRIM_SLOTS)
  ) u_dispatch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            (abort_seq),
      .i_zs_quad_valid    (zs_valid),
      .o_zs_quad_ready    (zs_ready),
      .i_zs_quad          (zs_quad),
      .i_prim_token_valid (token_valid),
      .o_prim_token_ready (token_ready),
      .i_prim_token       (token),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_retire_valid     (retire_valid),
      .i_retire           (retire),
      .i_credit_return    (credit_return),
      .o_quad_valid       (quad_valid),
      .i_quad_ready       (quad_ready),
      .o_quad             (quad),
      .o_prim_valid       (prim_valid),
      .i_prim_ready       (prim_ready),
      .o_prim             (prim),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write)
  );

  bkn_quad_order #(
      .TAGS(TB_TAGS)
  ) u_order (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            (abort_seq),
      .o_quiet            (order_quiet),
      .i_ret_valid        (ret_valid),
      .i_ret              (ret),
      .i_issue_valid      (issue_valid),
      .i_issue            (issue),
      .o_retire_valid     (retire_valid),
      .o_retire           (retire),
      .o_credit_return    (credit_return),
      .o_retire_beat_valid(beat_valid),
      .o_retire_beat      (beat),
      .o_slot_done_valid  (slot_done_valid),
      .o_slot_done        (slot_done),
      .o_protocol_error   (protocol_error),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write)
  );

  // Test settings
  tb_random rng;
  string    seed_name;
  string    mode;
  int       tile_target;
  int       latency_min;
  int       latency_max;
  int       lane_percent;
  int       token_percent;
  int       quad_ready_percent;
  int       prim_ready_percent;
  int       return_percent;
  int       prims_max;
  int       quads_max;
  int       slots_used;
  int       max_cycles;
  string    mask_pattern;
  bit       debug;
  int       fixed_count;
  int       copy_samples;
  int       prim_count;
  int       expect_independent;
  int       expect_parked_min;
  int       expect_parked_max;

  // Pass copies and states as the command queue would give them
  state_t   states             [PASS_COPIES] [STATES_USED];

  // Stream of the depth unit, per lane, and the raster's token order
  item_t    lane_items         [      LANES] [          $];
  item_t    token_items        [          $];
  int       next_id;
  int       next_prim;
  int       tokens_taken;
  int       last_token;
  int       lane_last          [      LANES];
  int       markers_made;

  // Tiles and slots
  typedef struct {
    int slot;
    int copy;
    int quads;
    int retired;
    int ends_taken;
    int ends_issued;
    bit done;
  } tile_t;

  tile_t  tiles          [int];
  int     tiles_made;
  int     tiles_done;
  int     slot_tile      [TILE_SLOTS];
  longint slot_free_at   [TILE_SLOTS];

  // Dispatch side
  item_t  dispatch_expect[     LANES] [$];
  int     planes_prim    [int];
  longint planes_cycle   [int];
  int     slot_users     [int];

  // Quads in the shader array, per lane by tag
  typedef struct {
    item_t      item;
    int         targets;
    int         interval;
    int         next_beat;
    longint     ready_at;
    quad_mask_t final_mask;
    int         prim_slot;
    int         ticket;
    longint     dispatched;
    longint     first_return;
    bit         parked;
    bit         gave_back;
    bit         free;
    bit         independent;
    int         retired_beats;
    longint     key;
  } flight_t;

  flight_t flight         [LANES]   [int];
  int      position_busy  [longint];
  int      position_ticket[longint];
  int      position_order [longint] [$];
  longint  holds_at       [int];

  // Per quad by id: samples and ticket
  quad_mask_t id_mask        [int];
  int         id_ticket      [int];
  int         independent_quads;

  // Quads that took credits and whose predecessor has retired: the clock of that retire (or of the
  // quad's dispatch, if later) and the credits expected back early, by the clock of their return
  typedef struct {
    int     lane;
    int     tag;
    int     id;
    longint since;
  } give_back_t;

  give_back_t give_back_queue[$];
  int         give_back_due  [LANES] [longint];
  string      give_back_tags [LANES] [longint];
  int         credits_given_back;
  longint  written_at     [longint];
  longint  lane_free_at   [LANES];

  // Expected outputs of the order unit
  typedef struct {
    longint           returned;
    int               copy;
    int               slot;
    int               qx;
    int               qy;
    int               target;
    bit               last;
    quad_mask_t       mask;
    int               state;
    bit               front;
    bit               late;
    int               prim_slot;
    logic [3:0][63:0] color;
    logic [3:0][31:0] depth;
    logic [3:0]       discard;
  } beat_expect_t;

  // Parked beats that have retired, for the count of ready beats ahead of a later one
  typedef struct {
    longint ready;
    longint retired;
  } parked_record_t;

  beat_expect_t   beat_expect       [LANES][int];
  typedef struct {
    longint     entry;
    quad_mask_t mask;
  } entered_t;

  entered_t       bytes_retired     [longint][$];
  parked_record_t parked_done       [LANES][$];

  // Measurements
  longint         cycle;
  longint         first_cycle;
  longint         last_progress;
  int             errors_seen;
  int             errors_expected;
  int             quads_dispatched;
  int             beats_returned;
  int             beats_next_clock;
  int             beats_retired;
  int             retires_seen;
  int             latency_max_seen;
  longint         latency_sum;
  int             latency_count;
  longint         rate_window_start;
  int             rate_window_quads;
  int             credits_held;
  int             credits_peak;
  int             parked_quads;
  int             parked_beats;
  int             park_delay_worst;
  int             park_delay_worst_p;
  int             park_slack_worst;
  int             park_ahead_max;
  longint         last_dispatch;
  bit             reverse_returns;
  int             target_count;
  bit             in_reset;
  int             failures;

  function automatic longint position_key(int slot, int qx, int qy);
    return (longint'(slot) << 24) | (longint'(qx) << 12) | longint'(qy);
  endfunction

  task automatic fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  // Build the two rendering copies and their states
  task automatic setup_passes();
    rnd_pass = '0;
    rnd_valid = '1;
    rnd_pass[0].desc.tile_size = TILE_16X16;
    rnd_pass[0].desc.samples = SAMPLES_1;
    rnd_pass[0].desc.targets_m1 = 2'd0;
    rnd_pass[0].desc.depth_format = DEPTH_D24S8;
    rnd_pass[0].desc.target[0].format = FORMAT_RGBA8;
    rnd_pass[1].desc.tile_size = TILE_32X32;
    rnd_pass[1].desc.samples = (mode == "rate") ? SAMPLES_1 : SAMPLES_4;
    rnd_pass[1].desc.targets_m1 = (mode == "rate") ? 2'd0 : 2'd1;
    rnd_pass[1].desc.depth_format = DEPTH_D32F_S8;
    rnd_pass[1].desc.target[0].format = (mode == "rate") ? FORMAT_RGBA8 : FORMAT_RGBA16F;
    rnd_pass[1].desc.target[1].format = FORMAT_R32F;
    if (copy_samples == 2) rnd_pass[1].desc.samples = SAMPLES_2;
    if (target_count != 0) begin
      rnd_pass[0].desc.targets_m1 = 2'(target_count - 1);
      rnd_pass[1].desc.targets_m1 = 2'(target_count - 1);
      rnd_pass[1].desc.target[2].format = FORMAT_RGBA8;
      rnd_pass[1].desc.target[3].format = FORMAT_RGB10A2;
    end
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int index = 0; index < STATES_USED; index++) begin
        state_t state;
        state = '0;
        for (int target = 0; target < MAX_TARGETS; target++) begin
          state.blend[target].enable = rng.chance(50);
        end
        state.writes_depth  = (mode != "rate") && rng.chance(20);
        state.may_discard   = (mode != "rate") && rng.chance(35);
        states[copy][index] = state;
      end
    end
  endtask

  task automatic write_states();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int index = 0; index < STATES_USED; index++) begin
        @(posedge i_clk);
        cycle++;
        state_write_valid <= 1'b1;
        state_write.bin_copy <= 1'b0;
        state_write.copy <= copy_t'(copy);
        state_write.index <= state_id_t'(index);
        state_write.state <= states[copy][index];
      end
    end
    // A binning copy write must be ignored
    @(posedge i_clk);
    cycle++;
    state_write.bin_copy <= 1'b1;
    state_write.copy <= '0;
    state_write.index <= '0;
    state_write.state <= '1;
    @(posedge i_clk);
    cycle++;
    state_write_valid <= 1'b0;
  endtask

  // Make one tile's stream: tile start, primitives in order, tile end
  function automatic item_t new_item(pair_kind_e kind, int tile, int copy, int slot, int tile_x,
                                     int tile_y);
    item_t item;
    item.id = next_id++;
    item.kind = kind;
    item.tile = tile;
    item.prim = -1;
    item.copy = copy;
    item.slot = slot;
    item.tile_x = tile_x;
    item.tile_y = tile_y;
    item.qx = 0;
    item.qy = 0;
    item.mask = '0;
    item.state = 0;
    item.front = 1'b0;
    item.late = 1'b0;
    item.stamp = last_token & 255;
    return item;
  endfunction

  task automatic make_tile(int slot, int copy, int prims, int quads_low, int quads_high,
                           bit fixed_position, int lanes_mask, int idle_lane);
    int         tile;
    int         tile_x;
    int         tile_y;
    int         width;
    int         height;
    tile_size_e size;
    tile = tiles_made++;
    size = rnd_pass[copy].desc.tile_size;
    width = tile_quads_x(size);
    height = tile_quads_y(size);
    tile_x = rng.range(0, 15);
    tile_y = rng.range(0, 15);
    tiles[tile] = '{
        slot: slot,
        copy: copy,
        quads: 0,
        retired: 0,
        ends_taken: 0,
        ends_issued: 0,
        done: 0
    };
    slot_tile[slot] = tile;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].push_back(new_item(PAIR_TILE_START, tile, copy, slot, tile_x, tile_y));
      lane_last[lane] = last_token;
    end
    for (int prim_index = 0; prim_index < prims; prim_index++) begin
      item_t head;
      int    count;
      int    state;
      bit    front;
      bit    extra_late;
      int    positions[$];
      head = new_item(PAIR_TRIANGLE, tile, copy, slot, tile_x, tile_y);
      state = rng.range(0, STATES_USED - 1);
      front = rng.chance(50);
      extra_late = rng.chance(5);
      // Shuffle the allowed positions and take the first few
      for (int local_y = 0; local_y < height; local_y++) begin
        for (int local_x = 0; local_x < width; local_x++) begin
          int lane;
          lane = (local_x % 2) + 2 * (local_y % 2);
          if (!lanes_mask[lane] || (prim_index != 0 && lane == idle_lane)) continue;
          if (fixed_position && fixed_count == 1 && (local_x != 2 || local_y != 2)) continue;
          if (fixed_position && fixed_count > 1 && (lane != 0 || (local_y / 2) * (width / 2) + local_x / 2 >= fixed_count))
            continue;
          positions.push_back(local_y * 64 + local_x);
        end
      end
      for (int index = positions.size() - 1; index > 0; index--) begin
        int other;
        int swap;
        other = int'(rng.below(index + 1));
        swap = positions[index];
        positions[index] = positions[other];
        positions[other] = swap;
      end
      count = rng.range(quads_low, quads_high);
      if (count > positions.size()) count = positions.size();
      if (count == 0) continue;
      head.prim = next_prim++;
      token_items.push_back(head);
      last_token = head.prim;

      // Mark the lanes that this primitive leaves idle for too long
      begin
        bit used[LANES];
        for (int lane = 0; lane < LANES; lane++) used[lane] = 0;
        for (int index = 0; index < count; index++) begin
          used[(positions[index]%64%2)+2*(positions[index]/64%2)] = 1;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (!used[lane] && head.prim - lane_last[lane] >= marker_span) begin
            item_t marker;
            marker = new_item(PAIR_MARKER, tile, copy, slot, tile_x, tile_y);
            marker.prim = head.prim;
            marker.stamp = head.prim & 255;
            lane_items[lane].push_back(marker);
            markers_made++;
          end
          if (used[lane] || head.prim - lane_last[lane] >= marker_span) lane_last[lane] = head.prim;
        end
      end
      for (int index = 0; index < count; index++) begin
        item_t item;
        int    local_x;
        int    local_y;
        local_x = positions[index] % 64;
        local_y = positions[index] / 64;
        item = head;
        item.id = next_id++;
        item.qx = tile_x * width + local_x;
        item.qy = tile_y * height + local_y;
        item.mask = quad_mask_t'(rng.next()) & sample_mask_limit(rnd_pass[copy].desc.samples);
        if (mask_pattern != "random") item.mask = pattern_mask(prim_index, rnd_pass[copy].desc.samples, item.mask);
        if (item.mask == '0) item.mask = quad_mask_t'(16'h0001);
        item.state = state;
        item.front = front;
        item.late = extra_late || states[copy][state].writes_depth || states[copy][state].may_discard;
        lane_items[(local_x%2)+2*(local_y%2)].push_back(item);
        tiles[tile].quads++;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].push_back(new_item(PAIR_TILE_END, tile, copy, slot, tile_x, tile_y));
      lane_last[lane] = last_token;
    end
  endtask

  // Sample masks of the directed patterns. disjoint: one sample each for the first primitives, then
  // every sample. r3_1: pixel 0, pixel 1, then both. mixed: one sample or a random mask.
  function automatic quad_mask_t pattern_mask(int prim_index, samples_e samples, quad_mask_t random_mask);
    quad_mask_t limit;
    quad_mask_t single;
    int         count;
    int         wanted;
    limit = sample_mask_limit(samples);
    count = $countones(limit);
    wanted = (mask_pattern == "disjoint") ? prim_index : int'(random_mask[3:0]) % count;
    single = '0;
    for (int bit_index = 0; bit_index < QUAD_MASK_WIDTH; bit_index++) begin
      if (limit[bit_index]) begin
        if (wanted == 0) single[bit_index] = 1'b1;
        wanted--;
      end
    end
    case (mask_pattern)
      "disjoint": return (prim_index < count) ? single : limit;
      "r3_1": begin
        case (prim_index)
          0: return quad_mask_t'(16'h0001);
          1: return quad_mask_t'(16'h0010);
          2: return quad_mask_t'(16'h0011);
          default: return random_mask;
        endcase
      end
      "mixed": return random_mask[15] ? random_mask : single;
      default: return random_mask;
    endcase
  endfunction

  // Keep enough tiles queued while slots are free
  task automatic feed_tiles();
    for (int slot = 0; slot < slots_used; slot++) begin
      int queued;
      queued = 0;
      for (int lane = 0; lane < LANES; lane++) queued += lane_items[lane].size();
      if (tiles_made >= tile_target) return;
      if (queued > 400) return;
      if (slot_tile[slot] < 0 && cycle >= slot_free_at[slot]) begin
        int copy;
        copy = (mode == "rate") ? 1 : int'(rng.below(PASS_COPIES));
        if (mode == "rate") begin
          make_tile(slot, copy, 1, 256, 256, 1'b0, 4'hF, -1);
        end else begin
          make_tile(slot, copy, rng.range(1, prims_max), 1, quads_max, 1'b0, 4'hF, -1);
        end
      end
    end
  endtask

  // Drive the depth unit side and the token side like the rasterizer
  // Indexed nonblocking writes from automatic tasks are collected in whole vectors first
  task automatic drive_inputs(logic [LANES-1:0] zs_taken, logic token_taken);
    logic     [LANES-1:0] valid_next;
    zs_quad_t [LANES-1:0] quad_next;
    logic     [LANES-1:0] ready_next;
    valid_next = zs_valid;
    quad_next  = zs_quad;
    for (int lane = 0; lane < LANES; lane++) begin
      if (zs_valid[lane] && !zs_taken[lane]) continue;
      valid_next[lane] = 1'b0;
      if (lane_items[lane].size() != 0 && rng.chance(lane_percent)) begin
        item_t item;
        item = lane_items[lane][0];
        if ((item.kind == PAIR_TRIANGLE) ? (item.prim < tokens_taken) :
            (item.kind != PAIR_MARKER) || (item.prim < tokens_taken + MARKER_LEAD)) begin
          zs_quad_t data;
          data.kind = item.kind;
          data.job = '0;
          data.job.copy = copy_t'(item.copy);
          data.job.slot = tile_slot_t'(item.slot);
          data.job.tile_x = TILE_COORD_WIDTH'(item.tile_x);
          data.job.tile_y = TILE_COORD_WIDTH'(item.tile_y);
          data.job.tile = tile_index_t'(item.tile);
          data.qx = quad_coord_t'(item.qx);
          data.qy = quad_coord_t'(item.qy);
          data.mask = item.mask;
          data.prim_sequence = (item.kind == PAIR_TRIANGLE) ? 8'(item.prim) : 8'(item.stamp);
          data.state_id = state_id_t'(item.state);
          data.front = item.front;
          data.late = item.late;
          valid_next[lane] = 1'b1;
          quad_next[lane] = data;
        end
      end
    end
    if (!token_valid || token_taken) begin
      token_valid <= 1'b0;
      if (token_items.size() != 0 && rng.chance(token_percent)) begin
        prim_token_t data;
        data = '0;
        data.prim_sequence = 8'(token_items[0].prim);
        data.planes.prim_id = prim_id_t'(token_items[0].prim);
        data.planes.state_id = state_id_t'(token_items[0].state);
        data.planes.copy = copy_t'(token_items[0].copy);
        data.planes.slot = prim_slot_t'(8'hA5);
        data.planes.depth_c = 32'(rng.next());
        token_valid <= 1'b1;
        token <= data;
      end
    end
    for (int lane = 0; lane < LANES; lane++) ready_next[lane] = rng.chance(quad_ready_percent);
    zs_valid <= valid_next;
    zs_quad <= quad_next;
    quad_ready <= ready_next;
    prim_ready <= rng.chance(prim_ready_percent);
  endtask

  // Record what the depth unit side handed over
  task automatic take_items(logic [LANES-1:0] zs_taken);
    for (int lane = 0; lane < LANES; lane++) begin
      if (zs_taken[lane]) begin
        item_t item;
        item = lane_items[lane].pop_front();
        if (item.kind == PAIR_TRIANGLE) begin
          dispatch_expect[lane].push_back(item);
          position_order[position_key(item.slot, item.qx, item.qy)].push_back(item.id);
          id_mask[item.id] = item.mask;
        end else if (item.kind == PAIR_TILE_END) begin
          tiles[item.tile].ends_taken++;
        end
      end
    end
  endtask

  // Check the side channel and every dispatched quad
  task automatic check_dispatch();
    if (prim_valid && prim_ready) begin
      int slot;
      slot = int'(prim.slot);
      if (slot >= int'(TB_PRIM_SLOTS)) fail($sformatf("planes for slot %0d out of range", slot));
      if (slot_users.exists(slot) && slot_users[slot] != 0) begin
        fail($sformatf("slot %0d given new planes with %0d quads in flight", slot, slot_users[slot]
             ));
      end
      planes_prim[slot]  = int'(prim.prim_id);
      planes_cycle[slot] = cycle;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (quad_valid[lane] && quad_ready[lane]) begin
        item_t   item;
        flight_t entry;
        int      tag;
        int      want_interval;
        bit      want_late;
        longint  key;
        state_t  state;
        if (dispatch_expect[lane].size() == 0)
          fail($sformatf("lane %0d dispatched an unexpected quad", lane));
        item = dispatch_expect[lane].pop_front();
        state = states[item.copy][item.state];
        tag = int'(quad[lane].tag);
        want_late = item.late || state.writes_depth || state.may_discard;
        want_interval = expected_interval(rnd_pass[item.copy], state, want_late);
        if (int'(quad[lane].qx) != item.qx || int'(quad[lane].qy) != item.qy || quad[lane].mask != item.mask) begin
          fail($sformatf(
               "lane %0d quad at (%0d,%0d) mask %h, expected (%0d,%0d) mask %h",
               lane,
               quad[lane].qx,
               quad[lane].qy,
               quad[lane].mask,
               item.qx,
               item.qy,
               item.mask
               ));
        end
        if (int'(quad[lane].interval) != want_interval || quad[lane].late != want_late
            || quad[lane].targets_m1 != rnd_pass[item.copy].desc.targets_m1) begin
          fail($sformatf(
               "lane %0d quad interval %0d late %0d targets %0d, expected %0d %0d %0d",
               lane,
               quad[lane].interval,
               quad[lane].late,
               quad[lane].targets_m1,
               want_interval,
               want_late,
               rnd_pass[item.copy].desc.targets_m1
               ));
        end
        if (tag >= int'(TB_TAGS) || flight[lane].exists(tag))
          fail($sformatf("lane %0d tag %0d reused", lane, tag));
        if (!planes_prim.exists(
                int'(quad[lane].prim_slot)
            ) || planes_prim[int'(quad[lane].prim_slot)] != item.prim ||
                planes_cycle[int'(quad[lane].prim_slot)] >= cycle) begin
          fail($sformatf(
               "lane %0d quad of prim_index %0d names slot %0d without its planes",
               lane,
               item.prim,
               quad[lane].prim_slot
               ));
        end
        key = position_key(item.slot, item.qx, item.qy);
        if (!position_busy.exists(key)) position_busy[key] = 0;
        entry.item = item;
        entry.targets = int'(quad[lane].targets_m1) + 1;
        entry.interval = want_interval;
        entry.next_beat = 0;
        entry.ready_at = cycle + longint'(rng.range(latency_min, latency_max));
        entry.dispatched = cycle - 1;
        entry.first_return = -1;
        entry.gave_back = 1'b0;
        entry.final_mask = item.mask;
        entry.prim_slot = int'(quad[lane].prim_slot);
        entry.retired_beats = 0;
        entry.key = key;
        if (!issue_valid[lane] || issue[lane].kind != PAIR_TRIANGLE || int'(issue[lane].tag) != tag) begin
          fail($sformatf("lane %0d quad dispatched without its issue", lane));
        end

        // A quad with an earlier quad in flight at its position must hold one credit per target,
        // unless it is independent: inside the retire window and apart from every earlier quad's samples
        entry.parked = issue[lane].parked;
        entry.independent = issue[lane].independent;
        entry.ticket = int'(issue[lane].ticket);
        if (entry.independent) check_independent(lane, item, entry.ticket, key);
        if (position_busy[key] != 0 && !entry.parked && !entry.independent) begin
          fail($sformatf(
               "lane %0d quad at (%0d,%0d) dispatched without credits behind %0d quads in flight",
               lane,
               item.qx,
               item.qy,
               position_busy[key]
               ));
        end

        // An earlier quad stays pending until blend has written its last beat
        entry.free = (position_busy[key] == 0)
            && (!written_at.exists(key) || written_at[key] < entry.dispatched);
        if (!entry.free && !entry.parked && !entry.independent) begin
          fail($sformatf("lane %0d quad at (%0d,%0d) dispatched without credits in the clock of its predecessor's write",
                         lane, item.qx, item.qy));
        end
        // A dependent quad whose earlier quads have all retired holds the ticket from its issue
        if (entry.parked && entry.independent) fail($sformatf("lane %0d independent quad took credits", lane));
        if (entry.independent) independent_quads++;
        id_ticket[item.id] = entry.ticket;
        if (position_busy[key] == 0) holds_at[item.id] = cycle;
        if (entry.parked && position_busy[key] == 0)
          give_back_queue.push_back('{lane: lane, tag: tag, id: item.id, since: cycle});
        if (debug && entry.parked)
          $display("%0d: lane %0d tag %0d ticket %0d dispatched at (%0d,%0d) behind %0d quads, linked %0d", cycle,
                   lane, tag, entry.ticket, item.qx, item.qy, position_busy[key], issue[lane].linked);
        if (entry.parked) begin
          credits_held += entry.targets;
          parked_quads++;
          if (credits_held > int'(PARK_CREDITS)) begin
            fail($sformatf("%0d parking credits held, pool of %0d", credits_held, PARK_CREDITS));
          end
          if (credits_held > credits_peak) credits_peak = credits_held;
        end
        if (entry.parked && int'(issue[lane].predecessor) >= int'(TB_TAGS)) begin
          fail($sformatf("lane %0d predecessor tag %0d out of range", lane, issue[lane].predecessor));
        end
        position_busy[key]++;
        last_dispatch = cycle;

        // Tickets of one position follow on from each other within a tile
        if (position_ticket.exists(key) && position_ticket[key] != entry.ticket) begin
          fail($sformatf(
               "lane %0d quad at (%0d,%0d) took ticket %0d, expected %0d",
               lane,
               item.qx,
               item.qy,
               entry.ticket,
               position_ticket[key]
               ));
        end
        position_ticket[key] = int'(ticket_t'(entry.ticket + 1));
        flight[lane][tag] = entry;
        if (!slot_users.exists(entry.prim_slot)) slot_users[entry.prim_slot] = 0;
        slot_users[entry.prim_slot]++;
        quads_dispatched++;
        if (cycle >= rate_window_start && cycle < rate_window_start + 4000) rate_window_quads++;
      end
      if (issue_valid[lane] && issue[lane].kind == PAIR_TILE_END) begin
        int tile;
        tile = slot_tile[int'(issue[lane].job.slot)];
        if (tile < 0) fail("tile end issued for a free slot");
        tiles[tile].ends_issued++;
        if (tiles[tile].ends_issued > tiles[tile].ends_taken)
          fail("tile end issued before it was taken");
      end
    end
  endtask

  function automatic quad_return_t random_return();
    quad_return_t data;
    for (int pixel = 0; pixel < 4; pixel++) begin
      data.color[pixel] = rng.next();
      data.depth[pixel] = 32'(rng.next());
    end
    data.tag = tag_t'(rng.next());
    data.target = 2'(rng.next());
    data.last = rng.chance(50);
    data.discard = 4'(rng.next());
    return data;
  endfunction

  // Shader array: out-of-order returns that keep every lane rule
  task automatic drive_returns();
    longint                   frame;
    logic         [LANES-1:0] valid_next;
    quad_return_t [LANES-1:0] data_next;
    frame = (cycle - first_cycle) % RETURN_FRAME_CLOCKS;
    for (int lane = 0; lane < LANES; lane++) begin
      int candidates[$];
      int tag_index;
      valid_next[lane] = 1'b0;
      data_next[lane]  = random_return();
      if (cycle < lane_free_at[lane] || !rng.chance(return_percent)) continue;
      // In reverse order the shader holds every return until dispatch has stopped
      if (reverse_returns && cycle - last_dispatch < 40) continue;
      if (flight[lane].first(tag_index)) begin
        do begin
          if (flight[lane][tag_index].ready_at <= cycle
              && flight[lane][tag_index].next_beat < flight[lane][tag_index].targets
              && frame + flight[lane][tag_index].interval <= FRAME_END) begin
            candidates.push_back(tag_index);
          end
        end while (flight[lane].next(
            tag_index
        ));
      end
      if (candidates.size() != 0) begin
        int           tag;
        flight_t      entry;
        quad_return_t data;
        beat_expect_t expect_beat;
        state_t       state;
        tag = candidates[rng.below(candidates.size())];
        if (reverse_returns) begin
          // Latest dispatch first, and a quad already started keeps its turn
          foreach (candidates[index]) begin
            flight_t other;
            other = flight[lane][candidates[index]];
            if ((other.next_beat != 0) != (flight[lane][tag].next_beat != 0)) begin
              if (other.next_beat != 0) tag = candidates[index];
            end else if (other.dispatched > flight[lane][tag].dispatched) begin
              tag = candidates[index];
            end
          end
        end
        entry = flight[lane][tag];
        state = states[entry.item.copy][entry.item.state];
        data = random_return();
        data.tag = tag_t'(tag);
        data.target = 2'(entry.next_beat);
        data.last = (entry.next_beat == entry.targets - 1);
        if (entry.next_beat == 0) begin
          entry.first_return = cycle;
          data.discard = rng.chance(25) ? 4'(rng.next()) : 4'd0;
          if (state.may_discard) entry.final_mask = entry.item.mask & ~discard_mask(data.discard);
        end
        valid_next[lane] = 1'b1;
        data_next[lane] = data;
        lane_free_at[lane] = cycle + entry.interval;
        beats_returned++;
        if (cycle == entry.dispatched + 1) beats_next_clock++;
        expect_beat.returned = cycle;
        expect_beat.copy = entry.item.copy;
        expect_beat.slot = entry.item.slot;
        expect_beat.qx = entry.item.qx;
        expect_beat.qy = entry.item.qy;
        expect_beat.target = entry.next_beat;
        expect_beat.last = data.last;
        expect_beat.mask = entry.final_mask;
        expect_beat.state = entry.item.state;
        expect_beat.front = entry.item.front;
        expect_beat.late = entry.item.late || state.writes_depth || state.may_discard;
        expect_beat.prim_slot = entry.prim_slot;
        expect_beat.color = data.color;
        expect_beat.depth = (entry.next_beat == 0) ? data.depth : '0;
        expect_beat.discard = (entry.next_beat == 0) ? data.discard : '0;
        beat_expect[lane][tag*4+entry.next_beat] = expect_beat;
        entry.next_beat++;
        if (data.last) slot_users[entry.prim_slot]--;
        flight[lane][tag] = entry;
      end
    end
    ret_valid <= valid_next;
    ret <= data_next;
  endtask

  // An independent quad lies inside the retire window and meets no earlier quad in flight
  task automatic check_independent(int lane, item_t item, int ticket, longint key);
    int retire_ticket;
    retire_ticket = ticket;
    if (position_order[key][0] != item.id) retire_ticket = id_ticket[position_order[key][0]];
    foreach (position_order[key][index]) begin
      int other;
      other = position_order[key][index];
      if (other == item.id) break;
      if ((id_mask[other] & item.mask) != '0)
        fail($sformatf("lane %0d independent quad at (%0d,%0d) mask %h meets quad %0d mask %h",
                       lane, item.qx, item.qy, item.mask, other, id_mask[other]));
    end
    if (ticket_t'(ticket - retire_ticket) >= ticket_t'(ORDER_WINDOW))
      fail($sformatf("lane %0d independent quad ticket %0d, %0d after the retire ticket", lane, ticket,
                     ticket_t'(ticket - retire_ticket)));
  endtask

  // A beat retires after every earlier quad at its position whose samples it meets, and a beat of
  // an ordered quad after every earlier quad
  task automatic check_beat_order(flight_t entry);
    foreach (position_order[entry.key][index]) begin
      int other;
      other = position_order[entry.key][index];
      if (other == entry.item.id) break;
      if (!entry.independent || (id_mask.exists(other) && (id_mask[other] & entry.item.mask) != '0)) begin
        fail($sformatf("position (%0d,%0d) retired a beat of quad %0d before quad %0d", entry.item.qx,
                       entry.item.qy, entry.item.id, other));
        break;
      end
    end
  endtask

  // Clock at which a parked beat became ready: its quad holds the retire ticket and the beat has parked
  function automatic longint ready_clock(int lane, int tag, longint returned);
    longint ready;
    ready = returned + ORDER_STRAIGHT;
    if (!holds_at.exists(flight[lane][tag].item.id)) return -1;
    if (holds_at[flight[lane][tag].item.id] > ready) ready = holds_at[flight[lane][tag].item.id];
    return ready;
  endfunction

  // Check the retire pipeline outputs
  // Count protocol errors against the rules broken on purpose
  task automatic count_error();
    if (protocol_error) begin
      errors_seen++;
      if (errors_seen > errors_expected) fail("protocol error without a broken rule");
    end
  endtask

  task automatic check_retire();
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_valid[lane]) begin
        beat_expect_t expect_beat;
        int           latency;
        int           tag;
        int           key;
        tag = int'(beat[lane].tag);
        key = tag * 4 + int'(beat[lane].target);
        if (!flight[lane].exists(tag) || !beat_expect[lane].exists(key))
          fail($sformatf("lane %0d retired tag %0d target %0d, never returned", lane, tag, beat[lane].target));
        expect_beat = beat_expect[lane][key];
        beat_expect[lane].delete(key);
        if (int'(beat[lane].copy) != expect_beat.copy || int'(beat[lane].slot) != expect_beat.slot
            || int'(beat[lane].qx) != expect_beat.qx || int'(beat[lane].qy) != expect_beat.qy
            || int'(beat[lane].target) != expect_beat.target || beat[lane].mask != expect_beat.mask
            || int'(beat[lane].state_id) != expect_beat.state || beat[lane].color != expect_beat.color) begin
          fail($sformatf(
               "lane %0d beat (%0d,%0d) target %0d mask %h, expected (%0d,%0d) target %0d mask %h",
               lane,
               beat[lane].qx,
               beat[lane].qy,
               beat[lane].target,
               beat[lane].mask,
               expect_beat.qx,
               expect_beat.qy,
               expect_beat.target,
               expect_beat.mask
               ));
        end
        if (beat[lane].first != (expect_beat.target == 0) || beat[lane].last != expect_beat.last
            || beat[lane].late != expect_beat.late || beat[lane].front != expect_beat.front
            || int'(beat[lane].prim_slot) != expect_beat.prim_slot || beat[lane].depth != expect_beat.depth
            || beat[lane].discard != expect_beat.discard) begin
          fail($sformatf(
               "lane %0d tag %0d target %0d flags first %0d last %0d late %0d front %0d slot %0d, expected %0d %0d %0d %0d %0d, or its depth and discard differ",
               lane, tag, beat[lane].target, beat[lane].first, beat[lane].last, beat[lane].late,
               beat[lane].front, beat[lane].prim_slot, expect_beat.target == 0, expect_beat.last,
               expect_beat.late, expect_beat.front, expect_beat.prim_slot));
        end

        // Beats retire per position after every earlier quad whose samples they meet, and an ordered
        // quad after every earlier quad. Per quad they retire in target order.
        check_beat_order(flight[lane][tag]);

        // Blend needs beats of one position and target whose samples meet at least five clocks apart
        begin
          longint   bytes_key;
          entered_t kept[$];
          bytes_key = (flight[lane][tag].key << 2) | longint'(beat[lane].target);
          if (bytes_retired.exists(bytes_key)) begin
            foreach (bytes_retired[bytes_key][index]) begin
              entered_t earlier;
              earlier = bytes_retired[bytes_key][index];
              if (cycle - earlier.entry < 5) begin
                kept.push_back(earlier);
                if ((earlier.mask & beat[lane].mask) != '0)
                  fail($sformatf("lane %0d position (%0d,%0d) target %0d samples %h retired again after %0d clocks",
                                 lane, expect_beat.qx, expect_beat.qy, beat[lane].target,
                                 earlier.mask & beat[lane].mask, cycle - earlier.entry));
              end
            end
          end
          kept.push_back('{entry: cycle, mask: beat[lane].mask});
          bytes_retired[bytes_key] = kept;
        end
        if (int'(beat[lane].target) != flight[lane][tag].retired_beats)
          fail($sformatf("lane %0d tag %0d retired target %0d before target %0d", lane, tag,
                         beat[lane].target, flight[lane][tag].retired_beats));
        flight[lane][tag].retired_beats++;

        latency = int'(cycle - 1 - expect_beat.returned);
        if (flight[lane][tag].free || flight[lane][tag].independent) begin
          // No earlier quad was pending at dispatch, or the quad is independent, so the beat must not
          // have parked
          if (latency > int'(ORDER_BOUND))
            fail($sformatf("unparked beat retired %0d cycles after its return", latency));
          if (latency > latency_max_seen) latency_max_seen = latency;
          latency_sum += latency;
          latency_count++;
        end else if (latency > int'(ORDER_STRAIGHT)) begin
          longint ready;
          int     ahead;
          int     delay;
          int     bound;
          ready = ready_clock(lane, tag, expect_beat.returned);
          ahead = 0;
          foreach (parked_done[lane][index]) begin
            if (parked_done[lane][index].retired > ready && parked_done[lane][index].ready <= ready) ahead++;
          end

          // Beats without samples leave no retire beat, so count those of quads still in flight that
          // were ready first
          foreach (flight[lane][other]) begin
            if (flight[lane][other].final_mask == '0 && holds_at.exists(flight[lane][other].item.id)) begin
              for (int target = 0; target < flight[lane][other].next_beat; target++) begin
                if (beat_expect[lane].exists(other * 4 + target)
                    && ready_clock(lane, other, beat_expect[lane][other*4+target].returned) <= ready)
                  ahead++;
              end
            end
          end
          delay = int'(cycle - ready);
          bound = int'(RETURN_FRAME_CLOCKS) * (ahead + 1) + 3 + int'(SPACING_HOLD);
          if (delay > bound)
            fail($sformatf("parked beat retired %0d clocks after it became ready, %0d ahead, bound %0d",
                           delay, ahead, bound));
          if (delay > park_delay_worst) begin
            park_delay_worst = delay;
            park_delay_worst_p = ahead;
          end
          if (delay - bound > park_slack_worst || parked_beats == 0) park_slack_worst = delay - bound;
          if (ahead > park_ahead_max) park_ahead_max = ahead;
          parked_done[lane].push_back('{ready: ready, retired: cycle});
          if (parked_done[lane].size() > 4000) void'(parked_done[lane].pop_front());
          parked_beats++;
        end
        beats_retired++;
        last_progress = cycle;
      end
      if (retire_valid[lane]) begin
        flight_t entry;
        int      tag;
        int      order_head;
        tag = int'(retire[lane].tag);
        if (!flight[lane].exists(tag)) fail($sformatf("lane %0d retired tag %0d, not in flight", lane, tag));
        entry = flight[lane][tag];
        if (entry.next_beat != entry.targets)
          fail($sformatf("lane %0d tag %0d retired with %0d of %0d beats returned", lane, tag,
                         entry.next_beat, entry.targets));
        if (entry.final_mask != '0 && entry.retired_beats != entry.targets)
          fail($sformatf("lane %0d tag %0d retired with %0d of %0d beats to blend", lane, tag,
                         entry.retired_beats, entry.targets));
        // Beats whose every sample was discarded reach no output, but parked ones still took their turn
        // in the ready list, so they count as retired with their quad
        if (entry.final_mask == '0) begin
          for (int target = 0; target < entry.targets; target++) begin
            longint returned;
            returned = beat_expect[lane][tag*4+target].returned;
            if (cycle - 1 - returned > longint'(ORDER_STRAIGHT) && holds_at.exists(entry.item.id)) begin
              parked_done[lane].push_back('{ready: ready_clock(lane, tag, returned), retired: cycle});
            end
            beat_expect[lane].delete(tag * 4 + target);
          end
        end
        if (int'(retire[lane].slot) != entry.item.slot || int'(retire[lane].qx) != entry.item.qx
            || int'(retire[lane].qy) != entry.item.qy || int'(retire[lane].prim_slot) != entry.prim_slot
            || int'(retire[lane].credits) != ((entry.parked && !entry.gave_back) ? entry.targets : 0)
            || retire[lane].late != (entry.item.late || states[entry.item.copy][entry.item.state].writes_depth
                                     || states[entry.item.copy][entry.item.state].may_discard)) begin
          fail($sformatf(
               "lane %0d retire of tag %0d does not match its quad (credits %0d)", lane, tag, retire[lane].credits));
        end
        check_beat_order(entry);
        order_head = -1;
        foreach (position_order[entry.key][index]) begin
          if (position_order[entry.key][index] == entry.item.id) order_head = index;
        end
        if (order_head < 0) fail($sformatf("lane %0d tag %0d retired twice", lane, tag));
        else position_order[entry.key].delete(order_head);

        // The retire ticket passes every retired quad up to the first one in flight
        begin
          int want;
          want = position_ticket[entry.key];
          if (position_order[entry.key].size() != 0 && id_ticket.exists(position_order[entry.key][0]))
            want = id_ticket[position_order[entry.key][0]];
          if (retire[lane].retire_ticket != ticket_t'(want)) begin
            fail($sformatf(
                 "lane %0d retire ticket %0d after tag %0d with issue ticket %0d, expected %0d",
                 lane,
                 retire[lane].retire_ticket,
                 tag,
                 entry.ticket,
                 want
                 ));
          end
        end

        // The first quad still in flight at the position holds the retire ticket from this clock
        if (position_order[entry.key].size() != 0 && id_ticket.exists(position_order[entry.key][0])) begin
          int next_id;
          next_id = position_order[entry.key][0];
          if (!holds_at.exists(next_id)) begin
            holds_at[next_id] = cycle;
            foreach (flight[lane][other]) begin
              if (flight[lane][other].item.id == next_id && flight[lane][other].parked)
                give_back_queue.push_back('{lane: lane, tag: other, id: next_id, since: cycle});
              if (debug && flight[lane][other].item.id == next_id)
                $display("%0d: lane %0d tag %0d reached by the retire of tag %0d", cycle, lane, other, tag);
            end
          end
        end
        id_mask.delete(entry.item.id);
        id_ticket.delete(entry.item.id);
        if (!written_at.exists(entry.key) || written_at[entry.key] < cycle - 1 + BLEND_WRITE)
          written_at[entry.key] = cycle - 1 + BLEND_WRITE;
        holds_at.delete(entry.item.id);
        position_busy[entry.key]--;
        if (entry.parked && !entry.gave_back) credits_held -= entry.targets;
        flight[lane].delete(tag);
        tiles[entry.item.tile].retired++;
        retires_seen++;
        last_progress = cycle;
      end
    end
    if (slot_done_valid) begin
      int     tile;
      int     slot;
      longint tile_key;
      longint stale_keys[$];
      slot = int'(slot_done);
      tile = slot_tile[slot];
      if (tile < 0) fail($sformatf("slot %0d done while free", slot));
      if (tiles[tile].retired != tiles[tile].quads || tiles[tile].ends_issued != LANES) begin
        fail($sformatf(
             "slot %0d done with %0d of %0d quads retired and %0d tile ends",
             slot,
             tiles[tile].retired,
             tiles[tile].quads,
             tiles[tile].ends_issued
             ));
      end
      tiles[tile].done = 1'b1;
      tiles_done++;
      // Positions start over in the next tile of the slot
      if (position_ticket.first(tile_key)) begin
        do begin if ((tile_key >> 24) == longint'(slot)) stale_keys.push_back(tile_key);
            end while (position_ticket.next(tile_key));
      end
      foreach (stale_keys[index]) position_ticket.delete(stale_keys[index]);
      slot_tile[slot] = -1;
      slot_free_at[slot] = cycle + longint'(rng.range(1, 40));
      last_progress = cycle;
    end
    count_error();
  endtask

  // Every valid and ready output is low while in reset
  // While an abort cancels, nothing reaches blend, and the unit is quiet only once the shader owes nothing
  task automatic check_cancel();
    bit owed;
    owed = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int tag;
      if (beat_valid[lane]) fail($sformatf("lane %0d sent a beat to blend while the abort cancels", lane));
      if (retire_valid[lane]) begin
        tag = int'(retire[lane].tag);
        if (!flight[lane].exists(tag)) fail($sformatf("lane %0d retired tag %0d, not in flight", lane, tag));
        if (flight[lane][tag].next_beat != flight[lane][tag].targets)
          fail($sformatf("lane %0d tag %0d retired before its last beat returned", lane, tag));
        flight[lane].delete(tag);
        retires_seen++;
      end
      foreach (flight[lane][index]) if (flight[lane][index].next_beat < flight[lane][index].targets) owed = 1'b1;
    end
    if (order_quiet && owed) fail("the order unit is quiet while the shader array owes a beat");
    count_error();
  endtask

  // A quad whose predecessor has retired, and none of whose beats had returned by the clock after
  // that retire, gives its credits back two clocks after it
  task automatic check_give_back();
    give_back_t waiting[$];
    foreach (give_back_queue[index]) begin
      give_back_t item;
      item = give_back_queue[index];
      if (cycle <= item.since) begin
        waiting.push_back(item);
      end else if (flight[item.lane].exists(item.tag) && flight[item.lane][item.tag].item.id == item.id) begin
        flight_t entry;
        entry = flight[item.lane][item.tag];
        if (entry.first_return < 0 || entry.first_return > item.since) begin
          entry.gave_back = 1'b1;
          flight[item.lane][item.tag] = entry;
          credits_held -= entry.targets;
          credits_given_back += entry.targets;
          if (!give_back_due[item.lane].exists(item.since + 2)) give_back_due[item.lane][item.since+2] = 0;
          give_back_due[item.lane][item.since+2] += entry.targets;
          give_back_tags[item.lane][item.since+2] = {(give_back_tags[item.lane].exists(item.since + 2) ?
              give_back_tags[item.lane][item.since+2] : ""), $sformatf(" tag %0d", item.tag)};
        end
      end
    end
    give_back_queue = waiting;
    for (int lane = 0; lane < LANES; lane++) begin
      int expected;
      expected = give_back_due[lane].exists(cycle) ? give_back_due[lane][cycle] : 0;
      give_back_due[lane].delete(cycle);
      if (int'(credit_return[lane]) != expected && !cancelling)
        $display("lane %0d credits due back early from%s", lane,
                 give_back_tags[lane].exists(cycle) ? give_back_tags[lane][cycle] : " no quad");
      give_back_tags[lane].delete(cycle);
      if (!cancelling && int'(credit_return[lane]) != expected)
        fail($sformatf("lane %0d gave %0d credits back early, expected %0d", lane, credit_return[lane], expected));
    end
  endtask

  task automatic check_reset_outputs();
    if (zs_ready != '0 || token_ready || quad_valid != '0 || prim_valid || issue_valid != '0 || retire_valid != '0
        || beat_valid != '0 || slot_done_valid || protocol_error) begin
      fail("an output is high in reset");
    end
  endtask

  // Forget everything in flight, as the shader array does at reset
  task automatic clear_models();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_items[lane].delete();
      dispatch_expect[lane].delete();
      flight[lane].delete();
      beat_expect[lane].delete();
      parked_done[lane].delete();
      lane_free_at[lane] = 0;
    end
    token_items.delete();
    tiles.delete();
    planes_prim.delete();
    planes_cycle.delete();
    slot_users.delete();
    position_busy.delete();
    position_ticket.delete();
    holds_at.delete();
    written_at.delete();
    bytes_retired.delete();
    credits_held = 0;
    give_back_queue.delete();
    for (int lane = 0; lane < LANES; lane++) begin
      give_back_due[lane].delete();
      give_back_tags[lane].delete();
    end
    position_order.delete();
    id_mask.delete();
    id_ticket.delete();
    for (int slot = 0; slot < TILE_SLOTS; slot++) begin
      slot_tile[slot] = -1;
      slot_free_at[slot] = 0;
    end
    next_prim = 0;
    tokens_taken = 0;
    last_token = 0;
    for (int lane = 0; lane < LANES; lane++) lane_last[lane] = 0;
  endtask

  // Hold reset for a few clocks, then come out of it
  task automatic apply_reset(int clocks);
    in_reset = 1'b1;
    i_rst_n <= 1'b0;
    zs_valid <= '0;
    token_valid <= 1'b0;
    ret_valid <= '0;
    // Outputs are low from the edge after the first edge that sees reset
    @(posedge i_clk);
    cycle++;
    repeat (clocks - 1) begin
      @(posedge i_clk);
      cycle++;
      check_reset_outputs();
    end
    clear_models();
    i_rst_n <= 1'b1;
    // Frame position 0 is the clock after the last edge that sees reset, because in the block the
    // unit's reset comes from a flop and that clock is the block's first clock after reset
    first_cycle = cycle;
    in_reset = 1'b0;
  endtask

  // One clock of traffic
  task automatic step();
    logic [LANES-1:0] zs_taken;
    logic             token_taken;
    @(posedge i_clk);
    cycle++;
    zs_taken = zs_valid & zs_ready;
    token_taken = token_valid && token_ready;
    check_dispatch();
    if (cancelling) check_cancel();
    else check_retire();
    check_give_back();
    take_items(zs_taken);
    if (token_taken) begin
      void'(token_items.pop_front());
      tokens_taken++;
    end
    feed_tiles();
    drive_inputs(zs_taken, token_taken);
    drive_returns();
    if (cycle > longint'(max_cycles)) fail("cycle watchdog");
    if (cycle - last_progress > 20000) fail("no retire for 20000 cycles");
  endtask

  function automatic bit work_left();
    int left;
    left = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      left += lane_items[lane].size() + flight[lane].num() + beat_expect[lane].num();
    end
    return (left != 0) || (tiles_done < tiles_made) || (tiles_made < tile_target);
  endfunction

  // Run traffic until every tile is done
  task automatic run_traffic(string label);
    longint start;
    start = cycle;
    while (work_left()) begin
      step();
      if ((cycle - start) % 20000 == 0) begin
        $display(
            "[%s] cycle %0d: %0d tiles made, %0d done, %0d quads dispatched, %0d beats retired",
            label, cycle, tiles_made, tiles_done, quads_dispatched, beats_retired);
      end
    end
    repeat (8) step();
    $display("[%s] %0d tiles, %0d quads dispatched, %0d beats returned, %0d retired, in %0d cycles",
             label, tiles_made, quads_dispatched, beats_returned, beats_retired, cycle - start);
    $display("[%s] %0d beats returned in the clock after their quad's dispatch", label,
             beats_next_clock);
  endtask

  // Directed protocol checks: each broken rule raises the error once and the beat is dropped
  task automatic send_beat(int lane, int tag, int target, bit last);
    quad_return_t             data;
    quad_return_t [LANES-1:0] data_next;
    data = '0;
    data.tag = tag_t'(tag);
    data.target = 2'(target);
    data.last = last;
    data_next = ret;
    data_next[lane] = data;
    ret_valid <= LANES'(1) << lane;
    ret <= data_next;
  endtask

  // Clock without traffic, counting beats, retires, finished slots and errors
  int protocol_beats;
  int protocol_errors;

  task automatic idle_clocks(int clocks);
    repeat (clocks) begin
      @(posedge i_clk);
      cycle++;
      ret_valid <= '0;
      zs_valid  <= '0;
      if (protocol_error) protocol_errors++;
      protocol_beats += $countones(beat_valid);
      retires_seen += $countones(retire_valid);
      if (slot_done_valid) tiles_done++;
    end
  endtask

  task automatic wait_frame(int position);
    while (int'((cycle - first_cycle) % RETURN_FRAME_CLOCKS) != position) idle_clocks(1);
  endtask

  task automatic wait_error(string rule, int beats_expected);
    int errors;
    protocol_beats = 0;
    errors = protocol_errors;
    idle_clocks(6);
    if (protocol_beats != beats_expected)
      fail($sformatf("%s: %0d beats retired, expected %0d", rule, protocol_beats, beats_expected));
    if (protocol_errors != errors + 1)
      fail($sformatf("%s: %0d protocol errors, expected 1", rule, protocol_errors - errors));
    $display("[protocol] %s: error raised once, nothing written", rule);
  endtask

  // Dispatch one two-target quad of the 4x copy on lane 0 into a new tile and hold it in the shader model
  task automatic protocol_quad(int slot, output int tag);
    tile_target = tiles_made + 1;
    make_tile(slot, 1, 1, 1, 1, 1'b1, 4'h1, -1);
    while (flight[0].num() == 0 || token_items.size() != 0 || lane_items[0].size() != 0 || lane_items[1].size() != 0
           || lane_items[2].size() != 0 || lane_items[3].size() != 0 || zs_valid != '0 || token_valid) begin
      step();
    end
    void'(flight[0].first(tag));
    if (flight[0][tag].interval != 4) fail("the protocol quad does not have interval 4");
    flight[0].delete(tag);
  endtask

  // The quad ends with the beat that breaks a timing rule, writes nothing for it, and its slot completes
  task automatic check_protocol_end(string rule, int retires, int tiles);
    idle_clocks(10);
    if (retires_seen != retires || tiles_done != tiles)
      fail($sformatf("%s: %0d quads retired and %0d slots done, expected %0d and %0d", rule, retires_seen,
                     tiles_done, retires, tiles));
    $display("[protocol] %s: the beat ended its quad without a write, and the slot completed", rule);
  endtask

  task automatic run_protocol();
    int tag;
    latency_min = 100000;
    latency_max = 100000;
    quad_ready_percent = 100;
    retires_seen = 0;
    tiles_done = 0;
    protocol_errors = errors_seen;

    // A beat in the first clock after reset names no quad in flight
    send_beat(0, 3, 0, 1'b1);
    wait_error("first clock after reset, tag not in flight", 0);

    // A legal first beat, then a repeated target and a wrong last flag, which are dropped
    protocol_quad(0, tag);
    wait_frame(10);
    send_beat(0, tag, 0, 1'b0);
    protocol_beats = 0;
    idle_clocks(6);
    if (protocol_beats != 1 || protocol_errors != 1) fail("a legal beat did not retire alone");
    send_beat(0, tag, 0, 1'b0);
    wait_error("repeated target", 0);
    send_beat(0, tag, 1, 1'b0);
    wait_error("last flag", 0);

    // The last beat reaching into the reserved clocks
    wait_frame(int'(FRAME_END) - 3);
    send_beat(0, tag, 1, 1'b1);
    wait_error("reserved clocks", 0);
    check_protocol_end("reserved clocks", 1, 1);

    // The last beat of an interval 4 quad one clock after the first
    protocol_quad(1, tag);
    wait_frame(10);
    send_beat(0, tag, 0, 1'b0);
    idle_clocks(1);
    send_beat(0, tag, 1, 1'b1);
    wait_error("interval spacing", 1);
    check_protocol_end("interval spacing", 2, 2);
    errors_seen = protocol_errors;
  endtask

  // Cancel until the shader array owes no beat and the unit is quiet, then clear. The depth unit
  // and the rasterizer drain into dispatch, and the shader returns everything.
  task automatic cancel_and_clear(string label);
    longint stop;
    int     left;
    int     retired;
    int     dispatched;
    tile_target = tiles_made;
    cancelling  = 1'b1;
    abort_seq.cancel <= 1'b1;
    stop = cycle;
    retired = retires_seen;
    dispatched = quads_dispatched;
    forever begin
      bit owed;
      step();
      owed = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        foreach (flight[lane][index]) begin
          if (flight[lane][index].next_beat < flight[lane][index].targets) owed = 1'b1;
        end
      end
      if (order_quiet && !owed && quad_valid == '0 && !prim_valid && zs_valid == '0 && !token_valid)
        break;
      if (cycle - stop > 40000) fail("the order unit did not become quiet");
    end
    left = flight[0].num() + flight[1].num() + flight[2].num() + flight[3].num();
    $display(
        "[%s] quiet %0d cycles after cancel, %0d quads retired and %0d dispatched meanwhile, %0d left parked",
        label, cycle - stop, retires_seen - retired, quads_dispatched - dispatched, left);
    if (quads_dispatched - dispatched > int'(LANES))
      fail("dispatch sent more quads than its output registers held when the abort started");

    // Clear, then the tables, tags and credits are as after reset
    abort_seq.cancel <= 1'b0;
    abort_seq.clear  <= 1'b1;
    @(posedge i_clk);
    cycle++;
    abort_seq.clear <= 1'b0;
    cancelling = 1'b0;
    @(posedge i_clk);
    cycle++;
    // Dispatch takes the phases through a register, so its clear comes one clock later
    @(posedge i_clk);
    cycle++;
    if (u_dispatch.credits_r != $bits(u_dispatch.credits_r)'(PARK_CREDITS))
      fail("credits not returned by the clear");
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_order.lane_parked[lane] != '0)
        fail($sformatf("lane %0d parking not empty after the clear", lane));
    end
    if (!order_quiet) begin
      // The retire table walk keeps the unit busy
      $display("[%s] the order unit walks its tables after the clear", label);
    end
    clear_models();
    last_progress = cycle;
  endtask

  // Clock without traffic in which nothing may retire and the unit owes a quad's beat
  task automatic held_clock(string label);
    @(posedge i_clk);
    cycle++;
    count_error();
    if (beat_valid != '0 || retire_valid != '0)
      fail($sformatf("%s: a beat or retire for the dropped beat", label));
    if (order_quiet)
      fail($sformatf("%s: the unit is quiet while the dispatched quad is owed", label));
  endtask

  // Return a beat for a quad's tag in the clock of the quad's dispatch handshake. The tag is not in
  // flight yet, so the beat must raise the protocol error in the next clock, write nothing and
  // leave the quad owed. The quad's own beat then comes back while the abort cancels.
  task automatic issue_clock_beat(int lane, string label);
    int     tag;
    int     errors;
    int     ready_percent;
    longint start;
    longint handshake;
    start = cycle;
    ready_percent = quad_ready_percent;
    quad_ready_percent = 0;
    tile_target = tiles_made + 1;
    make_tile(0, 0, 1, 1, 1, 1'b0, 1 << lane, -1);

    // Hold the quad at the dispatch output until its stream is taken and the frame has room
    forever begin
      bit taken;
      step();
      taken = (token_items.size() == 0) && (zs_valid == '0) && !token_valid;
      for (int other = 0; other < LANES; other++) begin
        if (lane_items[other].size() != 0) taken = 1'b0;
      end
      if (quad_valid[lane] && taken && (cycle - first_cycle) % RETURN_FRAME_CLOCKS + 2 <= FRAME_END)
        break;
      if (cycle - start > 20000) fail($sformatf("%s: the quad never reached the dispatch output", label));
    end
    tag = int'(quad[lane].tag);
    if (flight[lane].exists(tag)) fail($sformatf("%s: tag %0d dispatched twice", label, tag));

    // Take the quad and return its beat in the same clock
    quad_ready <= LANES'(1) << lane;
    send_beat(lane, tag, 0, 1'b1);
    @(posedge i_clk);
    cycle++;
    check_dispatch();
    quad_ready <= '0;
    ret_valid  <= '0;
    if (!flight[lane].exists(tag) || flight[lane][tag].dispatched != cycle - 1)
      fail($sformatf("%s: tag %0d was not dispatched in the clock of its beat", label, tag));
    handshake = cycle - 1;
    if (protocol_error) fail($sformatf("%s: protocol error before the beat", label));

    // The error comes in the clock after the beat, and nothing retires for it
    errors = errors_seen;
    held_clock(label);
    if (errors_seen != errors + 1)
      fail($sformatf("%s: no protocol error in the clock after the beat", label));
    repeat (8) held_clock(label);
    if (errors_seen != errors + 1)
      fail($sformatf("%s: %0d protocol errors, expected 1", label, errors_seen - errors));
    $display(
        "[issue_clock] %s: lane %0d tag %0d, beat in the handshake clock %0d, error in the next clock, nothing retired",
        label, lane, tag, handshake);
    quad_ready_percent = ready_percent;
    cancel_and_clear("issue_clock");
    tiles_made = 0;
    tiles_done = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "quad_order";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("tiles=%d", tile_target)) tile_target = 200;
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 64;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 256;
    if (!$value$plusargs("lane_percent=%d", lane_percent)) lane_percent = 80;
    if (!$value$plusargs("token_percent=%d", token_percent)) token_percent = 80;
    if (!$value$plusargs("quad_ready_percent=%d", quad_ready_percent)) quad_ready_percent = 80;
    if (!$value$plusargs("prim_ready_percent=%d", prim_ready_percent)) prim_ready_percent = 70;
    if (!$value$plusargs("return_percent=%d", return_percent)) return_percent = 70;
    if (!$value$plusargs("prims_max=%d", prims_max)) prims_max = 24;
    if (!$value$plusargs("quads_max=%d", quads_max)) quads_max = 12;
    if (!$value$plusargs("slots=%d", slots_used)) slots_used = 32;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("targets=%d", target_count)) target_count = 0;
    debug = $test$plusargs("debug");
    if (!$value$plusargs("masks=%s", mask_pattern)) mask_pattern = "random";
    if (!$value$plusargs("positions=%d", fixed_count)) fixed_count = 1;
    if (!$value$plusargs("samples=%d", copy_samples)) copy_samples = 4;
    if (!$value$plusargs("prims=%d", prim_count)) prim_count = 64;
    if (!$value$plusargs("expect_independent=%d", expect_independent)) expect_independent = 0;
    if (!$value$plusargs("expect_parked_min=%d", expect_parked_min)) expect_parked_min = -1;
    if (!$value$plusargs("expect_parked_max=%d", expect_parked_max)) expect_parked_max = -1;
    if (!$value$plusargs("marker_span=%d", marker_span)) marker_span = 64;
    rng = new(seed_name);
    $display("quad order test, mode %s, seed %s, %0d tags, %0d primitive slots, latency %0d to %0d",
             mode, seed_name, TB_TAGS, TB_PRIM_SLOTS, latency_min, latency_max);

    zs_valid = '0;
    zs_quad = '0;
    token_valid = 1'b0;
    token = '0;
    quad_ready = '0;
    prim_ready = 1'b0;
    ret_valid = '0;
    ret = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    abort_seq = '0;
    cancelling = 1'b0;
    cycle = 0;
    next_id = 0;
    tiles_made = 0;
    tiles_done = 0;
    errors_seen = 0;
    errors_expected = 0;
    latency_max_seen = 0;
    beats_returned = 0;
    beats_next_clock = 0;
    latency_sum = 0;
    latency_count = 0;
    rate_window_start = 64'h7FFF_FFFF_FFFF_FFFF;
    rate_window_quads = 0;
    credits_held = 0;
    credits_peak = 0;
    parked_quads = 0;
    parked_beats = 0;
    park_delay_worst = 0;
    park_delay_worst_p = 0;
    park_slack_worst = 0;
    park_ahead_max = 0;
    last_dispatch = 0;
    reverse_returns = 1'b0;
    independent_quads = 0;
    setup_passes();
    clear_models();
    apply_reset(4);
    write_states();
    last_progress = cycle;

    case (mode)
      "protocol": begin
        // Reset again so the first clock after reset carries a beat
        i_rst_n <= 1'b0;
        @(posedge i_clk);
        cycle++;
        apply_reset(3);
        errors_expected = 5;
        run_protocol();
      end
      "position": begin
        // Many primitives at one quad position, one tile
        make_tile(0, 0, 64, 1, 1, 1'b1, 4'hF, -1);
        tile_target = 1;
        run_traffic("position");
        $display(
            "[position] 64 quads at one position retired in %0d cycles with latency %0d to %0d",
            cycle, latency_min, latency_max);
      end
      "reverse": begin
        // 64 quads at one position, each returned only once dispatch has stopped, latest first
        int copy;
        if (!$value$plusargs("copy=%d", copy)) copy = 0;
        reverse_returns = 1'b1;
        make_tile(0, copy, prim_count, fixed_count, fixed_count, 1'b1, 4'hF, -1);
        tile_target = 1;
        run_traffic("reverse");
        $display("[reverse] %0d quads at each of %0d positions, %0d targets, copy %0d, masks %s, %0d independent, %0d parked, peak %0d credits, in %0d cycles",
                 prim_count, fixed_count, int'(rnd_pass[copy].desc.targets_m1) + 1, copy, mask_pattern,
                 independent_quads, parked_quads, credits_peak, cycle);
        if (expect_parked_min < 0 && mask_pattern == "random") expect_parked_min = prim_count / 2;
      end
      "credits": begin
        // Many quads per position with long shader latency, so the pool runs dry
        int stall_clocks;
        stall_clocks = 0;
        while (tiles_made < tile_target || work_left()) begin
          step();
          if (credits_held > int'(PARK_CREDITS) - 4 && (zs_valid & ~zs_ready) != '0) stall_clocks++;
        end
        repeat (8) step();
        $display("[credits] %0d tiles, %0d quads, %0d parked, peak %0d of %0d credits, %0d clocks with input held while the pool was short",
                 tiles_made, quads_dispatched, parked_quads, credits_peak, PARK_CREDITS, stall_clocks);
        if (credits_peak <= int'(PARK_CREDITS) - 4) fail("the credit pool never ran short");
        if (stall_clocks == 0) fail("dispatch never waited for credits");
      end
      "rate": begin
        // Distinct positions, shader always ready; measure after the ticket tables are cleared
        rate_window_start = cycle + 3000;
        run_traffic("rate");
        begin
          real rate;
          rate = real'(rate_window_quads) / real'(LANES) / 4000.0;
          $display(
              "[rate] %0.3f quads per lane per clock over 4000 clocks (32x32 tiles of 256 quads, one RGBA8 target, latency %0d to %0d, ready always)",
              rate, latency_min, latency_max);
          if (rate < 0.9)
            bkn_tb_pkg::target_miss("dispatch_rate", $sformatf("dispatch rate %0.3f below 0.9 quads per lane per clock", rate));
        end
      end
      "idle_lane": begin
        // One quad on lane 3, then primitives that never touch lane 3 in the same tile
        make_tile(0, 1, 300, 3, 3, 1'b0, 4'hF, 3);
        tile_target = 1;
        run_traffic("idle_lane");
        $display("[idle_lane] 300 primitives, %0d idle lane markers in the stimulus, %0d tokens apart",
                 markers_made, marker_span);
        if (markers_made == 0) fail("no idle lane markers in the stimulus");
      end
      "abort": begin
        longint stop;
        int     left;
        run_traffic("before abort");
        tile_target = tiles_made + tile_target;
        stop = cycle + 3000;
        while (cycle < stop) step();
        left = flight[0].num() + flight[1].num() + flight[2].num() + flight[3].num();
        $display("[abort] cancel with %0d tiles in progress and %0d quads in flight", tiles_made - tiles_done, left);
        if (left == 0) fail("no quad in flight when the abort starts");

        cancel_and_clear("abort");
        tiles_made = 0;
        tiles_done = 0;
        tile_target = 60;
        run_traffic("after abort");
        if (!order_quiet) fail("the order unit is not quiet after the traffic that follows the abort");
      end
      "issue_clock": begin
        // Twice on every lane: first from reset or a clear with the lane's tags unused, then after
        // an abort whose pass used the same tag, so that the tag table holds an older quad's entry
        int tile_count;
        tile_count = tile_target;
        errors_expected = 2 * LANES;
        for (int round = 0; round < 2; round++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            issue_clock_beat(lane, (round == 0 && lane == 0) ? "first pass after reset" : $sformatf(
                             "after abort %0d", round * LANES + lane));
          end
        end
        tile_target = tile_count;
        run_traffic("after the aborts");
        if (!order_quiet)
          fail("the order unit is not quiet after the traffic that follows the aborts");
      end
      "reset": begin
        longint stop;
        run_traffic("before reset");
        tile_target = tiles_made + tile_target;
        stop = cycle + 3000;
        while (cycle < stop) step();
        $display("[reset] reset with %0d tiles in progress and %0d quads in flight",
                 tiles_made - tiles_done,
                 flight[0].num() + flight[1].num() + flight[2].num() + flight[3].num());
        i_rst_n <= 1'b0;
        apply_reset(3);
        tiles_made = 0;
        tiles_done = 0;
        tile_target = 40;
        // A quad and a return beat in the first clock after reset
        errors_expected = errors_seen + 1;
        send_beat(1, 7, 0, 1'b1);
        make_tile(0, 0, 2, 1, 8, 1'b0, 4'hF, -1);
        drive_inputs('0, 1'b0);
        @(posedge i_clk);
        cycle++;
        if (zs_valid != '0 && zs_ready != '0)
          fail("a quad was taken while the ticket tables are cleared");
        ret_valid <= '0;
        run_traffic("after reset");
        if (errors_seen != errors_expected)
          fail("the beat in the first clock after reset raised no error");
      end
      default: begin
        run_traffic(mode);
      end
    endcase

    if (latency_count != 0) begin
      $display(
          "retire latency from return to retire beat, unparked quads: max %0d, mean %0.2f cycles over %0d beats (order share %0d of the %0d-cycle budget)",
          latency_max_seen, real'(latency_sum) / real'(latency_count), latency_count, ORDER_BOUND, RETIRE_BOUND);
    end
    if (parked_beats != 0) begin
      $display(
          "parked beats: %0d retired, worst %0d clocks from ready to retire with %0d ahead (bound 64 x (p + 1) + 6 = %0d), closest to the bound by %0d clocks, up to %0d ahead",
          parked_beats, park_delay_worst, park_delay_worst_p, 64 * (park_delay_worst_p + 1) + 3 + int'(SPACING_HOLD),
          -park_slack_worst, park_ahead_max);
    end
    $display("parked quads %0d, independent quads %0d, peak credits held %0d of %0d, %0d credits given back before retire",
             parked_quads, independent_quads, credits_peak, PARK_CREDITS, credits_given_back);
    if (independent_quads < expect_independent)
      fail($sformatf("%0d independent quads, expected at least %0d", independent_quads, expect_independent));
    if (expect_parked_min >= 0 && parked_quads < expect_parked_min)
      fail($sformatf("%0d parked quads, expected at least %0d", parked_quads, expect_parked_min));
    if (expect_parked_max >= 0 && parked_quads > expect_parked_max)
      fail($sformatf("%0d parked quads, expected at most %0d", parked_quads, expect_parked_max));
    if (errors_seen != errors_expected)
      fail($sformatf("%0d protocol errors, expected %0d", errors_seen, errors_expected));
    for (int tile = 0; tile < tiles_made; tile++) begin
      if (tiles.exists(tile) && !tiles[tile].done && mode != "protocol")
        fail($sformatf("tile %0d never done", tile));
    end
    bkn_tb_pkg::finish_test();
  end

endmodule
