// Hit counter, abort status, strip store place and restart tests of tb_top

  function automatic bit checks_test(string name);
    case (name)
      "perf_hits_large", "aborting_status", "strip_store_places", "strip_latency_restart",
          "return_dispatch_clock":
        return 1;
      default: return 0;
    endcase
  endfunction

  // Clocks numbered at each rising edge. The values sampled there belong to the clock it ends.
  longint unsigned checks_clock = 0;

  // STATUS reads at the APB port, by the clock of their setup phase
  typedef struct {
    longint unsigned setup;
    logic [31:0]     data;
  } checks_read_t;
  checks_read_t checks_status_reads[$];
  bit checks_logging = 0;
  longint unsigned checks_setup = 0;
  longint unsigned checks_abort_write = 0;
  longint unsigned checks_irq_rise = 0;
  int unsigned checks_fetch_reads = 0;
  int unsigned checks_error_responses = 0;

  // A STATUS read held in the APB driver until the trigger of an abort
  bit checks_armed = 0;
  longint unsigned checks_trigger = 0;

  // Store places of each manager by the specification's count, and that count in every clock
  // while the log is on
  localparam int unsigned CHECKS_STORE_CAP = 12;
  int unsigned checks_places[2] = '{0, 0};
  int unsigned checks_places_now[2] = '{0, 0};
  bit checks_freeing[2] = '{0, 0};
  bit checks_place_log = 0;
  longint unsigned checks_place_base = 0;
  int unsigned checks_place_history[2][$];
  int unsigned checks_list_unwatched = 0;

  // First and last list write (ID 8 or 9) into the pool or header area of each watched pass
  pass_config_t checks_watch[$];
  longint unsigned checks_first_list[$];
  longint unsigned checks_last_list[$];
  int unsigned checks_first_manager[$];

  // First cycle after the latest reset, end_of_strip handshakes, and the read of one watched
  // descriptor, all by checks_clock
  longint unsigned checks_reset_end = 0;
  longint unsigned checks_strip_ends[$];
  addr_t checks_descriptor_address = '0;
  bit checks_descriptor_armed = 0;
  longint unsigned checks_descriptor_read = 0;

  // A return beat in the clock of a dispatch handshake on one lane, after the given number of
  // handshakes there, and the beat that was driven
  bit checks_early_armed = 0;
  int unsigned checks_early_lane = 0;
  int unsigned checks_early_skip = 0;
  int unsigned checks_early_seen = 0;
  longint unsigned checks_early_clock = 0;
  quad_return_t checks_early_sent;
  bit checks_early_taken = 0;

  // SLVERR or DECERR handshake on a manager in this clock
  function automatic bit checks_error_response(int m);
    return (bvalid[m] && bready[m] && bresp[m] != AXI_RESP_OKAY) ||
        (rvalid[m] && rready[m] && rresp[m] != AXI_RESP_OKAY);
  endfunction

  function automatic bit checks_in_lists(pass_config_t pass, addr_t address);
    return (address >= pass.pool_base && address < pass.pool_base + addr_t'(pass.pool_bytes)) ||
        (address >= pass.header_base &&
         address < pass.header_base + addr_t'(pass.header_bytes));
  endfunction

  always @(posedge clk) begin
    checks_clock++;
    if (!rst_n) begin
      checks_places = '{0, 0};
      checks_freeing = '{0, 0};
      checks_reset_end = checks_clock + 2;
    end else begin
      // End-of-strip handshakes, and the early beat taken beside its quad's dispatch
      if (tri_tvalid && tri_tready && tri_tuser[38]) checks_strip_ends.push_back(checks_clock);
      if (checks_early_armed && quad_valid[checks_early_lane] && quad_ready[checks_early_lane])
        checks_early_seen++;
      if (checks_early_clock == checks_clock)
        checks_early_taken = quad_valid[checks_early_lane] && quad_ready[checks_early_lane] &&
            quad[checks_early_lane].tag == checks_early_sent.tag && ret_valid[checks_early_lane] &&
            ret[checks_early_lane] == checks_early_sent;

      // APB setup phases, STATUS reads and writes of CTRL.ABORT
      if (psel && !penable) checks_setup = checks_clock;
      if (psel && penable && pready) begin
        if (!pwrite && paddr == REG_STATUS && checks_logging)
          checks_status_reads.push_back('{setup: checks_setup, data: prdata});
        if (pwrite && paddr == REG_CTRL && pstrb[0] && pwdata[1]) checks_abort_write = checks_clock;
      end
      if (checks_logging && irq && checks_irq_rise == 0) checks_irq_rise = checks_clock;

      if (checks_place_log && checks_place_history[0].size() == 0) checks_place_base = checks_clock;
      for (int m = 0; m < 2; m++) begin
        // Descriptor reads and error responses
        if (arvalid[m] && arready[m] && arid[m] == AXI_ID_CMD) checks_fetch_reads++;
        if (checks_descriptor_armed && arvalid[m] && arready[m] && arid[m] == AXI_ID_CMD &&
            araddr[m] == checks_descriptor_address) begin
          checks_descriptor_read = checks_clock;
          checks_descriptor_armed = 0;
        end
        if (checks_error_response(m)) checks_error_responses++;

        // Count this clock's store places, then drop those whose B handshake was a clock ago
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE) checks_places[m]++;
        checks_places_now[m] = checks_places[m];
        if (checks_place_log) checks_place_history[m].push_back(checks_places[m]);
        if (checks_freeing[m]) checks_places[m]--;
        checks_freeing[m] = bvalid[m] && bready[m] && bid[m] == AXI_ID_STORE;

        // List writes of the watched passes
        if (awvalid[m] && awready[m] && (awid[m] == AXI_ID_BIN || awid[m] == AXI_ID_FLUSH)) begin
          automatic bit watched = 0;
          foreach (checks_watch[k]) begin
            if (checks_in_lists(checks_watch[k], awaddr[m])) begin
              watched = 1;
              if (checks_first_list[k] == 0) begin
                checks_first_list[k] = checks_clock;
                checks_first_manager[k] = m;
              end
              checks_last_list[k] = checks_clock;
            end
          end
          if (checks_place_log && !watched) checks_list_unwatched++;
        end
      end
    end
  end

  // Drive the armed beat in a clock in which its lane completes a dispatch handshake, with the
  // tag of that quad. The model must return nothing on the lane in that clock, and the clock
  // must keep the interval and frame rules, so that the dispatch clock is the only rule broken.
  // The beat's colours are the opposite of the shader's, so that a stored trace of it shows.
  function automatic void checks_early_drive();
    int unsigned lane = checks_early_lane;
    quad_dispatch_t dispatched = quad[lane];
    prim_planes_t planes;
    quad_return_t beat = '0;
    shader.early_clear();
    if (!rst_n || !checks_early_armed || checks_early_seen < checks_early_skip) return;
    if (!quad_valid[lane] || !quad_ready[lane] || shader.model_ret_valid[lane]) return;
    if (shader.cycle < shader.lane_free_cycle[lane] || shader.frame_clock < 1 ||
        shader.frame_clock + 2 > RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS)
      return;
    planes = shader.planes[dispatched.prim_slot];
    beat.tag = dispatched.tag;
    beat.target = 2'd0;
    beat.last = 1'b1;
    for (int pixel = 0; pixel < 4; pixel++) begin
      logic [63:0] color;
      logic [31:0] depth;
      bit discard;
      shader_function(planes.prim_id, planes.state_id, 2 * dispatched.qx + pixel % 2,
                      2 * dispatched.qy + pixel / 2, 0, color, depth, discard);
      for (int channel = 0; channel < 4; channel++) begin
        logic [15:0] value = color[16*channel+:16];
        beat.color[pixel][16*channel+:16] = (!value[15] && value >= 16'h3800) ? 16'h0000 :
            16'h3c00;
      end
    end
    shader.early_beat(lane, beat);
    checks_early_sent = beat;
    checks_early_clock = checks_clock + 1;
    checks_early_armed = 0;
    note("early", $sformatf("beat on lane %0d with tag %0d in clock %0d, in which that tag is dispatched",
         lane, beat.tag, checks_early_clock));
  endfunction

  // Release the held STATUS read in the clock of the trigger, so that its setup phase is the
  // next clock. A falling edge sees the trigger's clock before the driver's next rising edge.
  always @(negedge clk) begin
    checks_early_drive();
    if (rst_n && checks_armed) begin
      automatic bit seen = inject_return || shader.break_cycle != 0 ||
          checks_early_clock == checks_clock + 1;
      for (int m = 0; m < 2; m++) begin
        if (checks_error_response(m)) seen = 1;
      end
      if (seen) begin
        checks_trigger = checks_clock + 1;
        checks_armed = 0;
        apb.hold_start = 0;
      end
    end
  end

  // PERF_HITS: entries of the model's tile lists and large lists
  function automatic void checks_model_entries(pass_config_t pass, output int unsigned tile_entries,
                                               output int unsigned large_entries);
    tile_entries = 0;
    large_entries = 0;
    for (int y = 0; y < tiles_y_of(pass); y++)
    for (int x = 0; x < tiles_x_of(pass); x++) tile_entries += bkn_dpi_tile_count(x, y);
    for (int domain = 0; domain < bkn_dpi_domains(); domain++)
    large_entries += bkn_dpi_large_count(domain);
  endfunction

  // Passes of top_perf_hits_large: the directed scene, random frame passes at each tile size,
  // and a strip pass, each with large primitives
  function automatic bit checks_hits_prepare(int unsigned step);
    stream_beat_t frame[$];
    case (step)
      0: begin
        plan_defaults(64, 64, 0, 0);
        plan_pass.large_threshold = 2;
        if (load_scene("dv/tests/cases/perf_hits_large.scene", plan_beats) != 3)
          fail("perf", "perf_hits_large.scene does not hold three beats");
      end
      1, 2, 3: begin
        plan_defaults(128, 96, step - 1, 1);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 1;
        plan_states[0].depth_write = 1;
        plan_pass.large_threshold = random.range(3, 8);
        random_scene(random, 200, 128, 96, 16, 4000, 1, plan_beats);
      end
      4: begin
        plan_defaults(128, 96, 0, 1);
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = 2;
        plan_pass.large_threshold = 4;
        plan_pass.header_bytes = header_area_bytes(plan_pass);
        random_scene(random, 150, 128, 96, 16, 4000, 1, frame);
        strip_scene(frame, 32, 3, 64'h0, plan_beats);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic test_perf_hits_large();
    int unsigned step = 0;
    setup_ring();
    while (checks_hits_prepare(step)) begin
      logic [31:0] hits_before;
      logic [31:0] hits_after;
      int unsigned tile_entries;
      int unsigned large_entries;
      string what = $sformatf(
          "step %0d (%0s binning, %0d x %0d, tiles %0dx%0d, large_threshold %0d)", step,
          plan_pass.strip_mode ? "strip" : "frame", plan_pass.width, plan_pass.height,
          tile_width_of(plan_pass), tile_height_of(plan_pass), plan_pass.large_threshold);
      register_read(REG_PERF_HITS, hits_before);
      execute_plan();
      register_read(REG_PERF_HITS, hits_after);
      checks_model_entries(plan_pass, tile_entries, large_entries);
      note("perf", $sformatf(
           "%s: PERF_HITS 0x%08h to 0x%08h, up by %0d; the model lists %0d tile-list and %0d large-list entries, so %0d expected",
           what, hits_before, hits_after, hits_after - hits_before, tile_entries, large_entries,
           tile_entries + large_entries));

      // The directed scene must put exactly one entry in a tile list and two in the large list
      if (step == 0 && (tile_entries != 1 || large_entries != 2))
        fail("perf", $sformatf("%s: the model lists %0d tile-list and %0d large-list entries, the scene needs 1 and 2",
             what, tile_entries, large_entries));
      if (large_entries == 0) fail("perf", $sformatf("%s: no large-list entry in the model", what));
      if (hits_after - hits_before != tile_entries + large_entries)
        fail("perf", $sformatf("%s: PERF_HITS rose by %0d, expected %0d (%0d short, %0d large-list entries)",
             what, hits_after - hits_before, tile_entries + large_entries,
             int'(tile_entries + large_entries) - int'(hits_after - hits_before), large_entries));
      step++;
    end
  endtask

  // Abort rounds: CTRL.ABORT while idle, fetching and binning, SLVERR and DECERR on a read and a
  // write of each manager, and return beats that break each return rule
  localparam int unsigned CHECKS_ABORT_ROUNDS = 14;
  localparam error_case_t CHECKS_ERRORS[8] = '{
      '{1'b0, 1'b1, AXI_ID_BIN, AXI_RESP_SLVERR, 3'd3},
      '{1'b1, 1'b1, AXI_ID_BIN, AXI_RESP_DECERR, 3'd3},
      '{1'b0, 1'b1, AXI_ID_STORE, AXI_RESP_DECERR, 3'd4},
      '{1'b1, 1'b1, AXI_ID_STORE, AXI_RESP_SLVERR, 3'd4},
      '{1'b0, 1'b0, AXI_ID_LIST, AXI_RESP_SLVERR, 3'd1},
      '{1'b1, 1'b0, AXI_ID_LIST, AXI_RESP_DECERR, 3'd1},
      '{1'b0, 1'b0, AXI_ID_LOAD, AXI_RESP_DECERR, 3'd2},
      '{1'b1, 1'b0, AXI_ID_LOAD, AXI_RESP_SLVERR, 3'd2}
  };

  // Hold a STATUS read in the driver until the falling-edge block sees the trigger
  function automatic longint unsigned checks_arm();
    shader.break_cycle = 0;
    apb.hold_start = 1;
    checks_armed = 1;
    return apb.post(0, REG_STATUS, 32'h0);
  endfunction

  // ABORTING in every STATUS read from the clock after the trigger until ABORT_DONE, and clear
  // after it. ABORT_DONE is seen as the rise of o_irq, which may follow IRQ_STATUS by a clock, so
  // a read whose setup phase is that clock or the one before may show either.
  function automatic void checks_aborting(string what, longint unsigned trigger);
    int unsigned set_reads = 0;
    int unsigned wrong = 0;
    if (checks_status_reads.size() == 0) begin
      fail("abort", $sformatf("%s: no STATUS read seen", what));
      return;
    end
    note("abort", $sformatf(
         "%s: trigger in clock %0d, first STATUS read 0x%02h with its setup phase %0d clocks after it, ABORT_DONE raised %0d clocks after it, %0d STATUS reads",
         what, trigger, checks_status_reads[0].data, longint'(checks_status_reads[0].setup) -
         longint'(trigger), longint'(checks_irq_rise) - longint'(trigger),
         checks_status_reads.size()));
    if (checks_status_reads[0].setup != trigger + 1)
      fail("abort", $sformatf("%s: the first STATUS read has its setup phase %0d clocks after the trigger, not 1",
           what, longint'(checks_status_reads[0].setup) - longint'(trigger)));
    if (checks_irq_rise == 0) begin
      fail("abort", $sformatf("%s: ABORT_DONE not raised", what));
      return;
    end
    foreach (checks_status_reads[i]) begin
      longint unsigned setup = checks_status_reads[i].setup;
      bit aborting = checks_status_reads[i].data[3];
      bit expected = setup + 1 < checks_irq_rise;
      string message;
      if (setup + 1 == checks_irq_rise || setup == checks_irq_rise) continue;
      if (expected && aborting) set_reads++;
      if (aborting == expected) continue;
      message = $sformatf(
          "%s: STATUS 0x%02h with its setup phase %0d clocks after the trigger and %0d before ABORT_DONE, ABORTING %0d, expected %0d",
          what, checks_status_reads[i].data, longint'(setup) - longint'(trigger),
          longint'(checks_irq_rise) - longint'(setup), aborting, expected);
      if (wrong == 0) fail("abort", message);
      else if (wrong < 4) note("abort", message);
      wrong++;
    end
    note("abort", $sformatf("%s: %0d reads before ABORT_DONE with ABORTING set, %0d reads wrong",
         what, set_reads, wrong));
  endfunction

  task automatic checks_abort_round(int unsigned round);
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] aborts_before;
    logic [31:0] expected_status = 32'h1 << IRQ_ABORT_DONE_BIT;
    longint unsigned write_ticket;
    longint unsigned read_ticket;
    longint unsigned trigger = 0;
    int unsigned errors_before = checks_error_responses;
    int unsigned fetches_before = checks_fetch_reads;
    int unsigned beats_before = beats_accepted;
    int unsigned quads_before = shader.quads_dispatched;
    int unsigned lasts = last_beats_accepted;
    int unsigned waited = 0;
    bit idle = (round == 0);
    bit bus = (round >= 3 && round < 11);
    bit written = (round < 3);
    bit error;
    string what;

    // The pass to cancel, with its trigger's conditions
    spec_less_plan(128, 96);
    random_scene(random, 300, 128, 96, 16, 1000, 1, plan_beats);
    plan_stop_after = 1;
    case (round)
      0: what = "CTRL.ABORT while idle";
      1: begin
        what = "CTRL.ABORT while the descriptor is fetched";
        set_memory(300, 300, 100, 0);
      end
      2: begin
        what = "CTRL.ABORT while binning";
        vertex.gap_percent = 95;
      end
      11: begin
        what = "a return beat inside the interval of the one before (4x, interval 2)";
        plan_pass.samples = 2;
        mode_builder::finish_layout(plan_pass);
      end
      12: what = "a return beat in the reserved clocks of a frame";
      13: what = "a return beat whose tag is not in flight";
      default: begin
        error_case_t bad = CHECKS_ERRORS[round-3];
        what = $sformatf("%s on a %s of ID %0d on m%0d",
                         (bad.resp == AXI_RESP_SLVERR) ? "SLVERR" : "DECERR",
                         bad.is_write ? "write" : "read", bad.id, bad.manager);
        if (bad.id == AXI_ID_LOAD) plan_pass.color_load = 4'h1;
        if (bad.manager) gen_memory[1].memory.inject(bad.is_write, bad.id, bad.resp, 1);
        else gen_memory[0].memory.inject(bad.is_write, bad.id, bad.resp, 1);
        expected_status |= 32'h1 << IRQ_BUS_ERROR_BIT;
      end
    endcase
    if (round >= 11) expected_status |= 32'h1 << IRQ_PROTOCOL_ERROR_BIT;
    note("abort", $sformatf("round %0d: %s", round, what));

    // Only ABORT_DONE drives o_irq, so its rise marks ABORT_DONE
    register_read(REG_ABORT_COUNT, aborts_before);
    register_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ABORT_DONE_BIT);
    if (irq) fail("abort", $sformatf("%s: o_irq high before the round", what));
    checks_status_reads.delete();
    checks_irq_rise = 0;
    checks_logging = 1;
    if (!idle) begin
      lasts = last_beats_accepted + 1;
      execute_plan();
    end

    // Trigger, with a STATUS read whose setup phase is the clock after it
    if (written) begin
      if (round == 1) begin
        while (checks_fetch_reads == fetches_before && waited++ < 10_000) @(posedge clk);
        if (checks_fetch_reads == fetches_before) fail("abort", $sformatf("%s: no descriptor read", what));
      end
      if (round == 2) begin
        while (beats_accepted - beats_before < 20 && waited++ < 100_000) @(posedge clk);
        if (last_beats_accepted >= lasts) fail("abort", $sformatf("%s: TLAST taken before the abort", what));
      end
      write_ticket = apb.post(1, REG_CTRL, 32'h3);
      read_ticket = apb.post(0, REG_STATUS, 32'h0);
      apb.collect(write_ticket, data, error);
    end else begin
      if (!bus) begin
        while (shader.quads_dispatched - quads_before < 50 && waited++ < 200_000) @(posedge clk);
        if (shader.quads_dispatched - quads_before < 50)
          fail("abort", $sformatf("%s: fewer than 50 quads dispatched", what));
      end
      if (checks_error_responses != errors_before)
        fail("abort", $sformatf("%s: an error response came before the STATUS read was queued", what));
      read_ticket = checks_arm();
      if (round == 11) shader.break_interval = 1;
      if (round == 12) shader.break_frame = 1;
      if (round == 13) inject_bad_return();
      for (waited = 0; waited < 400_000 && checks_armed; waited++) @(posedge clk);
      if (checks_armed) begin
        fail("abort", $sformatf("%s: trigger not reached", what));
        checks_armed = 0;
        apb.hold_start = 0;
      end
    end
    apb.collect(read_ticket, data, error);
    trigger = written ? checks_abort_write : checks_trigger;

    // STATUS on every read until ABORT_DONE, and on a few after it
    for (waited = 0; !irq && waited < 100_000; waited++) register_read(REG_STATUS, data);
    repeat (4) register_read(REG_STATUS, data);
    @(posedge clk);
    checks_logging = 0;
    checks_aborting(what, trigger);

    // Interrupts, counts, and nothing outstanding
    register_read(REG_IRQ_STATUS, status);
    if ((status & 32'h1f) != expected_status)
      fail("abort", $sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, status,
           expected_status));
    abort_quiet_check(what);
    register_read(REG_ABORT_COUNT, data);
    if (data - aborts_before != (idle ? 0 : 1))
      fail("abort", $sformatf("%s: ABORT_COUNT rose by %0d", what, data - aborts_before));
    register_write(REG_IRQ_STATUS, status);
    register_write(REG_IRQ_ENABLE, 32'h7f);

    // The cancelled stream is dropped up to its TLAST, and the model closes the pass
    for (waited = 0; last_beats_accepted < lasts && waited < 200_000; waited++) @(posedge clk);
    if (last_beats_accepted < lasts) fail("abort", $sformatf("%s: stream not dropped up to TLAST", what));
    register_read(REG_STATUS, data);
    if (data[4:0] != 0) fail("abort", $sformatf("%s: STATUS 0x%02h after the abort", what, data));
    if (!idle) void'(bkn_dpi_finish_pass());
    gen_memory[0].memory.injections.delete();
    gen_memory[1].memory.injections.delete();
    set_memory(20, 120, 70, 20);
    vertex.gap_percent = 20;
    passes_done++;

    // The following pass is checked in full
    note("abort", "following pass");
    spec_less_plan(64, 64);
    random_scene(random, 100, 64, 64, 16, 400, 1, plan_beats);
    execute_plan();
  endtask

  task automatic test_aborting_status();
    setup_ring();
    for (int round = 0; round < CHECKS_ABORT_ROUNDS; round++) checks_abort_round(round);
  endtask

  // Log the store places of every clock from here, with no pass watched yet
  function automatic void checks_place_start();
    checks_watch.delete();
    checks_first_list.delete();
    checks_last_list.delete();
    checks_first_manager.delete();
    checks_place_history[0].delete();
    checks_place_history[1].delete();
    checks_list_unwatched = 0;
    checks_place_log = 1;
  endfunction

  // Watch the list writes of one more pass
  function automatic void checks_place_watch(pass_config_t pass);
    checks_watch.push_back(pass);
    checks_first_list.push_back(0);
    checks_last_list.push_back(0);
    checks_first_manager.push_back(0);
  endfunction

  // Stop the log. A list write outside every watched area belongs to no known pass, and the span
  // that it extends cannot be decided.
  function automatic void checks_place_stop(string what);
    checks_place_log = 0;
    if (checks_list_unwatched != 0)
      fail("strip", $sformatf("%s: %0d list writes (ID 8 or 9) outside the pool and header areas of every watched pass",
           what, checks_list_unwatched));
  endfunction

  // Store places held on each manager from the first list write of a watched pass to its last
  function automatic void checks_place_span(int unsigned index, string what);
    longint unsigned first = checks_first_list[index];
    longint unsigned last = checks_last_list[index];
    if (first == 0) begin
      fail("strip", $sformatf("%s: no list write seen", what));
      return;
    end
    if (first < checks_place_base ||
        last - checks_place_base >= checks_place_history[0].size()) begin
      fail("strip", $sformatf("%s: list writes outside the logged clocks", what));
      return;
    end
    note("strip", $sformatf(
         "%s: list writes from clock %0d (first on m%0d) to %0d; store places at the first: m0 %0d, m1 %0d",
         what, first, checks_first_manager[index], last,
         checks_place_history[0][first - checks_place_base],
         checks_place_history[1][first - checks_place_base]));
    for (int m = 0; m < 2; m++) begin
      int unsigned most = 0;
      longint unsigned most_clock = first;
      int unsigned over = 0;
      longint unsigned first_over = 0;
      for (longint unsigned c = first; c <= last; c++) begin
        int unsigned held = checks_place_history[m][c - checks_place_base];
        if (held > most) begin
          most = held;
          most_clock = c;
        end
        if (held > CHECKS_STORE_CAP) begin
          if (over == 0) first_over = c;
          over++;
        end
      end
      note("strip", $sformatf("%s: m%0d held at most %0d store places, %0d clocks after the first list write; %0d clocks above %0d",
           what, m, most, most_clock - first, over, CHECKS_STORE_CAP));
      if (over != 0)
        fail("strip", $sformatf("%s: m%0d stores held %0d places at clock %0d, %0d clocks after the first list write, above %0d, and in %0d of the %0d clocks to the last",
             what, m, checks_place_history[m][first_over - checks_place_base], first_over,
             first_over - first, CHECKS_STORE_CAP, over, last - first + 1));
    end
  endfunction

  // Pass A stores four blocked targets, then strip pass B bins one strip of two tile rows. A bins
  // frames in rounds 0 and 2 and strips in round 1. B's beats go once A's stores hold 14 places
  // of one manager, or 16 of both in round 2.
  task automatic checks_places_round(int unsigned round);
    stream_beat_t frame[$];
    stream_beat_t held_beats[$];
    logic [31:0] done_before;
    int unsigned lasts;
    int unsigned waited = 0;
    bit reached = 0;

    // Pass A
    plan_defaults(64, 64, 0, 0);
    plan_pass.targets = 4;
    mode_builder::set_layouts(plan_pass, 4'hf, 0);
    plan_states[0] = spec_blend_state();
    for (int i = 0; i < 4; i++) spec_square(0, 0, 64, 32'h3f00_0000, 0, i == 3);
    group_size = 2;
    group_pass[0] = plan_pass;
    group_states[0] = plan_states;
    group_beats[0] = plan_beats;
    if (round == 1) group_strips(0, 2);

    // Pass B
    plan_defaults(64, 32, 0, 0);
    plan_pass.strip_mode = 1;
    plan_pass.strip_rows = 2;
    for (int i = 0; i < 12; i++)
    scene_builder::push_small_triangle(random, random.range(0, 56) * PIXEL,
                                       random.range(0, 24) * PIXEL, 0, frame);
    strip_scene(frame, 32, 1, 64'h0, plan_beats);
    group_pass[1] = plan_pass;
    group_states[1] = plan_states;
    group_beats[1] = plan_beats;
    for (int k = 0; k < 2; k++) group_place(k);
    note("strip", $sformatf("round %0d: %0s pass A with four blocked RGBA8 targets, then strip pass B once %0s",
         round, (round == 1) ? "strip" : "frame",
         (round == 2) ? "both managers hold 16 store places" : "a manager holds 14 store places"));

    // Memory answers writes after 300 clocks and reads after 20, the shader after 1 to 20
    set_memory(20, 20, 100, 0);
    gen_memory[0].memory.write_latency = 300;
    gen_memory[1].memory.write_latency = 300;
    shader.latency_min = 1;
    shader.latency_max = 20;
    vertex.gap_percent = 0;

    // Watch both passes, and log the store places of every clock
    checks_place_start();
    for (int k = 0; k < 2; k++) checks_place_watch(group_pass[k]);

    // Both descriptors at once, and B's beats held back
    held_beats = group_beats[1];
    group_beats[1].delete();
    lasts = last_beats_accepted + 2;
    register_read(REG_PASS_DONE_COUNT, done_before);
    submit_group();
    while (!reached && waited < 400_000) begin
      @(posedge clk);
      waited++;
      reached = (round == 2) ? (checks_places_now[0] >= 16 && checks_places_now[1] >= 16) :
          (checks_places_now[0] >= 14 || checks_places_now[1] >= 14);
    end
    if (!reached) fail("strip", $sformatf("round %0d: the store places to start B were not reached", round));
    note("strip", $sformatf("round %0d: B's stream starts at clock %0d with m0 %0d and m1 %0d store places held",
         round, checks_clock, checks_places_now[0], checks_places_now[1]));
    foreach (held_beats[i]) vertex.push(held_beats[i]);
    finish_group(lasts, done_before, 0);
    void'(check_lists(group_pass[1]));
    checks_place_stop($sformatf("round %0d", round));

    // The cap over every strip pass's list writes
    for (int k = 0; k < 2; k++) begin
      if (group_pass[k].strip_mode)
        checks_place_span(k, $sformatf("round %0d pass %0s", round, k ? "B" : "A"));
    end
    gen_memory[0].memory.write_latency = 0;
    gen_memory[1].memory.write_latency = 0;
  endtask

  task automatic test_strip_store_places();
    setup_ring();
    for (int round = 0; round < 3; round++) checks_places_round(round);
  endtask

  // Reset the block with the memory and the shader array, then set up the ring again
  task automatic checks_reset();
    note("reset", "block, memory and shader array reset");
    rst_n <= 1'b0;
    vertex.flush();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    bkn_dpi_reset();
    ring_tail = 0;
    @(posedge clk);
    setup_ring();
  endtask

  // Watch the read of the next descriptor that execute_plan posts
  function automatic void checks_descriptor_watch();
    checks_descriptor_address = RING_BASE + addr_t'(256 * ring_tail);
    checks_descriptor_read = 0;
    checks_descriptor_armed = 1;
  endfunction

  // Memory of 100 clocks for reads and writes, READY always high, shader 20 to 60 clocks
  function automatic void checks_restart_setup();
    set_memory(100, 100, 100, 0);
    shader.latency_min = 20;
    shader.latency_max = 60;
    vertex.gap_percent = 0;
  endfunction

  // Strip pass 960 pixels wide on 16x16 tiles, one RGBA8 target and no depth: strips of 60
  // tiles, each with one small triangle in each of its first tiles
  function automatic void checks_restart_strip_plan(int unsigned strips, int unsigned tiles);
    plan_defaults(960, 16 * strips, 0, 0);
    plan_pass.strip_mode = 1;
    plan_pass.strip_rows = 1;
    plan_pass.tile_order = 1;
    plan_pass.header_bytes = header_area_bytes(plan_pass);
    for (int row = 0; row < strips; row++) begin
      for (int tile = 0; tile < tiles; tile++)
      scene_builder::push_small_triangle(random, (16 * tile + random.range(0, 8)) * PIXEL,
                                         (16 * row + random.range(0, 8)) * PIXEL, 0, plan_beats);
      plan_beats[$].tuser[38] = 1'b1;
    end
    plan_beats[$].tlast = 1'b1;
  endfunction

  // Log the end_of_strip handshakes, reads and list writes that time the strips of plan_pass
  function automatic void checks_strip_log_start();
    strip_log_start();
    checks_strip_ends.delete();
  endfunction

  // Give each strip's latency from its end_of_strip handshake, which the strip latency
  // measurement holds to the specification's 320, and from the given event
  function automatic bit checks_strip_figures(string what, longint unsigned since,
                                              string since_what);
    int unsigned strips = (tiles_y_of(plan_pass) + plan_pass.strip_rows - 1) / plan_pass.strip_rows;
    int unsigned header_size = 32 + 8 * tiles_x_of(plan_pass) * plan_pass.strip_rows;
    if (checks_strip_ends.size() != strips || strip_end_cycles.size() != strips) begin
      fail("strip", $sformatf("%s: %0d end_of_strip handshakes, expected %0d", what,
           checks_strip_ends.size(), strips));
      return 0;
    end

    // Last acknowledged write of each strip, in the memory model's clocks
    for (int strip = 0; strip < strips; strip++) begin
      bit lines[addr_t];
      addr_t header_low = plan_pass.header_base + addr_t'(strip * ((header_size + 255) / 256 * 256));
      longint unsigned last_ack = 0;
      longint unsigned last_entry = 0;
      longint unsigned first_header = '1;
      longint signed latency;
      scoreboard::domain_lines(plan_pass, strip, lines);
      scoreboard::domain_write_times(gen_memory[0].memory.write_log, lines, header_low,
                                     header_low + addr_t'(header_size), last_ack, last_entry,
                                     first_header);
      scoreboard::domain_write_times(gen_memory[1].memory.write_log, lines, header_low,
                                     header_low + addr_t'(header_size), last_ack, last_entry,
                                     first_header);
      latency = longint'(last_ack) - longint'(strip_end_cycles[strip]);
      note("strip", $sformatf(
           "%s: strip %0d: end_of_strip handshake in clock %0d after %0s, acknowledged %0d clocks after the handshake and %0d after %0s, against 320 from the handshake",
           what, strip, longint'(checks_strip_ends[strip]) - longint'(since), since_what, latency,
           latency + longint'(checks_strip_ends[strip]) - longint'(since), since_what));
    end
    return 1;
  endfunction

  // Run the strip pass, then give each strip's latency
  task automatic checks_restart_strip(string what, longint unsigned since, string since_what);
    checks_restart_strip_plan(2, 3);
    checks_strip_log_start();
    checks_place_start();
    checks_place_watch(plan_pass);
    checks_descriptor_watch();
    note("restart", $sformatf("strip pass %0s: two strips of 60 tiles, three triangles each",
         what));
    execute_plan();
    checks_place_stop(what);
    if (checks_descriptor_read == 0) fail("restart", $sformatf("%s: no descriptor read seen", what));
    if (!checks_strip_figures(what, since, since_what)) return;
    note("restart", $sformatf(
         "%s: descriptor read in clock %0d and first list write in clock %0d, counted from %0s",
         what, longint'(checks_descriptor_read) - longint'(since),
         longint'(checks_first_list[0]) - longint'(since), since_what));
    measure("strip_latency");
  endtask

  // Frame pass of 128 x 96, one RGBA8 target, checked in full, with the clocks from its
  // descriptor read to its first list write
  task automatic checks_restart_frame(string what);
    plan_defaults(128, 96, 0, 0);
    random_scene(random, 200, 128, 96, 16, 600, 1, plan_beats);
    checks_place_start();
    checks_place_watch(plan_pass);
    checks_descriptor_watch();
    note("restart", $sformatf("frame pass %0s", what));
    execute_plan();
    checks_place_stop(what);
    if (checks_descriptor_read == 0 || checks_first_list[0] == 0) begin
      fail("restart", $sformatf("%s: no descriptor read or no list write seen", what));
      return;
    end
    note("restart", $sformatf(
         "%s: frame pass descriptor read (AR handshake) to first list write (AW handshake) %0d clocks; the specification states no bound for it, so it is printed and not held to one",
         what, longint'(checks_first_list[0]) - longint'(checks_descriptor_read)));
  endtask

  // Frame pass of 128 x 96 aborted once 100 of its quads have been dispatched
  task automatic checks_abort_render(output longint unsigned abort_clock);
    logic [31:0] status;
    int unsigned lasts = last_beats_accepted + 1;
    int unsigned quads_before = shader.quads_dispatched;
    int unsigned waited = 0;
    plan_defaults(128, 96, 0, 0);
    random_scene(random, 300, 128, 96, 16, 1000, 1, plan_beats);
    plan_stop_after = 1;
    note("restart", "frame pass aborted while it renders");
    register_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ABORT_DONE_BIT);
    execute_plan();
    while (shader.quads_dispatched - quads_before < 100 && waited++ < 200_000) @(posedge clk);
    if (shader.quads_dispatched - quads_before < 100)
      fail("restart", "fewer than 100 quads dispatched in the pass to abort");

    // Abort, and wait for ABORT_DONE and the end of the dropped stream
    register_write(REG_CTRL, 32'h3);
    abort_clock = checks_abort_write;
    for (waited = 0; !irq && waited < 200_000; waited++) @(posedge clk);
    note("restart", $sformatf("CTRL.ABORT after %0d quads, ABORT_DONE %0d clocks after its access phase",
         shader.quads_dispatched - quads_before, longint'(checks_clock) - longint'(abort_clock)));
    register_read(REG_IRQ_STATUS, status);
    if ((status & 32'h7f) != (32'h1 << IRQ_ABORT_DONE_BIT))
      fail("restart", $sformatf("IRQ_STATUS 0x%02h after the abort, expected 0x%02h", status,
           32'h1 << IRQ_ABORT_DONE_BIT));
    abort_quiet_check("frame pass aborted while it renders");
    register_write(REG_IRQ_STATUS, status);
    register_write(REG_IRQ_ENABLE, 32'h7f);
    for (waited = 0; last_beats_accepted < lasts && waited < 200_000; waited++) @(posedge clk);
    if (last_beats_accepted < lasts) fail("restart", "the aborted stream was not taken up to TLAST");
    void'(bkn_dpi_finish_pass());
    passes_done++;
  endtask

  task automatic test_strip_latency_restart();
    longint unsigned abort_clock;
    setup_ring();
    checks_restart_setup();

    // Strip passes after the power-up reset and after an abort
    checks_restart_strip("after the power-up reset", checks_reset_end, "the first cycle after reset");
    checks_abort_render(abort_clock);
    checks_restart_strip("after an abort", abort_clock, "the access phase of the ABORT write");

    // Frame passes after a reset and after an abort
    checks_reset();
    checks_restart_frame("after a reset");
    checks_abort_render(abort_clock);
    checks_restart_frame("after an abort");
  endtask

  // Words of target 0 before the pass, to tell the stored words from those left alone
  logic [31:0] checks_target_before[$];

  function automatic void checks_target_snapshot(pass_config_t pass);
    checks_target_before.delete();
    for (int unsigned offset = 0;
         offset < surface_bytes(pass.target_pitch[0], pass.height, pass.target_layout[0]);
         offset += 4)
    checks_target_before.push_back(memory_read32(pass.target_base[0] + addr_t'(offset)));
  endfunction

  // Every word of target 0 that the block changed must hold the model's final value, because a
  // tile is stored only once all its quads have retired
  function automatic void checks_stored_words(pass_config_t pass, string what);
    int unsigned stored = 0;
    int unsigned wrong = 0;
    foreach (checks_target_before[i]) begin
      addr_t address = pass.target_base[0] + addr_t'(4 * i);
      logic [31:0] seen = memory_read32(address);
      logic [31:0] expected = bkn_dpi_mem_read32(longint'(address));
      int unsigned x;
      int unsigned y;
      if (seen == checks_target_before[i]) continue;
      stored++;
      if (seen == expected) continue;
      surface_pixel(4 * i, pass.target_pitch[0], 4, pass.target_layout[0], x, y);
      if (wrong < 4)
        fail("early", $sformatf("%s: stored pixel (%0d, %0d) 0x%08h, the model gives 0x%08h",
             what, x, y, seen, expected));
      wrong++;
    end
    note("early", $sformatf("%s: %0d words of target 0 stored, %0d of them unlike the model",
         what, stored, wrong));
  endfunction

  // One pass of 128 x 96 with one RGBA8 target and a shader of 150 to 250 clocks, and a beat in
  // the dispatch clock of one of its quads on the given lane
  task automatic checks_early_round(int unsigned round, int unsigned lane);
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] aborts_before;
    logic [31:0] expected_status = (32'h1 << IRQ_PROTOCOL_ERROR_BIT) |
        (32'h1 << IRQ_ABORT_DONE_BIT);
    longint unsigned read_ticket;
    int unsigned lasts = last_beats_accepted + 1;
    int unsigned waited;
    bit error;
    string what = $sformatf("round %0d, %0s, lane %0d", round, (round % 2 == 1) ?
                            "the pass after the abort" : (round == 0) ?
                            "the first pass after the power-up reset" :
                            "the first pass after a reset", lane);

    plan_defaults(128, 96, 0, 0);
    random_scene(random, 200, 128, 96, 16, 600, 1, plan_beats);
    plan_stop_after = 1;
    shader.latency_min = 150;
    shader.latency_max = 250;
    checks_early_lane = lane;
    checks_early_skip = random.range(60, 300);
    checks_early_seen = 0;
    checks_early_taken = 0;
    note("early", $sformatf("%s: a beat in the clock of the lane's dispatch handshake %0d or later, with that quad's tag",
         what, checks_early_skip + 1));

    // Only ABORT_DONE drives o_irq, so its rise marks ABORT_DONE
    register_read(REG_ABORT_COUNT, aborts_before);
    register_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ABORT_DONE_BIT);
    checks_status_reads.delete();
    checks_irq_rise = 0;
    checks_logging = 1;
    execute_plan();
    checks_target_snapshot(plan_pass);

    // The beat, with a STATUS read whose setup phase is the clock after it
    read_ticket = checks_arm();
    checks_early_armed = 1;
    for (waited = 0; waited < 400_000 && checks_armed; waited++) @(posedge clk);
    if (checks_armed) begin
      fail("early", $sformatf("%s: no clock for the beat found", what));
      checks_armed = 0;
      checks_early_armed = 0;
      apb.hold_start = 0;
    end
    apb.collect(read_ticket, data, error);
    note("early", $sformatf("%s: STATUS 0x%02h in the read whose setup phase follows the beat",
         what, data));
    if (!checks_early_taken)
      fail("early", $sformatf("%s: the beat's clock shows no dispatch handshake of its tag", what));

    // STATUS on every read until ABORT_DONE, or until the pass ends without one
    for (waited = 0; !irq && waited < 100_000; waited++) begin
      register_read(REG_STATUS, data);
      if (!data[0]) break;
    end
    repeat (4) register_read(REG_STATUS, data);
    @(posedge clk);
    checks_logging = 0;
    checks_aborting(what, checks_early_clock);

    // Interrupts and counts
    register_read(REG_IRQ_STATUS, status);
    if ((status & 32'h1f) != expected_status)
      fail("early", $sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, status,
           expected_status));
    if (status[IRQ_ABORT_DONE_BIT]) abort_quiet_check(what);
    register_read(REG_ABORT_COUNT, data);
    if (data - aborts_before != 1)
      fail("early", $sformatf("%s: ABORT_COUNT rose by %0d, expected 1", what, data - aborts_before));
    register_write(REG_IRQ_STATUS, status);

    // A pass that was not cancelled ends on its own, and its interrupts are cleared
    for (waited = 0; waited < 400_000; waited += 100) begin
      register_read(REG_STATUS, data);
      if (data[4:0] == 0 && last_beats_accepted >= lasts) break;
      repeat (100) @(posedge clk);
    end
    if (data[4:0] != 0) fail("early", $sformatf("%s: STATUS 0x%02h long after the beat", what, data));
    if (last_beats_accepted < lasts) fail("early", $sformatf("%s: stream not taken up to TLAST", what));
    register_read(REG_IRQ_STATUS, data);
    register_write(REG_IRQ_STATUS, data);
    register_write(REG_IRQ_ENABLE, 32'h7f);

    // Stored words against the model, and the whole image of a pass that completed
    void'(bkn_dpi_finish_pass());
    checks_stored_words(plan_pass, what);
    if (!status[IRQ_ABORT_DONE_BIT] && (status[IRQ_PASS_DONE_BIT] || data[IRQ_PASS_DONE_BIT]))
      void'(check_images(plan_pass));
    passes_done++;
  endtask

  // Rounds 0 and 2 are the first passes after a reset, rounds 1 and 3 the passes after their
  // aborts. Each round takes its own lane.
  task automatic test_return_dispatch_clock();
    int unsigned lanes[LANES];
    foreach (lanes[i]) lanes[i] = i;
    for (int i = LANES - 1; i > 0; i--) begin
      int unsigned other = random.range(0, i);
      int unsigned kept = lanes[i];
      lanes[i] = lanes[other];
      lanes[other] = kept;
    end
    setup_ring();
    for (int round = 0; round < 4; round++) begin
      if (round == 2) checks_reset();
      checks_early_round(round, lanes[round]);
    end

    // The following pass is checked in full
    note("early", "following pass");
    plan_defaults(64, 64, 0, 0);
    random_scene(random, 100, 64, 64, 16, 400, 1, plan_beats);
    execute_plan();
  endtask

  task automatic checks_steps(string name);
    case (name)
      "perf_hits_large": test_perf_hits_large();
      "aborting_status": test_aborting_status();
      "strip_latency_restart": test_strip_latency_restart();
      "return_dispatch_clock": test_return_dispatch_clock();
      default: test_strip_store_places();
    endcase
  endtask
