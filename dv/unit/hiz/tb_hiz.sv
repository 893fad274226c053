// Hierarchical Z testbench

module tb_hiz;

  import bkn_pkg::*;
  import tb_zs_pkg::*;

`include "bkn_model_dpi.svh"

  localparam int unsigned LATENCY = 6;
  localparam int unsigned QUIET_CLOCKS = 12;
  localparam int unsigned HORIZON = 4096;
  localparam int unsigned STATES_USED = 11;

  // Clock, reset and the unit
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  pass_t                [PASS_COPIES-1:0] rnd_pass;
  logic                                   state_write_valid;
  state_write_t                           state_write;
  logic                                   query_valid;
  bkn_raster_pkg::hiz_query_t             query;
  bkn_raster_pkg::hiz_blocks_t            reject;
  logic                 [      LANES-1:0] deal_valid;
  bkn_raster_pkg::hiz_deal_t [LANES-1:0]  deal;
  logic                                   prep_valid;
  tile_job_t                              prep;
  logic                                   slot_free_valid;
  tile_slot_t                             slot_free;
  logic                 [      LANES-1:0] update_valid;
  bkn_hiz_pkg::update_t [      LANES-1:0] update;
  logic                 [      LANES-1:0] release_valid;
  bkn_hiz_pkg::block_t  [      LANES-1:0] release_block;
  logic                 [      LANES-1:0] raise_valid;
  bkn_hiz_pkg::block_t  [      LANES-1:0] raise_block;
  logic                 [      LANES-1:0] lower_valid;
  bkn_hiz_pkg::block_t  [      LANES-1:0] lower_block;
  logic                 [            2:0] perf_rejects;

  bkn_hiz u_hiz (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_hiz_query_valid  (query_valid),
      .i_hiz_query        (query),
      .o_hiz_reject       (reject),
      .i_hiz_deal_valid   (deal_valid),
      .i_hiz_deal         (deal),
      .i_prep_valid       (prep_valid),
      .i_prep_ready       (1'b1),
      .i_prep             (prep),
      .i_zs_free_valid    (slot_free_valid),
      .i_zs_free          (slot_free),
      .i_update_valid     (update_valid),
      .i_update           (update),
      .i_release_valid    (release_valid),
      .i_release_block    (release_block),
      .i_raise_valid      (raise_valid),
      .i_raise_block      (raise_block),
      .i_lower_valid      (lower_valid),
      .i_lower_block      (lower_block),
      .o_perf_rejects     (perf_rejects)
  );

  // Settings
  tb_random    rng;
  string       seed_name;
  int unsigned tiles;
  int unsigned clocks_per_tile;
  int unsigned query_percent;
  int          format_arg;
  int          samples_arg;
  int          size_arg;
  bit          hiz_off;
  bit          reset_mode;
  int unsigned cycle;
  int unsigned errors;

  // Pass geometry
  bit          d24;
  int unsigned samples;
  int unsigned width;
  int unsigned height;
  int unsigned slots;
  state_t      states[STATES_USED];

  // Model of the current tile: stored depth per sample, range per quad, quads in flight per block
  longint unsigned truth[32][32][4];
  longint unsigned quad_low[16][16];
  longint unsigned quad_high[16][16];
  int              inflight[4][4];
  int              raised[4][4];
  int              raised_counted[4][4];
  int              last_event[4][4];
  int              last_window[4][4];
  int              slot;
  bit              tile_loaded;

  // Scheduled events per lane and clock
  typedef struct {
    bit              valid;
    bit              foreign;
    int              qx;
    int              qy;
    bit [15:0]       written;
    longint unsigned depth[16];
  } write_event_t;

  typedef struct packed {
    bit valid;
    bit counted;
    int qx;
    int qy;
  } place_event_t;

  write_event_t updates [HORIZON][LANES];
  localparam int RELEASE = 0;
  localparam int RAISE = 1;
  localparam int LOWER = 2;

  place_event_t places  [3][HORIZON][LANES];
  int           last_scheduled;

  // Queries waiting for their answer
  typedef struct packed {
    bit        valid;
    bit [15:0] expected;
    bit [15:0] allowed;
    bit [15:0] covered;
    bit [15:0] area;
    bit [15:0] busy;
    int        issued;
    int        window_x;
    int        window_y;
    int        state_id;
  } pending_t;

  pending_t    pending   [LATENCY+1];
  int unsigned queries;
  int unsigned rejected;
  int unsigned required;
  int unsigned perf_total;
  int unsigned perf_expected;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Outputs are read and inputs driven just after each edge
  task automatic tick();
    @(posedge i_clk);
    #1;
    cycle++;
  endtask

  // Sample offsets of the specification, in 1/256 pixel
  function automatic int offset_x(int sample);
    case (samples)
      2: return (sample == 0) ? 64 : -64;
      4: return (sample == 0) ? -32 : (sample == 1) ? 96 : (sample == 2) ? -96 : 32;
      default: return 0;
    endcase
  endfunction

  function automatic int offset_y(int sample);
    case (samples)
      2: return (sample == 0) ? 64 : -64;
      4: return (sample == 0) ? -96 : (sample == 1) ? -32 : (sample == 2) ? 32 : 96;
      default: return 0;
    endcase
  endfunction

  // Block numbering of the update and count channels: slots split a bank's 64 blocks evenly
  function automatic bkn_hiz_pkg::block_t slot_block_number(int in_slot, int block_x, int block_y);
    int share;
    share = 64 / int'(slots);
    return bkn_hiz_pkg::block_t'((in_slot / 16) * 64 + (in_slot % 16) * share
                                 + block_y * int'(width / 8) + block_x);
  endfunction

  function automatic bkn_hiz_pkg::block_t block_number(int block_x, int block_y);
    return slot_block_number(slot, block_x, block_y);
  endfunction

  function automatic longint unsigned max_depth();
    return d24 ? 64'h00FF_FFFF : 64'hFFFF_FFFF;
  endfunction

  // Range of a block as the union of its quads
  function automatic void block_range(int block_x, int block_y, output longint unsigned low,
                                      output longint unsigned high);
    low  = max_depth();
    high = 0;
    for (int qy = 4 * block_y; qy < 4 * block_y + 4; qy++) begin
      for (int qx = 4 * block_x; qx < 4 * block_x + 4; qx++) begin
        if (quad_low[qx][qy] < low) low = quad_low[qx][qy];
        if (quad_high[qx][qy] > high) high = quad_high[qx][qy];
      end
    end
  endfunction

  function automatic bit stencil_quiet(state_t state, bit front);
    stencil_state_t stencil;
    stencil = front ? state.front : state.back;
    return !state.stencil_enable || stencil.write_mask == 0
        || (stencil.fail_op == 0 && stencil.depth_fail_op == 0 && stencil.pass_op == 0);
  endfunction

  function automatic bit writes(state_t state);
    return state.depth_enable && state.depth_write;
  endfunction

  function automatic bit rejectable(state_t state, bit front);
    return !hiz_off && state.depth_enable && !state.writes_depth && stencil_quiet(state, front)
        && (state.depth_func == 1 || state.depth_func == 3 || state.depth_func == 4
            || state.depth_func == 6);
  endfunction

  // Triangle depth over a block: the plane at the corners of the block's sample box
  function automatic longint unsigned corner_bound(bkn_raster_pkg::hiz_query_t q, int block_x,
                                                   int block_y, bit highest);
    int              margin;
    longint unsigned bound;
    margin = (samples == 4) ? 96 : (samples == 2) ? 64 : 0;
    bound  = highest ? 0 : max_depth();
    for (int corner = 0; corner < 4; corner++) begin
      int              dx;
      int              dy;
      longint unsigned value;
      dx = 2048 * block_x + ((corner % 2) ? 1920 + margin : 128 - margin);
      dy = 2048 * block_y + ((corner / 2) ? 1920 + margin : 128 - margin);
      value = bkn_dpi_depth_sum(q.depth_c, q.depth_a, q.depth_b, dx, dy, int'(d24));
      if (highest ? (value > bound) : (value < bound)) bound = value;
    end
    return bound;
  endfunction

  // Every sample of the block fails the depth test against the stored depth
  function automatic bit all_fail(bkn_raster_pkg::hiz_query_t q, state_t state, int block_x,
                                  int block_y);
    for (int py = 8 * block_y; py < 8 * block_y + 8; py++) begin
      for (int px = 8 * block_x; px < 8 * block_x + 8; px++) begin
        for (int s = 0; s < int'(samples); s++) begin
          longint unsigned value;
          value = bkn_dpi_depth_sum(q.depth_c, q.depth_a, q.depth_b, 256 * px + 128 + offset_x(s),
                                    256 * py + 128 + offset_y(s), int'(d24));
          if (passes(int'(state.depth_func), value, truth[px][py][s])) return 0;
        end
      end
    end
    return 1;
  endfunction

  // Find the first clock at or after a time with the lane's port free
  function automatic int free_update(int lane, int at);
    while (updates[at%HORIZON][lane].valid) at++;
    return at;
  endfunction

  function automatic int free_place(int kind, int lane, int at);
    while (places[kind][at%HORIZON][lane].valid) at++;
    return at;
  endfunction

  // Schedule the life of one quad dealt in the next clock
  task automatic schedule_quad(int qx, int qy, state_t state);
    int  lane;
    bit  late;
    int  at;
    bit  counted;
    lane = (qx % 2) + 2 * (qy % 2);
    counted = writes(state);
    late = state.writes_depth || state.may_discard || rng.chance(10);
    if (counted) inflight[qx/4][qy/4]++;
    at = int'(cycle) + 1 + rng.range(1, 3);
    if (late) begin
      at = free_place(RAISE, lane, at);
      places[RAISE][at%HORIZON][lane] = '{1, counted, qx, qy};
      at += rng.range(2, 20);
    end else begin
      at += rng.range(2, 20);
    end

    // Early test, or the pass through it of a late quad
    at = free_place(RELEASE, lane, at);
    if (!late) at = free_update(lane, at);
    while (places[RELEASE][at%HORIZON][lane].valid || (!late && updates[at%HORIZON][lane].valid)) at++;
    if (counted) places[RELEASE][at%HORIZON][lane] = '{1, 1, qx, qy};
    if (late) begin
      at += rng.range(4, 80);
      at = free_update(lane, at);
    end
    if (counted && rng.chance(85)) begin
      write_event_t write;
      write.valid = 1;
      write.foreign = 0;
      write.qx = qx;
      write.qy = qy;
      write.written = 0;
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < int'(samples); s++) begin
          if (rng.chance(80)) write.written[4*p+s] = 1;
        end
      end
      if (write.written == 0) write.written[0] = 1;
      for (int i = 0; i < 16; i++) begin
        write.depth[i] = d24 ? longint'(rng.below(32'h0100_0000)) : longint'(rng.below(32'h3F80_0001));
      end
      updates[at%HORIZON][lane] = write;
    end
    if (late) begin
      at = free_place(LOWER, lane, at + rng.range(1, 6));
      places[LOWER][at%HORIZON][lane] = '{1, counted, qx, qy};
    end
    if (at > last_scheduled) last_scheduled = at;
  endtask

  // Write quads in two or three parts with disjoint samples on consecutive clocks of their lane,
  // as quads of one position that retire back to back do, sometimes with a write to the same
  // block of another slot between them
  task automatic schedule_disjoint_writes();
    for (int n = 0; n < 12; n++) begin
      int        qx;
      int        qy;
      int        lane;
      int        parts;
      int        at;
      int        span;
      bit [15:0] part_mask[3];
      bit        between[3];
      qx = rng.range(0, int'(width) / 2 - 1);
      qy = rng.range(0, int'(height) / 2 - 1);
      lane = (qx % 2) + 2 * (qy % 2);
      parts = (samples == 1) ? 2 : rng.range(2, 3);
      part_mask = '{0, 0, 0};
      begin
        int order[$];
        for (int p = 0; p < 4; p++) begin
          for (int sample = 0; sample < int'(samples); sample++) order.push_back(4 * p + sample);
        end
        order.shuffle();
        foreach (order[i]) part_mask[i%parts][order[i]] = 1;
      end
      for (int k = 0; k < parts; k++) between[k] = rng.chance(30);

      // Find a run of free clocks on the lane
      span = 0;
      for (int k = 0; k < parts; k++) span += between[k] ? 2 : 1;
      at = int'(cycle) + 2;
      forever begin
        bit free = 1;
        for (int i = 0; i < span; i++) if (updates[(at+i)%HORIZON][lane].valid) free = 0;
        if (free) break;
        at++;
      end
      for (int k = 0; k < parts; k++) begin
        write_event_t write;
        write.valid = 1;
        write.foreign = 0;
        write.qx = qx;
        write.qy = qy;
        write.written = part_mask[k];
        for (int i = 0; i < 16; i++) begin
          write.depth[i] = d24 ? longint'(rng.below(32'h0100_0000)) : longint'(rng.below(32'h3F80_0001));
        end
        updates[at%HORIZON][lane] = write;
        at++;
        if (between[k]) begin
          write.foreign = 1;
          updates[at%HORIZON][lane] = write;
          at++;
        end
      end
      if (at > last_scheduled) last_scheduled = at;
    end
  endtask

  // Apply this clock's events to the model and drive them
  task automatic drive_events();
    int index;
    index = int'(cycle) % HORIZON;
    update_valid  <= '0;
    release_valid <= '0;
    raise_valid   <= '0;
    lower_valid   <= '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (updates[index][lane].valid) begin
        write_event_t         write;
        bkn_hiz_pkg::update_t data;
        bit                   full;
        longint unsigned      low;
        longint unsigned      high;
        write = updates[index][lane];
        full = !write.foreign;
        if (!write.foreign) begin
          low = max_depth();
          high = 0;
          for (int p = 0; p < 4; p++) begin
            for (int s = 0; s < int'(samples); s++) begin
              int px;
              int py;
              px = 2 * write.qx + p % 2;
              py = 2 * write.qy + p / 2;
              if (write.written[4*p+s]) begin
                truth[px][py][s] = write.depth[4*p+s];
                if (write.depth[4*p+s] < low) low = write.depth[4*p+s];
                if (write.depth[4*p+s] > high) high = write.depth[4*p+s];
              end else begin
                full = 0;
              end
            end
          end
          if (full) begin
            quad_low[write.qx][write.qy]  = low;
            quad_high[write.qx][write.qy] = high;
          end else begin
            if (low < quad_low[write.qx][write.qy]) quad_low[write.qx][write.qy] = low;
            if (high > quad_high[write.qx][write.qy]) quad_high[write.qx][write.qy] = high;
          end
          last_event[write.qx/4][write.qy/4] = int'(cycle);
        end
        data = '0;
        data.slot = tile_slot_t'(write.foreign ? slot ^ 16 : slot);
        data.block = slot_block_number(int'(data.slot), write.qx / 4, write.qy / 4);
        data.quad = {1'(write.qy / 2), 1'(write.qx / 2)};
        data.full = full;
        data.narrow = (width == 16);
        data.written = write.written;
        for (int i = 0; i < 16; i++) data.depth[i] = 32'(write.depth[i]);
        update_valid[lane] <= 1'b1;
        update[lane] <= data;
        updates[index][lane].valid = 0;
      end
      if (places[RELEASE][index][lane].valid) begin
        place_event_t event_place;
        event_place = places[RELEASE][index][lane];
        inflight[event_place.qx/4][event_place.qy/4]--;
        last_event[event_place.qx/4][event_place.qy/4] = int'(cycle);
        release_valid[lane] <= 1'b1;
        release_block[lane] <= block_number(event_place.qx / 4, event_place.qy / 4);
        places[RELEASE][index][lane].valid = 0;
      end
      if (places[RAISE][index][lane].valid) begin
        place_event_t event_place;
        event_place = places[RAISE][index][lane];
        raised[event_place.qx/4][event_place.qy/4]++;
        if (event_place.counted) raised_counted[event_place.qx/4][event_place.qy/4]++;
        last_event[event_place.qx/4][event_place.qy/4] = int'(cycle);
        raise_valid[lane] <= 1'b1;
        raise_block[lane] <= block_number(event_place.qx / 4, event_place.qy / 4);
        places[RAISE][index][lane].valid = 0;
      end
      if (places[LOWER][index][lane].valid) begin
        place_event_t event_place;
        event_place = places[LOWER][index][lane];
        raised[event_place.qx/4][event_place.qy/4]--;
        if (event_place.counted) raised_counted[event_place.qx/4][event_place.qy/4]--;
        last_event[event_place.qx/4][event_place.qy/4] = int'(cycle);
        lower_valid[lane] <= 1'b1;
        lower_block[lane] <= block_number(event_place.qx / 4, event_place.qy / 4);
        places[LOWER][index][lane].valid = 0;
      end
    end
  endtask

  // Check the answer of the query made LATENCY clocks ago, and deal its quads one clock later
  // as the rasterizer does
  bkn_raster_pkg::hiz_deal_t [LANES-1:0] deal_next;
  logic                      [LANES-1:0] deal_next_valid;

  task automatic answer();
    pending_t p;
    state_t   state;
    p = pending[LATENCY];
    deal_valid <= deal_next_valid;
    deal <= deal_next;
    deal_next_valid = '0;
    if (!p.valid) begin
      if (reject != '0) fail("reject without a query");
      if (perf_rejects != 0) fail("rejects counted without a query");
      return;
    end
    state = states[p.state_id];

    // Older windows answered since this one was made and that dealt quads of a depth-writing
    // state into a block keep it busy
    for (int block = 0; block < 16; block++) begin
      if (last_window[block%4][block/4] > p.issued) begin
        p.allowed[block] = 0;
        p.expected[block] = 0;
      end

      // A late quad that left the early test since may be counted before the answer
      if (last_event[block%4][block/4] > p.issued) p.expected[block] = 0;
    end
    if ((reject & ~p.allowed) != '0) begin
      fail($sformatf("rejected blocks %04h where only %04h may be rejected, %04h busy (window %0d,%0d state %0d)",
                     reject, p.allowed, p.busy, p.window_x, p.window_y, p.state_id));
    end
    if ((p.expected & ~reject) != '0) begin
      fail($sformatf("blocks %04h not rejected where the range requires it (window %0d,%0d state %0d)",
                     p.expected & ~reject, p.window_x, p.window_y, p.state_id));
    end
    rejected += $countones(reject);
    required += $countones(p.expected);
    perf_expected += $countones(reject & p.covered);
    perf_total += perf_rejects;
    if (perf_rejects != 3'($countones(reject & p.covered))) begin
      fail($sformatf("PERF_HIZ_REJECTS step %0d, expected %0d", perf_rejects,
                     $countones(reject & p.covered)));
    end

    // Deal quads of the covered blocks that were kept
    begin
      bkn_raster_pkg::hiz_deal_t [LANES-1:0] dealt;
      logic [LANES-1:0] any;
      dealt = '0;
      any = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        dealt[lane].copy = '0;
        dealt[lane].slot = tile_slot_t'(slot);
      end
      for (int block = 0; block < 16; block++) begin
        int block_x;
        int block_y;
        int rows;
        bit dealt_here;
        block_x = block % 4;
        block_y = block / 4;
        if (!p.covered[block] || reject[block]) continue;
        dealt_here = 0;
        rows = (samples == 4) ? 4 : (samples == 2) ? 8 : 16;

        // Deal some quads of the block inside the window, and at least one, because a block with
        // covered samples holds a covered quad
        for (int pick = 0; pick < 2 && !dealt_here; pick++) begin
          for (int qy = 4 * block_y; qy < 4 * block_y + 4; qy++) begin
            for (int qx = 4 * block_x; qx < 4 * block_x + 4; qx++) begin
              if (2 * qx < p.window_x || 2 * qx >= p.window_x + 16 || 2 * qy < p.window_y
                  || 2 * qy >= p.window_y + rows) begin
                continue;
              end
              if ((pick == 0) ? rng.chance(60) : !dealt_here) begin
                int lane;
                lane = (qx % 2) + 2 * (qy % 2);
                dealt[lane].quads[block] = dealt[lane].quads[block] + 1;
                any[lane] = 1;
                dealt_here = 1;
                schedule_quad(qx, qy, state);
              end
            end
          end
        end
        if (writes(state) && dealt_here) last_window[block_x][block_y] = int'(cycle) + 1;
      end
      deal_next_valid = any;
      deal_next = dealt;
    end
  endtask

  // FP32 of an integer below 2^24 times 2^scale, exact
  function automatic logic [31:0] fixed_to_f32(int unsigned value, int scale);
    int top;
    if (value == 0) return '0;
    top = 23;
    while (!value[top]) top--;
    return {1'b0, 8'(127 + top + scale), 23'((value << (23 - top)) & 32'h007F_FFFF)};
  endfunction

  // Small plane gradient of either sign, in depth units per 1/256 pixel
  function automatic logic [31:0] gradient();
    int exponent;
    if (rng.chance(20)) return '0;
    exponent = (d24 ? 7 : -17) - rng.range(0, 5);
    return {1'(rng.below(2)), 8'(127 + exponent), 23'(rng.next())};
  endfunction

  // Make a query over one window and predict its answer from the model
  task automatic make_query();
    bkn_raster_pkg::hiz_query_t q;
    pending_t                   p;
    state_t                     state;
    int                         rows;
    q = '0;
    p = '0;
    rows = (samples == 4) ? 4 : (samples == 2) ? 8 : 16;
    // Windows start on a block column, and at 1x on a block row, as the rasterizer walks them
    p.window_x = 8 * rng.range(0, int'(width) / 8 - 1);
    p.window_y = (samples == 1) ? 8 * rng.range(0, int'(height) / 8 - 1)
        : 2 * rng.range(0, int'(height) / 2 - 1);
    p.state_id = rng.range(0, STATES_USED - 1);
    state = states[p.state_id];
    q.job.slot = tile_slot_t'(slot);
    q.job.zs_slot = tile_slot_t'(slot);
    q.job.loaded = tile_loaded;
    q.first = 1'b1;
    q.window_x = 5'(p.window_x);
    q.window_y = 5'(p.window_y);
    q.samples = rnd_pass[0].desc.samples;
    q.state_id = state_id_t'(p.state_id);
    q.front = rng.chance(50);
    q.depth_c = fixed_to_f32(rng.below(32'h0100_0000), d24 ? 0 : -24);
    if (rng.chance(50)) begin
      q.depth_a = gradient();
      q.depth_b = gradient();
    end

    // Blocks of the window inside the tile, some of them with covered samples
    for (int block_y = p.window_y / 8; block_y <= (p.window_y + rows - 1) / 8; block_y++) begin
      for (int block_x = p.window_x / 8; block_x <= (p.window_x + 15) / 8; block_x++) begin
        int  bit_index;
        bit  quiet;
        bit  fails;
        longint unsigned low;
        longint unsigned high;
        longint unsigned bound;
        if (block_x * 8 >= int'(width) || block_y * 8 >= int'(height)) continue;
        bit_index = 4 * block_y + block_x;
        p.area[bit_index] = 1;
        if (rng.chance(80)) p.covered[bit_index] = 1;
        if (!rejectable(state, q.front)) continue;

        // Quads that can still write, and older windows over the block still waiting for answers
        if (inflight[block_x][block_y] != 0 || raised_counted[block_x][block_y] != 0) begin
          p.busy[bit_index] = 1;
          continue;
        end
        quiet = (raised[block_x][block_y] == 0)
            && (int'(cycle) - last_event[block_x][block_y] > int'(QUIET_CLOCKS))
            && (int'(cycle) - last_window[block_x][block_y] > int'(QUIET_CLOCKS));
        block_range(block_x, block_y, low, high);
        case (state.depth_func)
          1: begin
            bound = corner_bound(q, block_x, block_y, 0);
            fails = bound >= high;
          end
          3: begin
            bound = corner_bound(q, block_x, block_y, 0);
            fails = bound > high;
          end
          4: begin
            bound = corner_bound(q, block_x, block_y, 1);
            fails = bound <= low;
          end
          default: begin
            bound = corner_bound(q, block_x, block_y, 1);
            fails = bound < low;
          end
        endcase
        p.allowed[bit_index] = all_fail(q, state, block_x, block_y);
        if (fails && !p.allowed[bit_index]) begin
          fail($sformatf("model range [%0h, %0h] of block %0d,%0d misses a stored depth", low, high,
                         block_x, block_y));
        end
        if (quiet && fails) p.expected[bit_index] = 1;
      end
    end
    q.covered = p.covered;
    p.issued = int'(cycle);
    p.valid = 1;
    pending[0] = p;
    queries++;
    query_valid <= 1'b1;
    query <= q;
  endtask

  // States: every function, writes, shader depth, discard and stencil cases
  task automatic write_states();
    for (int index = 0; index < STATES_USED; index++) begin
      state_t state;
      state = '0;
      state.depth_enable = 1;
      state.front.write_mask = 8'hFF;
      state.back.write_mask = 8'hFF;
      case (index)
        0: begin state.depth_func = FUNC_LESS; state.depth_write = 1; end
        1: begin state.depth_func = FUNC_LEQUAL; end
        2: begin state.depth_func = FUNC_GREATER; state.depth_write = 1; end
        3: begin state.depth_func = FUNC_GEQUAL; end
        4: begin state.depth_func = FUNC_ALWAYS; state.depth_write = 1; end
        5: begin state.depth_func = FUNC_LESS; state.depth_write = 1; state.writes_depth = 1; end
        6: begin
          state.depth_func = FUNC_LESS;
          state.may_discard = 1;
          state.stencil_enable = 1;
        end
        7: begin
          state.depth_func = FUNC_GREATER;
          state.depth_write = 1;
          state.stencil_enable = 1;
          state.front.depth_fail_op = STENCIL_INCR_SAT;
          state.back.depth_fail_op = STENCIL_INCR_SAT;
        end
        8: begin state.depth_func = FUNC_LESS; state.depth_enable = 0; end
        9: begin state.depth_func = FUNC_EQUAL; state.depth_write = 1; end
        default: begin
          state.depth_func = FUNC_LEQUAL;
          state.depth_write = 1;
          state.stencil_enable = 1;
          state.front.pass_op = STENCIL_REPLACE;
          state.front.write_mask = 8'h00;
          state.back.fail_op = STENCIL_ZERO;
        end
      endcase
      states[index] = state;
      state_write_valid <= 1'b1;
      state_write <= '{bin_copy: 1'b0, copy: '0, index: state_id_t'(index), state: state};
      tick();
    end
    state_write_valid <= 1'b0;
  endtask

  // Prepare a slot by clear or load and reset the model of its tile
  task automatic prepare_tile();
    int        clear_index;
    bit        loaded;
    logic [31:0] clear_bits[4];
    longint unsigned clear_d24[4];
    clear_bits = '{32'h0000_0000, 32'h3E80_0000, 32'h3F00_0000, 32'h3F80_0000};
    clear_d24 = '{0, 4194304, 8388608, 16777215};
    slot = rng.range(0, int'(slots) - 1) + 16 * rng.range(0, 1);
    loaded = rng.chance(30);
    clear_index = rng.range(0, 3);
    rnd_pass[0].desc.depth_clear = clear_bits[clear_index];
    rnd_pass[1] = rnd_pass[0];
    tick();
    tick();
    for (int px = 0; px < 32; px++) begin
      for (int py = 0; py < 32; py++) begin
        for (int s = 0; s < 4; s++) begin
          if (loaded) truth[px][py][s] = d24 ? longint'(rng.below(32'h0100_0000)) : longint'(rng.next() & 64'hFFFF_FFFF);
          else truth[px][py][s] = d24 ? clear_d24[clear_index] : longint'(clear_bits[clear_index]);
        end
      end
    end
    for (int qx = 0; qx < 16; qx++) begin
      for (int qy = 0; qy < 16; qy++) begin
        quad_low[qx][qy]  = loaded ? 0 : truth[0][0][0];
        quad_high[qx][qy] = loaded ? max_depth() : truth[0][0][0];
      end
    end
    for (int bx = 0; bx < 4; bx++) begin
      for (int by = 0; by < 4; by++) begin
        last_event[bx][by] = -1000;
        last_window[bx][by] = -1000;
      end
    end
    prep_valid <= 1'b1;
    prep <= '0;
    prep.slot <= tile_slot_t'(slot);
    prep.zs_slot <= tile_slot_t'(slot);
    prep.loaded <= loaded;
    tile_loaded = loaded;
  endtask

  // One clock of traffic
  task automatic run_clock(int percent);
    for (int stage = LATENCY; stage > 0; stage--) pending[stage] = pending[stage-1];
    pending[0] = '0;
    query_valid <= 1'b0;
    answer();
    drive_events();
    if (rng.chance(percent)) make_query();
    tick();
    prep_valid <= 1'b0;
    slot_free_valid <= 1'b0;
  endtask

  // Free a slot, as the store does when it has read the tile out
  task automatic free_slot(int freed);
    slot_free_valid <= 1'b1;
    slot_free <= tile_slot_t'(freed);
    run_clock(0);
  endtask

  // Wait until every scheduled event and answer is done
  task automatic drain();
    while (int'(cycle) <= last_scheduled + int'(LATENCY) + 2) run_clock(0);
  endtask

  // Reset in mid-traffic: the unit forgets every slot, so the model starts again
  task automatic reset_now();
    $display("cycle %0d: reset with traffic in flight", cycle);
    i_rst_n <= 1'b0;
    query_valid <= 1'b0;
    deal_valid <= '0;
    update_valid <= '0;
    release_valid <= '0;
    raise_valid <= '0;
    lower_valid <= '0;
    slot_free_valid <= 1'b0;
    for (int i = 0; i < HORIZON; i++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        updates[i][lane].valid = 0;
        places[RELEASE][i][lane].valid = 0;
        places[RAISE][i][lane].valid = 0;
        places[LOWER][i][lane].valid = 0;
      end
    end
    for (int i = 0; i <= LATENCY; i++) pending[i] = '0;
    deal_next_valid = '0;
    inflight = '{default: 0};
    raised = '{default: 0};
    raised_counted = '{default: 0};
    last_scheduled = 0;
    tick();
    tick();
    i_rst_n <= 1'b1;
    write_states();
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "hiz_default";
    if (!$value$plusargs("tiles=%d", tiles)) tiles = 20;
    if (!$value$plusargs("clocks=%d", clocks_per_tile)) clocks_per_tile = 400;
    if (!$value$plusargs("query_percent=%d", query_percent)) query_percent = 60;
    if (!$value$plusargs("format=%d", format_arg)) format_arg = 1;
    if (!$value$plusargs("samples=%d", samples_arg)) samples_arg = 0;
    if (!$value$plusargs("size=%d", size_arg)) size_arg = 2;
    hiz_off = $test$plusargs("hiz_off");
    reset_mode = $test$plusargs("reset");
    rng = new(seed_name);

    // Pass of copy 0
    d24 = (format_arg == 1);
    samples = int'(sample_count(samples_e'(samples_arg)));
    width = int'(tile_width(tile_size_e'(size_arg)));
    height = int'(tile_height(tile_size_e'(size_arg)));
    slots = 32'(slots_per_bank(int'(width * height), int'(samples), 4, d24 ? 4 : 8));
    rnd_pass = '0;
    rnd_pass[0].desc.tile_size = tile_size_e'(size_arg);
    rnd_pass[0].desc.samples = samples_e'(samples_arg);
    rnd_pass[0].desc.depth_format = depth_format_e'(format_arg);
    rnd_pass[0].desc.target[0].format = FORMAT_RGBA8;
    rnd_pass[0].desc.hiz_off = hiz_off;
    rnd_pass[0].derived.slots_per_bank = 5'(slots);
    rnd_pass[0].derived.zs_slots_per_bank = 5'(slots);
    rnd_pass[1] = rnd_pass[0];
    $display("tb_hiz: seed %s, %s, %0dx, %0dx%0d tiles, %0d slots per bank, hiz_off %0d", seed_name,
             d24 ? "D24S8" : "D32F_S8X24", samples, width, height, slots, hiz_off);

    query_valid = 1'b0;
    deal_valid = '0;
    prep_valid = 1'b0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    update_valid = '0;
    release_valid = '0;
    raise_valid = '0;
    lower_valid = '0;
    state_write_valid = 1'b0;
    inflight = '{default: 0};
    raised = '{default: 0};
    raised_counted = '{default: 0};
    for (int i = 0; i <= LATENCY; i++) pending[i] = '0;
    deal_next_valid = '0;
    deal_next = '0;
    repeat (4) tick();
    i_rst_n <= 1'b1;
    tick();
    write_states();

    for (int tile = 0; tile < int'(tiles); tile++) begin
      prepare_tile();

      // Queries right after the prep, before a clear or load would finish, reject as any other
      for (int i = 0; i < 8; i++) run_clock(int'(query_percent));

      // Busy traffic, then windows one at a time on settled ranges, twice
      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < int'(clocks_per_tile) / 2; i++) begin
          run_clock(int'(query_percent));
          if (reset_mode && tile % 4 == 3 && i == int'(clocks_per_tile) / 4) break;
        end
        if (reset_mode && tile % 4 == 3) break;
        drain();
        schedule_disjoint_writes();
        drain();
        free_slot(slot ^ 16);
        for (int probe = 0; probe < 40; probe++) begin
          run_clock(100);
          drain();
          repeat (QUIET_CLOCKS) run_clock(0);
        end
      end
      if (reset_mode && tile % 4 == 3) begin
        reset_now();
        continue;
      end

      // Drain the tile before its slot is freed
      drain();
      for (int bx = 0; bx < 4; bx++) begin
        for (int by = 0; by < 4; by++) begin
          if (inflight[bx][by] != 0 || raised[bx][by] != 0) fail("quads left in flight at tile end");
        end
      end
      free_slot(slot);
      if (tile % 5 == 4) begin
        $display("cycle %0d: %0d tiles, %0d queries, %0d blocks rejected, %0d required", cycle,
                 tile + 1, queries, rejected, required);
      end
    end

    $display("tb_hiz: %0d queries, %0d blocks rejected (%0d where the range required it), PERF_HIZ_REJECTS %0d of %0d expected",
             queries, rejected, required, perf_total, perf_expected);
    if (!hiz_off && required == 0) fail("no block was required to be rejected, so the test checked little");
    if (hiz_off && rejected != 0) fail("blocks rejected with hiz_off set");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
