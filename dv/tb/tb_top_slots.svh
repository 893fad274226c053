// Tile slot tests of tb_top

  function automatic bit slots_test(string name);
    case (name)
      "slots_small", "slots_incremental", "layout_incremental_linear_formats": return 1;
      default: return 0;
    endcase
  endfunction

  // Random states, with state 2 discarding and state 3 writing depth in the shader, so that
  // about half the quads take the late test
  function automatic void slots_states(ref state_config_t states[STATES]);
    mode_builder::random_states(random, plan_pass, states, 4);
    states[2].may_discard = 1;
    states[3].writes_depth = 1;
    states[3].depth_enable = 1;
    states[3].depth_write = 1;
  endfunction

  // Depth functions that hierarchical Z acts on, with no stencil write
  function automatic void slots_hiz_states(ref state_config_t states[STATES]);
    for (int s = 0; s < 4; s++) begin
      states[s].depth_enable = 1;
      states[s].depth_func = (s % 2) ? 3 : 1;
      states[s].depth_write = 1;
      states[s].stencil_enable = 0;
    end
  endfunction

  // End every tile's list with a small late triangle, so that late quads are still at the
  // shader array when the list ends
  function automatic void slots_late_ends(ref stream_beat_t beats[$], input int unsigned width,
                                          input int unsigned height, input int unsigned tile_size);
    int unsigned tile_width = (tile_size == 0) ? 16 : 32;
    int unsigned tile_height = (tile_size == 2) ? 32 : 16;
    for (int ty = 0; ty < int'(height / tile_height); ty++) begin
      for (int tx = 0; tx < int'(width / tile_width); tx++) begin
        triangle_t triangle = scene_builder::random_triangle(random, tile_width - 4,
                                                             tile_height - 4, 16, 60,
                                                             beats.size(), 1);
        for (int v = 0; v < 3; v++) begin
          triangle.x[v] += (tx * int'(tile_width) + 2) * PIXEL;
          triangle.y[v] += (ty * int'(tile_height) + 2) * PIXEL;
        end
        triangle.state_id = 2 + (tx + ty) % 2;
        beats.push_back(triangle_beat(triangle, 0, 0));
      end
    end
  endfunction

  // Occluders over the area, then hidden triangles behind them, for blocks that hierarchical Z
  // rejects while other tiles are open
  function automatic void slots_hiz_scene(ref stream_beat_t beats[$], input int unsigned width,
                                          input int unsigned height);
    for (int y0 = 0; y0 < int'(height); y0 += 32) begin
      for (int x0 = 0; x0 < int'(width); x0 += 32) begin
        triangle_t occluder;
        occluder.x = '{x0 * PIXEL, (x0 + 64) * PIXEL, x0 * PIXEL};
        occluder.y = '{y0 * PIXEL, y0 * PIXEL, (y0 + 64) * PIXEL};
        occluder.z = '{32'h3e80_0000, 32'h3e80_0000, 32'h3e80_0000};
        occluder.prim_id = beats.size();
        occluder.state_id = 0;
        beats.push_back(triangle_beat(occluder, 0, 0));
      end
    end
    for (int i = 0; i < 300; i++) begin
      triangle_t hidden = scene_builder::random_triangle(random, width, height, 16, 300,
                                                         beats.size(), 4);
      hidden.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
      beats.push_back(triangle_beat(hidden, 0, 0));
    end
  endfunction

  // A small-footprint pass: RGBA8 and D24S8 on 16x16 tiles, so that many tiles are open
  function automatic void slots_pass(int unsigned width, int unsigned samples, bit depth_discard,
                                     bit depth_load);
    plan_defaults(width, 128, 0, 1);
    plan_pass.samples = samples;
    plan_pass.depth_discard = depth_discard;
    plan_pass.depth_load = depth_load;
    plan_pass.depth_clear = 32'h3f00_0000 + (random.next() & 32'h007f_ffff);
    plan_pass.stencil_clear = 8'(random.next());
    mode_builder::finish_layout(plan_pass);
    slots_states(plan_states);
    plan_pass.state_count = 4;
  endfunction

  int unsigned slots_hiz_before = 0;

  function automatic bit slots_prepare(string name, int unsigned step);
    case (name)
      "slots_small": begin
        // 2x depth stored, 2x depth discarded, 1x depth loaded and stored, 2x hierarchical Z
        if (step > 3) return 0;
        slots_pass(192, (step == 2) ? 0 : 1, step == 1, step == 2);
        if (step == 3) begin
          slots_hiz_states(plan_states);
          slots_hiz_scene(plan_beats, 192, 128);
        end else begin
          random_scene(random, 450, 192, 128, 16, 300, 4, plan_beats);
        end
        slots_late_ends(plan_beats, 192, 128, 0);
        open_finish_beats();
        note("slots", $sformatf("step %0d: %0dx, depth %0s, %0d beats, late triangle last in every tile",
             step, sample_count_of(plan_pass),
             plan_pass.depth_discard ? "discarded" : (plan_pass.depth_load ? "loaded and stored" : "stored"),
             plan_beats.size()));
      end
      "slots_incremental": begin
        // Depth loaded and stored through segments at 2x, then stored only at 1x
        if (step > 1) return 0;
        slots_pass(128, step ? 0 : 1, 0, !step);
        plan_pass.color_load = step ? 4'h0 : 4'h1;
        plan_pass.pool_bytes = 8192;
        plan_lists = 0;
        random_scene(random, 250, 128, 128, 16, 200, 4, plan_beats);
        slots_late_ends(plan_beats, 128, 128, 0);
        open_finish_beats();
      end
      "layout_incremental_linear_formats": begin
        // Linear loads in an incremental render of RGBA16F, R32F and RGB10A2 with D24S8
        triangle_t full_area;
        if (step > 0) return 0;
        plan_defaults(128, 128, 0, 1);
        plan_pass.targets = 3;
        mode_builder::set_target(random, plan_pass, 0, 2);
        mode_builder::set_target(random, plan_pass, 1, 3);
        mode_builder::set_target(random, plan_pass, 2, 1);
        plan_pass.color_load = 4'b0111;
        plan_pass.depth_load = 1;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = 32;
        mode_builder::finish_layout(plan_pass);
        mode_builder::random_states(random, plan_pass, plan_states, 4);
        plan_pass.state_count = 4;
        plan_lists = 0;
        full_area.x = '{0, 2 * plan_pass.width * PIXEL, 0};
        full_area.y = '{0, 0, 2 * plan_pass.height * PIXEL};
        full_area.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
        full_area.prim_id = 0;
        full_area.state_id = 0;
        plan_beats.push_back(triangle_beat(full_area, 0, 0));
        random_scene(random, 300, 128, 128, 16, 64, 4, plan_beats);
      end
      default: begin
        fail("test", {"unknown test ", name});
        return 0;
      end
    endcase
    set_memory(20, 120, 90, 10);
    shader.latency_min = 64;
    shader.latency_max = 256;
    if (plan_beats.size() == 0) begin
      fail("test", "no beats planned");
      return 0;
    end
    return 1;
  endfunction

  // Steps of a slot test, lists and every image, depth and stencil word against the model
  task automatic slots_steps(string name);
    int unsigned step = 0;
    setup_ring();
    while (slots_prepare(name, step)) begin
      logic [31:0] segments_before;
      logic [31:0] segments_after;
      logic [31:0] rejects_before;
      logic [31:0] rejects_after;
      register_read(REG_SEGMENT_COUNT, segments_before);
      register_read(REG_PERF_HIZ_REJECTS, rejects_before);
      mode_builder::describe_modes(plan_pass);
      probe_clear();
      execute_plan();
      register_read(REG_SEGMENT_COUNT, segments_after);
      register_read(REG_PERF_HIZ_REJECTS, rejects_after);
      note("slots", $sformatf("step %0d: %0d segments ended, %0d blocks rejected by hierarchical Z, %0d quads dispatched so far",
           step, segments_after - segments_before, rejects_after - rejects_before,
           shader.quads_dispatched));
      probe_report("slots");

      // Check that each step reached its case
      if (name != "slots_small" && segments_after == segments_before)
        fail("slots", "the pool ran out in no segment, so no scratch store or load ran");
      if (name == "slots_small" && step == 3 && rejects_after == rejects_before)
        fail("slots", "hierarchical Z rejected no block");
      step++;
    end
    if (step == 0) fail("test", "no step ran");
  endtask

  // Two small-footprint passes back to back, the second starting while tiles of the first are
  // open or storing: depth discarded at 2x, then D32F_S8X24 stored on 32x16 tiles at 1x
  task automatic test_slots_pass_change();
    setup_ring();
    for (int round = 0; round < 2; round++) begin
      int unsigned lasts = last_beats_accepted + 2;
      logic [31:0] done_before;
      group_size = 2;
      for (int k = 0; k < 2; k++) begin
        bit second = k == 1;
        int unsigned tile_size = (second && round == 1) ? 1 : 0;
        slots_pass(192, (second && round == 1) ? 0 : 1, second && round == 0, 0);
        if (second && round == 1) begin
          plan_pass.tile_size = tile_size;
          plan_pass.depth_format = 2;
          mode_builder::finish_layout(plan_pass);
        end
        random_scene(random, second ? 200 : 400, 192, 128, 16, 300, 4, plan_beats);
        slots_late_ends(plan_beats, 192, 128, tile_size);
        open_finish_beats();
        group_pass[k] = plan_pass;
        group_states[k] = plan_states;
        group_beats[k] = plan_beats;
        group_first_dispatch[k] = 0;
        group_last_store[k] = 0;
      end
      set_memory(20, 120, 90, 10);
      shader.latency_min = 64;
      shader.latency_max = 256;
      for (int k = 0; k < 2; k++) group_place(k);
      register_read(REG_PASS_DONE_COUNT, done_before);
      note("slots", $sformatf("round %0d: two passes back to back", round));
      mode_builder::describe_modes(group_pass[0]);
      mode_builder::describe_modes(group_pass[1]);
      probe_clear();
      submit_group();
      finish_group(lasts, done_before, 0);
      probe_report("slots");
      note("slots", $sformatf("second pass's first dispatch at cycle %0d, first pass's last store burst at cycle %0d",
           group_first_dispatch[1], group_last_store[0]));
      if (group_first_dispatch[1] == 0 || group_first_dispatch[1] >= group_last_store[0])
        fail("slots", "case not reached: the second pass did not dispatch while the first stored");
    end
  endtask

  // Raster rate at 2x on 16x16 tiles with RGBA8 and D24S8, where draining tiles hold slots
  task automatic test_slots_rate();
    watchdog.max_cycles = 8_000_000;
    setup_ring();
    for (int step = 0; step < 2; step++) begin
      int unsigned area = step ? 256 : 64;
      logic [31:0] earlier[3];
      scene_plan(0, 256, 1, 1);
      mesh_scene(256, 256, area);
      scene_label = {scene_label, $sformatf(", mesh in mesh order of %0d-pixel triangles", area)};
      register_read(REG_PERF_PARKED, earlier[0]);
      register_read(REG_PERF_CREDIT_STALLS, earlier[1]);
      register_read(REG_PERF_SHADER_STALLS, earlier[2]);
      scene_figures_clear();
      execute_plan();
      scene_measure(earlier);
    end
  endtask
