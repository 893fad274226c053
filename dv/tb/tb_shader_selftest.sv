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
    int unsigned     rank;
    int unsigned     next_target;
  } sent_t;

  typedef struct {
    int unsigned     lane;
    int unsigned     rank;
    int unsigned     target;
    longint unsigned clock;
  } beat_seen_t;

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
  int unsigned lane_count[LANES];
  longint unsigned last_dispatch_edge = 0;
  longint unsigned prior_dispatch_edge = 0;
  int unsigned hold_breaks = 0;
  beat_seen_t beat_log[$];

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
      prior_dispatch_edge = last_dispatch_edge;

      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane]) begin
          sent_t entry;
          entry.quad = queued[lane].pop_front();
          entry.prim_id = slot_planes[entry.quad.prim_slot].prim_id;
          entry.state_id = slot_planes[entry.quad.prim_slot].state_id;
          entry.dispatch_edge = edge_count;
          entry.serial = ++serial;
          entry.rank = ++lane_count[lane];
          entry.next_target = 0;
          sent[lane][entry.quad.tag] = entry;
          last_dispatch_edge = edge_count;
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
        beat_log.push_back('{lane, entry.rank, beat.target, edge_count});
        if (shader.hold_quiet != 0 && shader.hold_repeat &&
            edge_count - prior_dispatch_edge <= shader.hold_quiet)
          hold_breaks++;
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
    foreach (lane_count[lane]) lane_count[lane] = 0;
    planes_queue.delete();
    @(posedge clk);
  endtask

  // Compare the logged beats with the expected lane, rank and target sequence
  function automatic void check_beats(string what, int unsigned lanes[$], int unsigned ranks[$],
                                      int unsigned targets[$]);
    if (beat_log.size() != ranks.size()) begin
      fail("selftest", $sformatf("%s: %0d beats, expected %0d", what, beat_log.size(), ranks.size()
           ));
      return;
    end
    foreach (ranks[i]) begin
      if (beat_log[i].lane != lanes[i] || beat_log[i].rank != ranks[i] ||
          beat_log[i].target != targets[i]) begin
        fail("selftest", $sformatf(
             "%s: beat %0d is lane %0d quad %0d target %0d, expected lane %0d quad %0d target %0d",
             what,
             i,
             beat_log[i].lane,
             beat_log[i].rank,
             beat_log[i].target,
             lanes[i],
             ranks[i],
             targets[i]
             ));
        return;
      end
    end
  endfunction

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

    // Quiet hold: nothing returns until dispatch has been idle, then newest first per lane
    note("selftest", "returns held until dispatch is quiet for 200 clocks, then newest first");
    apply_reset();
    shader.return_order = RETURN_NEWEST;
    shader.hold_quiet = 200;
    beat_log.delete();
    new_primitive(11, 1, 1);
    for (int quad_index = 0; quad_index < 48; quad_index++) begin
      send_quad(11, 8 + random.range(0, 7), 8 + random.range(0, 7), 1, 1);
      repeat (random.range(0, 30)) @(posedge clk);
    end
    drain();
    if (shader.quiet_points != 1 || beat_log.size() != 48)
      fail("selftest", $sformatf(
           "%0d quiet releases and %0d beats, expected 1 and 48", shader.quiet_points, beat_log.size()
           ));
    else if (beat_log[0].clock <= last_dispatch_edge + 200)
      fail("selftest", $sformatf(
           "first beat %0d clocks after the last dispatch", beat_log[0].clock - last_dispatch_edge));
    for (int i = 1; i < beat_log.size(); i++) begin
      for (int j = 0; j < i; j++) begin
        if (beat_log[j].lane == beat_log[i].lane && beat_log[j].rank < beat_log[i].rank)
          fail("selftest", $sformatf(
               "lane %0d returned quad %0d before quad %0d after the hold",
               beat_log[i].lane,
               beat_log[j].rank,
               beat_log[i].rank
               ));
      end
    end

    // Repeated hold: no beat within 150 clocks of any dispatch
    note("selftest", "hold repeated after every dispatch");
    shader.hold_quiet  = 150;
    shader.hold_repeat = 1;
    hold_breaks = 0;
    for (int burst = 0; burst < 4; burst++) begin
      for (int quad_index = 0; quad_index < 30; quad_index++)
      send_quad(11, 8 + random.range(0, 7), 8 + random.range(0, 7), 1, 2);
      repeat (random.range(150, 400)) @(posedge clk);
    end
    drain();
    note("selftest", $sformatf("%0d quiet releases over 4 bursts", shader.quiet_points));
    if (hold_breaks != 0)
      fail("selftest", $sformatf("%0d beats within the hold after a dispatch", hold_breaks));
    if (shader.quiet_points < 2) fail("selftest", "the hold was not repeated");
    shader.hold_quiet  = 0;
    shader.hold_repeat = 0;
    shader.return_order = RETURN_RANDOM;

    // Scripted returns: three two-target quads at one position, then a dense run on lane 2
    note("selftest", "scripted beat order with a gap");
    begin
      int unsigned lanes[$];
      int unsigned ranks[$];
      int unsigned targets[$];
      apply_reset();
      beat_log.delete();
      shader.script_arm(43);
      shader.script_beat(0, 2, 0);
      shader.script_beat(0, 1, 0);
      shader.script_beat(0, 1, 0);
      shader.script_beat(0, 2, 5);
      shader.script_beat(0, 3, 0);
      shader.script_beat(0, 3, 0);
      lanes = '{0, 0, 0, 0, 0, 0};
      ranks = '{2, 1, 1, 2, 3, 3};
      targets = '{0, 0, 1, 1, 0, 1};
      for (int rank = 40; rank >= 1; rank--) begin
        shader.script_beat(2, rank, 0);
        lanes.push_back(2);
        ranks.push_back(rank);
        targets.push_back(0);
      end
      new_primitive(12, 0, 0);
      for (int quad_index = 0; quad_index < 3; quad_index++) send_quad(12, 2, 4, 1, 2);
      for (int quad_index = 0; quad_index < 40; quad_index++)
      send_quad(12, 2 * random.range(0, 3), 2 * random.range(0, 3) + 1, 1, 1);
      drain();
      check_beats("script", lanes, ranks, targets);
      if (beat_log.size() == ranks.size() && beat_log[3].clock < beat_log[2].clock + 6)
        fail("selftest", $sformatf(
             "scripted gap of 5 gave %0d clocks between beats", beat_log[3].clock - beat_log[2].clock));
      if (beat_log.size() == ranks.size())
        note("selftest", $sformatf(
             "dense scripted run of 40 beats took %0d clocks", beat_log[$].clock - beat_log[6].clock));
    end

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
