// Open tile, layout and reset tests of tb_top

  function automatic bit open_test(string name);
    case (name)
      "open_long_list", "open_footprint", "open_large", "open_strip",
          "layout_incremental_formats":
        return 1;
      default: return 0;
    endcase
  endfunction

  // Small triangles inside one tile, for a list far longer than its neighbours'
  function automatic void open_tile_cluster(int unsigned tile_x, int unsigned tile_y,
                                            int unsigned count, int unsigned state_count);
    int unsigned width = tile_width_of(plan_pass);
    int unsigned height = tile_height_of(plan_pass);
    for (int i = 0; i < count; i++) begin
      triangle_t triangle = scene_builder::random_triangle(random, width, height, 8, 96,
                                                           plan_beats.size(), state_count);
      for (int v = 0; v < 3; v++) begin
        triangle.x[v] += int'(tile_x * width) * PIXEL;
        triangle.y[v] += int'(tile_y * height) * PIXEL;
      end
      plan_beats.push_back(triangle_beat(triangle, 0, 0));
    end
  endfunction

  // Triangles over many tiles, each one over the large threshold
  function automatic void open_large_triangles(int unsigned count, int unsigned state_count);
    for (int i = 0; i < count; i++) begin
      triangle_t triangle = scene_builder::random_triangle(random, plan_pass.width,
                                                           plan_pass.height, 4000, 30000,
                                                           plan_beats.size(), state_count);
      plan_beats.push_back(triangle_beat(triangle, 0, 0));
    end
  endfunction

  // Random background, then the given beats appended, with TLAST on the last one
  function automatic void open_finish_beats();
    foreach (plan_beats[i]) plan_beats[i].tlast = 1'b0;
    plan_beats[$].tlast = 1'b1;
  endfunction

  function automatic void open_random_pass(int unsigned width, int unsigned height,
                                           int unsigned tile_size, int unsigned depth_format,
                                           int unsigned samples);
    plan_defaults(width, height, tile_size, depth_format);
    plan_pass.samples = samples;
    mode_builder::finish_layout(plan_pass);
    mode_builder::random_states(random, plan_pass, plan_states, 4);
    plan_pass.state_count = 4;
  endfunction

  function automatic bit open_prepare(string name, int unsigned step);
    case (name)
      "open_long_list": begin
        // One tile takes 600 small triangles, its neighbours a few each
        if (step > 1) return 0;
        open_random_pass(256, 128, step ? 2 : 0, step ? 2 : 1, step);
        random_scene(random, 60, 256, 128, 16, 400, 4, plan_beats);
        open_tile_cluster(step ? 2 : 5, step ? 1 : 3, 600, 4);
        random_scene(random, 60, 256, 128, 16, 400, 4, plan_beats);
        open_finish_beats();
        note("open", $sformatf("step %0d: tile (%0d, %0d) gets 600 triangles among 120 over the area",
             step, step ? 2 : 5, step ? 1 : 3));
      end
      "open_footprint": begin
        // Four RGBA16F targets at 4x on 32x16 tiles with D32F_S8X24 fill both footprints
        if (step > 1) return 0;
        open_random_pass(128, 64, 1, 2, 2);
        plan_pass.targets = 4;
        for (int t = 0; t < 4; t++) mode_builder::set_target(random, plan_pass, t, 2);
        plan_pass.color_load = step ? 4'b0101 : 4'b0000;
        plan_pass.depth_load = step;
        mode_builder::finish_layout(plan_pass);
        if (step) mode_builder::set_layouts(plan_pass, 4'b0011, 1);
        mode_builder::random_states(random, plan_pass, plan_states, 4);
        note("open", $sformatf("step %0d: colour footprint %0d bytes, depth footprint %0d bytes",
             step, color_footprint_of(plan_pass), depth_footprint_of(plan_pass)));
        if (color_footprint_of(plan_pass) != COLOR_FOOTPRINT_BYTES ||
            depth_footprint_of(plan_pass) != DEPTH_FOOTPRINT_BYTES)
          fail("open", "the pass does not fill both footprints");
        random_scene(random, 250, 128, 64, 16, 600, 4, plan_beats);
        open_tile_cluster(1, 2, 120, 4);
        open_finish_beats();
      end
      "open_large": begin
        // Large primitives between small ones, so tile lists and the large list interleave
        if (step > 1) return 0;
        open_random_pass(256, 192, step, 1, step ? 2 : 0);
        plan_pass.large_threshold = 8;
        for (int group = 0; group < 6; group++) begin
          random_scene(random, 50, 256, 192, 16, 600, 4, plan_beats);
          open_large_triangles(4, 4);
        end
        open_tile_cluster(3, 2, 200, 4);
        open_finish_beats();
      end
      "open_strip": begin
        // Strip binning of a long-list tile and large primitives, one and two tile rows a strip
        stream_beat_t frame[$];
        if (step > 1) return 0;
        open_random_pass(256, 128, 0, 1, step);
        plan_pass.large_threshold = 12;
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = step + 1;
        plan_pass.tile_order = 1;
        mode_builder::finish_layout(plan_pass);
        random_scene(random, 120, 256, 128, 16, 600, 4, plan_beats);
        open_large_triangles(6, 4);
        open_tile_cluster(4, 2, 300, 4);
        open_finish_beats();
        frame = plan_beats;
        plan_beats.delete();
        strip_scene(frame, plan_pass.strip_rows * tile_height_of(plan_pass),
                    (tiles_y_of(plan_pass) + plan_pass.strip_rows - 1) / plan_pass.strip_rows,
                    64'h0, plan_beats);
      end
      "layout_incremental_formats": begin
        // Blocked loads in an incremental render for the formats and the D24S8 depth that
        // top_layout_incremental leaves out, with a long list in one tile
        triangle_t full_area;
        if (step > 1) return 0;
        plan_defaults(128, 128, 0, 1);
        plan_pass.samples = step ? 2 : 0;
        plan_pass.targets = step ? 2 : 3;
        mode_builder::set_target(random, plan_pass, 0, step ? 0 : 2);
        mode_builder::set_target(random, plan_pass, 1, step ? 1 : 3);
        mode_builder::set_target(random, plan_pass, 2, 1);
        plan_pass.color_load = step ? 4'b0011 : 4'b0111;
        plan_pass.depth_load = 1;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = 32;
        mode_builder::finish_layout(plan_pass);
        mode_builder::set_layouts(plan_pass, 4'b0111, 1);
        mode_builder::random_states(random, plan_pass, plan_states, 4);
        plan_pass.state_count = 4;
        plan_lists = 0;

        full_area.x = '{0, 2 * plan_pass.width * PIXEL, 0};
        full_area.y = '{0, 0, 2 * plan_pass.height * PIXEL};
        full_area.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
        full_area.prim_id = 0;
        full_area.state_id = 0;
        plan_beats.push_back(triangle_beat(full_area, 0, 0));
        random_scene(random, 150, 128, 128, 16, 64, 4, plan_beats);
        open_tile_cluster(2, 5, 150, 4);
        open_finish_beats();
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

  // Steps of an open tile test, lists and images exact against the model
  task automatic open_steps(string name);
    int unsigned step = 0;
    setup_ring();
    while (open_prepare(name, step)) begin
      logic [31:0] segments_before;
      logic [31:0] segments_after;
      register_read(REG_SEGMENT_COUNT, segments_before);
      mode_builder::describe_modes(plan_pass);
      execute_plan();
      register_read(REG_SEGMENT_COUNT, segments_after);
      note("open", $sformatf("step %0d: %0d segments ended, %0d quads dispatched so far", step,
           segments_after - segments_before, shader.quads_dispatched));
      if (name == "layout_incremental_formats" && segments_after == segments_before)
        fail("incremental", "the pool ran out in no segment, so no scratch store or load ran");
      step++;
    end
    if (step == 0) fail("test", "no step ran");
  endtask

  // Abort while one tile stores and the next renders
  task automatic test_open_abort();
    logic [31:0] data;
    logic [31:0] count_before;
    logic [31:0] status;
    longint unsigned abort_cycle;
    int unsigned late_stores = 0;
    int unsigned lasts;
    int unsigned waited = 0;
    int unsigned stores_first;

    setup_ring();
    for (int round = 0; round < 2; round++) begin
      late_stores = 0;
      group_size = 1;
      group_member(0, 192, 128, round ? 2 : 0, 1, 500);
      group_pass[0].samples = round ? 2 : 0;
      group_place(0);
      shader.latency_min = 64;
      shader.latency_max = 256;
      store_aw_cycles.delete();
      register_read(REG_ABORT_COUNT, count_before);
      stores_first = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
      lasts = last_beats_accepted + 1;
      do register_read(REG_RING_HEAD, data); while (data != ring_tail);
      submit_group();

      // Wait for a store burst in flight while quads of a later tile are at the shader array
      waited = 0;
      while (waited < 400_000 && !irq &&
             !(gen_memory[0].memory.writes_outstanding + gen_memory[1].memory.writes_outstanding != 0 &&
               write_bursts(AXI_ID_STORE, AXI_ID_STORE) != stores_first &&
               shader.in_flight() >= 8)) begin
        @(posedge clk);
        waited++;
      end
      if (irq || waited >= 400_000)
        fail("abort", $sformatf("round %0d: case not reached, no store beside quads in flight", round));
      register_write(REG_CTRL, 32'h3);
      abort_cycle = cycle;
      note("abort", $sformatf(
           "round %0d: ABORT with %0d quads at the shader array and %0d store bursts issued",
           round, shader.in_flight(), write_bursts(AXI_ID_STORE, AXI_ID_STORE) - stores_first));

      // ABORT_DONE with every transaction and quad back, no store presented late
      waited = 0;
      status = 0;
      while (!status[IRQ_ABORT_DONE_BIT] && waited < 200_000) begin
        @(posedge clk);
        waited++;
        if (irq) register_read(REG_IRQ_STATUS, status);
      end
      if (status != (32'h1 << IRQ_ABORT_DONE_BIT))
        fail("abort", $sformatf("round %0d: IRQ_STATUS 0x%02h, expected ABORT_DONE alone", round,
             status));
      abort_quiet_check("abort with open tiles");
      foreach (store_aw_cycles[i]) if (store_aw_cycles[i] > abort_cycle + 8) late_stores++;
      if (late_stores != 0)
        fail("abort", $sformatf("%0d tile store bursts presented more than 8 clocks after the abort",
             late_stores));
      register_read(REG_ABORT_COUNT, data);
      if (data - count_before != 1)
        fail("abort", $sformatf("ABORT_COUNT rose by %0d, expected 1", data - count_before));
      register_write(REG_IRQ_STATUS, status);
      while (last_beats_accepted < lasts && waited < 300_000) begin
        @(posedge clk);
        waited++;
      end
      register_read(REG_STATUS, data);
      if (data[4:0] != 0) fail("abort", $sformatf("STATUS 0x%02h after the abort", data));

      // The model drops the pass, and the next pass is checked in full
      void'(bkn_dpi_finish_pass());
      model_next_pass.delete();
      group_active = 0;
      passes_done++;
      plan_defaults(128, 64, 0, 1);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func = 1;
      plan_states[0].depth_write = 1;
      random_scene(random, 100, 128, 64, 16, 400, 1, plan_beats);
      execute_plan();
    end
  endtask

  // Two passes back to back; the second is a new layout, or loads what the first stores
  longint unsigned open_first_load = 0;

  always @(posedge clk) begin
    for (int m = 0; m < 2; m++)
    if (rst_n && group_active && arvalid[m] && arready[m] && arid[m] == AXI_ID_LOAD &&
        open_first_load == 0)
      open_first_load = cycle;
  end

  // Store bursts of the first pass, which are the first ones to the shared target, answered
  // before the second pass's first load
  function automatic void open_load_order_check(int unsigned first_bursts,
                                                 int unsigned second_bursts);
    write_record_t stores[$];
    longint unsigned last_answer = 0;
    write_record_t log[$] = gen_memory[0].memory.write_log;
    foreach (gen_memory[1].memory.write_log[i]) log.push_back(gen_memory[1].memory.write_log[i]);
    foreach (log[i]) begin
      if (log[i].id == AXI_ID_STORE && log[i].addr >= group_pass[0].target_base[0] &&
          log[i].addr < group_pass[0].target_base[0] + 40'h0010_0000)
        stores.push_back(log[i]);
    end
    stores.sort() with (item.request_cycle);
    note("open", $sformatf("%0d store bursts to the shared target, %0d expected of the first pass; first load at cycle %0d",
         stores.size(), first_bursts, open_first_load));
    if (stores.size() != first_bursts + second_bursts) begin
      fail("open", $sformatf("%0d store bursts to the shared target, expected %0d", stores.size(),
           first_bursts + second_bursts));
      return;
    end
    for (int i = 0; i < int'(first_bursts); i++)
    if (stores[i].response_cycle > last_answer) last_answer = stores[i].response_cycle;
    note("open", $sformatf("first pass's last store answered at cycle %0d, second pass's first store at %0d",
         last_answer, stores[first_bursts].request_cycle));
    if (open_first_load == 0 || open_first_load <= last_answer)
      fail("open", "the second pass loaded before every store of the first was acknowledged");
    if (stores[first_bursts].request_cycle <= last_answer)
      fail("open", "the second pass stored before every store of the first was acknowledged");
  endfunction

  task automatic test_open_group(string name);
    setup_ring();
    for (int round = 0; round < 2; round++) begin
      int unsigned lasts = last_beats_accepted + 2;
      logic [31:0] done_before;
      group_size = 2;
      if (name == "open_layout_change") begin
        // Linear 4x RGBA16F on 32x32 tiles, then blocked 1x with D32F_S8X24 on 16x16 tiles
        group_member(0, 192, 128, 2, 1, 500);
        group_pass[0].samples = 2;
        group_pass[0].target_format[0] = 2;
        group_pass[0].target_pitch[0] = 192 * 8;
        group_member(1, 160, 96, round ? 1 : 0, 2, 300);
        group_pass[1].targets = 2;
        mode_builder::set_target(random, group_pass[1], 1, round ? 3 : 1);
        mode_builder::finish_layout(group_pass[1]);
        mode_builder::set_layouts(group_pass[1], round ? 4'b0001 : 4'b0011, 1);
      end else begin
        // The second pass loads the first one's target, so its loads wait for those stores
        group_member(0, 128, 128, 0, 1, 400);
        group_member(1, 128, 128, round ? 0 : 1, 1, 80);
        group_pass[1].color_load = 4'b0001;
        group_states[1][0].blend_enable[0] = 1;
        group_states[1][0].src_color[0] = 1;
        group_states[1][0].dst_color[0] = 1;
      end
      shader.latency_min = 64;
      shader.latency_max = 256;
      for (int k = 0; k < 2; k++) begin
        group_pass[k].color_discard = '0;
        group_place(k);
        group_first_dispatch[k] = 0;
        group_last_store[k] = 0;
      end
      if (name == "open_load_wait") begin
        group_pass[1].target_base[0] = group_pass[0].target_base[0];
        group_pass[1].target_pitch[0] = group_pass[0].target_pitch[0];
        group_pass[1].target_format[0] = group_pass[0].target_format[0];
        gen_memory[0].memory.write_log.delete();
        gen_memory[1].memory.write_log.delete();
        gen_memory[0].memory.log_writes = 1;
        gen_memory[1].memory.log_writes = 1;
      end
      open_first_load = 0;
      register_read(REG_PASS_DONE_COUNT, done_before);
      note("open", $sformatf("round %0d: %0s", round, name));
      mode_builder::describe_modes(group_pass[0]);
      mode_builder::describe_modes(group_pass[1]);
      submit_group();
      finish_group(lasts, done_before, name == "open_load_wait");
      note("open", $sformatf("second pass's first dispatch at cycle %0d, first pass's last store burst at cycle %0d",
           group_first_dispatch[1], group_last_store[0]));
      if (name == "open_layout_change" &&
          (group_first_dispatch[1] == 0 || group_first_dispatch[1] >= group_last_store[0]))
        fail("open", "case not reached: the second pass did not dispatch while the first stored");

      // An RGBA8 tile row of 16 or 32 pixels is one burst
      if (name == "open_load_wait") begin
        open_load_order_check(group_pass[0].height * tiles_x_of(group_pass[0]),
                              group_pass[1].height * tiles_x_of(group_pass[1]));
        gen_memory[0].memory.log_writes = 0;
        gen_memory[1].memory.log_writes = 0;
      end
    end
  endtask

  // Reset in mid-traffic, with an APB setup phase and a stream beat in the first cycle after it
  longint unsigned open_release_cycle = 0;
  longint unsigned open_first_setup = 0;
  longint unsigned open_first_apb = 0;
  longint unsigned open_first_beat = 0;
  bit open_in_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_in_reset = 1;
    end else begin
      if (open_in_reset) begin
        open_release_cycle = cycle;
        open_first_setup = 0;
        open_first_apb = 0;
        open_first_beat = 0;
      end
      open_in_reset = 0;
      if (psel && !penable && open_first_setup == 0) open_first_setup = cycle;
      if (psel && penable && pready && open_first_apb == 0) open_first_apb = cycle;
      if (tri_tvalid && tri_tready && open_first_beat == 0) open_first_beat = cycle;
    end
  end

  function automatic bit open_traffic_reached(int unsigned round, int unsigned beats_before,
                                              int unsigned stores_before);
    int unsigned reads = gen_memory[0].memory.reads_outstanding +
        gen_memory[1].memory.reads_outstanding;
    int unsigned writes = gen_memory[0].memory.writes_outstanding +
        gen_memory[1].memory.writes_outstanding;
    bit storing = write_bursts(AXI_ID_STORE, AXI_ID_STORE) != stores_before && writes != 0;
    case (round % 4)
      0: return vertex.pending.size() != 0 && beats_accepted - beats_before >= 60 && writes != 0;
      1: return shader.in_flight() >= 16 && reads != 0;
      2: return storing && (wvalid[0] || wvalid[1]);
      default: return storing && shader.in_flight() != 0;
    endcase
  endfunction

  task automatic test_reset_first_cycle();
    string traffic[4] = '{"stream beats waiting and binning writes outstanding",
                          "quads at the shader array and reads outstanding",
                          "a tile store burst sending data",
                          "quads at the shader array and tile stores outstanding"};
    for (int round = 0; round < 8; round++) begin
      stream_beat_t first_beat;
      logic [31:0] data;
      bit error;
      int unsigned beats_before = beats_accepted;
      int unsigned waited = 0;
      int unsigned stores_before = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
      longint unsigned ticket;

      // Traffic up to the chosen state
      group_size = 1;
      group_member(0, 256, 192, round % 3, 1, 600);
      group_pass[0].samples = (round / 4) ? 1 : 0;
      group_place(0);
      shader.latency_min = 64;
      shader.latency_max = 256;
      set_memory(20, 120, 90, 10);
      setup_ring();
      submit_group();
      while (!open_traffic_reached(round, beats_before, stores_before) && waited < 400_000 && !irq) begin
        @(posedge clk);
        waited++;
      end
      if (!open_traffic_reached(round, beats_before, stores_before))
        fail("reset", $sformatf("round %0d: case not reached: %0s", round, traffic[round%4]));
      note("reset", $sformatf("round %0d: reset with %0s (%0d beats taken, %0d quads in flight, %0d reads and %0d writes outstanding)",
           round, traffic[round%4], beats_accepted - beats_before, shader.in_flight(),
           gen_memory[0].memory.reads_outstanding + gen_memory[1].memory.reads_outstanding,
           gen_memory[0].memory.writes_outstanding + gen_memory[1].memory.writes_outstanding));

      // Reset the block, memory and shader array together
      model_enabled = 0;
      model_next_pass.delete();
      group_active = 0;
      rst_n <= 1'b0;
      vertex.flush();
      repeat (3) @(posedge clk);
      bkn_dpi_reset();
      ring_tail = 0;
      passes_done++;
      set_memory(20, 120, 100, 0);
      plan_defaults(128, 128, 0, 1);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func = 1;
      plan_states[0].depth_write = 1;
      random_scene(random, 120, 128, 128, 16, 800, 1, plan_beats);
      first_beat = plan_beats.pop_front();
      vertex.gap_percent = 0;
      vertex.push(first_beat);
      stream_rule_arm();

      // Queue the APB access in reset, so that its setup phase is the first cycle after reset
      ticket = apb.post(round % 2, (round % 2) ? REG_IRQ_ENABLE : REG_ID, 32'h55);
      @(posedge clk);
      rst_n <= 1'b1;
      while (apb.completed < ticket) @(posedge clk);
      data = apb.result_data[ticket];
      error = apb.result_error[ticket];
      apb.result_data.delete(ticket);
      apb.result_error.delete(ticket);
      repeat (2) @(posedge clk);
      note("reset", $sformatf("released at cycle %0d: APB setup phase at %0d, access completed at %0d",
           open_release_cycle, open_first_setup, open_first_apb));
      if (open_first_setup != open_release_cycle + 1 || open_first_apb != open_release_cycle + 2)
        fail("reset", "the first APB access did not take the first two cycles after reset");
      if (open_first_beat != 0)
        fail("reset", $sformatf("stream beat taken at cycle %0d, before a pass was posted",
             open_first_beat));
      if (error) fail("reset", "PSLVERR on the first access after reset");
      if (round % 2) begin
        register_read(REG_IRQ_ENABLE, data);
        if (data != 32'h55) fail("reset", $sformatf("IRQ_ENABLE 0x%02h after its write right after reset", data));
      end else if (data != BKN_ID_VALUE) begin
        fail("reset", $sformatf("ID 0x%08h on the first read after reset", data));
      end
      register_read(REG_PASS_DONE_COUNT, data);
      if (data != 0) fail("reset", "PASS_DONE_COUNT not reset");
      register_read(REG_STATUS, data);
      if (data != 0) fail("reset", $sformatf("STATUS 0x%02h after reset", data));

      // The beat offered after reset is the first of the next pass, which must complete normally
      model_enabled = 1;
      setup_ring();
      execute_plan();
      stream_rule_report($sformatf("round %0d", round));
      stream_reset_report($sformatf("round %0d", round));
      stream_rule_disarm();
      vertex.gap_percent = 20;
    end
    if (reset_check.first_cycles_checked < 8) fail("reset", "reset checks did not run");
  endtask
