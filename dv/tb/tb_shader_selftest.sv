// Shader array model against a dispatch driver

module tb_shader_selftest;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [LANES-1:0] quad_valid;
  logic [LANES-1:0] quad_ready;
  quad_dispatch_t [LANES-1:0] quad;
  logic prim_valid;
  logic prim_ready;
  prim_planes_t prim;
  logic [LANES-1:0] ret_valid;
  quad_return_t [LANES-1:0] ret;

  bkn_tb_shader shader (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_quad_valid(quad_valid),
      .o_quad_ready(quad_ready),
      .i_quad(quad),
      .i_prim_valid(prim_valid),
      .o_prim_ready(prim_ready),
      .i_prim(prim),
      .o_ret_valid(ret_valid),
      .o_ret(ret)
  );

  bkn_tb_watchdog watchdog (.i_clk(clk));

  typedef struct {
    quad_dispatch_t  quad;
    logic [31:0]     prim_id;
    int unsigned     state_id;
    longint unsigned dispatch_edge;
    longint unsigned serial;
    int unsigned     next_target;
  } sent_t;

  random_source random;

  // Driver side
  quad_dispatch_t queued[LANES][$];
  sent_t sent[LANES][int unsigned];
  int unsigned free_tags[LANES][$];
  int unsigned slot_users[PRIM_SLOTS];
  prim_planes_t slot_planes[PRIM_SLOTS];
  prim_planes_t planes_queue[$];
  longint unsigned serial = 0;

  // Monitor side
  longint unsigned edge_count = 0;
  longint unsigned release_edge = 0;
  bit in_reset = 1;
  longint unsigned lane_free_edge[LANES];
  int unsigned beats_seen = 0;
  int unsigned quads_seen = 0;
  int unsigned reordered = 0;
  int unsigned latency_low = 0;
  longint unsigned latency_most = 0;
  int unsigned interval_seen[5];
  int unsigned reverse_order[$];

  // Handshakes, planes first so that a slot always has its planes before its quads
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      in_reset = 1;
      quad_valid <= '0;
      prim_valid <= 1'b0;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        release_edge = edge_count;
        foreach (lane_free_edge[lane]) lane_free_edge[lane] = 0;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane]) begin
          sent_t entry;
          entry.quad = queued[lane].pop_front();
          entry.prim_id = slot_planes[entry.quad.prim_slot].prim_id;
          entry.state_id = slot_planes[entry.quad.prim_slot].state_id;
          entry.dispatch_edge = edge_count;
          entry.serial = ++serial;
          entry.next_target = 0;
          sent[lane][entry.quad.tag] = entry;
        end
      end
      if (prim_valid && prim_ready) void'(planes_queue.pop_front());

      monitor();

      for (int lane = 0; lane < LANES; lane++) begin
        if (!(quad_valid[lane] && !quad_ready[lane])) begin
          quad_valid[lane] <= (queued[lane].size() != 0) && (planes_queue.size() == 0);
          if (queued[lane].size() != 0) quad[lane] <= queued[lane][0];
        end
      end
      if (!(prim_valid && !prim_ready)) begin
        prim_valid <= planes_queue.size() != 0;
        if (planes_queue.size() != 0) prim <= planes_queue[0];
      end
    end
  end

  // Return rules checked apart from the model's own bookkeeping
  function automatic void monitor();
    longint unsigned frame_clock = (edge_count - 1 - release_edge) % RETURN_FRAME_CLOCKS;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ret_valid[lane]) begin
        quad_return_t beat = ret[lane];
        sent_t entry;
        bit [127:0] expected;
        int unsigned interval;
        beats_seen++;
        if (!sent[lane].exists(beat.tag)) begin
          fail("selftest", $sformatf(
               "lane %0d returned tag %0d, which is not in flight", lane, beat.tag));
          continue;
        end
        entry = sent[lane][beat.tag];
        interval = entry.quad.interval;
        interval_seen[interval]++;
        if (edge_count < lane_free_edge[lane])
          fail("selftest", $sformatf(
               "lane %0d beat %0d clocks after an interval-%0d beat",
               lane,
               edge_count - lane_free_edge[lane],
               interval
               ));
        if (frame_clock + interval > RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS)
          fail("selftest", $sformatf(
               "lane %0d beat of interval %0d at frame clock %0d", lane, interval, frame_clock));
        lane_free_edge[lane] = edge_count + interval;
        if (beat.target != 2'(entry.next_target))
          fail("selftest", $sformatf(
               "lane %0d tag %0d target %0d, expected %0d",
               lane,
               beat.tag,
               beat.target,
               entry.next_target
               ));
        if (beat.last != (entry.next_target == entry.quad.targets_m1))
          fail("selftest", $sformatf(
               "lane %0d tag %0d last %0d on target %0d of %0d",
               lane,
               beat.tag,
               beat.last,
               beat.target,
               entry.quad.targets_m1 + 1
               ));
        if (entry.next_target == 0) begin
          longint unsigned latency = edge_count - entry.dispatch_edge;
          if (latency < shader.latency_min) latency_low++;
          if (latency > latency_most) latency_most = latency;
        end

        // Shader outputs against the reference model's function
        for (int pixel = 0; pixel < 4; pixel++) begin
          int x = 2 * entry.quad.qx + pixel % 2;
          int y = 2 * entry.quad.qy + pixel / 2;
          bkn_dpi_shader(entry.prim_id, entry.state_id, x, y, beat.target, expected);
          if (beat.color[pixel] != expected[63:0])
            fail("selftest", $sformatf(
                 "pixel (%0d, %0d) target %0d colour 0x%016h, model 0x%016h",
                 x,
                 y,
                 beat.target,
                 beat.color[pixel],
                 expected[63:0]
                 ));
          if (beat.target == 0 && (beat.depth[pixel] != expected[95:64] ||
                                   beat.discard[pixel] != expected[96]))
            fail("selftest", $sformatf(
                 "pixel (%0d, %0d) depth 0x%08h discard %0d, model 0x%08h %0d",
                 x,
                 y,
                 beat.depth[pixel],
                 beat.discard[pixel],
                 expected[95:64],
                 expected[96]
                 ));
        end

        if (beat.last) begin
          foreach (sent[lane][other]) begin
            if (sent[lane][other].serial < entry.serial) begin
              reordered++;
              break;
            end
          end
          reverse_order.push_back(entry.serial);
          slot_users[entry.quad.prim_slot]--;
          free_tags[lane].push_back(beat.tag);
          sent[lane].delete(beat.tag);
          quads_seen++;
        end else begin
          sent[lane][beat.tag].next_target++;
        end
      end
    end
  endfunction

  function automatic int unsigned in_flight();
    int unsigned count = 0;
    for (int lane = 0; lane < LANES; lane++) count += sent[lane].size() + queued[lane].size();
    return count;
  endfunction

  // Planes for a slot whose quads have all returned
  task automatic new_primitive(int unsigned slot, int unsigned tile_x, int unsigned tile_y);
    prim_planes_t planes = '0;
    while (slot_users[slot] != 0) @(posedge clk);
    planes.slot = prim_slot_t'(slot);
    planes.prim_id = random.next() & 32'h7fff_ffff;
    planes.state_id = state_id_t'(random.range(0, STATES - 1));
    planes.tile_x = tile_coord_t'(tile_x);
    planes.tile_y = tile_coord_t'(tile_y);
    slot_planes[slot] = planes;
    planes_queue.push_back(planes);
  endtask

  task automatic send_quad(int unsigned slot, int unsigned qx, int unsigned qy,
                           int unsigned interval, int unsigned targets);
    quad_dispatch_t entry;
    int unsigned lane = lane_of(quad_coord_t'(qx), quad_coord_t'(qy));
    while (free_tags[lane].size() == 0) @(posedge clk);
    entry.tag = tag_t'(free_tags[lane].pop_front());
    entry.qx = quad_coord_t'(qx);
    entry.qy = quad_coord_t'(qy);
    entry.mask = quad_mask_t'(random.range(1, 16'hffff));
    entry.prim_slot = prim_slot_t'(slot);
    entry.interval = interval_t'(interval);
    entry.targets_m1 = 2'(targets - 1);
    entry.late = random.chance(30);
    slot_users[slot]++;
    queued[lane].push_back(entry);
  endtask

  task automatic drain();
    while (in_flight() != 0 || planes_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      sent[lane].delete();
      queued[lane].delete();
      free_tags[lane].delete();
      for (int tag = 0; tag < TAGS_PER_LANE; tag++) free_tags[lane].push_back(tag);
    end
    foreach (slot_users[s]) slot_users[s] = 0;
    planes_queue.delete();
    @(posedge clk);
  endtask

  // One bad dispatch, which the model must report
  task automatic provoke(string what, int unsigned lane, quad_dispatch_t entry, bit new_planes);
    int unsigned count_before = shader.violations;
    shader.expect_violations = 1;
    if (new_planes) planes_queue.push_back(slot_planes[entry.prim_slot]);
    else queued[lane].push_back(entry);
    repeat (20) @(posedge clk);
    if (shader.violations == count_before) fail("selftest", {"no violation reported for ", what});
    else
      note("selftest", $sformatf(
           "%s: %0d violations reported", what, shader.violations - count_before));
    apply_reset();
    shader.expect_violations = 0;
  endtask

  initial begin
    pass_config_t   pass;
    state_config_t  states[STATES];
    quad_dispatch_t entry;

    random = new({seed_name(), "/selftest"});
    watchdog.max_cycles = 300_000;
    note("selftest", $sformatf("seed %s", seed_name()));
    foreach (slot_users[s]) slot_users[s] = 0;
    apply_reset();

    // Random quads with every interval and target count
    note("selftest", "random quads, latency 64 to 256");
    for (int prim_index = 0; prim_index < 600; prim_index++) begin
      automatic int unsigned slot = random.range(0, PRIM_SLOTS - 1);
      automatic int unsigned tile_x = random.range(0, 63);
      automatic int unsigned tile_y = random.range(0, 63);
      automatic int unsigned interval = random.range(1, 4);
      automatic int unsigned targets = random.range(1, 4);
      new_primitive(slot, tile_x, tile_y);
      repeat (random.range(
          1, 12
      )) begin
        send_quad(slot, 8 * tile_x + random.range(0, 7), 8 * tile_y + random.range(0, 7), interval,
                  targets);
      end
      if (random.chance(20)) @(posedge clk);
    end
    drain();
    note("selftest", $sformatf(
         "%0d beats and %0d quads returned, %0d out of order, intervals 1-4: %0d %0d %0d %0d beats",
         beats_seen,
         quads_seen,
         reordered,
         interval_seen[1],
         interval_seen[2],
         interval_seen[3],
         interval_seen[4]
         ));
    if (quads_seen != shader.quads_dispatched || quads_seen < 3000)
      fail("selftest", $sformatf(
           "%0d quads returned of %0d dispatched", quads_seen, shader.quads_dispatched));
    if (reordered == 0) fail("selftest", "no quad returned out of order");
    note("selftest", $sformatf("longest return latency %0d cycles with lanes shared", latency_most
         ));
    if (latency_low != 0)
      fail("selftest", $sformatf("%0d quads returned before the minimum latency", latency_low));
    for (int interval = 1; interval <= 4; interval++) begin
      if (interval_seen[interval] == 0)
        fail("selftest", $sformatf("no beat of interval %0d", interval));
    end

    // Dense interval-1 traffic still leaves the reserved clocks free
    note("selftest", "dense interval-1 traffic, latency 64");
    shader.latency_min   = 64;
    shader.latency_max   = 64;
    shader.gap_percent   = 0;
    shader.ready_percent = 100;
    for (int prim_index = 0; prim_index < 100; prim_index++) begin
      new_primitive(prim_index, 0, 0);
      for (int quad_index = 0; quad_index < 40; quad_index++) begin
        send_quad(prim_index, random.range(0, 7), random.range(0, 7), 1, 1);
      end
    end
    drain();

    // Sixty-four quads at one position, held and returned newest first
    note("selftest", "64 quads at one position returned in reverse order");
    reverse_order.delete();
    shader.hold = 1;
    shader.return_order = RETURN_NEWEST;
    new_primitive(7, 0, 0);
    for (int quad_index = 0; quad_index < 64; quad_index++) send_quad(7, 3, 5, 1, 1);
    while (shader.in_flight() != 64) @(posedge clk);
    repeat (300) @(posedge clk);
    shader.hold = 0;
    drain();
    for (int i = 1; i < reverse_order.size(); i++) begin
      if (reverse_order[i] > reverse_order[i-1]) begin
        fail("selftest", "quads at one position did not return newest first");
        break;
      end
    end
    if (reverse_order.size() != 64) fail("selftest", "not all 64 quads returned");
    shader.return_order = RETURN_RANDOM;

    // Dispatch rules
    note("selftest", "dispatch checks");
    pass.tile_size = 0;
    pass.samples = 0;
    pass.targets = 1;
    pass.depth_format = 1;
    pass.state_count = 2;
    pass.target_format[0] = 0;
    foreach (states[s]) states[s] = default_state();
    states[1].writes_depth = 1;
    shader.set_modes(0, pass, states);
    shader.set_modes(1, pass, states);
    new_primitive(9, 2, 3);
    drain();
    slot_planes[9].state_id = 0;
    entry = '0;
    entry.tag = 1;
    entry.qx = 16;
    entry.qy = 24;
    entry.mask = 16'h0001;
    entry.prim_slot = 9;
    entry.interval = 1;
    entry.targets_m1 = 0;
    planes_queue.push_back(slot_planes[9]);
    drain();
    provoke("wrong lane", 1, entry, 0);
    planes_queue.push_back(slot_planes[9]);
    drain();
    entry.mask = 16'h0;
    provoke("empty mask", 0, entry, 0);
    planes_queue.push_back(slot_planes[9]);
    drain();
    entry.mask = 16'h0002;
    provoke("second sample at 1x", 0, entry, 0);
    planes_queue.push_back(slot_planes[9]);
    drain();
    entry.mask = 16'h0001;
    entry.interval = 2;
    provoke("interval 2 for one RGBA8 target", 0, entry, 0);
    planes_queue.push_back(slot_planes[9]);
    drain();
    entry.interval = 1;
    entry.qx = 40;
    provoke("quad outside its tile", 0, entry, 0);
    entry.qx = 16;
    entry.prim_slot = 10;
    provoke("slot without planes", 0, entry, 0);
    slot_planes[9].state_id = 1;
    planes_queue.push_back(slot_planes[9]);
    drain();
    entry.prim_slot = 9;
    provoke("early quad of a depth-writing state", 0, entry, 0);
    planes_queue.push_back(slot_planes[9]);
    drain();
    shader.hold = 1;
    entry.late  = 1;
    queued[0].push_back(entry);
    repeat (10) @(posedge clk);
    provoke("new planes for a slot in use", 0, entry, 1);
    shader.hold = 0;

    finish_test();
  end

endmodule
