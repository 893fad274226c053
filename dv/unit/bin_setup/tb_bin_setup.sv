// Bin setup unit testbench

`timescale 1ns / 1ps

import bkn_pkg::*;
import tb_bin_model_pkg::*;

// Abort of a pass, and the point at which it comes
typedef enum int {
  ABORT_NONE,
  ABORT_IDLE,
  ABORT_LOADING,
  ABORT_RUNNING,
  ABORT_RUNNING_PAUSED,
  ABORT_LAST_TAKEN
} abort_plan_e;

// Stimulus and expected results of one run between resets
class tb_setup_scenario;
  tb_rng rng;
  tb_beat stream_q[$];
  tb_pass pass_q[$];
  abort_plan_e plan_q[$];
  int plan_beats_q[$];
  int hold_q[$];
  bin_tri_t expect_q[$];
  string expect_note_q[$];
  int expect_pass_q[$];
  int pass_count;
  int expect_triangles;
  int expect_culled;
  int errors;
  int reasons[string];
  int kept_large;
  int strip_tokens;
  int dropped_passes;
  int strip_percent;

  function new(tb_rng generator);
    rng = generator;
    errors = 0;
    expect_triangles = 0;
    expect_culled = 0;
    kept_large = 0;
    strip_tokens = 0;
    dropped_passes = 0;
    pass_count = 0;
    if (!$value$plusargs("strip_percent=%d", strip_percent)) strip_percent = 40;
  endfunction

  function void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  function void push_expect(bin_tri_t item, string note);
    expect_q.push_back(item);
    expect_note_q.push_back(note);
    expect_pass_q.push_back(pass_count);
  endfunction

  // Expected output of one pass from the Binning rules
  function void expect_pass(tb_pass p, tb_beat beats[$]);
    int strip;
    strip = 0;
    if (p.drop) begin
      // Rejected beats are counted as accepted triangles and nothing else
      foreach (beats[i]) if (!beats[i].marker) expect_triangles++;
      dropped_passes++;
      return;
    end
    foreach (beats[i]) begin
      tb_beat b;
      b = beats[i];
      if (!b.marker) begin
        tb_binned r;
        r = bin_triangle(p, b, strip);
        expect_triangles++;
        if (r.culled) begin
          expect_culled++;
          reasons[r.reason]++;
        end else begin
          if (r.large_prim) kept_large++;
          push_expect(binned_beat(r), $sformatf("triangle %08x", b.prim_id));
        end
      end
      if (p.strip_mode && (b.end_of_strip || b.last) && strip < p.strips()) begin
        push_expect(token_beat(BIN_END_STRIP), $sformatf("end of strip %0d", strip));
        strip_tokens++;
        strip++;
      end
      if (p.strip_mode && b.last) begin
        while (strip < p.strips()) begin
          push_expect(token_beat(BIN_END_STRIP), $sformatf("end of empty strip %0d", strip));
          strip_tokens++;
          strip++;
        end
      end
      if (b.last) begin
        push_expect(token_beat(BIN_END_PASS), "end of pass");
      end
    end
  endfunction

  // Queue a pass, its beats and how the testbench presents it. The hold delays the pass's state
  // writes while its beats are already offered.
  function void add_pass(tb_pass p, tb_beat beats[$], abort_plan_e abort = ABORT_NONE,
                         int abort_beats = 0, int hold = 0);
    pass_count++;
    pass_q.push_back(p);
    plan_q.push_back(abort);
    plan_beats_q.push_back(abort_beats);
    hold_q.push_back(hold);
    foreach (beats[i]) stream_q.push_back(beats[i]);
    expect_pass(p, beats);
  endfunction

  // Random beats of one pass in frame or strip binning
  function void random_pass_beats(tb_pass p, int most, ref tb_beat beats[$]);
    beats = {};
    if (!p.strip_mode || p.drop) begin
      int count;
      count = rng.below(most + 1);
      for (int i = 0; i < count; i++) begin
        tb_beat b;
        b = random_triangle(rng, p, 0, p.height);
        b.end_of_strip = rng.chance(10);
        beats.push_back(b);
        if (rng.chance(5)) beats.push_back(marker_beat(rng.chance(50), 1'b0));
      end
      if (beats.size() > 0 && rng.chance(60)) beats[$].last = 1'b1;
      else beats.push_back(marker_beat(rng.chance(30), 1'b1));
    end else begin
      int strips, stop;
      bit closed;
      strips = p.strips();
      stop   = rng.chance(15) ? rng.below(strips) : strips;
      if (stop > 12) stop = 12;
      closed = 0;
      for (int s = 0; s < stop && !closed; s++) begin
        longint row0, row1;
        int count;
        bit final_strip;
        row0 = longint'(s) * p.strip_rows * p.tile_h;
        row1 = row0 + p.strip_rows * p.tile_h;
        count = rng.below(most / 4 + 2);
        final_strip = s == strips - 1;
        for (int i = 0; i < count; i++) beats.push_back(random_triangle(rng, p, row0, row1));
        if (count > 0 && rng.chance(50)) begin
          beats[$].end_of_strip = 1'b1;
          if (final_strip && rng.chance(70)) begin
            beats[$].last = 1'b1;
            closed = 1;
          end
        end else begin
          beats.push_back(marker_beat(1'b1, final_strip && rng.chance(70)));
          closed = beats[$].last;
        end
      end
      if (!closed) begin
        if (rng.chance(25)) beats.push_back(marker_beat(1'b1, 1'b0));
        if (rng.chance(30)) begin
          tb_beat b;
          b = random_triangle(rng, p, 0, p.height);
          b.end_of_strip = rng.chance(50);
          b.last = 1'b1;
          beats.push_back(b);
        end else begin
          beats.push_back(marker_beat(rng.chance(50), 1'b1));
        end
      end
    end
  endfunction

  function tb_pass plain_pass();
    tb_pass p;
    p = new;
    p.tile_w = 16;
    p.tile_h = 16;
    p.samples = 1;
    p.width = 2048;
    p.height = 2048;
    p.scissor_x0 = 0;
    p.scissor_y0 = 0;
    p.scissor_x1 = 8191;
    p.scissor_y1 = 8191;
    p.strip_mode = 0;
    p.strip_rows = 1;
    p.large_threshold = 0;
    p.state_count = 64;
    p.drop = 0;
    for (int s = 0; s < STATES; s++) begin
      p.cull[s] = 0;
      p.front_negative[s] = 0;
    end
    return p;
  endfunction

  function tb_beat make_triangle(longint x0, longint y0, longint x1, longint y1, longint x2,
                                 longint y2, int state_id);
    tb_beat b;
    b = new;
    b.x[0] = x0;
    b.y[0] = y0;
    b.x[1] = x1;
    b.y[1] = y1;
    b.x[2] = x2;
    b.y[2] = y2;
    for (int v = 0; v < 3; v++) b.z[v] = 32'h3F00_0000;
    b.prim_id  = 32'(rng.next64());
    b.state_id = state_id;
    return b;
  endfunction

  // Directed triangle whose verdict is stated by hand and must match the model
  function void directed(tb_pass p, ref tb_beat beats[$], input tb_beat b, int strip, bit culled,
                         string name);
    tb_binned r;
    r = bin_triangle(p, b, strip);
    if (r.culled != culled) begin
      fail($sformatf("model disagrees with the stated verdict of '%s' (model%s)", name, r.reason));
    end
    beats.push_back(b);
  endfunction

  function void build_directed();
    tb_pass p;
    tb_beat beats[$];
    tb_beat b;
    longint lim;
    lim = 64'sd1 <<< 23;

    // Coordinate limits, windings, zero area, facing, sample cull at 1x
    p = plain_pass();
    p.state_count = 4;
    p.cull[1] = 2;
    p.cull[2] = 1;
    p.cull[3] = 2;
    p.front_negative[3] = 1;
    p.cull[0] = 0;
    beats = {};
    directed(p, beats, make_triangle(-lim, -lim, lim - 1, -lim, 0, lim - 1, 0), 0, 0,
             "coordinate limits");
    directed(p, beats, make_triangle(-lim, -lim, 0, lim - 1, lim - 1, -lim, 0), 0, 0,
             "coordinate limits, other winding");
    directed(p, beats, make_triangle(lim - 1, lim - 1, -lim, lim - 1, lim - 1, -lim, 0), 0, 0,
             "coordinate limits, far corner");
    directed(p, beats, make_triangle(0, 0, 256, 256, 512, 512, 0), 0, 1, "collinear");
    directed(p, beats, make_triangle(700, 700, 700, 700, 700, 700, 0), 0, 1, "one point");
    directed(p, beats, make_triangle(-lim, -lim, lim - 1, lim - 1, 0, 0, 0), 0, 1,
             "collinear across the range");
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 4096, 1), 0, 0, "front, back culled");
    directed(p, beats, make_triangle(0, 0, 0, 4096, 4096, 0, 1), 0, 1, "back, back culled");
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 4096, 2), 0, 1, "front, front culled");
    directed(p, beats, make_triangle(0, 0, 0, 4096, 4096, 0, 2), 0, 0, "back, front culled");
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 4096, 3), 0, 1,
             "positive area is back when front_negative");
    directed(p, beats, make_triangle(0, 0, 0, 4096, 4096, 0, 3), 0, 0,
             "negative area is front when front_negative");
    directed(p, beats, make_triangle(0, 0, 0, 4096, 4096, 0, 9), 0, 0,
             "state beyond the table uses state 0");
    directed(p, beats, make_triangle(0, 0, 100, 0, 0, 100, 0), 0, 1, "inside pixel, no centre");
    directed(p, beats, make_triangle(100, 100, 140, 100, 100, 140, 0), 0, 0,
             "box holds the centre");
    directed(p, beats, make_triangle(128, 128, 129, 128, 128, 129, 0), 0, 0,
             "corner on the centre");
    directed(p, beats, make_triangle(130, 0, 380, 0, 130, 500, 0), 0, 1,
             "between two centre columns");
    directed(p, beats, make_triangle(-9000, 0, -5000, 0, -5000, 9000, 0), 0, 1, "left of area");
    directed(p, beats, make_triangle(2048 * 256, 0, 2100 * 256, 0, 2048 * 256, 900, 0), 0, 1,
             "right of area");
    directed(p, beats, make_triangle(
             2047 * 256 + 100, 0, 2048 * 256 + 5000, 0, 2047 * 256 + 100, 900, 0), 0, 0,
             "last column");
    b = make_triangle(0, 0, 4096, 0, 0, 4096, 0);
    b.z[0] = 32'h7FC0_0001;
    b.z[1] = 32'h8000_0000;
    b.z[2] = 32'h7F80_0000;
    directed(p, beats, b, 0, 0, "depth NaN, -0 and infinity");
    b = make_triangle(0, 0, 0, 4096, 4096, 0, 0);
    b.z[0] = 32'hBF80_0000;
    b.z[1] = 32'h3F80_0000;
    b.z[2] = 32'h0000_0003;
    directed(p, beats, b, 0, 0, "depth -1, 1 and a subnormal, swapped");
    beats.push_back(marker_beat(1'b1, 1'b0));
    beats[$-1].last = 1'b0;
    beats.push_back(marker_beat(1'b0, 1'b1));
    add_pass(p, beats);

    // Scissor and the sample cull at 2x
    p = plain_pass();
    p.samples = 2;
    p.width = 100;
    p.height = 100;
    p.scissor_x0 = 10;
    p.scissor_y0 = 10;
    p.scissor_x1 = 50;
    p.scissor_y1 = 60;
    beats = {};
    directed(p, beats, make_triangle(
             20 * 256 + 70,
             20 * 256 + 70,
             20 * 256 + 180,
             20 * 256 + 70,
             20 * 256 + 70,
             20 * 256 + 180,
             0
             ), 0, 1, "2x, between both sample positions");
    directed(p, beats, make_triangle(
             20 * 256 + 60,
             20 * 256 + 190,
             20 * 256 + 70,
             20 * 256 + 190,
             20 * 256 + 60,
             20 * 256 + 200,
             0
             ), 0, 1, "2x, column of one sample and row of the other");
    directed(
        p, beats, make_triangle(
        20 * 256 + 60, 20 * 256 + 60, 20 * 256 + 70, 20 * 256 + 60, 20 * 256 + 60, 20 * 256 + 70, 0
        ), 0, 0, "2x, second sample");
    directed(p, beats, make_triangle(50 * 256, 20 * 256, 51 * 256, 20 * 256, 50 * 256, 30 * 256, 0),
             0, 1, "first column past the scissor");
    directed(p, beats, make_triangle(49 * 256, 20 * 256, 51 * 256, 20 * 256, 49 * 256, 30 * 256, 0),
             0, 0, "last column of the scissor");
    directed(p, beats, make_triangle(20 * 256, 60 * 256, 30 * 256, 60 * 256, 20 * 256, 70 * 256, 0),
             0, 1, "first row past the scissor");
    directed(p, beats, make_triangle(20 * 256, 9 * 256, 30 * 256, 9 * 256, 20 * 256, 10 * 256 - 1, 0
             ), 0, 1, "row above the scissor");
    directed(p, beats, make_triangle(0, 0, 200 * 256, 0, 0, 200 * 256, 0), 0, 0,
             "covers the scissor");
    beats[$].last = 1'b1;
    add_pass(p, beats);

    // Strip clipping and empty strips at TLAST, 4x sample cull
    p = plain_pass();
    p.samples = 4;
    p.tile_w = 32;
    p.tile_h = 32;
    p.width = 90;
    p.height = 100;
    p.strip_mode = 1;
    p.strip_rows = 1;
    p.large_threshold = 1;
    beats = {};
    directed(p, beats, make_triangle(0, 0, 80 * 256, 0, 0, 40 * 256, 0), 0, 0, "strip 0 part");
    directed(p, beats, make_triangle(0, 40 * 256, 80 * 256, 40 * 256, 0, 50 * 256, 0), 0, 1,
             "below strip 0");
    directed(p, beats, make_triangle(90, 90, 100, 90, 90, 100, 0), 0, 1,
             "4x, column of one sample and row of another");
    directed(p, beats, make_triangle(90, 25, 100, 25, 90, 40, 0), 0, 0, "4x, first sample");
    beats[$].end_of_strip = 1'b1;
    directed(p, beats, make_triangle(0, 0, 80 * 256, 0, 0, 40 * 256, 0), 1, 0, "strip 1 part");
    directed(p, beats, make_triangle(0, 0, 80 * 256, 0, 0, 31 * 256, 0), 1, 1, "above strip 1");
    directed(p, beats, make_triangle(40 * 256, 32 * 256, 41 * 256, 32 * 256, 40 * 256, 33 * 256, 0),
             1, 0, "small, strip 1");
    beats[$].last = 1'b1;
    add_pass(p, beats);

    // A rejected descriptor: every beat is dropped
    p = plain_pass();
    p.drop = 1;
    beats = {};
    for (int i = 0; i < 6; i++) beats.push_back(make_triangle(0, 0, 4096, 0, 0, 4096, 0));
    beats.push_back(marker_beat(1'b1, 1'b0));
    beats[$].last = 1'b1;
    add_pass(p, beats);

    // Empty pass
    p = plain_pass();
    beats = {};
    beats.push_back(marker_beat(1'b0, 1'b1));
    add_pass(p, beats);

    // Strip ends after the last strip have no effect
    p = plain_pass();
    p.height = 40;
    p.strip_mode = 1;
    p.strip_rows = 2;
    p.tile_h = 16;
    p.tile_w = 32;
    beats = {};
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 4096, 0), 0, 0, "strip 0 of 2");
    beats.push_back(marker_beat(1'b1, 1'b0));
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 40 * 256, 0), 1, 0, "strip 1 of 2");
    beats[$].end_of_strip = 1'b1;
    beats.push_back(marker_beat(1'b1, 1'b0));
    directed(p, beats, make_triangle(0, 0, 4096, 0, 0, 40 * 256, 0), 2, 1, "after the last strip");
    beats.push_back(marker_beat(1'b1, 1'b1));
    add_pass(p, beats);

    // Large-primitive threshold
    p = plain_pass();
    p.large_threshold = 4;
    beats = {};
    directed(p, beats, make_triangle(0, 0, 40 * 256, 0, 0, 20 * 256, 0), 0, 0, "3x2 tiles");
    directed(p, beats, make_triangle(0, 0, 20 * 256, 0, 0, 20 * 256, 0), 0, 0, "2x2 tiles");
    beats[$].last = 1'b1;
    add_pass(p, beats);
  endfunction

  // Vertex boxes of 32,768 pixels or more reach past 16,383 pixels, where the sample test needs
  // every bit of the pixel span
  function void build_wide_boxes();
    longint half;
    longint lim;
    half = 64'sd16384 * 256;
    lim  = 64'sd1 <<< 23;
    for (int size = 0; size < 3; size++) begin
      for (int samples = 1; samples <= 4; samples *= 2) begin
        tb_pass p;
        tb_beat beats[$];
        p = plain_pass();
        p.tile_w = (size == 0) ? 16 : 32;
        p.tile_h = (size == 2) ? 32 : 16;
        p.samples = samples;
        beats = {};
        directed(p, beats, make_triangle(half, -half, half, half, -half, half, 0), 0, 0,
                 "box 32,768 pixels wide and tall");
        directed(p, beats, make_triangle(half, -half, -half, half, half, half, 0), 0, 0,
                 "box 32,768 pixels wide and tall, other winding");
        directed(p, beats, make_triangle(-half, 100 * 256, half, 100 * 256, 0, 140 * 256, 0), 0, 0,
                 "box 32,768 pixels wide");
        directed(p, beats, make_triangle(100 * 256, -half, 100 * 256, half, 140 * 256, 0, 0), 0, 0,
                 "box 32,768 pixels tall");
        directed(p, beats, make_triangle(0, 100 * 256, lim - 1, 100 * 256, 0, 140 * 256, 0), 0, 0,
                 "right edge at the coordinate limit");
        directed(p, beats, make_triangle(100 * 256, 0, 100 * 256, lim - 1, 140 * 256, 0, 0), 0, 0,
                 "bottom edge at the coordinate limit");
        directed(p, beats, make_triangle(-lim, -lim, lim - 1, lim - 1, -lim, lim - 1, 0), 0, 0,
                 "box of the whole coordinate range");
        beats[$].last = 1'b1;
        add_pass(p, beats);
      end
    end
  endfunction

  function void build_random(int passes, int most);
    for (int i = 0; i < passes; i++) begin
      tb_pass p;
      tb_beat beats[$];
      p = random_pass(rng, strip_percent, 10);
      random_pass_beats(p, most, beats);
      add_pass(p, beats);
    end
  endfunction

  function void build_rate(int count);
    tb_pass p;
    tb_beat beats[$];
    p = plain_pass();
    beats = {};
    for (int i = 0; i < count; i++) begin
      longint x, y;
      x = rng.range(0, 2000) * 256;
      y = rng.range(0, 2000) * 256;
      beats.push_back(make_triangle(x, y, x + 2048, y, x, y + 2048, 0));
    end
    beats[$].last = 1'b1;
    add_pass(p, beats);
  endfunction

  // Triangle of 16 x 16 pixels that no rule culls in a plain pass
  function tb_beat visible_triangle(int index);
    longint x, y;
    x = longint'((index * 40) % 1800) * 256;
    y = longint'((index * 56) % 1800) * 256;
    return make_triangle(x, y, x + 4096, y, x, y + 4096, 0);
  endfunction

  function void visible_beats(int count, bit marker_last, ref tb_beat beats[$]);
    beats = {};
    for (int i = 0; i < count; i++) beats.push_back(visible_triangle(i));
    if (marker_last) beats.push_back(marker_beat(1'b0, 1'b1));
    else beats[$].last = 1'b1;
  endfunction

  // Passes held back while their beats wait, a rejected pass, and an abort at each point of a pass
  function void build_stream();
    tb_pass p;
    tb_beat beats[$];

    // Frame pass held back after reset, ended by a marker beat
    p = plain_pass();
    p.state_count = 2;
    p.cull[1] = 2;
    beats = {};
    for (int i = 0; i < 6; i++) beats.push_back(random_triangle(rng, p, 0, p.height));
    beats.push_back(marker_beat(1'b0, 1'b1));
    add_pass(p, beats, ABORT_NONE, 0, 40);

    // Two strips of three one-tile triangles, held back after the previous TLAST
    p = plain_pass();
    p.width = 960;
    p.height = 32;
    p.strip_mode = 1;
    p.strip_rows = 1;
    beats = {};
    for (int strip = 0; strip < 2; strip++) begin
      for (int tile = 0; tile < 3; tile++) begin
        tb_beat b;
        longint x, y;
        x = longint'(tile * 16 + 4) * 256;
        y = longint'(strip * 16 + 4) * 256;
        b = make_triangle(x, y, x + 2048, y, x, y + 2048, 0);
        b.end_of_strip = tile == 2;
        beats.push_back(b);
      end
    end
    beats[$].last = 1'b1;
    add_pass(p, beats, ABORT_NONE, 0, 60);

    // Rejected descriptor
    p = plain_pass();
    p.drop = 1;
    visible_beats(6, 1'b1, beats);
    beats[$].end_of_strip = 1'b1;
    add_pass(p, beats, ABORT_NONE, 0, 20);

    // Abort after three beats, the rest sent after the clear
    p = plain_pass();
    visible_beats(10, 1'b1, beats);
    add_pass(p, beats, ABORT_RUNNING_PAUSED, 3);

    // Abort after four beats, TLAST taken during cancel
    p = plain_pass();
    visible_beats(12, 1'b1, beats);
    add_pass(p, beats, ABORT_RUNNING, 4);

    // Abort with TLAST in the input buffer behind a stalled output. Eight triangles take every
    // credit, so the ninth waits at the head and the buffer's four places end with TLAST.
    p = plain_pass();
    visible_beats(11, 1'b1, beats);
    add_pass(p, beats, ABORT_LAST_TAKEN);

    // Abort while the state table is written, so the pass is dropped
    p = plain_pass();
    p.drop = 1;
    visible_beats(5, 1'b0, beats);
    add_pass(p, beats, ABORT_LOADING);

    // Abort with no pass, then a pass that must bin its own beats
    p = plain_pass();
    beats = {};
    for (int i = 0; i < 8; i++) beats.push_back(random_triangle(rng, p, 0, p.height));
    beats[$].last = 1'b1;
    add_pass(p, beats, ABORT_IDLE, 0, 10);

    // Empty pass
    p = plain_pass();
    beats = {};
    beats.push_back(marker_beat(1'b0, 1'b1));
    add_pass(p, beats);
  endfunction

  // Strip pass of 960 pixels and the given height, 16x16 tiles, one tile row per strip
  function tb_pass strip_pass(int height);
    tb_pass p;
    p = plain_pass();
    p.width = 960;
    p.height = height;
    p.strip_mode = 1;
    p.strip_rows = 1;
    return p;
  endfunction

  // One-tile triangle in tile (tile, strip) of a 16x16 strip pass
  function tb_beat tile_triangle(int tile, int strip);
    longint x, y;
    x = longint'(tile * 16 + 4) * 256;
    y = longint'(strip * 16 + 4) * 256;
    return make_triangle(x, y, x + 2048, y, x, y + 2048, 0);
  endfunction

  // Strips of three triangles in tiles 0 to 2, the third with end_of_strip, TLAST on the last
  // beat of strip last_strip
  function void strip_beats(int last_strip, ref tb_beat beats[$]);
    beats = {};
    for (int strip = 0; strip <= last_strip; strip++) begin
      for (int tile = 0; tile < 3; tile++) beats.push_back(tile_triangle(tile, strip));
      beats[$].end_of_strip = 1'b1;
    end
    beats[$].last = 1'b1;
  endfunction

  // Strip passes that outrun the list writer's slots, strips ended empty, an abort with
  // reservations outstanding, end_of_strip after the last strip and an empty strip pass
  function void build_slots();
    tb_pass p;
    tb_beat beats[$];

    // 64 strips of 60 tiles sent back to back
    p = strip_pass(1024);
    strip_beats(63, beats);
    add_pass(p, beats);

    // TLAST in strip 2 of 64 without end_of_strip, so 61 strips end empty
    p = strip_pass(1024);
    strip_beats(2, beats);
    beats[$].end_of_strip = 1'b0;
    add_pass(p, beats);

    // Abort after 30 beats (strip 9) with the source running
    p = strip_pass(1024);
    strip_beats(20, beats);
    add_pass(p, beats, ABORT_RUNNING, 30);

    // A strip pass right after the abort
    p = strip_pass(512);
    strip_beats(31, beats);
    add_pass(p, beats);

    // end_of_strip after the last of 2 strips, then a triangle and TLAST
    p = strip_pass(32);
    strip_beats(1, beats);
    beats[$].last = 1'b0;
    beats.push_back(marker_beat(1'b1, 1'b0));
    beats.push_back(tile_triangle(5, 1));
    beats[$].end_of_strip = 1'b1;
    beats.push_back(marker_beat(1'b1, 1'b1));
    add_pass(p, beats);

    // Empty strip pass of 8 strips
    p = strip_pass(128);
    beats = {};
    beats.push_back(marker_beat(1'b0, 1'b1));
    add_pass(p, beats);

    // Frame pass between strip passes, then 10 more strips
    p = plain_pass();
    visible_beats(20, 1'b1, beats);
    add_pass(p, beats);
    p = strip_pass(160);
    strip_beats(9, beats);
    add_pass(p, beats);
  endfunction

  // PERF_TRIANGLES through an abort: a beat dropped in the clock of the clear, and a triangle
  // beat with end_of_strip whose triangle went out before the cancel
  function void build_perf();
    tb_pass p;
    tb_beat beats[$];

    // 40 triangles, cancel after 4; the drop runs past the clear at one beat per clock
    p = plain_pass();
    visible_beats(40, 1'b1, beats);
    add_pass(p, beats, ABORT_RUNNING, 4);

    // Output stalled: 8 triangles take every credit, the 8th carries end_of_strip and waits at
    // the head for its strip token, and TLAST enters the buffer behind it
    p = strip_pass(32);
    beats = {};
    for (int tile = 0; tile < 8; tile++) beats.push_back(tile_triangle(tile, 0));
    beats[$].end_of_strip = 1'b1;
    beats.push_back(tile_triangle(0, 1));
    beats.push_back(tile_triangle(1, 1));
    beats.push_back(marker_beat(1'b1, 1'b1));
    add_pass(p, beats, ABORT_LAST_TAKEN);

    // The same with TLAST on the triangle beat that waits for its tokens
    p = strip_pass(32);
    beats = {};
    for (int tile = 0; tile < 8; tile++) beats.push_back(tile_triangle(tile, 0));
    beats[$].last = 1'b1;
    add_pass(p, beats, ABORT_LAST_TAKEN);

    // A plain pass after the aborts
    p = plain_pass();
    visible_beats(12, 1'b0, beats);
    add_pass(p, beats);
  endfunction

  function state_write_t state_record(tb_pass p, int index, bit bin_copy);
    state_write_t w;
    logic [64*NOISE_WORDS-1:0] noise;
    noise = noise_bits(rng);
    w = noise[$bits(state_write_t)-1:0];
    w.bin_copy = bin_copy;
    w.index = STATE_ID_WIDTH'(index);
    if (bin_copy) begin
      w.state.cull = cull_e'(p.cull[index]);
      w.state.front_negative = p.front_negative[index];
    end
    return w;
  endfunction
endclass

module tb_bin_setup;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  // The real sequencer holds cancel for at least 17 clocks
  localparam int CANCEL_CLOCKS = 20;
  // Allow the previous pass's last token to leave the pipeline before a presented pass opens
  localparam int OPEN_MARGIN = 12;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Design under test
  logic tri_tvalid, tri_tready, tri_tlast;
  logic [TRI_TDATA_WIDTH-1:0] tri_tdata;
  logic [TRI_TUSER_WIDTH-1:0] tri_tuser;
  logic bin_valid, bin_drop, bin_pass_end;
  copy_t bin_copy;
  pass_t bin_pass;
  logic state_write_valid;
  state_write_t state_write;
  logic bin_tri_valid, bin_tri_ready;
  bin_tri_t bin_tri;
  logic perf_triangle, perf_culled;
  abort_t abort_in;
  slot_count_t slots_idle;
  logic strip_opened;

  bkn_bin_setup dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tri_tvalid       (tri_tvalid),
      .o_tri_tready       (tri_tready),
      .i_tri_tdata        (tri_tdata),
      .i_tri_tuser        (tri_tuser),
      .i_tri_tlast        (tri_tlast),
      .i_bin_valid        (bin_valid),
      .i_bin_copy         (bin_copy),
      .i_bin_pass         (bin_pass),
      .i_bin_drop         (bin_drop),
      .o_bin_pass_end     (bin_pass_end),
      .i_abort            (abort_in),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_slots_idle       (slots_idle),
      .i_strip_opened     (strip_opened),
      .o_bin_tri_valid    (bin_tri_valid),
      .i_bin_tri_ready    (bin_tri_ready),
      .o_bin_tri          (bin_tri),
      .o_perf_triangle    (perf_triangle),
      .o_perf_culled      (perf_culled)
  );

  //--------------------------------------------------------------------------
  // Testbench state
  //--------------------------------------------------------------------------
  typedef enum int {
    CTL_GAP,
    CTL_WRITE,
    CTL_OPEN,
    CTL_CLOSE,
    CTL_DONE
  } control_e;

  tb_rng rng;
  tb_setup_scenario scn;
  string seed_name, mode;
  int unsigned cycle;
  int errors;
  event ticked;

  bit holding;
  int gap_percent, stall_percent;
  control_e control;
  int control_wait, write_index, passes_ended;
  tb_pass open_pass;
  int seen_triangles, seen_culled, seen_outputs;
  bit in_reset, check_first_ready;
  int first_beat_cycle, first_out_cycle, last_out_cycle, accepted_beats;

  // Stream rule bookkeeping. A pass counts as presented from the drive that raises its bin_valid
  // or bin_drop, and TREADY may be high only from the next clock until its TLAST is taken.
  int presented_count, presented_before, last_taken_count;
  bit pass_presented, open_reported;
  int pass_index, pass_beats, presented_cycle;
  int first_offer_cycle;

  // Abort and its effect on the command queue's outputs
  abort_plan_e open_plan;
  int open_abort_beats, abort_clocks, aborts;
  bit abort_pending, after_clear, cleared_open;
  bit source_paused, output_stalled, stream_report;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: %s", message);
      $fatal(1, "too many errors");
    end
  endfunction

  //--------------------------------------------------------------------------
  // List writer slot model
  //--------------------------------------------------------------------------
  // Four domain slots taken in order. A strip's slot opens OPEN_DELAY clocks after the token that
  // opens it leaves bin setup (or its pass's first item, for strip 0) and once a slot is idle. It
  // frees a render time after both its open and its own end token, oldest first. A binning pass
  // stays in the model until its end token is out and its slots are free, as the command queue
  // holds bin_valid until the list writer is done.
  localparam int SLOTS = 4;
  localparam int OPEN_DELAY = 24;

  int slot_strip_q[$], slot_open_q[$], slot_render_q[$];
  int open_due_q[$], open_strip_q[$];
  int strip_end_cycle[int];
  bit model_busy, out_first, out_done, out_strip_mode;
  int out_strips, out_strip;
  bit port_strip_mode;
  int port_strips, port_strip, port_ended;
  int render_min, render_max;
  int model_opens, unreserved_waits, stall_clocks;
  bit slot_reported;

  function automatic void model_reset();
    slot_strip_q = {};
    slot_open_q = {};
    slot_render_q = {};
    open_due_q = {};
    open_strip_q = {};
    strip_end_cycle.delete();
    model_busy = 0;
    out_first = 0;
    out_done = 0;
    out_strip_mode = 0;
    port_strip_mode = 0;
    port_strip = 0;
    port_ended = 0;
    slot_reported = 0;
    slots_idle = slot_count_t'(SLOTS);
    strip_opened = 1'b0;
  endfunction

  // A binning pass is presented: it takes the model until its end
  function automatic void model_present(tb_pass p);
    if (p.drop) return;
    model_busy = 1;
    out_first = 1;
    out_done = 0;
    out_strip_mode = p.strip_mode;
    out_strips = p.strips();
    out_strip = 0;
    port_strip_mode = p.strip_mode;
    port_strips = p.strips();
    port_strip = 0;
    port_ended = 0;
    strip_end_cycle.delete();
  endfunction

  function automatic void model_queue_open(int strip);
    open_due_q.push_back(int'(cycle) + OPEN_DELAY);
    open_strip_q.push_back(strip);
  endfunction

  // Open, free and report in one clock. A freed slot shows idle for a clock before an open takes
  // it, as in the list writer, whose waiting token sees the slot's new state a clock later.
  function automatic void model_step();
    strip_opened = 1'b0;
    if (open_due_q.size() > 0 && open_due_q[0] <= int'(cycle)) begin
      if (slot_strip_q.size() < SLOTS) begin
        slot_strip_q.push_back(open_strip_q.pop_front());
        slot_open_q.push_back(int'(cycle));
        slot_render_q.push_back(int'(rng.range(render_min, render_max)));
        void'(open_due_q.pop_front());
        strip_opened = 1'b1;
        model_opens++;
        slot_reported = 0;
      end else if (!slot_reported) begin
        // A strip whose predecessor's end was taken at the port must find its slot idle, so that
        // the end token that opens it is not held. A later strip ended empty by TLAST may wait.
        if (open_strip_q[0] <= port_ended) begin
          fail($sformatf("strip %0d, whose predecessor's end was taken, finds every slot taken at its open",
                         open_strip_q[0]));
        end else begin
          unreserved_waits++;
        end
        slot_reported = 1;
      end
    end
    while (slot_strip_q.size() > 0 && strip_end_cycle.exists(slot_strip_q[0])) begin
      int ready;
      ready = (slot_open_q[0] > strip_end_cycle[slot_strip_q[0]]) ? slot_open_q[0] :
          strip_end_cycle[slot_strip_q[0]];
      if (int'(cycle) < ready + slot_render_q[0]) break;
      void'(slot_strip_q.pop_front());
      void'(slot_open_q.pop_front());
      void'(slot_render_q.pop_front());
    end
    slots_idle = slot_count_t'(SLOTS - slot_strip_q.size());
    if (model_busy && out_done && open_due_q.size() == 0 && slot_strip_q.size() == 0) model_busy = 0;
  endfunction

  // Bin setup's output: strip opens and strip ends
  function automatic void model_output(bin_tri_t item);
    if (!out_strip_mode) begin
      if (item.kind == BIN_END_PASS) out_done = 1;
      return;
    end
    if (out_first) begin
      model_queue_open(0);
      out_first = 0;
    end
    if (item.kind == BIN_END_STRIP) begin
      strip_end_cycle[out_strip] = int'(cycle);
      out_strip++;
      if (out_strip < out_strips) model_queue_open(out_strip);
    end
    if (item.kind == BIN_END_PASS) out_done = 1;
  endfunction

  // The stream port: strips whose beats are taken
  function automatic void model_port(logic [TRI_TUSER_WIDTH-1:0] user, logic last);
    tri_user_t fields;
    fields = user;
    if (!port_strip_mode || open_pass.drop || cleared_open) return;
    if (fields.end_of_strip && !last && port_strip < port_strips - 1) port_strip++;
    port_ended = (last && port_strip < port_strips - 1) ? port_strip + 1 : port_strip;
  endfunction

  //--------------------------------------------------------------------------
  // Drive the inputs of one cycle
  //--------------------------------------------------------------------------
  function automatic void drive();
    bit gap, aborting;

    // Abort phases, cancel for CANCEL_CLOCKS and then clear for one clock
    after_clear = abort_in.clear;
    abort_in.clear = 1'b0;
    if (abort_pending) begin
      abort_pending = 0;
      abort_in.cancel = 1'b1;
      abort_clocks = CANCEL_CLOCKS;
      aborts++;
      if (stream_report) $display("[%0d] abort: cancel rises", cycle);
    end else if (abort_in.cancel) begin
      abort_clocks--;
      if (abort_clocks == 0) begin
        abort_in.cancel = 1'b0;
        abort_in.clear  = 1'b1;
        if (stream_report) $display("[%0d] abort: clear", cycle);
      end
    end
    aborting = abort_in.cancel || abort_in.clear || abort_pending;

    // Take the clear into the pass state as the command queue does
    if (after_clear) begin
      source_paused  = 0;
      output_stalled = 0;
      case (control)
        CTL_OPEN: cleared_open = 1;
        CTL_CLOSE: begin
          control = CTL_GAP;
          control_wait = 0;
        end
        CTL_WRITE: control = CTL_OPEN;
        default: ;
      endcase
    end

    if (after_clear) model_reset();
    model_step();

    // Stream, holding a beat until it is taken. The first cycle after reset always offers one.
    if (!holding) begin
      gap = rng.chance(gap_percent);
      if (scn.stream_q.size() > 0 && !source_paused && (check_first_ready || !gap)) begin
        tri_tvalid = 1'b1;
        tri_tdata  = scn.stream_q[0].tdata();
        tri_tuser  = scn.stream_q[0].tuser();
        tri_tlast  = scn.stream_q[0].last;
      end else begin
        tri_tvalid = 1'b0;
        tri_tdata  = {8{32'(rng.next64())}};
        tri_tuser  = 40'(rng.next64());
        tri_tlast  = rng.chance(50);
      end
    end

    // Output backpressure
    bin_tri_ready = !rng.chance(stall_percent) && !output_stalled;

    // Pass state and the state table
    state_write_valid = 1'b0;
    state_write = scn.state_record(scn.plain_pass(), 0, 1'b0);
    case (control)
      CTL_GAP: begin
        // Fetch no pass during an abort
        if (control_wait > 0) control_wait--;
        else if (aborting) ;
        else if (scn.pass_q.size() == 0) control = CTL_DONE;
        else if (scn.hold_q[0] > 0) begin
          control_wait = scn.hold_q[0] - 1;
          scn.hold_q[0] = 0;
        end else if (scn.plan_q[0] == ABORT_IDLE) begin
          scn.plan_q[0] = ABORT_NONE;
          abort_pending = 1;
          if (stream_report) $display("[%0d] abort with no pass open", cycle);
        end else begin
          open_pass = scn.pass_q.pop_front();
          open_plan = scn.plan_q.pop_front();
          open_abort_beats = scn.plan_beats_q.pop_front();
          void'(scn.hold_q.pop_front());
          bin_pass = pass_state(open_pass, rng);
          write_index = 0;
          pass_index++;
          pass_presented = 0;
          open_reported = 0;
          pass_beats = 0;
          cleared_open = 0;
          output_stalled = open_plan == ABORT_LAST_TAKEN;
          control = (open_pass.drop && open_plan != ABORT_LOADING) ? CTL_OPEN : CTL_WRITE;
        end
      end
      CTL_WRITE: begin
        // Stop the state reads on an abort; the pass is then dropped
        if (!aborting) begin
          state_write_valid = 1'b1;
          if (rng.chance(20)) begin
            // A rendering copy's record, which bin setup must ignore
            state_write = scn.state_record(scn.plain_pass(), rng.below(STATES), 1'b0);
          end else begin
            state_write = scn.state_record(open_pass, write_index, 1'b1);
            write_index++;
          end
          if (open_plan == ABORT_LOADING && write_index == STATES / 3) begin
            open_plan = ABORT_NONE;
            abort_pending = 1;
            if (stream_report) $display("[%0d] abort while the state table is written", cycle);
          end
        end
        if (write_index == STATES) control = CTL_OPEN;
        if (control == CTL_OPEN) begin
          // Open the pass on the clock after the last record
          bin_valid = 1'b0;
          bin_drop  = 1'b0;
          return;
        end
      end
      CTL_CLOSE: begin
        if (control_wait > 0) control_wait--;
        else if (!model_busy) begin
          control = CTL_GAP;
          control_wait = rng.below(4);
        end
      end
      default: ;
    endcase
    if (control == CTL_OPEN || control == CTL_CLOSE) begin
      bin_valid = !open_pass.drop || rng.chance(50);
      bin_drop  = open_pass.drop;
      if (cleared_open) begin
        bin_valid = 1'b0;
        bin_drop  = 1'b1;
      end
      if (!pass_presented) begin
        pass_presented = 1;
        presented_count++;
        presented_cycle = int'(cycle);
        model_present(open_pass);
        if (stream_report)
          $display("[%0d] pass %0d presented (%s), %0d beats waiting", cycle, pass_index,
                   bin_drop ? "dropped" : "binning", scn.stream_q.size());
      end
      if (!state_write_valid && rng.chance(10)) begin
        state_write_valid = 1'b1;
        state_write = scn.state_record(scn.plain_pass(), rng.below(STATES), 1'b0);
      end
    end else begin
      bin_valid = 1'b0;
      bin_drop  = 1'b0;
    end
    bin_copy = copy_t'(rng.below(2));
  endfunction

  //--------------------------------------------------------------------------
  // Check the outputs of one cycle
  //--------------------------------------------------------------------------
  function automatic void observe();
    // Reset behaviour
    if (in_reset) begin
      if (tri_tready || bin_tri_valid || bin_pass_end || perf_triangle || perf_culled)
        fail("an output is active during reset");
      return;
    end
    if (check_first_ready) begin
      if (!tri_tvalid) fail("no beat offered in the first cycle after reset");
      if (tri_tready) fail("TREADY is high in the first cycle after reset, with no pass open");
      first_offer_cycle = int'(cycle);
      check_first_ready = 0;
    end

    // Stream rule: TREADY only from the clock after a pass is presented up to its TLAST
    if (tri_tready && last_taken_count >= presented_before)
      fail($sformatf("TREADY high with no pass open (%0d passes presented, %0d TLASTs taken)",
                     presented_before, last_taken_count));
    if (pass_presented && pass_beats == 0 && tri_tvalid && !tri_tready && !source_paused &&
        !open_reported && int'(cycle) - presented_cycle > OPEN_MARGIN) begin
      fail($sformatf("pass %0d presented at cycle %0d takes no beat", pass_index, presented_cycle));
      open_reported = 1;
    end

    if (tri_tvalid && !tri_tready) stall_clocks++;

    // Stream handshake
    if (tri_tvalid && tri_tready) begin
      if (first_beat_cycle < 0) begin
        first_beat_cycle = int'(cycle);
        if (first_offer_cycle >= 0) begin
          if (stream_report)
            $display("[%0d] beat offered in the first cycle after reset (%0d) taken, pass presented at %0d",
                     cycle, first_offer_cycle, presented_cycle);
          if (first_beat_cycle <= presented_cycle)
            fail("the beat offered after reset was taken before its pass was presented");
          first_offer_cycle = -1;
        end
      end
      accepted_beats++;
      pass_beats++;
      model_port(tri_tuser, tri_tlast);
      void'(scn.stream_q.pop_front());
      holding = 0;
      if (tri_tlast) begin
        last_taken_count++;
        if (stream_report)
          $display("[%0d] pass %0d TLAST taken, beat %0d of the pass", cycle, pass_index, pass_beats);
      end

      // Start an abort at its planned beat
      if ((open_plan == ABORT_RUNNING || open_plan == ABORT_RUNNING_PAUSED) && !tri_tlast &&
          pass_beats == open_abort_beats) begin
        abort_pending = 1;
        source_paused = open_plan == ABORT_RUNNING_PAUSED;
        if (stream_report && source_paused)
          $display("[%0d] abort of pass %0d after %0d beats, TLAST not taken, source paused", cycle,
                   pass_index, pass_beats);
        else if (stream_report)
          $display("[%0d] abort of pass %0d after %0d beats, TLAST not taken, source running", cycle,
                   pass_index, pass_beats);
        open_plan = ABORT_NONE;
      end else if (open_plan == ABORT_LAST_TAKEN && tri_tlast) begin
        abort_pending = 1;
        if (stream_report)
          $display("[%0d] abort of pass %0d with its TLAST taken and the output stalled", cycle,
                   pass_index);
        open_plan = ABORT_NONE;
      end
    end else begin
      holding = tri_tvalid;
    end
    presented_before = presented_count;

    // Output comparison
    if (bin_tri_valid && bin_tri_ready) begin
      model_output(bin_tri);
      seen_outputs++;
      if (first_out_cycle < 0) first_out_cycle = int'(cycle);
      last_out_cycle = int'(cycle);
      if (scn.expect_q.size() == 0) begin
        fail($sformatf("unexpected output kind %0d prim %08x", bin_tri.kind, bin_tri.prim_id));
      end else begin
        bin_tri_t expected;
        string note;
        expected = scn.expect_q.pop_front();
        note = scn.expect_note_q.pop_front();
        void'(scn.expect_pass_q.pop_front());
        if (bin_tri !== expected)
          fail($sformatf(
               "%s:\n  got      %s\n  expected %s",
               note,
               bin_tri_text(
                   bin_tri
               ),
               bin_tri_text(
                   expected
               )
               ));
      end
    end

    // Forget the rest of every started pass's output at the clear, because it resets the output
    if (abort_in.clear) begin
      int dropped;
      dropped = 0;
      while (scn.expect_pass_q.size() > 0 && scn.expect_pass_q[0] <= pass_index) begin
        void'(scn.expect_q.pop_front());
        void'(scn.expect_note_q.pop_front());
        void'(scn.expect_pass_q.pop_front());
        dropped++;
      end
      if (stream_report) $display("[%0d] clear: %0d expected outputs cut off", cycle, dropped);
    end

    // Pass end and performance pulses
    if (bin_pass_end) begin
      if (control != CTL_OPEN) fail("pass end while no pass is open");
      else begin
        if (stream_report) $display("[%0d] pass %0d ends", cycle, pass_index);
        passes_ended++;
        control = CTL_CLOSE;
        control_wait = rng.below(3);
      end
    end
    if (perf_triangle) seen_triangles++;
    if (perf_culled) seen_culled++;
  endfunction

  // One process drives at the falling edge and checks just after it
  always @(negedge clk) begin
    if (!in_reset) drive();
    #1;
    observe();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    ->ticked;
  end

  //--------------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------------
  task automatic start_epoch();
    scn = new(rng);
    seen_triangles = 0;
    seen_culled = 0;
    seen_outputs = 0;
    passes_ended = 0;
    control = CTL_GAP;
    control_wait = rng.below(3);
    first_beat_cycle = -1;
    first_out_cycle = -1;
    last_out_cycle = -1;
    accepted_beats = 0;
    pass_index = 0;
    pass_presented = 0;
    open_plan = ABORT_NONE;
    aborts = 0;
    model_opens = 0;
    unreserved_waits = 0;
    stall_clocks = 0;
  endtask

  // Run until every beat and pass is done, or stop early to reset in mid-traffic
  task automatic run_epoch(string name, int stop_after);
    int passes, start, idle;
    passes = scn.pass_q.size();
    start  = int'(cycle);
    idle   = 0;
    while (idle < 30) begin
      @(ticked);
      if (stop_after > 0 && int'(cycle) - start >= stop_after) begin
        $display("[%0d] %s: reset in mid-traffic after %0d outputs, %0d beats left", cycle, name,
                 seen_outputs, scn.stream_q.size());
        return;
      end
      if (control == CTL_DONE && scn.stream_q.size() == 0 && scn.expect_q.size() == 0) idle++;
    end
    if (passes_ended != passes)
      fail($sformatf("%0d pass ends for %0d passes", passes_ended, passes));
    if (seen_triangles != scn.expect_triangles)
      fail($sformatf("%0d triangle pulses, expected %0d", seen_triangles, scn.expect_triangles));
    if (seen_culled != scn.expect_culled)
      fail($sformatf("%0d cull pulses, expected %0d", seen_culled, scn.expect_culled));
    if (presented_count != last_taken_count)
      fail($sformatf("%0d TLASTs taken for %0d passes presented", last_taken_count, presented_count));
    $display(
        "[%0d] %s: %0d passes (%0d rejected, %0d aborts), %0d triangles, %0d culled, %0d outputs checked (%0d large, %0d strip ends)",
        cycle, name, passes, scn.dropped_passes, aborts, scn.expect_triangles, scn.expect_culled,
        seen_outputs, scn.kept_large, scn.strip_tokens);
    foreach (scn.reasons[reason]) $display("    culled for%s: %0d", reason, scn.reasons[reason]);
    $display("    slot model: %0d strip opens, %0d opens of strips ended empty waited for a slot, %0d clocks TREADY low with a beat offered",
             model_opens, unreserved_waits, stall_clocks);
  endtask

  // Reset for some edges, then release with the first beat offered at once
  task automatic apply_reset(int edges);
    in_reset = 1;
    rst_n = 1'b0;
    tri_tvalid = 1'b0;
    bin_valid = 1'b0;
    bin_drop = 1'b0;
    state_write_valid = 1'b0;
    bin_tri_ready = 1'b1;
    abort_in = '0;
    abort_pending = 0;
    source_paused = 0;
    output_stalled = 0;
    holding = 0;
    presented_count = 0;
    presented_before = 0;
    last_taken_count = 0;
    pass_presented = 0;
    first_offer_cycle = -1;
    model_reset();
    repeat (edges) @(ticked);
    rst_n = 1'b1;
    in_reset = 0;
    check_first_ready = 1;
  endtask

  function automatic void build_fixed();
    case (mode)
      "stream": scn.build_stream();
      "slots": scn.build_slots();
      "perf": scn.build_perf();
      default: scn.build_directed();
    endcase
  endfunction

  // Run a fixed scenario after reset, then again with other gap and stall figures
  task automatic run_twice(string name, int reset_edges, int gap, int stall, string second_name);
    build_fixed();
    apply_reset(reset_edges);
    run_epoch(name, 0);
    gap_percent   = gap;
    stall_percent = stall;
    if (mode == "slots") begin
      render_min = 0;
      render_max = 40;
    end
    start_epoch();
    build_fixed();
    run_epoch(second_name, 0);
  endtask

  initial begin
    int count;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "bin_setup";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    rng = new(seed_name);
    errors = 0;
    cycle = 0;
    gap_percent = 20;
    if (!$value$plusargs("render_min=%d", render_min)) render_min = 10;
    if (!$value$plusargs("render_max=%d", render_max)) render_max = 120;
    stall_percent = 25;
    in_reset = 1;
    check_first_ready = 0;
    stream_report = 0;
    abort_in = '0;
    $display("bin setup test, mode %s, seed %s", mode, seed_name);

    rst_n = 1'b0;
    tri_tvalid = 1'b0;
    tri_tdata = '0;
    tri_tuser = '0;
    tri_tlast = 1'b0;
    bin_valid = 1'b0;
    bin_drop = 1'b0;
    bin_copy = '0;
    bin_pass = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    bin_tri_ready = 1'b0;

    start_epoch();
    case (mode)
      "directed": run_twice("directed", 4, 0, 0, "directed, no gaps or stalls");
      "wide_boxes": begin
        scn.build_wide_boxes();
        apply_reset(4);
        run_epoch("wide boxes", 0);
      end
      "random": begin
        scn.build_random(12, 40);
        apply_reset(3);
        run_epoch("random 1", 0);
        for (int epoch = 2; epoch <= 6; epoch++) begin
          start_epoch();
          gap_percent   = rng.below(60);
          stall_percent = rng.below(70);
          scn.build_random(10, 60);
          if (epoch == 3 || epoch == 5) begin
            run_epoch($sformatf("random %0d", epoch), 100 + rng.below(400));
            apply_reset(2 + rng.below(4));
            start_epoch();
            scn.build_random(10, 60);
          end
          run_epoch($sformatf("random %0d", epoch), 0);
        end
      end
      "slots", "perf", "stream": begin
        stream_report = 1;
        gap_percent   = 0;
        stall_percent = 0;
        if (mode == "slots")
          run_twice("strip slots, slow renderer", 3, 30, 30,
                    "strip slots, fast renderer, gaps and stalls");
        else if (mode == "perf")
          run_twice("triangle count through aborts", 3, 30, 30,
                    "triangle count through aborts, gaps and stalls");
        else run_twice("stream rule", 3, 30, 30, "stream rule, with gaps and stalls");
      end
      "rate": begin
        count = 3000;
        gap_percent = 0;
        stall_percent = 0;
        scn.build_rate(count);
        apply_reset(3);
        run_epoch("rate", 0);
        if (seen_outputs != count + 1) fail("rate run lost triangles");
        else begin
          real rate;
          rate = real'(count + 1) / real'(last_out_cycle - first_out_cycle + 1);
          $display(
              "bin setup rate: %0d triangles and the pass end in %0d cycles from first to last output, %.4f per clock (no stalls, TVALID always high)",
              count, last_out_cycle - first_out_cycle + 1, rate);
          if (rate < 0.99) fail($sformatf("rate %.4f is below one triangle per clock", rate));
        end
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    errors += scn.errors;
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
