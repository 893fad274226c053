// Triangle setup and rasterizer testbench

module tb_raster;

  import bkn_pkg::*;
  import raster_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 6_000_000;

  // A lane gets an item at least every MARKER_SPAN primitive sequence numbers, and no item names a
  // token that is LEAD_LIMIT or more ahead of the token channel
  localparam int MARKER_SPAN = 64;
  localparam int LEAD_LIMIT = 16;

  function automatic longint unsigned hash_name(string name);
    longint unsigned h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int n = 0; n < name.len(); n++) begin
      h ^= longint'(name[n]);
      h *= 64'h0000_0100_0000_01B3;
    end
    return (h == 0) ? 1 : h;
  endfunction

  // Clock, reset and the devices under test
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                           pair_valid;
  logic                           pair_ready;
  pair_t                          pair;
  logic                           setup_valid;
  logic                           setup_ready;
  setup_t                         setup;
  logic         [      LANES-1:0] quad_valid;
  logic         [      LANES-1:0] quad_ready;
  raster_quad_t [      LANES-1:0] quad;
  logic                           token_valid;
  logic                           token_ready;
  prim_token_t                    token;
  logic         [PASS_COPIES-1:0] rnd_valid;
  pass_t        [PASS_COPIES-1:0] rnd_pass;
  logic                           state_write_valid;
  state_write_t                   state_write;
  logic                           hiz_query_valid;
  bkn_raster_pkg::hiz_query_t     hiz_query;
  bkn_raster_pkg::hiz_blocks_t    hiz_reject;
  logic         [      LANES-1:0] hiz_deal_valid;
  bkn_raster_pkg::hiz_deal_t [LANES-1:0] hiz_deal;

  // Hierarchical-Z answers: blocks rejected for a pair, a fixed function of its job and depth
  // plane, so that the model can clear the same samples
  int unsigned hiz_percent = 0;

  function automatic bkn_raster_pkg::hiz_blocks_t hiz_answer(tile_job_t job, logic [31:0] depth_c);
    bkn_raster_pkg::hiz_blocks_t blocks;
    longint unsigned mix;
    blocks = '0;
    if (hiz_percent == 0) return blocks;
    for (int block = 0; block < bkn_raster_pkg::HIZ_BLOCKS; block++) begin
      mix = (longint'({job, depth_c}) + longint'(block) * 64'h9e37_79b9_7f4a_7c15) * 64'hbf58_476d_1ce4_e5b9;
      mix = mix ^ (mix >> 29);
      blocks[block] = (mix % 100) < hiz_percent;
    end
    return blocks;
  endfunction

  bkn_tri_setup u_setup (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_pair_valid       (pair_valid),
      .o_pair_ready       (pair_ready),
      .i_pair             (pair),
      .o_setup_valid      (setup_valid),
      .i_setup_ready      (setup_ready),
      .o_setup            (setup),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write)
  );

  bkn_raster u_raster (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_setup_valid      (setup_valid),
      .o_setup_ready      (setup_ready),
      .i_setup            (setup),
      .o_raster_quad_valid(quad_valid),
      .i_raster_quad_ready(quad_ready),
      .o_raster_quad      (quad),
      .o_prim_token_valid (token_valid),
      .i_prim_token_ready (token_ready),
      .o_prim_token       (token),
      .o_hiz_query_valid  (hiz_query_valid),
      .o_hiz_query        (hiz_query),
      .i_hiz_reject       (hiz_reject),
      .o_hiz_deal_valid   (hiz_deal_valid),
      .o_hiz_deal         (hiz_deal),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass)
  );

  // Pass configuration of each rendering copy
  typedef struct {
    int samples;
    int tile_size;
    int depth_format;
    int width;
    int height;
    int scissor_x0;
    int scissor_y0;
    int scissor_x1;
    int scissor_y1;
    int state_count;
  } config_t;

  // Expected results
  class token_expect;
    int                 pair_id;
    int                 sequence_index;
    logic         [7:0] sequence_number;
    prim_planes_t       planes;
    int                 taken_cycle;
  endclass

  class pair_expect;
    int                 pair_id;
    int                 copy;
    int                 samples;
    int                 depth_format;
    longint             tile_x0;
    longint             tile_y0;
    logic        [31:0] plane_c;
    logic        [31:0] plane_a;
    logic        [31:0] plane_b;
    tile_job_t          job;
    state_id_t          state_id;
    logic               front;
    logic               late;
    token_expect        token;
  endclass

  class lane_event;
    bit         tile_token;
    int         stamp;
    pair_kind_e kind;
    tile_job_t  job;
    pair_expect pair;
    quad_mask_t quads[int];
  endclass

  typedef struct {
    pair_kind_e   kind;
    tile_job_t    job;
    bit           triangle;
    edge_t [2:0]  edges;
    bit           box_empty;
    int           box_x0;
    int           box_y0;
    int           box_x1;
    int           box_y1;
    logic         late;
    prim_planes_t planes;
  } setup_expect_t;

  // A scene is a list of triangles binned into the tiles of a region
  typedef struct {
    longint      x[3];
    longint      y[3];
    logic [31:0] z[3];
    int          state_id;
    logic        front;
  } triangle_t;

  // Scoreboard, model front end and stimulus generators
  class bench;
    longint unsigned rng_state;
    longint unsigned traffic_state;
    config_t         config_of       [PASS_COPIES];
    bit              late_of         [PASS_COPIES] [STATES];
    pair_t           send_q          [          $];
    setup_expect_t   setup_q         [          $];
    token_expect     token_q         [          $];
    lane_event       lane_q          [      LANES] [     $];
    triangle_t       scene           [          $];
    int              hits[longint];
    bit              track_hits;
    int              cycle;
    int              errors;
    int              pair_count;
    int              quad_pair_count;
    int              sequence_next;
    int              quads_seen;
    int              samples_seen;
    int              pixels_seen;
    int              depth_checked;
    int              tokens_seen;
    int              setups_seen;
    int              lane_stamp      [      LANES];
    int              markers_seen    [      LANES];
    int              widest_gap;
    int              tokens_taken;
    int              widest_lead;

    function longint unsigned next_random();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return rng_state;
    endfunction

    function int pick(int low, int high);
      return low + int'(next_random() % longint'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return pick(0, 99) < percent;
    endfunction

    // Backpressure draws from its own stream, so scenes do not depend on timing
    function bit traffic_chance(int percent);
      traffic_state ^= traffic_state << 13;
      traffic_state ^= traffic_state >> 7;
      traffic_state ^= traffic_state << 17;
      return int'(traffic_state % 100) < percent;
    endfunction

    function int tile_width_of(int copy);
      return (config_of[copy].tile_size == 0) ? 16 : 32;
    endfunction

    function int tile_height_of(int copy);
      return (config_of[copy].tile_size == 2) ? 32 : 16;
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
      if (errors >= 10) begin
        $display("TEST FAILED: %0d errors", errors);
        $fatal(1, "too many errors");
      end
    endfunction

    // Build the pair of a triangle for one tile, with its expectations
    function void add_pair(int copy, int tile_x, int tile_y, longint x_in[3], longint y_in[3],
                           logic [31:0] z_in[3], int state_id, logic front);
      pair_t                p;
      setup_expect_t        se;
      pair_expect           pe;
      longint               x               [3];
      longint               y               [3];
      logic          [31:0] z               [3];
      longint               tile_w;
      longint               tile_h;
      longint               tx0;
      longint               ty0;
      longint               area;
      int                   state_effective;
      int                   samples;
      longint px_low, px_high, py_low, py_high;
      longint clip_x0, clip_x1, clip_y0, clip_y1;
      longint min_x, max_x, min_y, max_y;
      quad_mask_t lane_quads[LANES][int];
      bit         any;

      x = x_in;
      y = y_in;
      z = z_in;
      area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
      if (area == 0) return;
      if (area < 0) begin
        longint t;
        logic [31:0] tz;
        t = x[1];
        x[1] = x[2];
        x[2] = t;
        t = y[1];
        y[1] = y[2];
        y[2] = t;
        tz = z[1];
        z[1] = z[2];
        z[2] = tz;
      end
      tile_w = tile_width_of(copy);
      tile_h = tile_height_of(copy);
      tx0 = longint'(tile_x) * tile_w;
      ty0 = longint'(tile_y) * tile_h;
      samples = config_of[copy].samples;

      p = '0;
      p.kind = PAIR_TRIANGLE;
      p.job.copy = copy_t'(copy);
      p.job.slot = tile_slot_t'(pair_count);
      p.job.tile_x = 7'(tile_x);
      p.job.tile_y = 7'(tile_y);
      p.job.tile = tile_index_t'(tile_y * 128 + tile_x);
      p.prim_id = 32'(pair_count * 7 + 3);
      p.record.v0.x = 24'(x[0]);
      p.record.v0.y = 24'(y[0]);
      p.record.v0.z = z[0];
      p.record.v1.x = 24'(x[1]);
      p.record.v1.y = 24'(y[1]);
      p.record.v1.z = z[1];
      p.record.v2.x = 24'(x[2]);
      p.record.v2.y = 24'(y[2]);
      p.record.v2.z = z[2];
      p.record.state_id = state_id_t'(state_id);
      p.record.front = front;
      send_q.push_back(p);

      // Setup channel expectation
      state_effective = (state_id < config_of[copy].state_count) ? state_id : 0;
      se.kind = PAIR_TRIANGLE;
      se.job = p.job;
      se.triangle = 1;
      for (int k = 0; k < 3; k++) begin
        int n;
        n = (k + 1) % 3;
        se.edges[k].origin =
            52'(raster_model::edge_value(x[k], y[k], x[n], y[n], tx0 * 256 + 128, ty0 * 256 + 128));
        se.edges[k].step_x = 25'(-(y[n] - y[k]));
        se.edges[k].step_y = 25'(x[n] - x[k]);
        se.edges[k].top_left = raster_model::top_left(x[k], y[k], x[n], y[n]);
      end
      min_x = x[0];
      max_x = x[0];
      min_y = y[0];
      max_y = y[0];
      for (int k = 1; k < 3; k++) begin
        if (x[k] < min_x) min_x = x[k];
        if (x[k] > max_x) max_x = x[k];
        if (y[k] < min_y) min_y = y[k];
        if (y[k] > max_y) max_y = y[k];
      end
      clip_x0 = config_of[copy].scissor_x0;
      clip_y0 = config_of[copy].scissor_y0;
      clip_x1 = ((config_of[copy].scissor_x1 < config_of[copy].width)
          ? config_of[copy].scissor_x1 : config_of[copy].width) - 1;
      clip_y1 = ((config_of[copy].scissor_y1 < config_of[copy].height)
          ? config_of[copy].scissor_y1 : config_of[copy].height) - 1;
      px_low = min_x >>> 8;
      px_high = max_x >>> 8;
      py_low = min_y >>> 8;
      py_high = max_y >>> 8;
      if (tx0 > px_low) px_low = tx0;
      if (clip_x0 > px_low) px_low = clip_x0;
      if (tx0 + tile_w - 1 < px_high) px_high = tx0 + tile_w - 1;
      if (clip_x1 < px_high) px_high = clip_x1;
      if (ty0 > py_low) py_low = ty0;
      if (clip_y0 > py_low) py_low = clip_y0;
      if (ty0 + tile_h - 1 < py_high) py_high = ty0 + tile_h - 1;
      if (clip_y1 < py_high) py_high = clip_y1;
      se.box_empty = (px_low > px_high) || (py_low > py_high);
      se.box_x0 = int'(px_low - tx0);
      se.box_x1 = int'(px_high - tx0);
      se.box_y0 = int'(py_low - ty0);
      se.box_y1 = int'(py_high - ty0);
      se.late = late_of[copy][state_effective];

      pe = new();
      pe.pair_id = pair_count;
      pe.copy = copy;
      pe.samples = samples;
      pe.depth_format = config_of[copy].depth_format;
      pe.tile_x0 = tx0 * 256;
      pe.tile_y0 = ty0 * 256;
      raster_model::depth_plane(x, y, z, config_of[copy].depth_format == 1, tx0 * 256, ty0 * 256,
                                pe.plane_c, pe.plane_a, pe.plane_b);
      pe.job = p.job;
      pe.state_id = p.record.state_id;
      pe.front = front;
      pe.late = se.late;

      se.planes = '0;
      se.planes.prim_id = p.prim_id;
      se.planes.state_id = p.record.state_id;
      se.planes.front = front;
      se.planes.copy = p.job.copy;
      se.planes.x0 = p.record.v0.x;
      se.planes.y0 = p.record.v0.y;
      se.planes.x1 = p.record.v1.x;
      se.planes.y1 = p.record.v1.y;
      se.planes.x2 = p.record.v2.x;
      se.planes.y2 = p.record.v2.y;
      se.planes.depth_c = pe.plane_c;
      se.planes.depth_a = pe.plane_a;
      se.planes.depth_b = pe.plane_b;
      se.planes.tile_x = p.job.tile_x;
      se.planes.tile_y = p.job.tile_y;
      setup_q.push_back(se);

      // Coverage of every sample of the tile inside the clip rectangle
      any = 0;
      for (longint py = ty0; py < ty0 + tile_h; py++) begin
        if (py < clip_y0 || py > clip_y1 || py < (min_y >>> 8) - 1 || py > (max_y >>> 8) + 1)
          continue;
        for (longint px = tx0; px < tx0 + tile_w; px++) begin
          if (px < clip_x0 || px > clip_x1 || px < (min_x >>> 8) - 1 || px > (max_x >>> 8) + 1)
            continue;
          if (hiz_answer(p.job, pe.plane_c)[int'((py - ty0) >> 3) * 4 + int'((px - tx0) >> 3)])
            continue;
          for (int s = 0; s < raster_model::samples_per_pixel(samples); s++) begin
            longint sx, sy;
            sx = px * 256 + 128 + raster_model::offset_x(samples, s);
            sy = py * 256 + 128 + raster_model::offset_y(samples, s);
            if (raster_model::sample_covered(x, y, sx, sy)) begin
              int qx, qy, lane, key, bit_index;
              qx = int'(px >> 1);
              qy = int'(py >> 1);
              lane = (qx & 1) + 2 * (qy & 1);
              key = qx * 1024 + qy;
              bit_index = 4 * (int'(px & 1) + 2 * int'(py & 1)) + s;
              if (!lane_quads[lane].exists(key)) lane_quads[lane][key] = '0;
              lane_quads[lane][key][bit_index] = 1'b1;
              any = 1;
            end
          end
        end
      end

      if (any) begin
        token_expect te;
        te = new();
        te.pair_id = pair_count;
        te.sequence_index = sequence_next;
        te.sequence_number = 8'(sequence_next);
        te.planes = se.planes;
        te.taken_cycle = -1;
        token_q.push_back(te);
        pe.token = te;
        sequence_next++;
        quad_pair_count++;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_quads[lane].num() > 0) begin
            lane_event ev;
            ev = new();
            ev.tile_token = 0;
            ev.stamp = te.sequence_index;
            ev.kind = PAIR_TRIANGLE;
            ev.job = p.job;
            ev.pair = pe;
            ev.quads = lane_quads[lane];
            lane_q[lane].push_back(ev);
          end
        end
      end
      pair_count++;
    endfunction

    function void add_tile_token(int copy, int tile_x, int tile_y, pair_kind_e kind);
      pair_t p;
      setup_expect_t se;
      p = '0;
      p.kind = kind;
      p.job.copy = copy_t'(copy);
      p.job.slot = tile_slot_t'(tile_x + tile_y);
      p.job.tile_x = 7'(tile_x);
      p.job.tile_y = 7'(tile_y);
      p.job.tile = tile_index_t'(tile_y * 128 + tile_x);
      // Junk in the record of a token must not matter
      p.record = {8{32'hFFFF_FFFF}};
      send_q.push_back(p);
      se.kind = kind;
      se.edges = '0;
      se.box_empty = 0;
      se.box_x0 = 0;
      se.box_y0 = 0;
      se.box_x1 = 0;
      se.box_y1 = 0;
      se.late = 0;
      se.planes = '0;
      se.job = p.job;
      se.triangle = 0;
      setup_q.push_back(se);
      for (int lane = 0; lane < LANES; lane++) begin
        lane_event ev;
        ev = new();
        ev.tile_token = 1;
        ev.stamp = (sequence_next > 0) ? sequence_next - 1 : 0;
        ev.kind = kind;
        ev.job = p.job;
        lane_q[lane].push_back(ev);
      end
    endfunction

    // Triangles of one tile: the specification's conservative tile test
    function bit tile_hit(int copy, int tile_x, int tile_y, longint x[3], longint y[3]);
      longint x0, x1, y0, y1;
      longint area;
      longint vx[3];
      longint vy[3];
      vx   = x;
      vy   = y;
      area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
      if (area < 0) begin
        vx[1] = x[2];
        vx[2] = x[1];
        vy[1] = y[2];
        vy[2] = y[1];
      end
      x0 = longint'(tile_x) * tile_width_of(copy) * 256;
      x1 = x0 + tile_width_of(copy) * 256;
      y0 = longint'(tile_y) * tile_height_of(copy) * 256;
      y1 = y0 + tile_height_of(copy) * 256;
      // Tiles outside the pixel box are never listed
      if ((x[0] >>> 8) * 256 >= x1 && (x[1] >>> 8) * 256 >= x1 && (x[2] >>> 8) * 256 >= x1)
        return 0;
      if ((y[0] >>> 8) * 256 >= y1 && (y[1] >>> 8) * 256 >= y1 && (y[2] >>> 8) * 256 >= y1)
        return 0;
      if ((x[0] >>> 8) * 256 < x0 - 255 && (x[1] >>> 8) * 256 < x0 - 255 && (x[2] >>> 8) * 256 < x0 - 255)
        return 0;
      if ((y[0] >>> 8) * 256 < y0 - 255 && (y[1] >>> 8) * 256 < y0 - 255 && (y[2] >>> 8) * 256 < y0 - 255)
        return 0;
      for (int k = 0; k < 3; k++) begin
        int n;
        longint best;
        n = (k + 1) % 3;
        best = raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x0, y0);
        if (raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x1, y0) > best)
          best = raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x1, y0);
        if (raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x0, y1) > best)
          best = raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x0, y1);
        if (raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x1, y1) > best)
          best = raster_model::edge_value(vx[k], vy[k], vx[n], vy[n], x1, y1);
        if (best < 0) return 0;
      end
      return 1;
    endfunction

    function void bin_scene(int copy, int tile_x0, int tile_y0, int tile_x1, int tile_y1);
      for (int ty = tile_y0; ty <= tile_y1; ty++) begin
        for (int tx = tile_x0; tx <= tile_x1; tx++) begin
          add_tile_token(copy, tx, ty, PAIR_TILE_START);
          foreach (scene[t]) begin
            longint area;
            area = (scene[t].x[1] - scene[t].x[0]) * (scene[t].y[2] - scene[t].y[0])
                - (scene[t].x[2] - scene[t].x[0]) * (scene[t].y[1] - scene[t].y[0]);
            if (area == 0) continue;
            if (tile_hit(copy, tx, ty, scene[t].x, scene[t].y)) begin
              add_pair(copy, tx, ty, scene[t].x, scene[t].y, scene[t].z, scene[t].state_id,
                       scene[t].front);
            end
          end
          add_tile_token(copy, tx, ty, PAIR_TILE_END);
        end
      end
      scene.delete();
    endfunction

    // Random depth values, with the corner cases of the plane arithmetic
    function logic [31:0] random_depth();
      case (pick(
          0, 9
      ))
        0: return 32'h0;
        1: return ONE;
        2: return 32'(pick(1, 255));
        3: return {9'd0, 23'(next_random())};
        4: return 32'h3F7F_FFFF;
        default: return {2'b00, 30'(next_random() % 64'h3F80_0000)};
      endcase
    endfunction

    function void add_triangle(longint x[3], longint y[3], logic [31:0] z[3]);
      triangle_t t;
      t.x = x;
      t.y = y;
      t.z = z;
      t.state_id = pick(0, 63);
      t.front = 1'(pick(0, 1));
      scene.push_back(t);
    endfunction

    function longint clamp_coordinate(longint v);
      if (v < -(64'sd1 <<< 23)) return -(64'sd1 <<< 23);
      if (v > (64'sd1 <<< 23) - 1) return (64'sd1 <<< 23) - 1;
      return v;
    endfunction

    // Random triangle near a point, of one of several kinds
    function void random_triangle(longint cx, longint cy);
      longint x[3];
      longint y[3];
      logic [31:0] z[3];
      int kind;
      int reach;
      kind = pick(0, 9);
      for (int k = 0; k < 3; k++) z[k] = random_depth();
      if (chance(10)) z[1] = z[0];
      case (kind)
        0, 1, 2: reach = 256 * 6;
        3, 4: reach = 256 * 40;
        5: reach = 256 * 3000;
        default: reach = 256 * 12;
      endcase
      for (int k = 0; k < 3; k++) begin
        x[k] = cx + pick(-reach, reach);
        y[k] = cy + pick(-reach, reach);
      end
      if (kind == 6) begin
        // Sliver: a long thin triangle
        x[1] = x[0] + pick(-6000, 6000);
        y[1] = y[0] + pick(-6000, 6000);
        x[2] = x[0] + (x[1] - x[0]) / 2 + pick(-3, 3);
        y[2] = y[0] + (y[1] - y[0]) / 2 + pick(-3, 3);
      end else if (kind == 7) begin
        // Vertices on sample positions to hit edges exactly
        for (int k = 0; k < 3; k++) begin
          x[k] = (x[k] / 32) * 32;
          y[k] = (y[k] / 32) * 32;
        end
      end else if (kind == 8) begin
        // Vertices at the coordinate limits
        for (int k = 0; k < 3; k++) begin
          if (chance(50)) x[k] = chance(50) ? -(64'sd1 <<< 23) : (64'sd1 <<< 23) - 1;
          if (chance(50)) y[k] = chance(50) ? -(64'sd1 <<< 23) : (64'sd1 <<< 23) - 1;
        end
      end
      for (int k = 0; k < 3; k++) begin
        x[k] = clamp_coordinate(x[k]);
        y[k] = clamp_coordinate(y[k]);
      end
      add_triangle(x, y, z);
    endfunction

    // Triangles that stress the depth plane arithmetic
    function void plane_triangle(longint cx, longint cy);
      longint x[3];
      longint y[3];
      logic [31:0] z[3];
      logic [31:0] base;
      case (pick(
          0, 3
      ))
        0: begin
          // Tiny area, down to one unit
          x[0] = cx + pick(-2000, 2000);
          y[0] = cy + pick(-2000, 2000);
          x[1] = x[0] + pick(1, 3);
          y[1] = y[0] + pick(0, 3);
          x[2] = x[0] + pick(0, 3);
          y[2] = y[0] + pick(1, 3);
        end
        1: begin
          for (int k = 0; k < 3; k++) begin
            x[k] = chance(70) ? (chance(50) ? -(64'sd1 <<< 23) : (64'sd1 <<< 23) - 1) :
                cx + pick(-100000, 100000);
            y[k] = chance(70) ? (chance(50) ? -(64'sd1 <<< 23) : (64'sd1 <<< 23) - 1) :
                cy + pick(-100000, 100000);
          end
        end
        2: begin
          x[0] = cx + pick(-9000, 9000);
          y[0] = cy + pick(-9000, 9000);
          x[1] = x[0] + pick(-400000, 400000);
          y[1] = y[0] + pick(-400000, 400000);
          x[2] = x[0] + (x[1] - x[0]) / 3 + pick(-300, 300);
          y[2] = y[0] + (y[1] - y[0]) / 3 + pick(-300, 300);
        end
        default: begin
          for (int k = 0; k < 3; k++) begin
            x[k] = cx + pick(-8000, 8000);
            y[k] = cy + pick(-8000, 8000);
          end
        end
      endcase
      base = random_depth();
      case (pick(
          0, 4
      ))
        0: z = '{base, base, base};
        1: begin
          // Neighbouring values one unit in the last place apart
          if (base == 32'h0) base = 32'h1;
          if (base == ONE) base = ONE - 1;
          z = '{base, base + 1, base - 1};
        end
        2: z = '{32'(pick(0, 1 << 22)), 32'(pick(0, 1 << 22)), 32'(pick(0, 1 << 22))};
        3: z = '{32'h0, ONE, random_depth()};
        default: z = '{random_depth(), random_depth(), random_depth()};
      endcase
      for (int k = 0; k < 3; k++) begin
        x[k] = clamp_coordinate(x[k]);
        y[k] = clamp_coordinate(y[k]);
      end
      add_triangle(x, y, z);
    endfunction

    // Random pass configuration
    function void random_config(int copy, int samples, int tile_size, int depth_format);
      config_t c;
      c.samples = (samples >= 0) ? samples : pick(0, 2);
      c.tile_size = (tile_size >= 0) ? tile_size : pick(0, 2);
      c.depth_format = (depth_format >= 0) ? depth_format : pick(0, 2);
      c.width = chance(30) ? 2048 : pick(1, 2048);
      c.height = chance(30) ? 2048 : pick(1, 2048);
      if (chance(50)) begin
        c.scissor_x0 = 0;
        c.scissor_y0 = 0;
        c.scissor_x1 = chance(50) ? 4096 : c.width;
        c.scissor_y1 = chance(50) ? 4096 : c.height;
      end else begin
        c.scissor_x0 = pick(0, c.width - 1);
        c.scissor_y0 = pick(0, c.height - 1);
        c.scissor_x1 = pick(c.scissor_x0 + 1, 2100);
        c.scissor_y1 = pick(c.scissor_y0 + 1, 2100);
      end
      c.state_count   = pick(1, 64);
      config_of[copy] = c;
      for (int s = 0; s < STATES; s++) late_of[copy][s] = 1'(pick(0, 1));
    endfunction

    function void full_config(int copy, int samples, int tile_size, int depth_format, int width,
                              int height);
      config_t c;
      c.samples = samples;
      c.tile_size = tile_size;
      c.depth_format = depth_format;
      c.width = width;
      c.height = height;
      c.scissor_x0 = 0;
      c.scissor_y0 = 0;
      c.scissor_x1 = width;
      c.scissor_y1 = height;
      c.state_count = 64;
      config_of[copy] = c;
      for (int s = 0; s < STATES; s++) late_of[copy][s] = 1'(s % 3 == 0);
    endfunction

    function void check_setup(setup_t setup);
      setup_expect_t se;
      setups_seen++;
      if (setup_q.size() == 0) begin
        fail("setup beat with nothing expected");
      end else begin
        se = setup_q.pop_front();
        if (setup.kind != se.kind || setup.job != se.job) begin
          fail($sformatf(
               "setup kind/job %0d/%h, expected %0d/%h", setup.kind, setup.job, se.kind, se.job));
        end else if (se.triangle) begin
          bit dut_empty;
          dut_empty = (setup.box_x0 > setup.box_x1) || (setup.box_y0 > setup.box_y1);
          if (setup.edges != se.edges) begin
            fail($sformatf("setup edges %h, expected %h", setup.edges, se.edges));
          end
          if (dut_empty != se.box_empty || (!se.box_empty && (int'(setup.box_x0) != se.box_x0
              || int'(setup.box_x1) != se.box_x1 || int'(setup.box_y0) != se.box_y0
              || int'(setup.box_y1) != se.box_y1))) begin
            fail($sformatf(
                 "setup box %0d..%0d x %0d..%0d, expected %0d..%0d x %0d..%0d empty %0d",
                 setup.box_x0,
                 setup.box_x1,
                 setup.box_y0,
                 setup.box_y1,
                 se.box_x0,
                 se.box_x1,
                 se.box_y0,
                 se.box_y1,
                 se.box_empty
                 ));
          end
          if (setup.late != se.late) fail("setup late flag");
          if (setup.planes != se.planes) begin
            fail($sformatf(
                 "setup planes c/a/b %h/%h/%h, expected %h/%h/%h (rest %0d)",
                 setup.planes.depth_c,
                 setup.planes.depth_a,
                 setup.planes.depth_b,
                 se.planes.depth_c,
                 se.planes.depth_a,
                 se.planes.depth_b,
                 setup.planes.prim_id == se.planes.prim_id
                 ));
          end
        end
      end

    endfunction


    function void check_token(prim_token_t token);
      token_expect te;
      tokens_seen++;
      if (token_q.size() == 0) begin
        fail("primitive token with nothing expected");
      end else begin
        te = token_q.pop_front();
        te.taken_cycle = cycle;
        tokens_taken++;
        if (token.prim_sequence != te.sequence_number || token.planes != te.planes) begin
          fail($sformatf(
               "token %0d for pair %0d differs (sequence %0d)",
               token.prim_sequence,
               te.pair_id,
               te.sequence_number
               ));
        end
      end

    endfunction


    // Check how far a lane item runs ahead of the token channel
    function void check_lead(int lane, int stamp, string what);
      int lead;
      lead = stamp - tokens_taken;
      if (lead >= LEAD_LIMIT) begin
        fail($sformatf(
             "lane %0d: %s at sequence %0d with %0d tokens taken", lane, what, stamp, tokens_taken
             ));
      end
      if (lead > widest_lead) widest_lead = lead;
    endfunction

    // Take the sequence stamp of a lane item and check the marker span
    function void advance_stamp(int lane, int stamp, string what);
      int gap;
      check_lead(lane, stamp, what);
      gap = stamp - lane_stamp[lane];
      if (gap < 0 || gap > MARKER_SPAN) begin
        fail($sformatf(
             "lane %0d: %s at sequence %0d follows an item at %0d, %0d apart",
             lane,
             what,
             stamp,
             lane_stamp[lane],
             gap
             ));
      end
      if (gap > widest_gap) widest_gap = gap;
      lane_stamp[lane] = stamp;
    endfunction

    // A marker names the token that was issued exactly MARKER_SPAN after the lane's last item,
    // and passes no older item of the lane
    function void check_marker(int lane, raster_quad_t q);
      int stamp;
      stamp = lane_stamp[lane] + int'(8'(q.prim_sequence - 8'(lane_stamp[lane])));
      markers_seen[lane]++;
      if (stamp != lane_stamp[lane] + MARKER_SPAN) begin
        fail($sformatf(
             "lane %0d: marker at sequence %0d, %0d after the last item, expected %0d after",
             lane,
             stamp,
             stamp - lane_stamp[lane],
             MARKER_SPAN
             ));
      end
      if (stamp >= sequence_next) begin
        fail($sformatf("lane %0d: marker names sequence %0d, never issued", lane, stamp));
      end
      if (lane_q[lane].size() > 0 && lane_q[lane][0].stamp < stamp) begin
        fail($sformatf(
             "lane %0d: marker at sequence %0d ahead of an item at %0d",
             lane,
             stamp,
             lane_q[lane][0].stamp
             ));
      end
      if (q.mask != '0) fail($sformatf("lane %0d: marker with mask %h", lane, q.mask));
      check_lead(lane, stamp, "marker");
      if (stamp - lane_stamp[lane] > widest_gap) widest_gap = stamp - lane_stamp[lane];
      lane_stamp[lane] = stamp;
    endfunction

    function void check_quad(int lane, raster_quad_t q);
      lane_event ev;
      int key;
      if (q.kind == PAIR_MARKER) begin
        check_marker(lane, q);
        return;
      end
      if (lane_q[lane].size() == 0) begin
        fail($sformatf("lane %0d: unexpected output kind %0d", lane, q.kind));
        return;
      end
      ev = lane_q[lane][0];
      if (q.kind != PAIR_TRIANGLE) begin
        if (!ev.tile_token || ev.kind != q.kind || ev.job != q.job) begin
          fail($sformatf(
               "lane %0d: tile token kind %0d tile %0d,%0d out of order",
               lane,
               q.kind,
               q.job.tile_x,
               q.job.tile_y
               ));
        end
        if (q.prim_sequence != 8'(ev.stamp)) begin
          fail($sformatf(
               "lane %0d: tile token with sequence %0d, expected the last token %0d",
               lane,
               q.prim_sequence,
               8'(ev.stamp)
               ));
        end
        advance_stamp(lane, ev.stamp, "tile token");
        void'(lane_q[lane].pop_front());
        return;
      end
      if (ev.tile_token) begin
        fail($sformatf("lane %0d: quad %0d,%0d before tile token", lane, q.qx, q.qy));
        return;
      end
      if (q.prim_sequence != ev.pair.token.sequence_number) begin
        fail($sformatf(
             "lane %0d: quad %0d,%0d of sequence %0d, expected pair %0d (sequence %0d) with %0d quads left",
             lane,
             q.qx,
             q.qy,
             q.prim_sequence,
             ev.pair.pair_id,
             ev.pair.token.sequence_number,
             ev.quads.num()
             ));
        return;
      end
      if (ev.pair.token.taken_cycle < 0 || ev.pair.token.taken_cycle > cycle) begin
        fail($sformatf(
             "lane %0d: quad of pair %0d before its primitive token", lane, ev.pair.pair_id));
      end
      advance_stamp(lane, ev.stamp, "quad");
      key = int'(q.qx) * 1024 + int'(q.qy);
      if (!ev.quads.exists(key)) begin
        fail($sformatf(
             "lane %0d: quad %0d,%0d not covered by pair %0d (mask %h)",
             lane,
             q.qx,
             q.qy,
             ev.pair.pair_id,
             q.mask
             ));
        return;
      end
      if (ev.quads[key] != q.mask) begin
        fail($sformatf(
             "lane %0d: quad %0d,%0d of pair %0d mask %h, expected %h",
             lane,
             q.qx,
             q.qy,
             ev.pair.pair_id,
             q.mask,
             ev.quads[key]
             ));
      end
      if (q.job != ev.pair.job || q.state_id != ev.pair.state_id || q.front != ev.pair.front
          || q.late != ev.pair.late) begin
        fail($sformatf("lane %0d: quad %0d,%0d fields differ", lane, q.qx, q.qy));
      end

      // Depth of every covered sample
      for (int p = 0; p < 4; p++) begin
        bit pixel_hit;
        pixel_hit = 0;
        for (int s = 0; s < 4; s++) begin
          if (q.mask[4*p+s]) begin
            longint px, py, dx, dy;
            logic [31:0] want;
            px = longint'(q.qx) * 2 + (p & 1);
            py = longint'(q.qy) * 2 + (p >> 1);
            dx = px * 256 + 128 + raster_model::offset_x(ev.pair.samples, s) - ev.pair.tile_x0;
            dy = py * 256 + 128 + raster_model::offset_y(ev.pair.samples, s) - ev.pair.tile_y0;
            pixel_hit = 1;
            samples_seen++;
            if (track_hits) begin
              longint hit_key;
              hit_key = (px * 4096 + py) * 4 + s;
              if (!hits.exists(hit_key)) hits[hit_key] = 0;
              hits[hit_key] = hits[hit_key] + 1;
            end
            if (ev.pair.depth_format != 0) begin
              if (ev.pair.depth_format == 1) begin
                want = 32'(raster_model::fused_d24(ev.pair.plane_c, ev.pair.plane_a,
                                                   ev.pair.plane_b, dx, dy));
              end else begin
                want = raster_model::clamp_d32(
                    raster_model::fused_f32(
                        ev.pair.plane_c, ev.pair.plane_a, ev.pair.plane_b, dx, dy)
                );
              end
              depth_checked++;
              if (q.depth[4*p+s] != want) begin
                fail($sformatf(
                     "lane %0d: pair %0d pixel %0d,%0d sample %0d depth %h, expected %h",
                     lane,
                     ev.pair.pair_id,
                     px,
                     py,
                     s,
                     q.depth[4*p+s],
                     want
                     ));
              end
            end
          end
        end
        if (pixel_hit) pixels_seen++;
      end
      quads_seen++;
      ev.quads.delete(key);
      if (ev.quads.num() == 0) void'(lane_q[lane].pop_front());
    endfunction

    // Directed scenes
    function void fan_scene(longint cx, longint cy, int spokes, longint radius);
      longint ox[$];
      longint oy[$];
      for (int n = 0; n < spokes; n++) begin
        real angle;
        angle = 6.283185307179586 * real'(n) / real'(spokes);
        ox.push_back(cx + longint'(real'(radius) * $cos(angle)));
        oy.push_back(cy + longint'(real'(radius) * $sin(angle)));
      end
      for (int n = 0; n < spokes; n++) begin
        longint x[3];
        longint y[3];
        logic [31:0] z[3];
        x = '{cx, ox[n], ox[(n+1)%spokes]};
        y = '{cy, oy[n], oy[(n+1)%spokes]};
        z = '{32'h3F00_0000, random_depth(), random_depth()};
        add_triangle(x, y, z);
      end
    endfunction

    // Every sample of the half-open rectangle is hit exactly once, none outside
    function void check_rectangle(int samples, longint x0, longint y0, longint x1, longint y1,
                                  longint px0, longint py0, longint px1, longint py1);
      int missing;
      int extra;
      missing = 0;
      extra   = 0;
      for (longint py = py0; py <= py1; py++) begin
        for (longint px = px0; px <= px1; px++) begin
          for (int s = 0; s < raster_model::samples_per_pixel(samples); s++) begin
            longint sx, sy, key;
            int count;
            sx = px * 256 + 128 + raster_model::offset_x(samples, s);
            sy = py * 256 + 128 + raster_model::offset_y(samples, s);
            key = (px * 4096 + py) * 4 + s;
            count = hits.exists(key) ? hits[key] : 0;
            if (sx >= x0 && sx < x1 && sy >= y0 && sy < y1) begin
              if (count != 1) missing++;
            end else if (count != 0) begin
              extra++;
            end
          end
        end
      end
      $display("watertight check: %0d samples hit, %0d missing or doubled, %0d outside",
               hits.num(), missing, extra);
      if (missing != 0 || extra != 0) fail("shared edges are not watertight");
    endfunction

    // Samples strictly inside the fan's outline are hit once, none twice
    function void check_fan(int samples, longint cx, longint cy, longint radius);
      int doubled;
      int missing;
      int inner;
      doubled = 0;
      missing = 0;
      inner   = 0;
      foreach (hits[key]) if (hits[key] > 1) doubled++;
      for (longint py = (cy - radius) / 256 - 1; py <= (cy + radius) / 256 + 1; py++) begin
        for (longint px = (cx - radius) / 256 - 1; px <= (cx + radius) / 256 + 1; px++) begin
          for (int s = 0; s < raster_model::samples_per_pixel(samples); s++) begin
            longint sx, sy, key, d2, r2;
            sx  = px * 256 + 128 + raster_model::offset_x(samples, s) - cx;
            sy  = py * 256 + 128 + raster_model::offset_y(samples, s) - cy;
            d2  = sx * sx + sy * sy;
            r2  = (radius * 85 / 100) * (radius * 85 / 100);
            key = (px * 4096 + py) * 4 + s;
            if (d2 < r2) begin
              inner++;
              if (!hits.exists(key) || hits[key] != 1) missing++;
            end
          end
        end
      end
      $display("fan check: %0d inner samples, %0d missing, %0d hit twice", inner, missing, doubled);
      if (doubled != 0 || missing != 0) fail("fan is not watertight");
    endfunction

    function void clear();
      send_q.delete();
      setup_q.delete();
      token_q.delete();
      for (int lane = 0; lane < LANES; lane++) begin
        lane_q[lane].delete();
        lane_stamp[lane] = 0;
      end
      sequence_next = 0;
      tokens_taken  = 0;
    endfunction

  endclass

  bench b = new();

  task automatic apply_config(int copy);
    pass_t   p;
    config_t c;
    c = b.config_of[copy];
    p = '0;
    p.desc.tile_size = tile_size_e'(c.tile_size);
    p.desc.samples = samples_e'(c.samples);
    p.desc.depth_format = depth_format_e'(c.depth_format);
    p.desc.width = 13'(c.width);
    p.desc.height = 13'(c.height);
    p.desc.scissor_x0 = 13'(c.scissor_x0);
    p.desc.scissor_y0 = 13'(c.scissor_y0);
    p.desc.scissor_x1 = 13'(c.scissor_x1);
    p.desc.scissor_y1 = 13'(c.scissor_y1);
    p.desc.state_count = 7'(c.state_count);
    p.derived.tile_width = 6'(b.tile_width_of(copy));
    p.derived.tile_height = 6'(b.tile_height_of(copy));
    p.derived.tile_width_log2 = (b.tile_width_of(copy) == 16) ? 3'd4 : 3'd5;
    p.derived.tile_height_log2 = (b.tile_height_of(copy) == 16) ? 3'd4 : 3'd5;
    rnd_pass[copy] = p;
    rnd_valid[copy] = 1'b1;
  endtask

  task automatic send_states(int copy);
    for (int index = 0; index < STATES; index++) begin
      @(negedge clk);
      state_write_valid = 1'b1;
      state_write = '0;
      state_write.copy = copy_t'(copy);
      state_write.index = state_id_t'(index);
      state_write.state.writes_depth = b.late_of[copy][index] && b.chance(50);
      state_write.state.may_discard = b.late_of[copy][index] && !state_write.state.writes_depth;
    end
    // A binning copy record must not reach the rendering table
    @(negedge clk);
    state_write.bin_copy = 1'b1;
    state_write.index = '0;
    state_write.state.writes_depth = !b.late_of[copy][0];
    @(negedge clk);
    state_write_valid = 1'b0;
  endtask

  // Drive pairs and random backpressure
  int gap_percent;
  int ready_percent;
  int token_ready_percent;
  bit accepted;
  int first_accept_cycle;
  int last_quad_cycle;
  bit in_reset;
  bit reset_was_low;
  bit check_first_cycle;
  bit vary_traffic;

  always @(negedge clk) begin
    if (!in_reset) begin
      if (accepted) begin
        pair_valid = 1'b0;
        accepted   = 0;
      end
      if (!pair_valid && b.send_q.size() > 0 && !b.traffic_chance(gap_percent)) begin
        pair = b.send_q.pop_front();
        pair_valid = 1'b1;
      end
    end
    // Vary the backpressure in phases: nominal, slow tokens, one lane held, none
    if (vary_traffic) begin
      int phase;
      phase = (cycle / 1500) % 4;
      for (int lane = 0; lane < LANES; lane++) begin
        if (phase == 2 && lane == (cycle / 6000) % LANES) quad_ready[lane] = 1'b0;
        else if (phase == 3) quad_ready[lane] = 1'b1;
        else quad_ready[lane] = b.traffic_chance(ready_percent);
      end
      token_ready = (phase == 1) ?
          b.traffic_chance(5) : (phase == 3) ? 1'b1 : b.traffic_chance(token_ready_percent);
    end else begin
      for (int lane = 0; lane < LANES; lane++) quad_ready[lane] = b.traffic_chance(ready_percent);
      token_ready = b.traffic_chance(token_ready_percent);
    end
  end

  // Answer each query two clocks later (the rasterizer's default HIZ_LATENCY), and count the
  // quads that the deal notices announce
  bkn_raster_pkg::hiz_blocks_t hiz_answer_r[2];
  longint      hiz_dealt = 0;

  always @(posedge clk) begin
    hiz_answer_r[0] <= hiz_query_valid ? hiz_answer(hiz_query.job, hiz_query.depth_c) : '0;
    hiz_answer_r[1] <= hiz_answer_r[0];
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (hiz_deal_valid[lane]) begin
          for (int block = 0; block < bkn_raster_pkg::HIZ_BLOCKS; block++) hiz_dealt += longint'(hiz_deal[lane].quads[block]);
        end
      end
    end
  end

  assign hiz_reject = hiz_answer_r[1];

  // Check the setup channel, primitive tokens and each lane
  always @(posedge clk) begin
    b.cycle = cycle;
    if (rst_n && setup_valid && setup_ready) b.check_setup(setup);
    if (rst_n && token_valid && token_ready) b.check_token(token);
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane]) begin
          b.check_quad(lane, quad[lane]);
          last_quad_cycle = cycle;
        end
      end
    end
  end

  // Reset behaviour: outputs low in reset, an access in the first clock after it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (reset_was_low && (quad_valid != '0 || token_valid || setup_valid)) begin
      b.fail("valid output high after a clock in reset");
    end
    if (!rst_n && (pair_ready || setup_ready)) b.fail("ready high while reset is asserted");
    if (check_first_cycle && rst_n) begin
      if (!(pair_valid && pair_ready)) b.fail("no pair accepted in the first clock after reset");
      check_first_cycle = 0;
    end
    if (rst_n && pair_valid && pair_ready) begin
      accepted = 1;
      if (first_accept_cycle < 0) first_accept_cycle = cycle;
    end
    reset_was_low <= !rst_n;
  end

  // Wait until every expectation has been met
  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((b.send_q.size() > 0 || pair_valid || b.setup_q.size() > 0 || b.token_q.size() > 0
            || b.lane_q[0].size() > 0 || b.lane_q[1].size() > 0 || b.lane_q[2].size() > 0
            || b.lane_q[3].size() > 0) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (cycle - start >= limit) begin
      b.fail($sformatf(
             "drain timed out: send %0d setup %0d token %0d lanes %0d/%0d/%0d/%0d",
             b.send_q.size(),
             b.setup_q.size(),
             b.token_q.size(),
             b.lane_q[0].size(),
             b.lane_q[1].size(),
             b.lane_q[2].size(),
             b.lane_q[3].size()
             ));
    end
    repeat (20) @(posedge clk);
    if (quad_valid != '0 || token_valid) b.fail("output after every expectation was met");
  endtask

  task automatic start_pass();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      apply_config(copy);
      send_states(copy);
    end
  endtask

  task automatic run_random(int pairs_wanted, bit plane_stress);
    while (b.pair_count < pairs_wanted) begin
      int copy;
      int tiles_x;
      int tiles_y;
      int tx;
      int ty;
      copy = b.pick(0, PASS_COPIES - 1);
      tiles_x = (b.config_of[copy].width + b.tile_width_of(copy) - 1) / b.tile_width_of(copy);
      tiles_y = (b.config_of[copy].height + b.tile_height_of(copy) - 1) / b.tile_height_of(copy);
      tx = b.pick(0, tiles_x - 1);
      ty = b.pick(0, tiles_y - 1);
      b.add_tile_token(copy, tx, ty, PAIR_TILE_START);
      repeat (b.pick(
          0, 12
      )) begin
        longint cx, cy;
        cx = (longint'(tx) * b.tile_width_of(copy) + b.pick(-4, b.tile_width_of(copy) + 4)) * 256;
        cy = (longint'(ty) * b.tile_height_of(copy) + b.pick(-4, b.tile_height_of(copy) + 4)) * 256;
        if (plane_stress) b.plane_triangle(cx, cy);
        else b.random_triangle(cx, cy);
        b.add_pair(copy, tx, ty, b.scene[0].x, b.scene[0].y, b.scene[0].z, b.scene[0].state_id,
                   b.scene[0].front);
        b.scene.delete();
      end
      b.add_tile_token(copy, tx, ty, PAIR_TILE_END);
      if (b.send_q.size() > 200) begin
        while (b.send_q.size() > 50) @(posedge clk);
      end
    end
  endtask

  // Throughput on triangles of one area over a square region
  task automatic run_perf(int samples, int tile, int area, int region, int layers);
    int  triangles;
    int  pairs_before;
    int  quads_before;
    int  pixels_before;
    real quads_per_clock;
    real target;
    int  cycles;
    b.full_config(0, samples, tile, 1, region, region);
    apply_config(0);
    send_states(0);
    triangles = layers * region * region / area;
    pairs_before = b.pair_count;
    for (int t = 0; t < triangles; t++) begin
      longint x[3];
      longint y[3];
      logic [31:0] z[3];
      longint cx, cy, doubled, longest;
      real scale;
      // Random shape, scaled to the area, longest edge at most four altitudes
      do begin
        for (int k = 0; k < 3; k++) begin
          x[k] = b.pick(-1000, 1000);
          y[k] = b.pick(-1000, 1000);
        end
        doubled = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
        if (doubled < 0) doubled = -doubled;
        longest = 0;
        for (int k = 0; k < 3; k++) begin
          longint ex, ey;
          ex = x[(k+1)%3] - x[k];
          ey = y[(k+1)%3] - y[k];
          if (ex * ex + ey * ey > longest) longest = ex * ex + ey * ey;
        end
      end while (doubled == 0 || longest > 4 * doubled);
      scale = $sqrt(2.0 * real'(area) * 65536.0 / real'(doubled));
      cx = b.pick(0, region * 256 - 1);
      cy = b.pick(0, region * 256 - 1);
      for (int k = 0; k < 3; k++) begin
        x[k] = cx + longint'(real'(x[k]) * scale);
        y[k] = cy + longint'(real'(y[k]) * scale);
        z[k] = {2'b00, 30'(b.next_random() % 64'h3F80_0000)};
      end
      b.add_triangle(x, y, z);
    end
    b.bin_scene(0, 0, 0, region / ((tile == 0) ? 16 : 32) - 1, region / ((tile == 2) ? 32 : 16) - 1);
    $display(
        "perf: %0dx, %0d-pixel triangles, %0d triangles, %0d pairs, region %0dx%0d, %0dx%0d tiles, depth complexity %0d, ready always high",
        raster_model::samples_per_pixel(samples), area, triangles, b.pair_count - pairs_before,
        region, region, (tile == 0) ? 16 : 32, (tile == 2) ? 32 : 16, layers);
    first_accept_cycle = -1;
    quads_before = b.quads_seen;
    pixels_before = b.pixels_seen;
    drain(4_000_000);
    cycles = last_quad_cycle - first_accept_cycle + 1;
    quads_per_clock = real'(b.quads_seen - quads_before) / real'(cycles);
    target = (samples == 2) ? 0.85 * 8.0 : 0.85 * 16.0;
    $display(
        "perf: %0dx %0d px triangles: %0d quads in %0d clocks, %.3f quads/clk, %.2f px/clk (4 per quad), %.2f covered px/clk, target %.2f px/clk",
        raster_model::samples_per_pixel(samples), area, b.quads_seen - quads_before, cycles,
        quads_per_clock, 4.0 * quads_per_clock,
        real'(b.pixels_seen - pixels_before) / real'(cycles), target);
    if (4.0 * quads_per_clock < target) begin
      bkn_tb_pkg::target_miss("raster_rate", $sformatf("throughput %.2f px/clk below %.2f", 4.0 * quads_per_clock, target));
    end
  endtask

  // Scenes
  // Two triangles sharing a diagonal through tile corners, on every sample mode
  task automatic scene_shared_edge();
    // Two triangles sharing a diagonal through tile corners, on every sample mode
    for (int samples = 0; samples < 3; samples++) begin
      b.hits.delete();
      b.track_hits = 1;
      b.full_config(0, samples, samples == 2 ? 2 : 0, 2, 2048, 2048);
      apply_config(0);
      send_states(0);
      begin
        longint x[3];
        longint y[3];
        logic [31:0] z[3];
        // Square from (8,8) to (40,40) pixels, split along the diagonal
        x = '{8 * 256, 40 * 256, 40 * 256};
        y = '{8 * 256, 8 * 256, 40 * 256};
        z = '{32'h3E80_0000, 32'h3F00_0000, 32'h3F40_0000};
        b.add_triangle(x, y, z);
        x = '{8 * 256, 40 * 256, 8 * 256};
        y = '{8 * 256, 40 * 256, 40 * 256};
        b.add_triangle(x, y, z);
        // Square split along the other diagonal, vertices off pixel centres
        x = '{64 * 256 + 37, 96 * 256 + 37, 64 * 256 + 37};
        y = '{8 * 256 + 5, 8 * 256 + 5, 40 * 256 + 5};
        b.add_triangle(x, y, z);
        x = '{96 * 256 + 37, 96 * 256 + 37, 64 * 256 + 37};
        y = '{8 * 256 + 5, 40 * 256 + 5, 40 * 256 + 5};
        b.add_triangle(x, y, z);
      end
      b.bin_scene(0, 0, 0, 6, 2);
      drain(50_000);
      b.check_rectangle(samples, 8 * 256, 8 * 256, 40 * 256, 40 * 256, 0, 0, 50, 50);
      b.check_rectangle(samples, 64 * 256 + 37, 8 * 256 + 5, 96 * 256 + 37, 40 * 256 + 5, 55, 0,
                        110, 50);
    end
    b.track_hits = 0;
  endtask

  // Fans centred on a tile corner and on a pixel centre
  task automatic scene_fan();
    // Fans centred on a tile corner and on a pixel centre
    for (int samples = 0; samples < 3; samples++) begin
      b.hits.delete();
      b.track_hits = 1;
      b.full_config(0, samples, 0, 1, 2048, 2048);
      apply_config(0);
      send_states(0);
      b.fan_scene(32 * 256, 32 * 256, 12, 20 * 256);
      b.bin_scene(0, 0, 0, 4, 4);
      drain(50_000);
      b.check_fan(samples, 32 * 256, 32 * 256, 20 * 256);
      b.hits.delete();
      b.fan_scene(80 * 256 + 128, 48 * 256 + 128, 7, 30 * 256 + 77);
      b.bin_scene(0, 2, 0, 7, 5);
      drain(50_000);
      b.check_fan(samples, 80 * 256 + 128, 48 * 256 + 128, 30 * 256 + 77);
    end
    b.track_hits = 0;
  endtask

  // Long thin triangles across tiles
  task automatic scene_sliver();
    for (int samples = 0; samples < 3; samples++) begin
      b.full_config(0, samples, 1, 2, 512, 512);
      apply_config(0);
      send_states(0);
      for (int t = 0; t < 60; t++) begin
        longint x[3];
        longint y[3];
        logic [31:0] z[3];
        x[0] = b.pick(0, 256 * 256);
        y[0] = b.pick(0, 256 * 256);
        x[1] = x[0] + b.pick(-60 * 256, 60 * 256);
        y[1] = y[0] + b.pick(-60 * 256, 60 * 256);
        x[2] = x[0] + (x[1] - x[0]) * b.pick(1, 9) / 10 + b.pick(-2, 2);
        y[2] = y[0] + (y[1] - y[0]) * b.pick(1, 9) / 10 + b.pick(-2, 2);
        for (int k = 0; k < 3; k++) z[k] = b.random_depth();
        b.add_triangle(x, y, z);
      end
      b.bin_scene(0, 0, 0, 7, 15);
      drain(200_000);
    end
  endtask

  // Triangles with vertices at the coordinate limits
  task automatic scene_limit();
    // Triangle with vertices at the coordinate limits over a 2048x2048 area:
    // corner, edge and random tiles on each tile size, and at 32x32 every
    // tile of the top row and of the right column
    for (int tile_size = 0; tile_size < 3; tile_size++) begin
      longint x[3];
      longint y[3];
      logic [31:0] z[3];
      int tw, th;
      b.full_config(0, 2 - tile_size, tile_size, tile_size == 1 ? 1 : 2, 2048, 2048);
      apply_config(0);
      send_states(0);
      // The hypotenuse runs along x + y = -1, so the whole screen is inside
      x  = '{(64'sd1 <<< 23) - 1, (64'sd1 <<< 23) - 1, -(64'sd1 <<< 23)};
      y  = '{-(64'sd1 <<< 23), (64'sd1 <<< 23) - 1, (64'sd1 <<< 23) - 1};
      z  = '{32'h0, ONE, 32'h3F00_0000};
      tw = b.tile_width_of(0);
      th = b.tile_height_of(0);
      for (int n = 0; n < 40; n++) begin
        int tx, ty;
        tx = (n < 4) ? ((n & 1) ? 2048 / tw - 1 : 0) : b.pick(0, 2048 / tw - 1);
        ty = (n < 4) ? ((n & 2) ? 2048 / th - 1 : 0) : b.pick(0, 2048 / th - 1);
        b.add_tile_token(0, tx, ty, PAIR_TILE_START);
        b.add_pair(0, tx, ty, x, y, z, 5, 1'b1);
        b.add_pair(0, tx, ty, '{(64'sd1 <<< 23) - 1 - n, -(64'sd1 <<< 23), -(64'sd1 <<< 23)},
                   '{(64'sd1 <<< 23) - 1, (64'sd1 <<< 23) - 1, -(64'sd1 <<< 23)}, z, 6, 1'b0);
        b.add_tile_token(0, tx, ty, PAIR_TILE_END);
      end
      if (tile_size == 2) begin
        // Every tile of the top row and of the right column
        for (int n = 0; n < 2 * 2048 / tw; n++) begin
          int tx, ty;
          tx = (n < 2048 / tw) ? n : 2048 / tw - 1;
          ty = (n < 2048 / tw) ? 0 : n - 2048 / tw;
          b.add_tile_token(0, tx, ty, PAIR_TILE_START);
          b.add_pair(0, tx, ty, x, y, z, 7, 1'b1);
          b.add_tile_token(0, tx, ty, PAIR_TILE_END);
          if (b.send_q.size() > 40) drain(100_000);
        end
      end
      drain(100_000);
    end
  endtask

  // Scissor and render area clipping on both copies
  task automatic scene_scissor();
    for (int samples = 0; samples < 3; samples++) begin
      config_t c;
      b.full_config(0, samples, 2, 1, 300, 200);
      c = b.config_of[0];
      c.scissor_x0 = 37;
      c.scissor_y0 = 21;
      c.scissor_x1 = 171;
      c.scissor_y1 = 2000;
      b.config_of[0] = c;
      b.full_config(1, samples, 0, 2, 100, 77);
      c = b.config_of[1];
      c.scissor_x0 = 3;
      c.scissor_y0 = 50;
      c.scissor_x1 = 4;
      c.scissor_y1 = 51;
      b.config_of[1] = c;
      start_pass();
      for (int t = 0; t < 30; t++) b.random_triangle(b.pick(0, 300 * 256), b.pick(0, 200 * 256));
      b.bin_scene(0, 0, 0, 9, 6);
      for (int t = 0; t < 10; t++) b.random_triangle(b.pick(0, 100 * 256), b.pick(0, 77 * 256));
      b.bin_scene(1, 0, 0, 6, 4);
      drain(200_000);
    end
  endtask

  // One tile where the first triangle covers every lane and the rest cover
  // only lane 0, past a wrap of the sequence numbers
  task automatic scene_idle(int triangles);
    longint x[3];
    longint y[3];
    logic [31:0] z[3];
    int markers_before[LANES];
    b.full_config(0, 0, 0, 2, 256, 256);
    apply_config(0);
    send_states(0);
    for (int lane = 0; lane < LANES; lane++) markers_before[lane] = b.markers_seen[lane];
    x = '{-16 * 256, 48 * 256, -16 * 256};
    y = '{-16 * 256, -16 * 256, 48 * 256};
    z = '{32'h3E80_0000, 32'h3F00_0000, 32'h3F40_0000};
    b.add_triangle(x, y, z);
    for (int t = 1; t < triangles; t++) begin
      x = '{b.pick(0, 100), b.pick(400, 511), b.pick(0, 100)};
      y = '{b.pick(0, 100), b.pick(0, 100), b.pick(400, 511)};
      for (int k = 0; k < 3; k++) z[k] = b.random_depth();
      b.add_triangle(x, y, z);
    end
    b.bin_scene(0, 0, 0, 0, 0);
    drain(400_000);
    for (int lane = 0; lane < LANES; lane++) begin
      int want;
      want = (lane == 0) ? 0 : (triangles - 1) / MARKER_SPAN;
      $display("idle: lane %0d got %0d markers, expected %0d", lane,
               b.markers_seen[lane] - markers_before[lane], want);
      if (b.markers_seen[lane] - markers_before[lane] != want) begin
        b.fail($sformatf("lane %0d marker count", lane));
      end
    end
  endtask

  // Reset in the middle of traffic, then traffic again from the first clock
  task automatic scene_reset();
    // Reset in the middle of traffic, then traffic again from the first clock
    for (int round = 0; round < 3; round++) begin
      int stop;
      for (int copy = 0; copy < PASS_COPIES; copy++)
      b.random_config(copy, samples_arg, tile_arg, depth_arg);
      start_pass();
      b.pair_count = 0;
      run_random(150 + round * 50, 0);
      stop = cycle + b.pick(20, 400);
      while (cycle < stop) @(posedge clk);
      $display("reset: asserting reset at cycle %0d with %0d quads checked", cycle, b.quads_seen);
      @(negedge clk);
      in_reset = 1;
      rst_n = 1'b0;
      repeat (b.pick(1, 5)) @(negedge clk);
      b.clear();
      pair_valid = 1'b0;
      accepted   = 0;
      for (int copy = 0; copy < PASS_COPIES; copy++)
      b.random_config(copy, samples_arg, tile_arg, depth_arg);
      for (int copy = 0; copy < PASS_COPIES; copy++) apply_config(copy);
      // The late flags are lost in reset until the states are sent again
      for (int copy = 0; copy < PASS_COPIES; copy++) begin
        for (int s = 0; s < STATES; s++) b.late_of[copy][s] = 0;
      end
      b.pair_count = 0;
      b.add_tile_token(0, 0, 0, PAIR_TILE_START);
      b.random_triangle(8 * 256, 8 * 256);
      b.add_pair(0, 0, 0, b.scene[0].x, b.scene[0].y, b.scene[0].z, b.scene[0].state_id,
                 b.scene[0].front);
      b.scene.delete();
      b.add_tile_token(0, 0, 0, PAIR_TILE_END);
      pair = b.send_q.pop_front();
      pair_valid = 1'b1;
      check_first_cycle = 1;
      rst_n = 1'b1;
      in_reset = 0;
      drain(20_000);
    end
    for (int copy = 0; copy < PASS_COPIES; copy++)
      b.random_config(copy, samples_arg, tile_arg, depth_arg);
    start_pass();
    b.pair_count = 0;
    run_random(300, 0);
    drain(100_000);
  endtask

  // Test sequence
  string seed_name;
  string scene_name;
  int    pairs_wanted;
  int    samples_arg;
  int    tile_arg;
  int    depth_arg;

  task automatic scene_random(bit plane_stress);
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      b.random_config(copy, samples_arg, tile_arg, depth_arg);
    end
    start_pass();
    fork
      run_random(pairs_wanted, plane_stress);
    join_none
    while (b.pair_count < pairs_wanted) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("progress: cycle %0d, %0d pairs queued, %0d quads checked", cycle, b.pair_count,
                 b.quads_seen);
      end
    end
    drain(400_000);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    pair_valid = 1'b0;
    pair = '0;
    quad_ready = '0;
    token_ready = 1'b0;
    rnd_valid = '0;
    rnd_pass = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    accepted = 0;
    in_reset = 0;
    reset_was_low = 0;
    check_first_cycle = 0;
    first_accept_cycle = -1;
    vary_traffic = 1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "raster";
    if (!$value$plusargs("scene=%s", scene_name)) scene_name = "random";
    if (!$value$plusargs("pairs=%d", pairs_wanted)) pairs_wanted = 2000;
    if (!$value$plusargs("samples=%d", samples_arg)) samples_arg = -1;
    if (!$value$plusargs("tile=%d", tile_arg)) tile_arg = -1;
    if (!$value$plusargs("depth=%d", depth_arg)) depth_arg = -1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("token_ready=%d", token_ready_percent)) token_ready_percent = 60;
    if (!$value$plusargs("hiz_reject=%d", hiz_percent)) hiz_percent = 0;
    b.rng_state = hash_name(seed_name);
    b.traffic_state = hash_name({seed_name, "/traffic"});
    $display("tb_raster: scene %s, seed %s", scene_name, seed_name);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scene_name)
      "random": scene_random(0);
      "planes": scene_random(1);
      "reset":  scene_reset();
      "idle":   scene_idle(pairs_wanted);
      "directed": begin
        $display("directed: shared edges");
        scene_shared_edge();
        $display("directed: fans");
        scene_fan();
        $display("directed: slivers");
        scene_sliver();
        $display("directed: coordinate limits");
        scene_limit();
        $display("directed: scissor");
        scene_scissor();
      end
      "perf": begin
        gap_percent = 0;
        ready_percent = 100;
        token_ready_percent = 100;
        vary_traffic = 0;
        run_perf(samples_arg < 0 ? 0 : samples_arg, tile_arg < 0 ? 0 : tile_arg, 16, 128, 4);
        run_perf(samples_arg < 0 ? 0 : samples_arg, tile_arg < 0 ? 0 : tile_arg, 64, 128, 4);
        run_perf(samples_arg < 0 ? 0 : samples_arg, tile_arg < 0 ? 0 : tile_arg, 256, 256, 4);
        run_perf(samples_arg < 0 ? 0 : samples_arg, tile_arg < 0 ? 0 : tile_arg, 1024, 256, 4);
      end
      default:  b.fail({"unknown scene ", scene_name});
    endcase

    $display(
        "summary: %0d setups, %0d tokens, %0d quads, %0d samples, %0d depths checked, %0d pairs with quads",
        b.setups_seen, b.tokens_seen, b.quads_seen, b.samples_seen, b.depth_checked,
        b.quad_pair_count);
    $display(
        "markers: %0d/%0d/%0d/%0d on lanes 0-3, widest sequence gap between items %0d, widest lead over the token channel %0d",
        b.markers_seen[0], b.markers_seen[1], b.markers_seen[2], b.markers_seen[3], b.widest_gap,
        b.widest_lead);
    if (b.quads_seen == 0) b.fail("no quads were checked");
    if (scene_name != "reset") begin
      $display("hierarchical Z: %0d%% of blocks rejected per pair, %0d quads dealt", hiz_percent, hiz_dealt);
      if (hiz_dealt != longint'(b.quads_seen))
        b.fail($sformatf("deal notices announce %0d quads, %0d were checked", hiz_dealt, b.quads_seen));
    end
    if (b.errors == 0) begin
      bkn_tb_pkg::finish_test();
    end else begin
      $display("TEST FAILED: %0d errors", b.errors);
      $fatal(1, "errors");
    end
  end

endmodule
