// Reset length and power-up tests of tb_top

  function automatic bit reset_test(string name);
    case (name)
      "reset_power_up", "reset_one_edge", "reset_two_clocks", "reset_three_clocks",
          "reset_four_clocks":
      return 1;
      default: return 0;
    endcase
  endfunction

  // Clocks after a reset in which no request may leave the block
  localparam int unsigned RESET_QUIET_CLOCKS = 400;

  // Clocks for which AWREADY and ARREADY are held low before the reset of the held round
  localparam int unsigned RESET_HOLD_CLOCKS = 150;

  // Resets at each point with W and R bursts part-way. Whether a load beat is held inside the
  // block at the reset edge is not seen at the ports, so each point is tried several times.
  localparam int unsigned RESET_BURST_TRIES = 4;

  localparam int unsigned RESET_POINTS = 5;
  string reset_point_names[RESET_POINTS] = '{
      "binning, with beats waiting and binning writes outstanding",
      "rendering, with list reads, loads, stores and quads in flight",
      "rendering, with AWREADY and ARREADY held low for 150 clocks",
      "rendering at 2x, with a W burst part-way and load beats arriving",
      "rendering at 4x, with a W burst part-way and load beats arriving"
  };

  // Requests outstanding at the ports by AXI ID, and bursts with beats still to come
  int unsigned reset_reads[16];
  int unsigned reset_writes[16];
  bit reset_write_open[2] = '{0, 0};
  bit reset_read_open[2] = '{0, 0};
  axi_id_t reset_read_open_id[2];
  bit reset_load_beat = 0;

  // Edges since reset ended. The values sampled at edge n belong to cycle n - 1 after reset,
  // where cycle 0 is the last clock of reset.
  int unsigned reset_after = 0;

  // Check window: clocks left, clocks checked, and the outputs already reported in it
  int unsigned reset_quiet_left = 0;
  int unsigned reset_quiet_checked = 0;
  bit reset_quiet_seen[string];

  // Report an output that rose in the check window, once per output and window
  function automatic void reset_quiet_fail(string output_name, string payload);
    if (reset_quiet_seen.exists(output_name)) return;
    reset_quiet_seen[output_name] = 1;
    fail("reset", $sformatf("%s high in cycle %0d after reset, with no APB access since: %s",
         output_name, reset_after - 1, payload));
  endfunction

  function automatic void reset_quiet_check();
    for (int m = 0; m < 2; m++) begin
      if (arvalid[m])
        reset_quiet_fail($sformatf("m%0d ARVALID", m), $sformatf(
                         "ARID %0d ARADDR 0x%010h ARLEN %0d", arid[m], araddr[m], arlen[m]));
      if (awvalid[m])
        reset_quiet_fail($sformatf("m%0d AWVALID", m), $sformatf(
                         "AWID %0d AWADDR 0x%010h AWLEN %0d", awid[m], awaddr[m], awlen[m]));
      if (wvalid[m])
        reset_quiet_fail($sformatf("m%0d WVALID", m), $sformatf(
                         "WLAST %b WSTRB 0x%08h", wlast[m], wstrb[m]));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (quad_valid[lane])
        reset_quiet_fail($sformatf("quad valid on lane %0d", lane), $sformatf(
                         "tag %0d at quad (%0d, %0d), primitive slot %0d", quad[lane].tag,
                         quad[lane].qx, quad[lane].qy, quad[lane].prim_slot));
    end
    if (prim_valid)
      reset_quiet_fail("planes valid", $sformatf("slot %0d, primitive ID 0x%08h", prim.slot,
                       prim.prim_id));
    if (irq) reset_quiet_fail("o_irq", "IRQ_ENABLE resets to 0");
    if (psel) reset_quiet_fail("PSEL", "the testbench started an access in the window");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_after = 0;
      foreach (reset_reads[id]) begin
        reset_reads[id]  = 0;
        reset_writes[id] = 0;
      end
      reset_write_open = '{0, 0};
      reset_read_open  = '{0, 0};
    end else begin
      reset_after++;

      // Count requests and open bursts at the ports
      reset_load_beat = 0;
      for (int m = 0; m < 2; m++) begin
        if (arvalid[m] && arready[m]) reset_reads[arid[m]]++;
        if (rvalid[m] && rready[m]) begin
          reset_read_open[m] = !rlast[m];
          reset_read_open_id[m] = rid[m];
          if (rid[m] == AXI_ID_LOAD && !rlast[m]) reset_load_beat = 1;
          if (rlast[m] && reset_reads[rid[m]] != 0) reset_reads[rid[m]]--;
        end
        if (awvalid[m] && awready[m]) reset_writes[awid[m]]++;
        if (wvalid[m] && wready[m]) reset_write_open[m] = !wlast[m];
        if (bvalid[m] && bready[m] && reset_writes[bid[m]] != 0) reset_writes[bid[m]]--;
      end

      // Check the window
      if (reset_quiet_left != 0) begin
        reset_quiet_left--;
        reset_quiet_checked++;
        reset_quiet_check();
      end
    end
  end

  // Wait out the check window, then read every register's reset value
  task automatic reset_quiet_end(string what);
    logic [31:0] data;
    int unsigned checked_before = reset_quiet_checked;
    while (reset_quiet_left != 0) @(posedge clk);
    if (reset_quiet_checked - checked_before != RESET_QUIET_CLOCKS)
      fail("reset", $sformatf("%s: only %0d clocks of the check window checked", what,
           reset_quiet_checked - checked_before));
    note("reset", $sformatf("%s: %0d clocks after reset checked for requests, quads and planes",
         what, RESET_QUIET_CLOCKS));

    foreach (REGISTERS[i]) begin
      if (REGISTERS[i].address >= SPEC_PERF_BASE) continue;
      register_read(REGISTERS[i].address, data);
      if (data != REGISTERS[i].reset_value)
        fail("reset", $sformatf("%s: register 0x%03h reads 0x%08h, reset value 0x%08h", what,
             REGISTERS[i].address, data, REGISTERS[i].reset_value));
    end
    for (int i = 0; i < SPEC_PERF_COUNTERS; i++) begin
      longint unsigned stalls_before = spec_port_count[PERF_STREAM_STALLS];
      register_read(SPEC_PERF_BASE + 12'(4 * i), data);

      // The beat offered since the first cycle after reset waits, so its clocks are counted
      if (i == PERF_STREAM_STALLS) begin
        if (data < stalls_before || data > spec_port_count[PERF_STREAM_STALLS])
          fail("reset", $sformatf("%s: %s reads %0d, the ports show %0d to %0d", what,
               perf_names[i], data, stalls_before, spec_port_count[PERF_STREAM_STALLS]));
      end else if (data != 0) begin
        fail("reset", $sformatf("%s: %s reads 0x%08h after reset", what, perf_names[i], data));
      end
    end
  endtask

  // Plan the pass that follows a reset and offer its first beat from the first cycle after the
  // reset. The beat must wait until the pass has been posted and has opened.
  function automatic void reset_offer_beat(int unsigned size, int unsigned triangles);
    plan_defaults(size, size, 0, 1);
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_func = 1;
    plan_states[0].depth_write = 1;
    random_scene(random, triangles, size, size, 16, 800, 1, plan_beats);
    vertex.gap_percent = 0;
    vertex.push(plan_beats.pop_front());
    stream_rule_arm();
  endfunction

  // Post the planned pass after the window, and check it in full against the model
  task automatic reset_fresh_pass(string what);
    model_enabled = 1;
    set_memory(20, 120, 80, 10);
    vertex.gap_percent = 20;
    setup_ring();
    execute_plan();
    stream_rule_report(what);
    stream_reset_report(what);
    stream_rule_disarm();
  endtask

  // Power-up: the reset of the initial block, its length given by +power_up_edges
  task automatic reset_power_up();
    note("reset", $sformatf("power-up reset of %0d edges, then %0d clocks with no APB access",
         power_up_edges, RESET_QUIET_CLOCKS));
    reset_offer_beat(128, 150);
    reset_quiet_seen.delete();
    reset_quiet_left = RESET_QUIET_CLOCKS;
    reset_quiet_end("power-up");
    note("reset", "pass after power-up");
    reset_fresh_pass("power-up");
    if (reset_check.reset_cycles_checked < power_up_edges ||
        reset_check.first_cycles_checked < 1)
      fail("reset", "reset checks did not run");
  endtask

  function automatic bit reset_point_reached(int unsigned point, int unsigned beats_before);
    bit rendering = shader.in_flight() != 0 && reset_reads[AXI_ID_LIST] != 0 &&
        reset_reads[AXI_ID_LOAD] != 0 && reset_writes[AXI_ID_STORE] != 0;
    case (point)
      0:
      return vertex.pending.size() != 0 && beats_accepted - beats_before >= 150 &&
          reset_writes[AXI_ID_BIN] != 0;
      1, 2: return rendering;
      default:
      return shader.in_flight() != 0 && (reset_write_open[0] || reset_write_open[1]) &&
          reset_load_beat;
    endcase
  endfunction

  function automatic string reset_traffic_figures();
    return $sformatf(
        {
          "%0d quads in flight, reads outstanding %0d list and %0d load, writes outstanding",
          " %0d binning, %0d flush and %0d store, W burst open %b%b, R burst open %b%b"
        },
        shader.in_flight(), reset_reads[AXI_ID_LIST], reset_reads[AXI_ID_LOAD],
        reset_writes[AXI_ID_BIN], reset_writes[AXI_ID_FLUSH], reset_writes[AXI_ID_STORE],
        reset_write_open[1], reset_write_open[0], reset_read_open[1], reset_read_open[0]);
  endfunction

  // One round: traffic up to the point, a reset of the given clocks, the window, a fresh pass
  task automatic reset_round(int unsigned clocks, int unsigned point, int unsigned try_index);
    int unsigned beats_before = beats_accepted;
    int unsigned waited = 0;
    int unsigned reset_clocks_before;
    int unsigned first_cycles_before;
    bit bursts = point >= 3;
    string what = $sformatf("%0d-clock reset in %s", clocks, reset_point_names[point]);

    // Run traffic up to the point. Bursts stream without gaps at the burst points, so that load
    // data arrives as fast as the ports allow.
    if (bursts) what = $sformatf("%s (try %0d of %0d)", what, try_index + 1, RESET_BURST_TRIES);
    note("reset", what);
    group_size = 1;
    group_member(0, 256, 192, (point + try_index) % 3, 1, 600);
    group_pass[0].samples = bursts ? point - 2 : 0;
    group_pass[0].color_load = 4'h1;
    group_place(0);
    shader.latency_min = 64;
    shader.latency_max = 256;
    if (bursts) set_memory(20, 120, 100, 0);
    else set_memory(20, 120, 90, 10);
    setup_ring();
    submit_group();
    while (!reset_point_reached(point, beats_before) && waited < 400_000 && !irq) begin
      @(posedge clk);
      waited++;
    end
    if (!reset_point_reached(point, beats_before))
      fail("reset", $sformatf("%s: point not reached after %0d clocks", what, waited));

    // Hold the request channels, so that requests wait in the block
    if (point == 2) begin
      force gen_memory[0].memory.o_awready = 1'b0;
      force gen_memory[0].memory.o_arready = 1'b0;
      force gen_memory[1].memory.o_awready = 1'b0;
      force gen_memory[1].memory.o_arready = 1'b0;
      repeat (RESET_HOLD_CLOCKS) @(posedge clk);
      note("reset", $sformatf("requests waiting at the reset: ARVALID %b%b, AWVALID %b%b",
           arvalid[1], arvalid[0], awvalid[1], awvalid[0]));
      if (!(arvalid[0] || arvalid[1] || awvalid[0] || awvalid[1]))
        fail("reset", $sformatf("%s: no request waiting at the ports", what));
    end
    note("reset", $sformatf("reset after %0d beats: %s", beats_accepted - beats_before,
         reset_traffic_figures()));

    // Reset the block, the memory and the shader array together
    reset_clocks_before = reset_check.reset_cycles_checked;
    first_cycles_before = reset_check.first_cycles_checked;
    model_enabled = 0;
    model_next_pass.delete();
    group_active = 0;
    gen_memory[0].memory.injections.delete();
    gen_memory[1].memory.injections.delete();
    rst_n <= 1'b0;
    vertex.flush();
    @(posedge clk);

    // Arm the window only after the first reset edge, so that no clock of traffic is checked
    reset_quiet_seen.delete();
    reset_quiet_left = RESET_QUIET_CLOCKS;
    if (point == 2) begin
      release gen_memory[0].memory.o_awready;
      release gen_memory[0].memory.o_arready;
      release gen_memory[1].memory.o_awready;
      release gen_memory[1].memory.o_arready;
    end
    repeat (clocks - 1) @(posedge clk);
    rst_n <= 1'b1;
    bkn_dpi_reset();
    ring_tail = 0;
    passes_done++;
    if (bursts) reset_offer_beat(64, 60);
    else reset_offer_beat(128, 150);
    reset_quiet_end(what);
    if (reset_check.reset_cycles_checked - reset_clocks_before < clocks ||
        reset_check.first_cycles_checked - first_cycles_before != 1)
      fail("reset", $sformatf("%s: reset checks did not run", what));

    note("reset", "pass after the reset");
    reset_fresh_pass(what);
  endtask

  // Resets of one length at every point; +first_step and +last_step choose the points
  task automatic reset_lengths(int unsigned clocks);
    int unsigned first_point = 0;
    int unsigned last_point = RESET_POINTS - 1;
    void'($value$plusargs("first_step=%d", first_point));
    void'($value$plusargs("last_step=%d", last_point));
    if (first_point > last_point || last_point >= RESET_POINTS) begin
      fail("reset", $sformatf("no point %0d to %0d", first_point, last_point));
      return;
    end
    for (int unsigned point = first_point; point <= last_point; point++) begin
      for (int unsigned try_index = 0; try_index < ((point >= 3) ? RESET_BURST_TRIES : 1);
           try_index++)
      reset_round(clocks, point, try_index);
    end
  endtask

  task automatic reset_steps(string name);
    case (name)
      "reset_power_up": reset_power_up();
      "reset_one_edge": reset_lengths(1);
      "reset_two_clocks": reset_lengths(2);
      "reset_three_clocks": reset_lengths(3);
      default: reset_lengths(4);
    endcase
  endtask
