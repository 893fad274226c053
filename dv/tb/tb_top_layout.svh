// Layout and raster scene tests of tb_top

  // Names that scene_steps runs
  function automatic bit scene_test(string name);
    case (name)
      "layout_linear", "layout_blocked", "layout_incremental", "layout_incremental_linear",
          "raster_mesh_16x16", "raster_mesh_32x32", "raster_random_16x16", "raster_random_32x32",
          "raster_mixed", "raster_mixed_2x", "raster_mixed_4x":
        return 1;
      default: return 0;
    endcase
  endfunction

  // Layout passes: two targets of different formats, both depth formats, loads and stores
  function automatic void layout_plan(int unsigned step, bit blocked);
    int unsigned format = step % 4;
    plan_defaults(88, 72, (step + 1) % 3, 1 + step / 4);
    plan_pass.samples = step % 3;
    plan_pass.targets = 2;
    mode_builder::set_target(random, plan_pass, 0, format);
    mode_builder::set_target(random, plan_pass, 1, (format + 2) % 4);
    plan_pass.color_load = (step % 2) ? 4'h1 : 4'h2;
    plan_pass.depth_load = (step / 2) % 2;
    plan_pass.depth_clear = 32'h3f00_0000 + (random.next() & 32'h007f_ffff);
    plan_pass.stencil_clear = 8'(random.next());
    mode_builder::finish_layout(plan_pass);

    // Target 1 stays linear on odd steps and depth on every fourth, so layouts mix in a pass
    if (blocked) mode_builder::set_layouts(plan_pass, (step % 2) ? 4'h1 : 4'h3, step % 4 != 3);
    mode_builder::random_states(random, plan_pass, plan_states, 4);
    plan_pass.state_count = 4;
    random_scene(random, 150, plan_pass.width, plan_pass.height, 16, 800, 4, plan_beats);
  endfunction

  // Incremental render on a small pool, with a large primitive over the area first and about
  // seven segments per pass
  function automatic void layout_incremental_plan(int unsigned step, bit blocked);
    triangle_t full_area;
    plan_defaults(128, step ? 96 : 128, step ? 2 : 0, step ? 2 : 1);
    plan_pass.samples = step;
    plan_pass.targets = 2;
    mode_builder::set_target(random, plan_pass, 0, step ? 1 : 0);
    mode_builder::set_target(random, plan_pass, 1, step ? 3 : 2);
    plan_pass.color_load = step ? 4'h2 : 4'h1;
    plan_pass.depth_load = step;
    plan_pass.pool_bytes = 8192;
    plan_pass.large_threshold = 32;
    mode_builder::finish_layout(plan_pass);
    if (blocked) mode_builder::set_layouts(plan_pass, step ? 4'h1 : 4'h3, 1);
    mode_builder::random_states(random, plan_pass, plan_states, 4);
    plan_pass.state_count = 4;
    plan_lists = 0;

    full_area.x = '{0, 2 * plan_pass.width * PIXEL, 0};
    full_area.y = '{0, 0, 2 * plan_pass.height * PIXEL};
    full_area.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
    full_area.prim_id = 0;
    full_area.state_id = 0;
    plan_beats.push_back(triangle_beat(full_area, 0, 0));
    random_scene(random, 200, plan_pass.width, plan_pass.height, 16, 64, 4, plan_beats);
  endfunction

  // Squares of the render area split on a diagonal, row by row, each half of the given area
  function automatic void mesh_scene(int unsigned width, int unsigned height, int unsigned area);
    int signed leg = 0;
    while (leg * leg < 2 * area * PIXEL * PIXEL) leg++;
    for (int signed y0 = 0; y0 < height * PIXEL; y0 += leg) begin
      for (int signed x0 = 0; x0 < width * PIXEL; x0 += leg) begin
        triangle_t upper;
        triangle_t lower;
        upper.x = '{x0, x0 + leg, x0 + leg};
        upper.y = '{y0, y0, y0 + leg};
        lower.x = '{x0, x0 + leg, x0};
        lower.y = '{y0, y0 + leg, y0 + leg};
        upper.z = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
        lower.z = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
        upper.prim_id = plan_beats.size();
        upper.state_id = 0;
        plan_beats.push_back(triangle_beat(upper, 0, 0));
        lower.prim_id = plan_beats.size();
        lower.state_id = 0;
        plan_beats.push_back(triangle_beat(lower, 0, 0));
      end
    end
    plan_beats[$].tlast = 1'b1;
  endfunction

  // Raster rate conditions, with colour stored and depth discarded
  string scene_label;
  real scene_target;

  function automatic void scene_plan(int unsigned tile_size, int unsigned size,
                                     int unsigned samples, bit blocked);
    raster_plan(tile_size, size);
    plan_pass.samples = samples;
    mode_builder::finish_layout(plan_pass);
    mode_builder::set_layouts(plan_pass, blocked ? 4'hf : 4'h0, 0);
    plan_pass.depth_discard = 1;
    shader.prim_ready_percent = 100;
    order_monitor.clear_figures();
    scene_target = (samples == 2) ? 0.85 * 8 : 0.85 * 16;
    scene_label = $sformatf("%0dx, RGBA8 %0s, D24S8 discarded, %0dx%0d tiles, %0dx%0d pixels",
                            sample_count_of(plan_pass), blocked ? "blocked" : "linear",
                            tile_width_of(plan_pass), tile_height_of(plan_pass), size, size);
  endfunction

  function automatic bit scene_prepare(string name, int unsigned step);
    case (name)
      "layout_linear", "layout_blocked": begin
        if (step > 7) return 0;
        layout_plan(step, name == "layout_blocked");
      end
      "layout_incremental", "layout_incremental_linear": begin
        if (step > 1) return 0;
        layout_incremental_plan(step, name == "layout_incremental");
      end
      "raster_mesh_16x16", "raster_mesh_32x32": begin
        // Steps 0 to 3: 16- to 1,024-pixel triangles. Step 4: 256 pixels with linear targets
        int unsigned area = 16 << (2 * ((step == 4) ? 2 : step));
        if (step > 4) return 0;
        scene_plan((name == "raster_mesh_16x16") ? 0 : 2, 256, 0, step != 4);
        mesh_scene(256, 256, area);
        scene_label = {scene_label, $sformatf(", mesh in mesh order of %0d-pixel triangles", area)};
      end
      "raster_random_16x16", "raster_random_32x32": begin
        int unsigned area = 16 << (2 * step);
        if (step > 3) return 0;
        scene_plan((name == "raster_random_16x16") ? 0 : 2, 256, 0, 1);
        sized_scene(random, 2 * 256 * 256 / area, 256, 256, area, plan_beats);
        scene_label = {scene_label, $sformatf(
                       ", random %0d-pixel triangles at depth complexity 2", area)};
      end
      "raster_mixed", "raster_mixed_2x", "raster_mixed_4x": begin
        // The scene of top_raster_rate; raster_mixed adds the linear figure as step 1
        if (step > ((name == "raster_mixed") ? 1 : 0)) return 0;
        scene_plan(2, 512, (name == "raster_mixed_2x") ? 1 : (name == "raster_mixed_4x") ? 2 : 0,
                   step == 0);
        random_scene(random, 1500, 512, 512, 16, 1024, 1, plan_beats);
        scene_label = {scene_label, ", random 16- to 1,024-pixel triangles"};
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

  // Port figures of a raster scene, sampled from the first dispatch on and frozen at each dispatch
  int unsigned scene_tile_quads[int unsigned];
  int unsigned scene_quad_tile[int unsigned];
  int unsigned scene_busy_tiles = 0;
  longint unsigned scene_clocks = 0;
  longint unsigned scene_tile_sum = 0;
  longint unsigned scene_idle_clocks = 0;
  longint unsigned scene_full_write_clocks = 0;
  longint unsigned scene_frozen[4];

  function automatic void scene_figures_clear();
    scene_tile_quads.delete();
    scene_quad_tile.delete();
    scene_busy_tiles = 0;
    scene_clocks = 0;
    scene_tile_sum = 0;
    scene_idle_clocks = 0;
    scene_full_write_clocks = 0;
    scene_frozen = '{0, 0, 0, 0};
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Tiles with quads at the shader array, by tag
      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane]) begin
          automatic int unsigned tile = (2 * int'(quad[lane].qy) / tile_height_of(current_pass)) *
              1024 + 2 * int'(quad[lane].qx) / tile_width_of(current_pass);
          scene_quad_tile[lane * 256 + int'(quad[lane].tag)] = tile;
          if (!scene_tile_quads.exists(tile) || scene_tile_quads[tile] == 0) scene_busy_tiles++;
          scene_tile_quads[tile] = scene_tile_quads.exists(tile) ? scene_tile_quads[tile] + 1 : 1;
        end
        if (ret_valid[lane] && ret[lane].last &&
            scene_quad_tile.exists(lane * 256 + int'(ret[lane].tag))) begin
          automatic int unsigned tile = scene_quad_tile[lane*256+int'(ret[lane].tag)];
          scene_quad_tile.delete(lane * 256 + int'(ret[lane].tag));
          if (scene_tile_quads[tile] == 1) scene_busy_tiles--;
          scene_tile_quads[tile]--;
        end
      end

      if (shader.first_dispatch_cycle != 0) begin
        scene_clocks++;
        scene_tile_sum += scene_busy_tiles;
        if (quad_valid == '0) scene_idle_clocks++;
        if (gen_memory[0].memory.writes_outstanding >= 16 ||
            gen_memory[1].memory.writes_outstanding >= 16)
          scene_full_write_clocks++;
        if (|(quad_valid & quad_ready))
          scene_frozen = '{scene_clocks, scene_tile_sum, scene_idle_clocks, scene_full_write_clocks};
      end
    end
  end

  // Rate against the target, with the counters that name the binding resource
  task automatic scene_measure(logic [31:0] earlier[3]);
    logic [31:0] later[3];
    longint unsigned span = shader.last_dispatch_cycle - shader.first_dispatch_cycle;
    real quad_rate;
    real clocks;
    real credit_share;
    real idle_share;
    real full_share;
    string binding;
    register_read(REG_PERF_PARKED, later[0]);
    register_read(REG_PERF_CREDIT_STALLS, later[1]);
    register_read(REG_PERF_SHADER_STALLS, later[2]);
    if (span == 0 || scene_frozen[0] == 0) begin
      fail("raster_rate", "no dispatch span to measure");
      return;
    end
    quad_rate = 4.0 * $itor(shader.quads_dispatched) / $itor(span);
    clocks = $itor(scene_frozen[0]);
    credit_share = $itor(later[1] - earlier[1]) / $itor(span);
    idle_share = $itor(scene_frozen[2]) / clocks;
    full_share = $itor(scene_frozen[3]) / clocks;
    note("raster_rate", {"conditions: ", scene_label,
                         ", shader 64 to 256 cycles out of order, memory 100 cycles"});
    note("raster_rate", $sformatf(
         "%0.2f pixels per clock (4 per quad) over %0d quads in %0d cycles, %0.2f covered samples per clock, target %0.1f, %0.1f open tiles and %0.1f parking credits in use on average",
         quad_rate, shader.quads_dispatched, span, $itor(bkn_dpi_counter(6)) / $itor(span),
         scene_target, probe_mean(PROBE_OPEN_TILES), probe_mean(PROBE_CREDITS)));
    probe_report("raster_rate");
    note("raster_rate", $sformatf(
         "open tiles are not visible at the ports; tiles with quads at the shader array: %0.1f on average",
         $itor(scene_frozen[1]) / clocks));
    note("raster_rate", $sformatf(
         "counters: %0d quads took parking credits (%0.1f%% of quads), credit stalls in %0.1f%% of the clocks, shader stalls %0d; at most %0d credits in use seen at the ports",
         later[0] - earlier[0], 100.0 * $itor(later[0] - earlier[0]) / $itor(shader.quads_dispatched),
         100.0 * credit_share, later[2] - earlier[2], order_monitor.max_credits_lower));
    note("raster_rate", $sformatf(
         "no quad offered on any lane in %0.1f%% of the clocks, 16 writes outstanding on a manager in %0.1f%%",
         100.0 * idle_share, 100.0 * full_share));
    if (quad_rate < scene_target) begin
      if (credit_share >= 0.2) binding = "parking credits (PERF_CREDIT_STALLS)";
      else if (full_share >= 0.3) binding = "write places at the memory port (tile stores)";
      else if (idle_share >= 0.3)
        binding = "no quad to dispatch (open tiles, list reads or setup; not resolved by the counters)";
      else binding = "not shown by the counters";
      target_miss("raster_rate", $sformatf("%0.2f pixels per clock, below %0.1f; binding: %0s", quad_rate,
           scene_target, binding));
    end
  endtask

  // Steps of a layout or raster scene test, each image exact against the model
  task automatic scene_steps(string name);
    int unsigned step = 0;
    watchdog.max_cycles = name.substr(0, 5) == "raster" ? 8_000_000 : 3_000_000;

    // Every step reports its figures and image, so the test stops only at many more errors
    error_limit = 400;
    setup_ring();
    while (scene_prepare(name, step)) begin
      logic [31:0] segments_before;
      logic [31:0] segments_after;
      logic [31:0] earlier[3];
      register_read(REG_SEGMENT_COUNT, segments_before);
      register_read(REG_PERF_PARKED, earlier[0]);
      register_read(REG_PERF_CREDIT_STALLS, earlier[1]);
      register_read(REG_PERF_SHADER_STALLS, earlier[2]);
      segment_interrupts = 0;
      scene_figures_clear();
      if (name.substr(0, 5) == "layout") mode_builder::describe_modes(plan_pass);
      execute_plan();
      register_read(REG_SEGMENT_COUNT, segments_after);
      if (name.substr(0, 5) == "raster") scene_measure(earlier);
      if (name == "layout_incremental" || name == "layout_incremental_linear") begin
        note("incremental", $sformatf("step %0d: %0d segments ended", step,
             segments_after - segments_before));
        if (segments_after == segments_before)
          fail("incremental", "the pool ran out in no segment, so no scratch store or load ran");
      end
      step++;
    end
    if (step == 0) fail("test", "no step ran");
  endtask
