// Read-ahead, strip end and resolve rate tests of tb_top

  function automatic bit closure_test(string name);
    case (name)
      "readahead_incremental", "readahead_load_wait", "readahead_abort",
          "readahead_pass_change", "strip_empty_tail", "strip_held_end", "strip_largest",
          "strip_retire_clock", "resolve_rate_cleared", "resolve_rate_32x32",
          "strip_rate_mesh_stores":
        return 1;
      default: return 0;
    endcase
  endfunction

  // Read requests of the list and load streams, by the memory model's clock
  typedef struct {
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    longint unsigned cycle;
  } closure_read_t;
  closure_read_t closure_reads[$];
  bit closure_log_reads = 0;

  // Tiles that got a dispatched quad, keyed by tile row * 1024 + column
  bit closure_dispatched_tiles[int unsigned];

  // TREADY low while the vertex stage offers a beat
  longint unsigned closure_stream_held = 0;

  always @(posedge clk) begin
    if (rst_n && closure_log_reads) begin
      for (int m = 0; m < 2; m++) begin
        if (arvalid[m] && arready[m] && (arid[m] == AXI_ID_LIST || arid[m] == AXI_ID_LOAD))
          closure_reads.push_back('{id: arid[m], addr: araddr[m], len: arlen[m],
                                    cycle: gen_memory[0].memory.cycle});
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane])
          closure_dispatched_tiles[(2 * int'(quad[lane].qy) / tile_height_of(current_pass)) * 1024 +
                                   2 * int'(quad[lane].qx) / tile_width_of(current_pass)] = 1;
      end
    end
    if (rst_n && tri_tvalid && !tri_tready) closure_stream_held++;
  end

  function automatic void closure_reads_clear();
    closure_reads.delete();
    closure_dispatched_tiles.delete();
    closure_log_reads = 1;
  endfunction

  // Bursts and bytes of the logged reads of one stream inside [low, high)
  function automatic void closure_read_bytes(axi_id_t id, addr_t low, addr_t high,
                                             output int unsigned bursts, output int unsigned bytes);
    bursts = 0;
    bytes = 0;
    foreach (closure_reads[i]) begin
      if (closure_reads[i].id != id || closure_reads[i].addr < low || closure_reads[i].addr >= high)
        continue;
      bursts++;
      bytes += 32 * (closure_reads[i].len + 1);
    end
  endfunction

  // Tiles of a pass whose header has been read, from the list reads of its header area
  function automatic int unsigned closure_headers_read(pass_config_t pass);
    bit tiles[int unsigned];
    addr_t first = pass.header_base + 40'd32;
    foreach (closure_reads[i]) begin
      if (closure_reads[i].id != AXI_ID_LIST) continue;
      for (int beat = 0; beat <= int'(closure_reads[i].len); beat++) begin
        addr_t line = closure_reads[i].addr + addr_t'(32 * beat);
        if (line + 32 <= first || line >= pass.header_base + addr_t'(pass.header_bytes)) continue;
        for (int word = 0; word < 4; word++) begin
          addr_t header = line + addr_t'(8 * word);
          if (header >= first) tiles[int'((header - first) / 8)] = 1;
        end
      end
    end
    return tiles.size();
  endfunction

  // First and last list reads and first binning write of a pass, by the memory model's clock
  function automatic void closure_pass_span(pass_config_t pass, output longint unsigned first_read,
                                            output longint unsigned last_read,
                                            output longint unsigned first_write);
    write_record_t log[$] = gen_memory[0].memory.write_log;
    foreach (gen_memory[1].memory.write_log[i]) log.push_back(gen_memory[1].memory.write_log[i]);
    first_read = '1;
    last_read = 0;
    first_write = '1;
    foreach (closure_reads[i]) begin
      addr_t address = closure_reads[i].addr;
      if (closure_reads[i].id != AXI_ID_LIST) continue;
      if ((address >= pass.pool_base && address < pass.pool_base + addr_t'(pass.pool_bytes)) ||
          (address >= pass.header_base && address < pass.header_base + addr_t'(pass.header_bytes)))
      begin
        if (closure_reads[i].cycle < first_read) first_read = closure_reads[i].cycle;
        if (closure_reads[i].cycle > last_read) last_read = closure_reads[i].cycle;
      end
    end
    foreach (log[i]) begin
      if (log[i].id != AXI_ID_BIN && log[i].id != AXI_ID_FLUSH) continue;
      if (log[i].addr >= pass.pool_base && log[i].addr < pass.pool_base + addr_t'(pass.pool_bytes)
          && log[i].request_cycle < first_write)
        first_write = log[i].request_cycle;
    end
  endfunction

  // Incremental render on a small pool. A triangle over the whole area comes first, so every
  // tile is stored to scratch in the first segment and loaded in every later one.
  function automatic bit readahead_incremental_prepare(int unsigned step);
    triangle_t full_area;
    if (step > 1) return 0;
    plan_defaults(step ? 192 : 256, 128, step ? 2 : 0, step ? 2 : 1);
    plan_pass.samples = step ? 1 : 0;
    plan_pass.color_load = 4'h1;
    plan_pass.depth_load = 1;
    plan_pass.pool_bytes = step ? 8192 : 16384;
    plan_pass.large_threshold = 48;
    mode_builder::finish_layout(plan_pass);
    counting_state(1);
    plan_lists = 0;
    full_area.x = '{0, 2 * plan_pass.width * PIXEL, 0};
    full_area.y = '{0, 0, 2 * plan_pass.height * PIXEL};
    full_area.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
    full_area.prim_id = 0;
    full_area.state_id = 0;
    plan_beats.push_back(triangle_beat(full_area, 0, 0));
    if (step == 0) random_scene(random, 90, 256, 128, 1500, 9000, 1, plan_beats);
    else random_scene(random, 300, 192, 128, 300, 3000, 1, plan_beats);
    return 1;
  endfunction

  task automatic test_readahead_incremental();
    logic [31:0] segments_before;
    logic [31:0] segments_after;
    setup_ring();
    for (int step = 0; readahead_incremental_prepare(step); step++) begin
      int unsigned bursts;
      int unsigned bytes;
      int unsigned stores;
      note("readahead", $sformatf("step %0d: %0dx%0d, %0dx, tile size %0d, %0d triangles, pool %0d bytes",
           step, plan_pass.width, plan_pass.height, sample_count_of(plan_pass), plan_pass.tile_size,
           plan_beats.size(), plan_pass.pool_bytes));
      closure_reads_clear();
      register_read(REG_SEGMENT_COUNT, segments_before);
      stores = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
      execute_plan();
      register_read(REG_SEGMENT_COUNT, segments_after);
      closure_read_bytes(AXI_ID_LOAD, plan_pass.scratch_base,
                         plan_pass.scratch_base + addr_t'(plan_pass.scratch_bytes), bursts, bytes);
      note("readahead", $sformatf(
           "step %0d: %0d segments ended, %0d scratch load bursts (%0d bytes), %0d store bursts, %0d tiles (%0dx, memory %0d to %0d cycles)",
           step, segments_after - segments_before, bursts, bytes,
           write_bursts(AXI_ID_STORE, AXI_ID_STORE) - stores,
           tiles_x_of(plan_pass) * tiles_y_of(plan_pass), sample_count_of(plan_pass),
           gen_memory[0].memory.latency_min, gen_memory[0].memory.latency_max));
      if (segments_after - segments_before == 0)
        fail("readahead", $sformatf("step %0d: %0d segments ended, so no later segment loads",
             step, segments_after - segments_before));
      if (bursts == 0) fail("readahead", $sformatf("step %0d: no tile loaded from scratch", step));
    end
    closure_log_reads = 0;
  endtask

  // Two passes on one target and depth buffer with many tiles. The second loads both, so its
  // loads wait for the first pass's stores.
  task automatic test_readahead_load_wait();
    setup_ring();
    for (int round = 0; round < 2; round++) begin
      int unsigned lasts = last_beats_accepted + 2;
      logic [31:0] done_before;
      group_size = 2;
      group_member(0, 384, 192, 0, 1, 600);
      group_member(1, 384, 192, round ? 2 : 0, 1, 150);
      group_pass[1].color_load = 4'b0001;
      group_pass[1].depth_load = 1;
      group_states[1][0].depth_func = 3;
      group_states[1][0].blend_enable[0] = 1;
      group_states[1][0].src_color[0] = 1;
      group_states[1][0].dst_color[0] = 1;
      shader.latency_min = 64;
      shader.latency_max = 256;
      for (int k = 0; k < 2; k++) begin
        group_pass[k].color_discard = '0;
        group_place(k);
      end
      group_pass[1].target_base[0] = group_pass[0].target_base[0];
      group_pass[1].target_pitch[0] = group_pass[0].target_pitch[0];
      group_pass[1].depth_base = group_pass[0].depth_base;
      group_pass[1].depth_pitch = group_pass[0].depth_pitch;
      gen_memory[0].memory.write_log.delete();
      gen_memory[1].memory.write_log.delete();
      gen_memory[0].memory.log_writes = 1;
      gen_memory[1].memory.log_writes = 1;
      closure_reads_clear();
      register_read(REG_PASS_DONE_COUNT, done_before);
      note("readahead", $sformatf("round %0d: %0d tiles of 16x16, then %0d tiles of %0s that load them",
           round, tiles_x_of(group_pass[0]) * tiles_y_of(group_pass[0]),
           tiles_x_of(group_pass[1]) * tiles_y_of(group_pass[1]), round ? "32x32" : "16x16"));
      submit_group();
      finish_group(lasts, done_before, 1);
      closure_load_order_check(round);
      gen_memory[0].memory.log_writes = 0;
      gen_memory[1].memory.log_writes = 0;
    end
    closure_log_reads = 0;
  endtask

  // Every load of the second pass comes after the response to the first pass's store of the
  // same bytes, which is the first store to them
  function automatic void closure_load_order_check(int unsigned round);
    longint unsigned answered[addr_t];
    longint unsigned requested[addr_t];
    write_record_t log[$] = gen_memory[0].memory.write_log;
    int unsigned loads = 0;
    int unsigned early = 0;
    longint signed closest = 64'sd1_000_000;
    foreach (gen_memory[1].memory.write_log[i]) log.push_back(gen_memory[1].memory.write_log[i]);

    // Find the first store of every line
    foreach (log[i]) begin
      if (log[i].id != AXI_ID_STORE) continue;
      for (int beat = 0; beat <= int'(log[i].len); beat++) begin
        addr_t line = log[i].addr + addr_t'(32 * beat);
        if (!requested.exists(line) || log[i].request_cycle < requested[line]) begin
          requested[line] = log[i].request_cycle;
          answered[line] = log[i].response_cycle;
        end
      end
    end

    // Compare each load burst with the stores of its lines
    foreach (closure_reads[i]) begin
      if (closure_reads[i].id != AXI_ID_LOAD) continue;
      loads++;
      for (int beat = 0; beat <= int'(closure_reads[i].len); beat++) begin
        addr_t line = closure_reads[i].addr + addr_t'(32 * beat);
        if (!answered.exists(line)) begin
          early++;
          if (early <= 5)
            fail("readahead", $sformatf("round %0d: load of 0x%0h at cycle %0d, no store of the first pass before it",
                 round, line, closure_reads[i].cycle));
        end else if (answered[line] >= closure_reads[i].cycle) begin
          early++;
          if (early <= 5)
            fail("readahead", $sformatf("round %0d: load of 0x%0h at cycle %0d, its store answered at %0d",
                 round, line, closure_reads[i].cycle, answered[line]));
        end else if (longint'(closure_reads[i].cycle - answered[line]) < closest) begin
          closest = longint'(closure_reads[i].cycle - answered[line]);
        end
      end
    end
    note("readahead", $sformatf("round %0d: %0d load bursts, %0d lines loaded ahead of their store's response, closest %0d cycles after it",
         round, loads, early, closest));
    if (loads == 0) fail("readahead", $sformatf("round %0d: the second pass loaded nothing", round));
  endfunction

  // CTRL.ABORT with the shader array holding every return, so that the open tiles cannot end
  // and later tiles wait behind them, then a pass checked in full
  task automatic test_readahead_abort();
    logic [31:0] data;
    logic [31:0] count_before;
    logic [31:0] status;
    setup_ring();
    for (int round = 0; round < 2; round++) begin
      int unsigned lasts = last_beats_accepted + 1;
      int unsigned waited = 0;
      int unsigned quiet = 0;
      int unsigned dispatched;
      group_size = 1;
      group_member(0, 384, 256, round ? 2 : 0, 1, 700);
      group_pass[0].samples = round ? 2 : 0;
      group_place(0);
      current_pass = group_pass[0];
      closure_reads_clear();
      shader.hold = 1;
      register_read(REG_ABORT_COUNT, count_before);
      do register_read(REG_RING_HEAD, data); while (data != ring_tail);
      submit_group();
      current_pass = group_pass[0];

      // Wait for the stream, then for dispatch to stop behind the held returns
      while (last_beats_accepted < lasts && waited < 400_000) begin
        @(posedge clk);
        waited++;
      end
      dispatched = shader.quads_dispatched;
      while (quiet < 1000 && waited < 400_000) begin
        @(posedge clk);
        waited++;
        quiet = (shader.quads_dispatched == dispatched && dispatched != 0) ? quiet + 1 : 0;
        dispatched = shader.quads_dispatched;
      end
      if (waited >= 400_000) fail("abort", $sformatf("round %0d: dispatch never stopped", round));
      note("abort", $sformatf(
           "round %0d: ABORT with %0d of %0d tiles' headers read, %0d tiles with quads dispatched, %0d quads held at the shader array, %0d list read bursts",
           round, closure_headers_read(group_pass[0]), tiles_x_of(group_pass[0]) * tiles_y_of(group_pass[0]),
           closure_dispatched_tiles.size(), shader.in_flight(), closure_reads.size()));
      if (closure_dispatched_tiles.size() >= tiles_x_of(group_pass[0]) * tiles_y_of(group_pass[0]))
        fail("abort", $sformatf("round %0d: case not reached, every tile dispatched before the abort", round));
      register_write(REG_CTRL, 32'h3);
      shader.hold = 0;

      // ABORT_DONE alone, nothing outstanding, one pass counted
      waited = 0;
      status = 0;
      while (!status[IRQ_ABORT_DONE_BIT] && waited < 200_000) begin
        @(posedge clk);
        waited++;
        if (irq) register_read(REG_IRQ_STATUS, status);
      end
      if (status != (32'h1 << IRQ_ABORT_DONE_BIT))
        fail("abort", $sformatf("round %0d: IRQ_STATUS 0x%02h, expected ABORT_DONE alone", round, status));
      abort_quiet_check("abort with tiles queued");
      register_read(REG_ABORT_COUNT, data);
      if (data - count_before != 1)
        fail("abort", $sformatf("ABORT_COUNT rose by %0d, expected 1", data - count_before));
      register_write(REG_IRQ_STATUS, status);
      register_read(REG_STATUS, data);
      if (data[4:0] != 0) fail("abort", $sformatf("STATUS 0x%02h after the abort", data));
      note("abort", $sformatf("round %0d: ABORT_DONE after %0d cycles", round, waited));

      // Drop the pass in the model and check the next one in full
      void'(bkn_dpi_finish_pass());
      model_next_pass.delete();
      group_active = 0;
      passes_done++;
      plan_defaults(256, 128, round ? 2 : 0, 1);
      plan_pass.samples = round ? 2 : 0;
      mode_builder::finish_layout(plan_pass);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func = 1;
      plan_states[0].depth_write = 1;
      random_scene(random, 300, 256, 128, 16, 800, 1, plan_beats);
      execute_plan();
    end
    closure_log_reads = 0;
  endtask

  // A pass of new modes whose stream follows a long pass at once, so it bins and starts while
  // the list reader still reads tiles of the long pass
  task automatic test_readahead_pass_change();
    setup_ring();
    for (int round = 0; round < 2; round++) begin
      int unsigned lasts = last_beats_accepted + 2;
      logic [31:0] done_before;
      longint unsigned first_read[2];
      longint unsigned last_read[2];
      longint unsigned first_write[2];
      group_size = 2;
      group_member(0, 384, 256, 0, 1, 900);
      group_member(1, 160, 96, 2, 1, 80);
      group_pass[1].samples = round ? 2 : 1;
      group_pass[1].targets = 2;
      mode_builder::set_target(random, group_pass[1], 1, round ? 2 : 1);
      mode_builder::finish_layout(group_pass[1]);
      if (!mode_builder::fits(group_pass[1])) fail("readahead", "the second pass does not fit the footprints");
      shader.latency_min = 64;
      shader.latency_max = 256;
      for (int k = 0; k < 2; k++) begin
        group_pass[k].color_discard = '0;
        group_place(k);
      end
      gen_memory[0].memory.write_log.delete();
      gen_memory[1].memory.write_log.delete();
      gen_memory[0].memory.log_writes = 1;
      gen_memory[1].memory.log_writes = 1;
      closure_reads_clear();
      register_read(REG_PASS_DONE_COUNT, done_before);
      note("readahead", $sformatf("round %0d: pass change behind %0d tiles of 16x16", round,
           tiles_x_of(group_pass[0]) * tiles_y_of(group_pass[0])));
      mode_builder::describe_modes(group_pass[0]);
      mode_builder::describe_modes(group_pass[1]);
      submit_group();
      finish_group(lasts, done_before, 1);
      for (int k = 0; k < 2; k++) begin
        closure_pass_span(group_pass[k], first_read[k], last_read[k], first_write[k]);
        note("readahead", $sformatf(
             "round %0d: pass %0d first binning write at cycle %0d, list reads from %0d to %0d",
             round, k, first_write[k], first_read[k], last_read[k]));
      end
      note("readahead", $sformatf(
           "round %0d: the new pass started binning %0d cycles and reading lists %0d cycles before the old pass's last list read",
           round, longint'(last_read[0]) - longint'(first_write[1]),
           longint'(last_read[0]) - longint'(first_read[1])));
      if (first_write[1] == '1 || last_read[0] == 0 || first_write[1] >= last_read[0])
        fail("readahead", $sformatf("round %0d: case not reached, the new pass did not start while the old one read tiles",
             round));
      gen_memory[0].memory.log_writes = 0;
      gen_memory[1].memory.log_writes = 0;
    end
    closure_log_reads = 0;
  endtask

  // Strips after the first, sent by a task of their own, and the index of each end_of_strip
  stream_beat_t closure_tail[$];
  int unsigned closure_tail_ends[$];
  int unsigned closure_end_places[$];

  // Keep the first strip in plan_beats and move the others to the tail
  function automatic void closure_split_strips();
    stream_beat_t beats[$] = plan_beats;
    closure_tail.delete();
    closure_tail_ends.delete();
    plan_beats.delete();
    foreach (beats[i]) begin
      if (closure_tail.size() == 0 && (plan_beats.size() == 0 || !plan_beats[$].tuser[38])) begin
        plan_beats.push_back(beats[i]);
      end else begin
        closure_tail.push_back(beats[i]);
        if (beats[i].tuser[38] || beats[i].tlast) closure_tail_ends.push_back(closure_tail.size() - 1);
      end
    end
  endfunction

  // Send the tail strip by strip once the strip before has ended. Each end_of_strip beat goes
  // `delay` clocks after the strip's last triangle, or once a manager holds every store place
  // that strip binning allows.
  task automatic closure_feed_strips(int unsigned delay, bit fill_places);
    int unsigned next = 0;
    closure_end_places.delete();
    foreach (closure_tail_ends[s]) begin
      longint unsigned waited = 0;
      while (strip_end_cycles.size() < s + 1) @(posedge clk);
      while (next < closure_tail_ends[s]) begin
        vertex.push(closure_tail[next]);
        next++;
      end
      while (vertex.pending.size() != 0) @(posedge clk);
      if (fill_places) begin
        while (strip_store_open[0] < STRIP_STORE_PLACES && strip_store_open[1] < STRIP_STORE_PLACES &&
               waited < 200_000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 200_000)
          fail("strip", $sformatf("strip %0d: no manager reached %0d store places", s + 1,
               STRIP_STORE_PLACES));
      end else begin
        repeat (delay) @(posedge clk);
      end
      vertex.push(closure_tail[next]);
      next++;
      while (strip_end_cycles.size() < s + 2) @(posedge clk);
      closure_end_places.push_back(strip_store_at_end);
      note("strip", $sformatf("strip %0d ended with %0d store places held on its fuller manager",
           s + 1, strip_store_at_end));
    end
  endtask

  // Strip 0 has triangles in its first 28 tiles only, so the header granule of tiles 28 to 59
  // covers empty tiles alone. Strip 1 ends 3,000 clocks after it.
  function automatic void strip_empty_tail_scene();
    stream_beat_t frame[$];
    for (int strip = 0; strip < 3; strip++) begin
      for (int tx = 0; tx < ((strip == 0) ? 28 : 60); tx++) begin
        for (int i = 0; i < 3; i++)
        scene_builder::push_small_triangle(random, (tx * 16 + random.range(0, 8)) * PIXEL,
                                           (strip * 16 + random.range(0, 8)) * PIXEL, 0, frame);
      end
      foreach (frame[i]) begin
        triangle_t triangle = beat_triangle(frame[i]);
        triangle.prim_id = plan_beats.size();
        plan_beats.push_back(triangle_beat(triangle, i == frame.size() - 1,
                                           strip == 2 && i == frame.size() - 1));
      end
      frame.delete();
    end
  endfunction

  // Every strip ends with 12 triangles of 24 to 30 tiles each, right behind 120 small ones
  function automatic void strip_held_end_scene();
    stream_beat_t frame[$];
    for (int strip = 0; strip < 4; strip++) begin
      for (int i = 0; i < 120; i++)
      scene_builder::push_small_triangle(random, random.range(0, 60 * 16 - 9) * PIXEL,
                                         (strip * 16 + random.range(0, 8)) * PIXEL, 0, frame);
      for (int i = 0; i < 12; i++) begin
        triangle_t wide;
        int signed left = random.range(0, 29 * 16) * PIXEL;
        int signed span = random.range(24 * 16, 30 * 16) * PIXEL;
        wide.x = '{left, left + span, left + span / 2};
        wide.y = '{(strip * 16 + 1) * PIXEL, (strip * 16 + 2) * PIXEL, (strip * 16 + 14) * PIXEL};
        wide.z = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
        wide.prim_id = 0;
        wide.state_id = 0;
        frame.push_back(triangle_beat(wide, 0, 0));
      end
      foreach (frame[i]) begin
        triangle_t triangle = beat_triangle(frame[i]);
        triangle.prim_id = plan_beats.size();
        plan_beats.push_back(triangle_beat(triangle, i == frame.size() - 1,
                                           strip == 3 && i == frame.size() - 1));
      end
      frame.delete();
    end
  endfunction

  // Strip 0 with three triangles in every tile, the last in tile 59, and strip 1 behind it
  function automatic void strip_retire_clock_scene();
    for (int strip = 0; strip < 2; strip++) begin
      for (int tx = 0; tx < 60; tx++) begin
        for (int i = 0; i < 3; i++) begin
          triangle_t piece;
          int signed left = (tx * 16 + 2 + 3 * i) * PIXEL;
          int signed top = (strip * 16 + 2 + 2 * i) * PIXEL;
          piece.x = '{left, left + 6 * PIXEL, left};
          piece.y = '{top, top, top + 6 * PIXEL};
          piece.z = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
          piece.prim_id = plan_beats.size();
          piece.state_id = 0;
          plan_beats.push_back(triangle_beat(piece, tx == 59 && i == 2, strip == 1 && tx == 59 && i == 2));
        end
      end
    end
  endfunction

  function automatic bit strip_closure_prepare(string name, int unsigned step);
    case (name)
      "strip_empty_tail": begin
        if (step > 0) return 0;
        strip_plan(0, 1, 3);
        strip_empty_tail_scene();
      end
      "strip_held_end": begin
        if (step > 0) return 0;
        strip_plan(0, 1, 4);
        strip_held_end_scene();
      end
      "strip_largest": begin
        // Two RGBA16F targets and D32F_S8X24 stored linear, at each tile size
        if (step > 2) return 0;
        strip_plan(step, 1, 3);
        plan_pass.depth_format = 2;
        plan_pass.targets = 2;
        mode_builder::set_target(random, plan_pass, 0, 2);
        mode_builder::set_target(random, plan_pass, 1, 2);
        plan_pass.color_load = 4'h3;
        mode_builder::finish_layout(plan_pass);
        strip_frame(4, 1);
      end
      "strip_retire_clock": begin
        if (step > 7) return 0;
        strip_plan(0, 1, 2);
        strip_retire_clock_scene();
        shader.latency_min = 1;
        shader.latency_max = 1;
        shader.gap_percent = 0;
        strip_watch_tile = 59;
        strip_watch_tile_retire = 0;
      end
      default: begin
        fail("test", {"unknown test ", name});
        return 0;
      end
    endcase
    plan_lists = 0;
    if (name != "strip_held_end") closure_split_strips();
    return 1;
  endfunction

  task automatic strip_closure_steps(string name);
    int unsigned delay = (name == "strip_empty_tail") ? 3000 : ((name == "strip_held_end") ? 0 : 900);
    longint signed closest = 64'sd1_000_000;
    longint signed previous_offset = 0;
    setup_ring();
    for (int step = 0; strip_closure_prepare(name, step); step++) begin
      longint unsigned held_before = closure_stream_held;
      note("strip", $sformatf("%0s step %0d: %0d strips of %0d tiles (%0dx%0d), %0d triangles",
           name, step, tiles_y_of(plan_pass), tiles_x_of(plan_pass), tile_width_of(plan_pass),
           tile_height_of(plan_pass), plan_beats.size() + closure_tail.size()));
      if (name == "strip_largest") strip_store_watch();
      fork
        closure_feed_strips(delay, name == "strip_largest");
      join_none
      execute_plan();
      void'(check_lists(plan_pass));
      strip_last_writes();
      measure("strip_latency");
      note("strip", $sformatf("%0d clocks with TREADY low while a beat was offered",
           closure_stream_held - held_before));

      if (name == "strip_largest") begin
        foreach (closure_end_places[i]) begin
          if (closure_end_places[i] < STRIP_STORE_PLACES)
            fail("strip", $sformatf("strip %0d ended with %0d store places held, expected %0d",
                 i + 1, closure_end_places[i], STRIP_STORE_PLACES));
        end
        strip_store_cap(name, step);
      end

      // Aim the next round's end_of_strip at the last retire of tile 59
      if (name == "strip_retire_clock") begin
        longint signed offset = longint'(strip_watch_tile_retire) - longint'(strip_end_clock);
        note("strip", $sformatf(
             "round %0d: end_of_strip of strip 1 %0d clocks after its last triangle; tile 59 of strip 0 last retired %0d clocks after that end_of_strip",
             step, delay, offset));
        if (strip_watch_tile_retire == 0) fail("strip", "tile 59 retired no quad");
        if ((offset < 0 ? -offset : offset) < (closest < 0 ? -closest : closest)) closest = offset;
        if (offset == 0) break;

        // Halve the step after an overshoot, because the retire moves a little with the end
        if (step > 0 && (offset < 0) != (previous_offset < 0))
          offset = (offset < 0) ? -((1 - offset) / 2) : (offset + 1) / 2;
        previous_offset = offset;
        if (offset > 0 || -offset < delay) delay = int'(longint'(delay) + offset);
      end
    end
    if (name == "strip_retire_clock") begin
      note("strip", $sformatf("closest: the last retire of tile 59 %0d clocks from the end_of_strip",
           closest));
      if (closest > 2 || closest < -2)
        fail("strip", $sformatf("case not reached: the end_of_strip came %0d clocks from the last retire",
             closest));
    end
  endtask

  // Resolve and store rate of one target, 16x16 tiles only cleared or 32x32 tiles drawn and
  // cleared, every format at 2x and 4x
  function automatic bit resolve_closure_prepare(string name, int unsigned step);
    bit cleared = (name == "resolve_rate_cleared") || step >= 8;
    if (step > ((name == "resolve_rate_cleared") ? 7 : 15)) return 0;
    void'(prepare("resolve_rate", 0));
    mode_builder::set_target(random, plan_pass, 0, (step % 8) / 2);
    plan_pass.target_pitch[0] += 256;
    plan_pass.samples = (step % 2) ? 2 : 1;
    plan_pass.tile_size = (name == "resolve_rate_32x32") ? 2 : 0;
    mode_builder::finish_layout(plan_pass);
    plan_beats.delete();
    if (cleared) plan_beats.push_back(marker_beat(0, 1));
    else tile_mesh_scene(1, 1, 128, 128, 1, plan_beats);
    return 1;
  endfunction

  task automatic resolve_closure_steps(string name);
    setup_ring();
    for (int step = 0; resolve_closure_prepare(name, step); step++) begin
      note("resolve_rate", $sformatf("step %0d: %0dx%0d tiles, %0s at %0dx, %0s", step,
           tile_width_of(plan_pass), tile_height_of(plan_pass),
           mode_builder::format_name(plan_pass.target_format[0]), sample_count_of(plan_pass),
           (plan_beats.size() == 1) ? "cleared only" : "drawn"));
      execute_plan();
      measure("resolve_rate");
    end
  endtask

  // Binning rate on a mesh in strip binning, with every tile discarded (step 0) and with colour
  // and depth stored while later strips bin (step 1)
  int unsigned closure_stores_at[2];
  int unsigned closure_beats_before = 0;
  int unsigned closure_lasts = 0;

  task automatic closure_count_stores();
    while (beats_accepted < closure_beats_before + 64) @(posedge clk);
    closure_stores_at[0] = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
    while (last_beats_accepted < closure_lasts) @(posedge clk);
    closure_stores_at[1] = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
  endtask

  task automatic test_strip_rate_mesh_stores();
    setup_ring();
    for (int step = 0; step < 2; step++) begin
      void'(prepare("strip_rate_mesh", 0));
      plan_done = 1;

      // Step 0 stores nothing, so only its lists are checked
      plan_images = step == 1;
      if (step == 1) begin
        plan_pass.depth_format = 1;
        plan_pass.color_discard = 4'h0;
        mode_builder::finish_layout(plan_pass);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 3;
        plan_states[0].depth_write = 1;
      end
      note("bin_rate", $sformatf("step %0d: strip binning of %0d mesh triangles, %0s", step,
           plan_beats.size(), step ? "RGBA8 and D24S8 stored" : "colour discarded, no depth"));
      closure_stores_at = '{0, 0};
      closure_beats_before = beats_accepted;
      closure_lasts = last_beats_accepted + 1;
      fork
        closure_count_stores();
      join_none
      execute_plan();
      note("bin_rate", $sformatf(
           "step %0d (%0s): %0.3f triangles per clock, %0d store bursts granted from beat 64 to TLAST",
           step, step ? "stores running" : "no stores", vertex.rate(64),
           closure_stores_at[1] - closure_stores_at[0]));
      measure("strip_rate_mesh");
      if (step == 1 && closure_stores_at[1] == closure_stores_at[0])
        fail("bin_rate", "case not reached: no store burst while the stream was binned");
    end
  endtask

  task automatic closure_steps(string name);
    case (name)
      "readahead_incremental": test_readahead_incremental();
      "readahead_load_wait": test_readahead_load_wait();
      "readahead_abort": test_readahead_abort();
      "readahead_pass_change": test_readahead_pass_change();
      "resolve_rate_cleared", "resolve_rate_32x32": resolve_closure_steps(name);
      "strip_rate_mesh_stores": test_strip_rate_mesh_stores();
      default: strip_closure_steps(name);
    endcase
  endtask
