// Strip flush and store start tests of tb_top

  function automatic bit strip_test(string name);
    case (name)
      "strip_sizes_16x16", "strip_sizes_32x16", "strip_sizes_32x32", "strip_partial",
          "strip_store_flush", "strip_retire_end", "store_start_depth",
          "store_start_depth_write":
        return 1;
      default: return 0;
    endcase
  endfunction

  // Store bursts between AW and B per manager at the ports
  localparam int unsigned STRIP_STORE_PLACES = 12;
  int unsigned strip_store_open[2] = '{0, 0};
  int unsigned strip_store_most = 0;
  int unsigned strip_store_at_end = 0;
  int unsigned strip_stores_granted = 0;
  longint unsigned strip_end_clock = 0;
  longint unsigned strip_watch_tile_retire = 0;
  int unsigned strip_watch_tile = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      strip_store_open = '{0, 0};
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE) begin
          strip_stores_granted++;
          strip_store_open[m]++;
        end
        if (bvalid[m] && bready[m] && bid[m] == AXI_ID_STORE && strip_store_open[m] != 0)
          strip_store_open[m]--;
        if (strip_store_open[m] > strip_store_most) strip_store_most = strip_store_open[m];
      end

      // End-of-strip handshakes and the watched tile's last retire, on one clock count
      if (tri_tvalid && tri_tready && tri_tuser[38]) begin
        strip_end_clock = cycle;
        strip_store_at_end = (strip_store_open[0] > strip_store_open[1]) ? strip_store_open[0] :
            strip_store_open[1];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (dut.retire_valid[lane] &&
            (2 * int'(dut.retire[lane].qy) / tile_height_of(current_pass)) * 1024 +
            2 * int'(dut.retire[lane].qx) / tile_width_of(current_pass) == strip_watch_tile)
          strip_watch_tile_retire = cycle + 7;
      end
    end
  end

  function automatic void strip_last_in_log(ref write_record_t log[$], ref bit lines[addr_t],
                                             ref write_record_t last);
    foreach (log[i]) begin
      if (log[i].id != AXI_ID_BIN && log[i].id != AXI_ID_FLUSH) continue;
      for (int beat = 0; beat <= log[i].len; beat++) begin
        if (lines.exists(log[i].addr + addr_t'(32 * beat)) &&
            log[i].response_cycle > last.response_cycle)
          last = log[i];
      end
    end
  endfunction

  // Last acknowledged list write of each strip, to name what a late strip waited for
  function automatic void strip_last_writes();
    int unsigned stride = (32 + 8 * tiles_x_of(plan_pass) * plan_pass.strip_rows + 255) / 256 * 256;
    for (int strip = 0; strip < strip_end_cycles.size(); strip++) begin
      bit lines[addr_t];
      write_record_t last;
      last.response_cycle = 0;
      scoreboard::domain_lines(plan_pass, strip, lines);
      strip_last_in_log(gen_memory[0].memory.write_log, lines, last);
      strip_last_in_log(gen_memory[1].memory.write_log, lines, last);
      note("strip", $sformatf(
           "strip %0d: last list write ID %0d at 0x%0h (%0d beats, %0s area), requested %0d and answered %0d cycles after the end_of_strip",
           strip, last.id, last.addr, last.len + 1,
           (last.addr >= plan_pass.header_base &&
            last.addr < plan_pass.header_base + addr_t'(plan_pass.header_bytes)) ? "header" : "pool",
           longint'(last.request_cycle) - longint'(strip_end_cycles[strip]),
           longint'(last.response_cycle) - longint'(strip_end_cycles[strip])));
    end
  endfunction

  // Start the logs of end_of_strip handshakes, reads and writes that the strip latency reads
  function automatic void strip_log_start();
    strip_end_cycles.delete();
    read_log.delete();
    gen_memory[0].memory.write_log.delete();
    gen_memory[1].memory.write_log.delete();
    gen_memory[0].memory.log_writes = 1;
    gen_memory[1].memory.log_writes = 1;
  endfunction

  // Latency of each strip of the planned pass, from its end_of_strip handshake to the last
  // response of its list writes, with no header of the strip read before that response
  function automatic void strip_each_latency(ref longint unsigned latencies[$]);
    int unsigned strips = tiles_y_of(plan_pass) / plan_pass.strip_rows;
    int unsigned stride = (32 + 8 * tiles_x_of(plan_pass) * plan_pass.strip_rows + 255) / 256 * 256;
    latencies.delete();
    if (strip_end_cycles.size() < strips)
      fail("strip_latency", $sformatf("%0d end_of_strip beats seen, expected %0d",
           strip_end_cycles.size(), strips));
    for (int strip = 0; strip < strips && strip < strip_end_cycles.size(); strip++) begin
      bit lines[addr_t];
      addr_t header_low = plan_pass.header_base + addr_t'(strip * stride);
      addr_t header_high = header_low + addr_t'(32 + 8 * tiles_x_of(plan_pass) * plan_pass.strip_rows);
      longint unsigned last_ack = 0;
      longint unsigned last_entry_request = 0;
      longint unsigned first_header_request = '1;
      longint unsigned first_header_read = '1;
      longint unsigned latency;
      scoreboard::domain_lines(plan_pass, strip, lines);
      scoreboard::domain_write_times(gen_memory[0].memory.write_log, lines, header_low,
                                     header_high, last_ack, last_entry_request,
                                     first_header_request);
      scoreboard::domain_write_times(gen_memory[1].memory.write_log, lines, header_low,
                                     header_high, last_ack, last_entry_request,
                                     first_header_request);
      latency = (last_ack > strip_end_cycles[strip]) ? last_ack - strip_end_cycles[strip] : 0;
      note("strip_latency", $sformatf(
           "strip %0d: %0d lines, last write acknowledged %0d cycles after its end_of_strip beat",
           strip, lines.size(), latency));
      // Headers go out beside the entries, so the order that matters is that of the
      // renderer: no header of the strip is read before its last write response
      foreach (read_log[i]) begin
        if (read_log[i].addr + 32 > header_low && read_log[i].addr < header_high &&
            read_log[i].cycle < first_header_read)
          first_header_read = read_log[i].cycle;
      end
      if (first_header_request == '1)
        fail("strip_latency", $sformatf("strip %0d: no header write logged", strip));
      else if (first_header_read == '1)
        fail("strip_latency", $sformatf("strip %0d: no header read logged", strip));
      else if (first_header_read <= last_ack)
        fail("strip_latency", $sformatf(
             "strip %0d: header read at cycle %0d before the last write response at %0d",
             strip, first_header_read, last_ack));
      latencies.push_back(latency);
    end
  endfunction

  // Strip binning of 60-tile strips with loads and stores, 100-clock memory
  function automatic void strip_plan(int unsigned tile_size, int unsigned rows, int unsigned strips);
    int unsigned tile_width = (tile_size == 0) ? 16 : 32;
    int unsigned tile_height = (tile_size == 2) ? 32 : 16;
    plan_defaults(60 / rows * tile_width, strips * rows * tile_height, tile_size, 1);
    plan_pass.strip_mode = 1;
    plan_pass.strip_rows = rows;
    plan_pass.tile_order = 1;
    plan_pass.color_load = 4'h1;
    plan_pass.depth_load = 1;
    plan_pass.header_bytes = header_area_bytes(plan_pass);
    set_memory(100, 100, 100, 0);
    vertex.gap_percent = 0;
    shader.clear_figures();
    spec_store_clear();
    strip_log_start();
    strip_store_most = 0;
    strip_store_at_end = 0;
    strip_stores_granted = 0;
  endfunction

  // Small triangles inside each tile of the area, count(tile) of them, grouped by strip
  function automatic void strip_frame(int unsigned first, int unsigned spread);
    stream_beat_t frame[$];
    int unsigned tile_width = tile_width_of(plan_pass);
    int unsigned tile_height = tile_height_of(plan_pass);
    for (int ty = 0; ty < tiles_y_of(plan_pass); ty++) begin
      for (int tx = 0; tx < tiles_x_of(plan_pass); tx++) begin
        int unsigned count = first + (ty * tiles_x_of(plan_pass) + tx) % spread;
        for (int i = 0; i < count; i++)
        scene_builder::push_small_triangle(
            random, (tx * tile_width + random.range(0, tile_width - 8)) * PIXEL,
            (ty * tile_height + random.range(0, tile_height - 8)) * PIXEL, 0, frame);
      end
    end
    strip_scene(frame, plan_pass.strip_rows * tile_height, tiles_y_of(plan_pass) /
                plan_pass.strip_rows, 64'h0, plan_beats);
  endfunction

  function automatic bit strip_prepare(string name, int unsigned step);
    case (name)
      "strip_sizes_16x16", "strip_sizes_32x16", "strip_sizes_32x32": begin
        // One to four tile rows per strip
        if (step > 3) return 0;
        strip_plan((name == "strip_sizes_16x16") ? 0 : (name == "strip_sizes_32x16") ? 1 : 2,
                   step + 1, 3);
        strip_frame(3, 1);
      end
      "strip_partial": begin
        // Every tile ends its strip with a partly filled chunk, alone (step 0) or behind a full one
        if (step > 1) return 0;
        strip_plan(0, 1, 2);
        if (step == 0) strip_frame(1, 30);
        else strip_frame(32, 29);
      end
      "strip_store_flush": begin
        // Two RGBA16F targets and D32F_S8X24, linear (step 0) or blocked (step 1). The last
        // strip's end is held until a manager has every store place of strip binning in use.
        if (step > 1) return 0;
        strip_plan(0, 1, 3);
        plan_pass.depth_format = 2;
        plan_pass.targets = 2;
        mode_builder::set_target(random, plan_pass, 0, 2);
        mode_builder::set_target(random, plan_pass, 1, 2);
        plan_pass.color_load = 4'h3;
        mode_builder::finish_layout(plan_pass);
        if (step == 1) mode_builder::set_layouts(plan_pass, 4'h3, 1);
        strip_frame(6, 1);
        strip_hold_final();
      end
      "strip_retire_end": begin
        // One quad in tile (5, 0) of strip 0, held in the shader model, and 180 triangles in
        // strip 1. Each round moves the end of strip 1 against the quad's release.
        triangle_t tiny;
        stream_beat_t frame[$];
        if (step > 7) return 0;
        strip_plan(0, 1, 2);
        tiny.x = '{80 * PIXEL + 64, 82 * PIXEL, 80 * PIXEL + 64};
        tiny.y = '{2 * PIXEL + 64, 2 * PIXEL + 64, 4 * PIXEL};
        tiny.z = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
        tiny.prim_id = 0;
        tiny.state_id = 0;
        plan_beats.push_back(triangle_beat(tiny, 1, 0));
        for (int tx = 0; tx < 60; tx++) begin
          for (int i = 0; i < 3; i++)
          scene_builder::push_small_triangle(random, (tx * 16 + random.range(0, 8)) * PIXEL,
                                             (16 + random.range(0, 8)) * PIXEL, 0, frame);
        end
        foreach (frame[i]) begin
          triangle_t triangle = beat_triangle(frame[i]);
          triangle.prim_id = plan_beats.size();
          plan_beats.push_back(triangle_beat(triangle, 0, 0));
        end
        plan_beats.push_back(marker_beat(1, 1));
        strip_hold_final();
        shader.latency_min = 1;
        shader.latency_max = 1;
        shader.gap_percent = 0;
        shader.hold = 1;
        strip_watch_tile = 5;
        strip_watch_tile_retire = 0;
      end
      "store_start_depth", "store_start_depth_write": begin
        // Every target discarded and depth stored. State 1 shades late, and its quads retire in
        // the other slots of the bank while tiles of state 0 finish.
        if (step > 1) return 0;
        spec_store_clear();
        shader.clear_figures();
        set_memory(20, 20, 100, 0);
        plan_defaults(256, 128, step ? 2 : 0, step ? 2 : 1);
        plan_pass.color_discard = 4'h1;
        plan_pass.state_count = 2;
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 3;
        plan_states[0].depth_write = 1;
        plan_states[1] = plan_states[0];
        plan_states[1].may_discard = 1;
        plan_states[1].depth_func = 7;
        plan_states[1].writes_depth = name == "store_start_depth_write";
        random_scene(random, 500, 256, 128, 16, 600, 2, plan_beats);
      end
      default: begin
        fail("test", {"unknown test ", name});
        return 0;
      end
    endcase
    if (plan_beats.size() == 0) begin
      fail("test", "no beats planned");
      return 0;
    end
    return 1;
  endfunction

  // The final beat is sent by the test, once the condition of its step holds
  stream_beat_t strip_held_beat;

  // Lists are then read after the pass, because the end of the last strip comes late
  function automatic void strip_hold_final();
    strip_held_beat = plan_beats.pop_back();
    plan_lists = 0;
  endfunction

  // Send the held end_of_strip once a manager has every store place of strip binning in use
  task automatic strip_hold_last_end();
    longint unsigned waited = 0;
    while ((vertex.pending.size() != 0 ||
            (strip_store_open[0] < STRIP_STORE_PLACES && strip_store_open[1] < STRIP_STORE_PLACES)) &&
           waited < 400_000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 400_000)
      fail("strip", $sformatf("no manager reached %0d store bursts outstanding", STRIP_STORE_PLACES));
    vertex.push(strip_held_beat);
  endtask

  // Release the held quad, then send the end of strip 1 after the given clocks. The stores of
  // the empty tiles of strip 0 finish first, so that the store start bound applies.
  task automatic strip_release(int unsigned delay);
    int unsigned quiet = 0;
    while (shader.quads_dispatched == 0 || vertex.pending.size() != 0 ||
           spec_first_store.size() < 59 || quiet < 200) begin
      @(posedge clk);
      quiet = (spec_first_store.size() >= 59 && strip_store_open[0] == 0 &&
               strip_store_open[1] == 0) ? quiet + 1 : 0;
    end
    shader.hold = 0;
    repeat (delay) @(posedge clk);
    vertex.push(strip_held_beat);
  endtask

  // Store start of the watched tile, from the later of its last retire and its tile end
  function automatic void strip_watch_store_start();
    longint unsigned start;
    if (!spec_first_store.exists(strip_watch_tile) || !spec_tile_end.exists(strip_watch_tile)) begin
      fail("strip", "tile (5, 0) has no store burst or no tile end");
      return;
    end
    start = spec_tile_end[strip_watch_tile];
    if (spec_tile_retire.exists(strip_watch_tile) && spec_tile_retire[strip_watch_tile] > start)
      start = spec_tile_retire[strip_watch_tile];
    note("strip", $sformatf("tile (5, 0): first store burst %0d cycles after its last retire, against 40",
         longint'(spec_first_store[strip_watch_tile]) - longint'(start)));
    if (spec_first_store[strip_watch_tile] > start + 40)
      target_miss("store_start", $sformatf("tile (5, 0) started its store %0d cycles after its last retire, above 40",
           spec_first_store[strip_watch_tile] - start));
  endfunction

  // Log the store places of every clock and watch the planned pass's list writes
  function automatic void strip_store_watch();
    checks_place_start();
    checks_place_watch(plan_pass);
  endfunction

  // Check the store places held on each manager over the list writes of the step's pass
  function automatic void strip_store_cap(string name, int unsigned step);
    string what = $sformatf("%0s step %0d pass 0x%0h", name, step, plan_pass.pass_id);
    checks_place_stop(what);
    checks_place_span(0, what);
  endfunction

  task automatic strip_steps(string name);
    int unsigned step = 0;
    int unsigned delay = 12;
    int unsigned coincided = 0;
    setup_ring();
    while (strip_prepare(name, step)) begin
      if (name == "strip_store_flush") begin
        fork
          strip_hold_last_end();
        join_none
      end else if (name == "strip_retire_end") begin
        fork
          strip_release(delay);
        join_none
      end
      if (name.substr(0, 16) != "store_start_depth") strip_store_watch();
      execute_plan();
      if (!plan_lists) void'(check_lists(plan_pass));
      if (name.substr(0, 16) != "store_start_depth") begin
        strip_last_writes();
        measure("strip_latency");
        note("strip", $sformatf(
             "%0d store bursts granted, at most %0d outstanding on a manager, %0d at the last end_of_strip",
             strip_stores_granted, strip_store_most, strip_store_at_end));
        strip_store_cap(name, step);
      end
      if (name == "strip_store_flush" || name.substr(0, 16) == "store_start_depth") measure("retire_store");
      if (name == "strip_store_flush" && strip_store_at_end < STRIP_STORE_PLACES)
        fail("strip", $sformatf("%0d store bursts outstanding at the held end_of_strip, expected %0d",
             strip_store_at_end, STRIP_STORE_PLACES));
      if (name == "strip_retire_end") begin
        longint signed offset = longint'(strip_watch_tile_retire) - longint'(strip_end_clock);
        note("strip", $sformatf(
             "round %0d: end_of_strip %0d clocks after the quad's release; tile (5, 0) last retire at %0d, end_of_strip at %0d (%0d apart)",
             step, delay, strip_watch_tile_retire, strip_end_clock, offset));
        if (strip_watch_tile_retire == 0) fail("strip", "tile (5, 0) retired no quad");
        if (offset == 0) coincided++;
        strip_watch_store_start();

        // Move the next round's end toward the retire
        if (offset > 0 && offset < 60) delay += int'(offset);
        else if (offset < 0 && -offset <= delay) delay -= int'(-offset);
        else if (offset != 0) delay = 12 + step;
      end
      step++;
    end
    if (step == 0) fail("test", "no step ran");
    if (name == "strip_retire_end") begin
      note("strip", $sformatf("%0d rounds with the end_of_strip and the last retire on one clock",
           coincided));
      if (coincided == 0) fail("strip", "no round put the end_of_strip and the last retire on one clock");
    end
  endtask
