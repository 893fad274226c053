// Tile overlap unit testbench

`timescale 1ns / 1ps

import bkn_pkg::*;
import tb_bin_model_pkg::*;

// One bin_tri beat and the tiles it must produce
class tb_overlap_item;
  bin_tri_t beat;
  bit walked;
  bit expected_tile[int];
  string note;
endclass

// Stimulus and expected results of one run between resets
class tb_overlap_scenario;
  tb_rng rng;
  tb_pass pass_q[$];
  tb_overlap_item items_q[$][$];
  int errors;
  int triangles;
  int hits;
  int large_count;
  int tokens;
  int empty;

  function new(tb_rng generator);
    rng = generator;
    errors = 0;
    triangles = 0;
    hits = 0;
    large_count = 0;
    tokens = 0;
    empty = 0;
  endfunction

  function void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  // Expected tiles of one binned triangle from the specification's tile test
  function tb_overlap_item triangle_item(tb_pass p, tb_binned r, string note);
    tb_overlap_item item;
    item = new;
    item.beat = binned_beat(r);
    item.walked = !r.large_prim;
    item.note = note;
    triangles++;
    if (r.large_prim) large_count++;
    else begin
      for (int ty = r.tile_y0; ty <= r.tile_y1; ty++) begin
        for (int tx = r.tile_x0; tx <= r.tile_x1; tx++) begin
          if (tile_passes(r, p.tile_w, p.tile_h, tx, ty)) item.expected_tile[ty*p.tiles_x()+tx] = 1;
        end
      end
      hits += item.expected_tile.num();
      if (item.expected_tile.num() == 0) empty++;
    end
    return item;
  endfunction

  function tb_overlap_item token_item(bin_kind_e kind);
    tb_overlap_item item;
    item = new;
    item.beat = token_beat(kind);
    item.walked = 0;
    item.note = (kind == BIN_END_PASS) ? "end of pass" : "end of strip";
    tokens++;
    return item;
  endfunction

  // Bin a beat with the model and add it when bin setup would keep it
  function bit add_triangle(tb_pass p, tb_beat b, ref tb_overlap_item items[$], input string note);
    tb_binned r;
    r = bin_triangle(p, b, 0);
    if (r.culled) return 0;
    items.push_back(triangle_item(p, r, note));
    return 1;
  endfunction

  function void add_pass(tb_pass p, tb_overlap_item items[$]);
    items.push_back(token_item(BIN_END_PASS));
    pass_q.push_back(p);
    items_q.push_back(items);
  endfunction

  function tb_pass open_pass(int tile_w, int tile_h, int width, int height);
    tb_pass p;
    p = new;
    p.tile_w = tile_w;
    p.tile_h = tile_h;
    p.samples = 1;
    p.width = width;
    p.height = height;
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

  function tb_beat triangle(longint x0, longint y0, longint x1, longint y1, longint x2, longint y2);
    tb_beat b;
    b = new;
    b.x[0] = x0;
    b.y[0] = y0;
    b.x[1] = x1;
    b.y[1] = y1;
    b.x[2] = x2;
    b.y[2] = y2;
    for (int v = 0; v < 3; v++) b.z[v] = 32'h3E80_0000;
    b.prim_id  = 32'(rng.next64());
    b.state_id = rng.below(STATES);
    return b;
  endfunction

  function void build_directed();
    tb_pass p;
    tb_overlap_item items[$];
    longint lim, t;
    lim = 64'sd1 <<< 23;

    // Coordinate-limit triangle over every tile of a 2048x2048 area, each tile size and winding
    for (int size = 0; size < 3; size++) begin
      p = open_pass((size == 0) ? 16 : 32, (size == 2) ? 32 : 16, 2048, 2048);
      items = {};
      if (!add_triangle(
              p, triangle(-lim, -lim, lim - 1, -lim, 0, lim - 1), items, "coordinate limits"
          ))
        fail("coordinate-limit triangle culled by the model");
      if (items[$].expected_tile.num() != p.tiles_x() * p.tiles_y())
        fail($sformatf(
             "model gives %0d of %0d tiles for the coordinate-limit triangle",
             items[$].expected_tile.num(),
             p.tiles_x() * p.tiles_y()
             ));
      void'(add_triangle(
          p,
          triangle(
              -lim, -lim, 0, lim - 1, lim - 1, -lim
          ),
          items,
          "coordinate limits, other winding"
      ));
      void'(add_triangle(
          p,
          triangle(
              lim - 1, lim - 1, -lim, lim - 1, lim - 1, -lim
          ),
          items,
          "far corner, half of the area"
      ));
      add_pass(p, items);
    end

    // Slivers, a fan on a tile corner, edges on tile boundaries
    p = open_pass(16, 16, 1000, 700);
    items = {};
    void'(add_triangle(
        p,
        triangle(
            5 * 256, 3 * 256, 990 * 256, 690 * 256, 990 * 256 + 3, 690 * 256
        ),
        items,
        "diagonal sliver"
    ));
    void'(add_triangle(
        p,
        triangle(
            0, 100 * 256, 999 * 256, 100 * 256 + 1, 0, 100 * 256 + 1
        ),
        items,
        "horizontal sliver"
    ));
    void'(add_triangle(
        p,
        triangle(
            300 * 256, 0, 300 * 256 + 1, 699 * 256, 300 * 256, 699 * 256
        ),
        items,
        "vertical sliver on a tile boundary"
    ));
    t = 256 * 16;
    for (int k = 0; k < 8; k++) begin
      longint ax, ay, bx, by;
      ax = 10 * t + ((k == 0 || k == 1 || k == 7) ? 3 * t : ((k == 3 || k == 4 || k == 5) ? -3 * t : 0));
      ay = 10 * t + ((k == 1 || k == 2 || k == 3) ? 3 * t : ((k == 5 || k == 6 || k == 7) ? -3 * t : 0));
      bx = 10 * t + ((k == 7 || k == 0 || k == 6) ? 3 * t : ((k == 2 || k == 3 || k == 4) ? -3 * t : 0));
      by = 10 * t + ((k == 0 || k == 1 || k == 2) ? 3 * t : ((k == 4 || k == 5 || k == 6) ? -3 * t : 0));
      void'(add_triangle(
          p,
          triangle(
              10 * t, 10 * t, ax, ay, bx, by
          ),
          items,
          $sformatf(
              "fan blade %0d around a tile corner", k)
      ));
    end
    void'(add_triangle(
        p, triangle(2 * t, 2 * t, 6 * t, 2 * t, 2 * t, 6 * t), items, "edges on tile boundaries"
    ));
    void'(add_triangle(
        p, triangle(6 * t, 2 * t, 6 * t, 6 * t, 2 * t, 6 * t), items, "other half of the square"
    ));
    void'(add_triangle(
        p, triangle(0, 0, 100 * 256, 0, 0, 100 * 256), items, "last block without hits"
    ));
    items.push_back(token_item(BIN_END_STRIP));
    void'(add_triangle(p, triangle(0, 0, 20 * 256, 0, 0, 20 * 256), items, "after a strip end"));
    items.push_back(token_item(BIN_END_STRIP));
    items.push_back(token_item(BIN_END_STRIP));
    add_pass(p, items);

    // Large primitives are not walked
    p = open_pass(32, 16, 640, 480);
    p.large_threshold = 4;
    items = {};
    void'(add_triangle(p, triangle(0, 0, 300 * 256, 0, 0, 300 * 256), items, "large"));
    void'(add_triangle(p, triangle(0, 0, 40 * 256, 0, 0, 20 * 256), items, "two by two tiles"));
    void'(add_triangle(p, triangle(0, 0, 90 * 256, 0, 0, 20 * 256), items, "three by two tiles"));
    add_pass(p, items);
  endfunction

  function void build_random(int passes, int most);
    for (int i = 0; i < passes; i++) begin
      tb_pass p;
      tb_overlap_item items[$];
      int count;
      p = random_pass(rng, 0, 0);
      if (rng.chance(70)) p.large_threshold = 0;
      items = {};
      count = rng.below(most + 1);
      for (int n = 0; n < count; n++) begin
        if (rng.chance(5)) items.push_back(token_item(BIN_END_STRIP));
        void'(add_triangle(p, random_triangle(rng, p, 0, p.height), items, "random"));
      end
      add_pass(p, items);
    end
  endfunction

  // Small triangles that each touch one or two tiles
  function void build_rate(int count);
    tb_pass p;
    tb_overlap_item items[$];
    int made;
    p = open_pass(16, 16, 2048, 2048);
    items = {};
    made = 0;
    while (made < count) begin
      tb_binned r;
      longint x, y;
      x = rng.range(0, 2040 * 256);
      y = rng.range(0, 2040 * 256);
      r = bin_triangle(
          p,
          triangle(
              x,
              y,
              x + rng.range(
                  0, 2560
              ),
              y + rng.range(
                  0, 2560
              ),
              x + rng.range(
                  0, 2560
              ),
              y + rng.range(
                  0, 2560)
          ),
          0
      );
      if (!r.culled) begin
        tb_overlap_item item;
        int saved_triangles, saved_hits, saved_empty;
        saved_triangles = triangles;
        saved_hits = hits;
        saved_empty = empty;
        item = triangle_item(p, r, "small");
        if (item.expected_tile.num() >= 1 && item.expected_tile.num() <= 2) begin
          items.push_back(item);
          made++;
        end else begin
          triangles = saved_triangles;
          hits = saved_hits;
          empty = saved_empty;
        end
      end
    end
    add_pass(p, items);
  endfunction
endclass

module tb_tile_overlap;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Design under test
  logic  bin_valid;
  pass_t bin_pass;
  logic bin_tri_valid, bin_tri_ready;
  bin_tri_t bin_tri;
  logic bin_hits_valid, bin_hits_ready;
  bin_hits_t bin_hits;

  bkn_tile_overlap dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bin_valid     (bin_valid),
      .i_bin_pass      (bin_pass),
      .i_bin_tri_valid (bin_tri_valid),
      .o_bin_tri_ready (bin_tri_ready),
      .i_bin_tri       (bin_tri),
      .o_bin_hits_valid(bin_hits_valid),
      .i_bin_hits_ready(bin_hits_ready),
      .o_bin_hits      (bin_hits)
  );

  //--------------------------------------------------------------------------
  // Testbench state
  //--------------------------------------------------------------------------
  tb_rng rng;
  tb_overlap_scenario scn;
  string seed_name, mode;
  int unsigned cycle;
  int errors;
  event ticked;

  bit holding, in_reset, check_first_ready;
  int gap_percent, stall_percent;
  tb_overlap_item feed_q[$];
  tb_overlap_item check_q[$];
  bit pass_open;
  int pass_wait, passes_done;
  int beats_of_item;
  bit seen_tile[int];
  int seen_beats, seen_hits, seen_items;
  int first_in_cycle, last_in_cycle, items_in;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: %s", message);
      $fatal(1, "too many errors");
    end
  endfunction

  //--------------------------------------------------------------------------
  // Drive the inputs of one cycle
  //--------------------------------------------------------------------------
  function automatic void drive();
    // Open the next pass once the previous one has drained
    if (!pass_open) begin
      bin_valid = 1'b0;
      if (pass_wait > 0) pass_wait--;
      else if (scn.pass_q.size() > 0) begin
        tb_overlap_item items[$];
        bin_pass = pass_state(scn.pass_q.pop_front(), rng);
        items = scn.items_q.pop_front();
        foreach (items[i]) begin
          feed_q.push_back(items[i]);
          if (!items[i].walked || items[i].expected_tile.num() != 0) check_q.push_back(items[i]);
        end
        pass_open = 1;
        pass_wait = 1;
      end
    end else if (pass_wait > 0) begin
      // Pass state leads the first triangle by a clock
      bin_valid = 1'b1;
      pass_wait--;
    end else begin
      bin_valid = 1'b1;
    end

    // Triangles, held until taken
    if (!holding) begin
      if (pass_open && pass_wait == 0 && feed_q.size() > 0 && !rng.chance(gap_percent)) begin
        bin_tri_valid = 1'b1;
        bin_tri = feed_q[0].beat;
      end else begin
        logic [64*NOISE_WORDS-1:0] noise;
        noise = noise_bits(rng);
        bin_tri_valid = 1'b0;
        bin_tri = noise[$bits(bin_tri_t)-1:0];
      end
    end

    bin_hits_ready = !rng.chance(stall_percent);
  endfunction

  //--------------------------------------------------------------------------
  // Check the outputs of one cycle
  //--------------------------------------------------------------------------
  function automatic void check_beat();
    tb_overlap_item item;
    int found;
    seen_beats++;
    if (check_q.size() == 0) begin
      fail($sformatf("unexpected beat kind %0d prim %08x", bin_hits.kind, bin_hits.prim_id));
      return;
    end
    item = check_q[0];
    if (bin_hits.kind !== item.beat.kind || bin_hits.large_prim !== item.beat.large_prim ||
        bin_hits.prim_id !== item.beat.prim_id || bin_hits.record !== item.beat.record) begin
      fail($sformatf(
           "%s: beat of kind %0d large %0d prim %08x, expected kind %0d large %0d prim %08x",
           item.note,
           bin_hits.kind,
           bin_hits.large_prim,
           bin_hits.prim_id,
           item.beat.kind,
           item.beat.large_prim,
           item.beat.prim_id
           ));
      void'(check_q.pop_front());
      beats_of_item = 0;
      seen_tile.delete();
      return;
    end
    if (bin_hits.first !== (beats_of_item == 0))
      fail($sformatf("%s: first is %0d on beat %0d", item.note, bin_hits.first, beats_of_item));
    found = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (bin_hits.hit_valid[slot]) begin
        int tile;
        found++;
        tile = int'(bin_hits.hit_tile[slot]);
        if (!item.walked) fail($sformatf("%s: carries a hit", item.note));
        else if (!item.expected_tile.exists(tile))
          fail($sformatf("%s %08x: tile %0d is not hit", item.note, item.beat.prim_id, tile));
        else if (seen_tile.exists(tile))
          fail($sformatf("%s %08x: tile %0d hit twice", item.note, item.beat.prim_id, tile));
        seen_tile[tile] = 1;
      end
    end
    seen_hits += found;
    if (item.walked && found == 0 && (!bin_hits.last || bin_hits.first))
      fail($sformatf("%s: beat without hits that does not close the triangle", item.note));
    beats_of_item++;
    if (!item.walked && !bin_hits.last) fail($sformatf("%s: more than one beat", item.note));

    // A large primitive carries its tile box for the segment's union
    if (!item.walked && item.beat.kind == BIN_TRIANGLE &&
        (int'(bin_hits.hit_tile[0]) != int'(item.beat.tile_x0) ||
         int'(bin_hits.hit_tile[1]) != int'(item.beat.tile_y0) ||
         int'(bin_hits.hit_tile[2]) != int'(item.beat.tile_x1) ||
         int'(bin_hits.hit_tile[3]) != int'(item.beat.tile_y1)))
      fail($sformatf(
           "%s %08x: tile box %0d,%0d to %0d,%0d, expected %0d,%0d to %0d,%0d",
           item.note,
           item.beat.prim_id,
           bin_hits.hit_tile[0],
           bin_hits.hit_tile[1],
           bin_hits.hit_tile[2],
           bin_hits.hit_tile[3],
           item.beat.tile_x0,
           item.beat.tile_y0,
           item.beat.tile_x1,
           item.beat.tile_y1
           ));
    if (bin_hits.last) begin
      if (item.walked && seen_tile.num() != item.expected_tile.num())
        fail($sformatf(
             "%s %08x: %0d of %0d tiles",
             item.note,
             item.beat.prim_id,
             seen_tile.num(),
             item.expected_tile.num()
             ));
      void'(check_q.pop_front());
      seen_items++;
      beats_of_item = 0;
      seen_tile.delete();
    end
  endfunction

  function automatic void observe();
    if (in_reset) begin
      if (bin_tri_ready || bin_hits_valid) fail("an output is active during reset");
      return;
    end
    if (check_first_ready) begin
      if (!bin_tri_ready) fail("bin_tri ready is low in the first cycle after reset");
      check_first_ready = 0;
    end

    if (bin_tri_valid && bin_tri_ready) begin
      if (first_in_cycle < 0) first_in_cycle = int'(cycle);
      last_in_cycle = int'(cycle);
      items_in++;
      void'(feed_q.pop_front());
      holding = 0;
    end else begin
      holding = bin_tri_valid;
    end

    if (bin_hits_valid && bin_hits_ready) check_beat();

    // Close the pass once every beat of it has come out
    if (pass_open && pass_wait == 0 && feed_q.size() == 0 && check_q.size() == 0 && !holding) begin
      pass_open = 0;
      pass_wait = 1 + rng.below(3);
      passes_done++;
    end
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
    feed_q = {};
    check_q = {};
    pass_open = 0;
    pass_wait = rng.below(3);
    passes_done = 0;
    beats_of_item = 0;
    seen_tile.delete();
    seen_beats = 0;
    seen_hits = 0;
    seen_items = 0;
    first_in_cycle = -1;
    last_in_cycle = -1;
    items_in = 0;
  endtask

  task automatic run_epoch(string name, int stop_after);
    int passes, start, idle;
    passes = scn.pass_q.size();
    start  = int'(cycle);
    idle   = 0;
    while (idle < 30) begin
      @(ticked);
      if (stop_after > 0 && int'(cycle) - start >= stop_after) begin
        $display("[%0d] %s: reset in mid-traffic after %0d beats", cycle, name, seen_beats);
        return;
      end
      if (scn.pass_q.size() == 0 && !pass_open) idle++;
    end
    if (passes_done != passes) fail($sformatf("%0d of %0d passes finished", passes_done, passes));
    if (seen_hits != scn.hits) fail($sformatf("%0d hits, expected %0d", seen_hits, scn.hits));
    $display(
        "[%0d] %s: %0d passes, %0d triangles (%0d large, %0d without hits), %0d tokens, %0d hits in %0d beats",
        cycle, name, passes, scn.triangles, scn.large_count, scn.empty, scn.tokens, seen_hits,
        seen_beats);
  endtask

  task automatic apply_reset(int edges);
    in_reset = 1;
    rst_n = 1'b0;
    bin_valid = 1'b0;
    bin_tri_valid = 1'b0;
    bin_hits_ready = 1'b1;
    holding = 0;
    repeat (edges) @(ticked);
    rst_n = 1'b1;
    in_reset = 0;
    check_first_ready = 1;
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "tile_overlap";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    rng = new(seed_name);
    errors = 0;
    cycle = 0;
    gap_percent = 20;
    stall_percent = 25;
    in_reset = 1;
    check_first_ready = 0;
    holding = 0;
    $display("tile overlap test, mode %s, seed %s", mode, seed_name);

    rst_n = 1'b0;
    bin_valid = 1'b0;
    bin_pass = '0;
    bin_tri_valid = 1'b0;
    bin_tri = '0;
    bin_hits_ready = 1'b0;

    start_epoch();
    case (mode)
      "directed": begin
        int start;
        scn.build_directed();
        apply_reset(4);
        start = int'(cycle);
        gap_percent = 0;
        stall_percent = 0;
        run_epoch("directed, no gaps or stalls", 0);
        $display(
            "tile overlap: %0d hits in %0d cycles with the output always ready, %.2f hits per clock",
            seen_hits, int'(cycle) - start, real'(seen_hits) / real'(int'(cycle) - start));
        gap_percent   = 30;
        stall_percent = 40;
        start_epoch();
        scn.build_directed();
        run_epoch("directed with gaps and stalls", 0);
      end
      "random": begin
        scn.build_random(12, 60);
        apply_reset(3);
        run_epoch("random 1", 0);
        for (int epoch = 2; epoch <= 6; epoch++) begin
          start_epoch();
          gap_percent   = rng.below(60);
          stall_percent = rng.below(70);
          scn.build_random(10, 80);
          if (epoch == 3 || epoch == 5) begin
            run_epoch($sformatf("random %0d", epoch), 100 + rng.below(400));
            apply_reset(2 + rng.below(4));
            start_epoch();
            scn.build_random(10, 80);
          end
          run_epoch($sformatf("random %0d", epoch), 0);
        end
      end
      "rate": begin
        int count;
        count = 3000;
        gap_percent = 0;
        stall_percent = 0;
        scn.build_rate(count);
        apply_reset(3);
        run_epoch("rate", 0);
        begin
          real rate;
          rate = real'(items_in) / real'(last_in_cycle - first_in_cycle + 1);
          $display(
              "tile overlap rate: %0d triangles of one or two tiles (%0d hits) taken in %0d cycles, %.4f triangles per clock (no gaps, output always ready)",
              count, seen_hits, last_in_cycle - first_in_cycle + 1, rate);
          if (items_in != count + 1) fail("rate run lost items");
          if (rate < 0.99) bkn_tb_pkg::target_miss("bin_rate", $sformatf("rate %.4f is below one triangle per clock", rate));
        end
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    errors += scn.errors;
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    bkn_tb_pkg::finish_test();
  end

endmodule
