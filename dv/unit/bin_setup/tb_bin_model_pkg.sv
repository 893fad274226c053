// Binning reference model for the unit testbenches

package tb_bin_model_pkg;
  import bkn_pkg::*;

  localparam longint COORD_MIN = -(64'sd1 <<< 23);
  localparam longint COORD_MAX = (64'sd1 <<< 23) - 1;

  // Random numbers from a readable seed name
  class tb_rng;
    local longint unsigned state;

    function new(string name);
      longint unsigned hash;
      hash = 64'hcbf2_9ce4_8422_2325;
      for (int i = 0; i < name.len(); i++) begin
        hash = hash ^ longint'(name[i]);
        hash = hash * 64'h0000_0100_0000_01b3;
      end
      state = (hash == 0) ? 64'd1 : hash;
    endfunction

    function longint unsigned next64();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int below(int n);
      if (n <= 0) return 0;
      return int'(next64() % longint'(n));
    endfunction

    function longint range(longint lo, longint hi);
      longint unsigned span;
      span = longint'(hi - lo + 1);
      return lo + longint'(next64() % span);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // Binning fields of a render pass and its state table
  class tb_pass;
    int tile_w;
    int tile_h;
    int samples;
    int width;
    int height;
    int scissor_x0;
    int scissor_y0;
    int scissor_x1;
    int scissor_y1;
    bit strip_mode;
    int strip_rows;
    int large_threshold;
    int state_count;
    bit drop;
    int cull[STATES];
    bit front_negative[STATES];

    function int tiles_x();
      return (width + tile_w - 1) / tile_w;
    endfunction

    function int tiles_y();
      return (height + tile_h - 1) / tile_h;
    endfunction

    function int strips();
      return (tiles_y() + strip_rows - 1) / strip_rows;
    endfunction
  endclass

  // One stream beat
  class tb_beat;
    longint x[3];
    longint y[3];
    bit [31:0] z[3];
    bit [31:0] prim_id;
    int state_id;
    bit marker;
    bit end_of_strip;
    bit last;

    function logic [TRI_TDATA_WIDTH-1:0] tdata();
      logic [TRI_TDATA_WIDTH-1:0] data;
      data = '0;
      for (int v = 0; v < 3; v++) begin
        data[80*v+:24]    = x[v][23:0];
        data[80*v+24+:24] = y[v][23:0];
        data[80*v+48+:32] = z[v];
      end
      data[255:240] = 16'hA5C3;
      return data;
    endfunction

    function logic [TRI_TUSER_WIDTH-1:0] tuser();
      return {marker, end_of_strip, 6'(state_id), prim_id};
    endfunction
  endclass

  // What bin setup makes of one triangle
  class tb_binned;
    bit culled;
    string reason;
    bit front;
    longint area;
    longint x[3];
    longint y[3];
    bit [31:0] z[3];
    bit [31:0] prim_id;
    int state_id;
    int tile_x0;
    int tile_y0;
    int tile_x1;
    int tile_y1;
    bit large_prim;
  endclass

  function automatic longint floor_div(longint a, longint b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return -floor_div(-a, b);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // Depth clamp of bin setup. Positive floats order like their bit patterns, and a NaN has a
  // magnitude above infinity.
  function automatic bit [31:0] clamp_z(bit [31:0] z);
    if (z[30:0] > 31'h7F80_0000) return 32'h0000_0000;
    if (z[31]) return 32'h0000_0000;
    if (z > 32'h3F80_0000) return 32'h3F80_0000;
    return z;
  endfunction

  // Sample offsets from the pixel centre in 1/256 pixel
  function automatic void sample_offset(int samples, int index, output int dx, output int dy);
    int table2[2][2] = '{'{64, 64}, '{-64, -64}};
    int table4[4][2] = '{'{-32, -96}, '{96, -32}, '{-96, 32}, '{32, 96}};
    if (samples == 2) begin
      dx = table2[index][0];
      dy = table2[index][1];
    end else if (samples == 4) begin
      dx = table4[index][0];
      dy = table4[index][1];
    end else begin
      dx = 0;
      dy = 0;
    end
  endfunction

  // Is there a sample position 256 k + centre inside [lo, hi] for some integer k?
  function automatic bit position_inside(longint lo, longint hi, longint centre);
    return ceil_div(lo - centre, 256) <= floor_div(hi - centre, 256);
  endfunction

  // Clip rectangle rows of a strip, half open; empty when the strip does not exist
  function automatic void clip_rect(tb_pass p, int strip, output longint x0, output longint x1,
                                    output longint y0, output longint y1);
    x0 = max2(0, p.scissor_x0);
    x1 = min2(p.width, p.scissor_x1);
    y0 = max2(0, p.scissor_y0);
    y1 = min2(p.height, p.scissor_y1);
    if (p.strip_mode) begin
      if (strip >= p.strips()) begin
        y1 = y0;
      end else begin
        y0 = max2(y0, longint'(strip) * p.strip_rows * p.tile_h);
        y1 = min2(y1, longint'(strip + 1) * p.strip_rows * p.tile_h);
      end
    end
  endfunction

  // Bin setup of one triangle beat, from the Binning and Arithmetic sections
  function automatic tb_binned bin_triangle(tb_pass p, tb_beat b, int strip);
    tb_binned r;
    longint area, min_x, max_x, min_y, max_y;
    longint pixel_x0, pixel_x1, pixel_y0, pixel_y1;
    longint clip_x0, clip_x1, clip_y0, clip_y1;
    int state, cull_mode;
    bit any_sample;

    r = new;
    r.culled = 0;
    r.reason = "";
    r.prim_id = b.prim_id;
    // Record a state ID beyond the table as state 0
    r.state_id = (b.state_id < p.state_count) ? b.state_id : 0;
    for (int v = 0; v < 3; v++) begin
      r.x[v] = b.x[v];
      r.y[v] = b.y[v];
      r.z[v] = clamp_z(b.z[v]);
    end

    area = (b.x[1] - b.x[0]) * (b.y[2] - b.y[0]) - (b.x[2] - b.x[0]) * (b.y[1] - b.y[0]);
    if (area == 0) begin
      r.culled = 1;
      r.reason = {r.reason, " zero-area"};
    end

    state = (b.state_id < p.state_count) ? b.state_id : 0;
    r.front = (area > 0 && !p.front_negative[state]) || (area < 0 && p.front_negative[state]);
    cull_mode = p.cull[state];
    if (area != 0 && ((cull_mode == 1 && r.front) || (cull_mode == 2 && !r.front))) begin
      r.culled = 1;
      r.reason = {r.reason, " facing"};
    end

    min_x = min2(b.x[0], min2(b.x[1], b.x[2]));
    max_x = max2(b.x[0], max2(b.x[1], b.x[2]));
    min_y = min2(b.y[0], min2(b.y[1], b.y[2]));
    max_y = max2(b.y[0], max2(b.y[1], b.y[2]));
    pixel_x0 = floor_div(min_x, 256);
    pixel_x1 = floor_div(max_x, 256);
    pixel_y0 = floor_div(min_y, 256);
    pixel_y1 = floor_div(max_y, 256);

    clip_rect(p, strip, clip_x0, clip_x1, clip_y0, clip_y1);
    if (clip_x0 >= clip_x1 || clip_y0 >= clip_y1 || pixel_x1 < clip_x0 || pixel_x0 >= clip_x1 ||
        pixel_y1 < clip_y0 || pixel_y0 >= clip_y1) begin
      r.culled = 1;
      r.reason = {r.reason, " clip"};
    end

    any_sample = 0;
    for (int s = 0; s < p.samples; s++) begin
      int offset_x, offset_y;
      sample_offset(p.samples, s, offset_x, offset_y);
      if (position_inside(
              min_x, max_x, 128 + offset_x
          ) && position_inside(
              min_y, max_y, 128 + offset_y
          ))
        any_sample = 1;
    end
    if (!any_sample) begin
      r.culled = 1;
      r.reason = {r.reason, " no-sample"};
    end

    if (!r.culled) begin
      longint tiles;
      r.tile_x0 = int'(max2(pixel_x0, clip_x0) / p.tile_w);
      r.tile_x1 = int'(min2(pixel_x1, clip_x1 - 1) / p.tile_w);
      r.tile_y0 = int'(max2(pixel_y0, clip_y0) / p.tile_h);
      r.tile_y1 = int'(min2(pixel_y1, clip_y1 - 1) / p.tile_h);
      tiles = longint'(r.tile_x1 - r.tile_x0 + 1) * (r.tile_y1 - r.tile_y0 + 1);
      r.large_prim = p.large_threshold != 0 && tiles > p.large_threshold;
    end

    // Orientation swap
    if (area < 0) begin
      longint t;
      bit [31:0] tz;
      t = r.x[1];
      r.x[1] = r.x[2];
      r.x[2] = t;
      t = r.y[1];
      r.y[1] = r.y[2];
      r.y[2] = t;
      tz = r.z[1];
      r.z[1] = r.z[2];
      r.z[2] = tz;
      area = -area;
    end
    r.area = area;
    return r;
  endfunction

  // The tile test: every edge is non-negative at the corner of the closed tile that maximizes it
  function automatic bit tile_passes(tb_binned r, int tile_w, int tile_h, int tile_x, int tile_y);
    longint corner_x[2], corner_y[2];
    corner_x[0] = 256 * longint'(tile_x) * tile_w;
    corner_x[1] = 256 * longint'(tile_x + 1) * tile_w;
    corner_y[0] = 256 * longint'(tile_y) * tile_h;
    corner_y[1] = 256 * longint'(tile_y + 1) * tile_h;
    for (int e = 0; e < 3; e++) begin
      int a, b;
      longint best;
      a = e;
      b = (e + 1) % 3;
      best = -(64'sd1 <<< 62);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          longint value;
          value = (r.x[b] - r.x[a]) * (corner_y[j] - r.y[a]) -
              (r.y[b] - r.y[a]) * (corner_x[i] - r.x[a]);
          if (value > best) best = value;
        end
      end
      if (best < 0) return 0;
    end
    return 1;
  endfunction

  // Expected bin_tri beat of a kept triangle
  function automatic bin_tri_t binned_beat(tb_binned r);
    bin_tri_t t;
    t = '0;
    t.kind = BIN_TRIANGLE;
    t.large_prim = r.large_prim;
    t.tile_x0 = TILE_COORD_WIDTH'(r.tile_x0);
    t.tile_y0 = TILE_COORD_WIDTH'(r.tile_y0);
    t.tile_x1 = TILE_COORD_WIDTH'(r.tile_x1);
    t.tile_y1 = TILE_COORD_WIDTH'(r.tile_y1);
    t.area = 51'(r.area);
    t.prim_id = r.prim_id;
    t.record.front = r.front;
    t.record.state_id = STATE_ID_WIDTH'(r.state_id);
    t.record.v0 = '{z: r.z[0], y: coord_t'(r.y[0]), x: coord_t'(r.x[0])};
    t.record.v1 = '{z: r.z[1], y: coord_t'(r.y[1]), x: coord_t'(r.x[1])};
    t.record.v2 = '{z: r.z[2], y: coord_t'(r.y[2]), x: coord_t'(r.x[2])};
    return t;
  endfunction

  function automatic string vertex_text(vertex_t v);
    longint x, y;
    x = longint'(v.x);
    y = longint'(v.y);
    return $sformatf("(%0d,%0d,%08x)", x, y, v.z);
  endfunction

  function automatic string bin_tri_text(bin_tri_t t);
    return $sformatf(
        "kind %0d large %0d box %0d,%0d..%0d,%0d area %0d prim %08x front %0d state %0d %s %s %s",
        t.kind,
        t.large_prim,
        t.tile_x0,
        t.tile_y0,
        t.tile_x1,
        t.tile_y1,
        t.area,
        t.prim_id,
        t.record.front,
        t.record.state_id,
        vertex_text(
            t.record.v0
        ),
        vertex_text(
            t.record.v1
        ),
        vertex_text(
            t.record.v2
        )
    );
  endfunction

  function automatic bin_tri_t token_beat(bin_kind_e kind);
    bin_tri_t t;
    t = '0;
    t.kind = kind;
    return t;
  endfunction

  // Random filler for fields that the design must not read
  localparam int unsigned NOISE_WORDS = 32;

  function automatic logic [64*NOISE_WORDS-1:0] noise_bits(tb_rng rng);
    logic [64*NOISE_WORDS-1:0] bits;
    for (int i = 0; i < NOISE_WORDS; i++) bits[64*i+:64] = rng.next64();
    return bits;
  endfunction

  // Pass state as the command queue presents it; fields that binning must not read get noise
  function automatic pass_t pass_state(tb_pass p, tb_rng rng);
    pass_t s;
    logic [64*NOISE_WORDS-1:0] noise;
    noise = noise_bits(rng);
    s = noise[$bits(pass_t)-1:0];
    s.desc.tile_size = (p.tile_w == 16) ? TILE_16X16 : ((p.tile_h == 16) ? TILE_32X16 : TILE_32X32);
    s.desc.samples = (p.samples == 4) ? SAMPLES_4 : ((p.samples == 2) ? SAMPLES_2 : SAMPLES_1);
    s.desc.strip_mode = p.strip_mode;
    s.desc.strip_rows = 8'(p.strip_rows);
    s.desc.width = 13'(p.width);
    s.desc.height = 13'(p.height);
    s.desc.scissor_x0 = 13'(p.scissor_x0);
    s.desc.scissor_y0 = 13'(p.scissor_y0);
    s.desc.scissor_x1 = 13'(p.scissor_x1);
    s.desc.scissor_y1 = 13'(p.scissor_y1);
    s.desc.large_threshold = 16'(p.large_threshold);
    s.desc.state_count = 7'(p.state_count);
    s.derived.strips = p.strip_mode ? (TILE_COORD_WIDTH + 1)'(p.strips()) : (TILE_COORD_WIDTH + 1)'(1);
    return s;
  endfunction

  // A random legal pass
  function automatic tb_pass random_pass(tb_rng rng, int strip_percent, int drop_percent);
    tb_pass p;
    int size;
    p = new;
    size = rng.below(3);
    p.tile_w = (size == 0) ? 16 : 32;
    p.tile_h = (size == 2) ? 32 : 16;
    p.samples = 1 << rng.below(3);
    p.width = rng.chance(30) ? 2048 : int'(rng.range(1, 2048));
    p.height = rng.chance(30) ? 2048 : int'(rng.range(1, 2048));
    if (rng.chance(20)) p.width = int'(rng.range(1, 40));
    if (rng.chance(20)) p.height = int'(rng.range(1, 40));
    if (rng.chance(40)) begin
      p.scissor_x0 = 0;
      p.scissor_y0 = 0;
      p.scissor_x1 = 8191;
      p.scissor_y1 = 8191;
    end else begin
      p.scissor_x0 = int'(rng.range(0, p.width - 1));
      p.scissor_y0 = int'(rng.range(0, p.height - 1));
      p.scissor_x1 = rng.chance(20) ? int'(rng.range(p.width, 8191)) :
          int'(rng.range(p.scissor_x0 + 1, p.width));
      p.scissor_y1 = rng.chance(20) ? int'(rng.range(p.height, 8191)) :
          int'(rng.range(p.scissor_y0 + 1, p.height));
    end
    p.strip_mode = rng.chance(strip_percent);
    p.strip_rows = rng.chance(10) ? int'(rng.range(1, 255)) : int'(rng.range(1, 4));
    p.large_threshold = rng.chance(50) ? 0 : int'(rng.range(1, 40));
    p.state_count = rng.chance(30) ? 64 : int'(rng.range(1, 64));
    p.drop = rng.chance(drop_percent);
    for (int s = 0; s < STATES; s++) begin
      p.cull[s] = rng.chance(50) ? 0 : rng.below(4);
      p.front_negative[s] = rng.chance(50);
    end
    return p;
  endfunction

  // Depth values, mostly in range, with the special cases of the clamp
  function automatic bit [31:0] random_z(tb_rng rng);
    int pick;
    pick = rng.below(100);
    if (pick < 60) return 32'(rng.range(0, 32'h3F80_0000));
    case (pick % 10)
      0: return 32'h7FC0_0000;
      1: return 32'hFF80_0001;
      2: return 32'h8000_0000;
      3: return 32'hBF00_0000;
      4: return 32'h7F80_0000;
      5: return 32'h3F80_0001;
      6: return 32'h0000_0001;
      7: return 32'h4000_0000;
      8: return 32'hFF80_0000;
      default: return 32'(rng.next64());
    endcase
  endfunction

  function automatic longint clamp_coord(longint value);
    return max2(COORD_MIN, min2(COORD_MAX, value));
  endfunction

  // A random triangle of one of several shapes, placed around the given pixel rows
  function automatic tb_beat random_triangle(tb_rng rng, tb_pass p, longint row0, longint row1);
    tb_beat b;
    longint cx, cy, size;
    int shape;
    b = new;
    b.prim_id = 32'(rng.next64());
    b.state_id = rng.below(STATES);
    for (int v = 0; v < 3; v++) b.z[v] = random_z(rng);
    cx = rng.range(-40 * 256, longint'(p.width + 40) * 256);
    cy = rng.range((row0 - 40) * 256, (row1 + 40) * 256);
    if (rng.chance(60)) begin
      // Near the scissor, which most triangles of a pass overlap
      cx = rng.range(longint'(p.scissor_x0 - 8) * 256, min2(p.width, p.scissor_x1) * 256 + 8 * 256);
      cy = rng.range(
          max2(
              row0, p.scissor_y0 - 8
          ) * 256,
          min2(
              row1, min2(p.height, p.scissor_y1)) * 256 + 8 * 256
      );
    end
    shape = rng.below(100);
    if (shape < 35) begin
      size = rng.range(1, 24 * 256);
      for (int v = 0; v < 3; v++) begin
        b.x[v] = clamp_coord(cx + rng.range(-size, size));
        b.y[v] = clamp_coord(cy + rng.range(-size, size));
      end
    end else if (shape < 50) begin
      // Inside about one pixel, where the sample cull decides
      size = rng.range(0, 300);
      for (int v = 0; v < 3; v++) begin
        b.x[v] = clamp_coord(cx + rng.range(-size, size));
        b.y[v] = clamp_coord(cy + rng.range(-size, size));
      end
    end else if (shape < 60) begin
      // Sliver along a long edge
      longint ex, ey;
      ex = rng.range(-400 * 256, 400 * 256);
      ey = rng.range(-400 * 256, 400 * 256);
      b.x[0] = clamp_coord(cx);
      b.y[0] = clamp_coord(cy);
      b.x[1] = clamp_coord(cx + ex);
      b.y[1] = clamp_coord(cy + ey);
      b.x[2] = clamp_coord(cx + ex / 2 + rng.range(-3, 3));
      b.y[2] = clamp_coord(cy + ey / 2 + rng.range(-3, 3));
    end else if (shape < 68) begin
      // Degenerate: collinear or repeated vertices
      longint ex, ey;
      ex = rng.range(-50 * 256, 50 * 256);
      ey = rng.range(-50 * 256, 50 * 256);
      b.x[0] = clamp_coord(cx);
      b.y[0] = clamp_coord(cy);
      b.x[1] = clamp_coord(cx + ex);
      b.y[1] = clamp_coord(cy + ey);
      if (rng.chance(50)) begin
        b.x[2] = clamp_coord(cx + 2 * ex);
        b.y[2] = clamp_coord(cy + 2 * ey);
      end else begin
        b.x[2] = b.x[1];
        b.y[2] = b.y[1];
      end
    end else if (shape < 78) begin
      // Anywhere in the coordinate range
      for (int v = 0; v < 3; v++) begin
        b.x[v] = rng.range(COORD_MIN, COORD_MAX);
        b.y[v] = rng.range(COORD_MIN, COORD_MAX);
      end
    end else if (shape < 90) begin
      // Vertices on tile or pixel corners
      longint unit;
      unit = rng.chance(50) ? 256 * p.tile_w : 256;
      for (int v = 0; v < 3; v++) begin
        b.x[v] = clamp_coord(floor_div(cx, unit) * unit + rng.range(-2, 2) * unit);
        b.y[v] = clamp_coord(floor_div(cy, unit) * unit + rng.range(-2, 2) * unit);
      end
    end else begin
      size = rng.range(1, 300 * 256);
      for (int v = 0; v < 3; v++) begin
        b.x[v] = clamp_coord(cx + rng.range(-size, size));
        b.y[v] = clamp_coord(cy + rng.range(-size, size));
      end
    end
    return b;
  endfunction

  function automatic tb_beat marker_beat(bit end_of_strip, bit last);
    tb_beat b;
    b = new;
    for (int v = 0; v < 3; v++) begin
      b.x[v] = 0;
      b.y[v] = 0;
      b.z[v] = 0;
    end
    b.prim_id = 32'hDEAD_0000;
    b.state_id = 0;
    b.marker = 1;
    b.end_of_strip = end_of_strip;
    b.last = last;
    return b;
  endfunction

endpackage
