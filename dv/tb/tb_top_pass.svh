  // Failed lanes

  // Quads dispatched per state, and how far the lanes' closed tokens trail the taken ones
  int unsigned failed_lane_quads[STATES];
  int unsigned failed_lane_trail = 0;
  bit failed_lane_active = 0;

  always @(posedge clk) begin
    if (rst_n && failed_lane_active) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int unsigned trail = 32'(9'(dut.u_quad_dispatch.tokens_r - dut.u_quad_dispatch.closed_r[lane]));
        if (trail > failed_lane_trail) failed_lane_trail = trail;
        if (quad_valid[lane] && quad_ready[lane])
          failed_lane_quads[shader.planes[quad[lane].prim_slot].state_id]++;
      end
    end
  end

  // One tile behind a near clear value, with hierarchical Z off: 300 triangles over the whole
  // tile fail the early test on every lane, then two squares in front are drawn. The failed
  // triangles take more tokens than dispatch keeps open, so the lanes must close them without
  // a quad to dispatch.
  task automatic test_failed_lanes();
    logic [31:0] front = 32'h3dcc_cccd;
    setup_ring();
    plan_defaults(16, 16, 0, 1);
    plan_pass.hiz_off = 1;
    plan_pass.depth_clear = SPEC_CLEAR_NEAR;
    spec_hiz_states(0);
    shader.latency_min = 64;
    shader.latency_max = 256;
    for (int i = 0; i < 150; i++) spec_square(0, 0, 16, SPEC_HALF, 0, 0);
    spec_square(0, 0, 16, front, 2, 0);
    spec_square(4, 4, 8, front, 2, 1);
    note("failed_lanes", $sformatf("%0d triangles: 300 behind the clear value, 4 in front",
         plan_beats.size()));

    // Render and count
    foreach (failed_lane_quads[s]) failed_lane_quads[s] = 0;
    failed_lane_trail = 0;
    failed_lane_active = 1;
    execute_plan();
    failed_lane_active = 0;
    note("failed_lanes", $sformatf(
         "%0d quads of the failing state dispatched, %0d of the drawn state; lanes closed at most %0d tokens behind the taken ones",
         failed_lane_quads[0], failed_lane_quads[2], failed_lane_trail));
    if (failed_lane_quads[0] != 0)
      fail("failed_lanes", $sformatf("%0d quads that fail the early test were dispatched",
           failed_lane_quads[0]));
    if (failed_lane_quads[2] == 0) fail("failed_lanes", "no quad of the drawn squares was dispatched");
    if (failed_lane_trail >= 240)
      fail("failed_lanes", $sformatf("a lane trailed the taken tokens by %0d, the open limit is 240",
           failed_lane_trail));
  endtask

  // Pass change figures

  // Quads issued per copy, those with credits, beats parked per copy, and the first and last issue
  int unsigned change_quads[PASS_COPIES];
  int unsigned change_dependent[PASS_COPIES];
  int unsigned change_parked[PASS_COPIES];
  longint unsigned change_first[PASS_COPIES];
  longint unsigned change_last[PASS_COPIES];

  task automatic change_figures_clear();
    for (int c = 0; c < PASS_COPIES; c++) begin
      change_quads[c] = 0;
      change_dependent[c] = 0;
      change_parked[c] = 0;
      change_first[c] = 0;
      change_last[c] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && test_name == "pass_change") begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (dut.issue_valid[lane] && dut.issue[lane].kind == PAIR_TRIANGLE) begin
          automatic int unsigned copy = dut.issue[lane].job.copy;
          change_quads[copy]++;
          if (dut.issue[lane].parked) change_dependent[copy]++;
          if (change_first[copy] == 0) change_first[copy] = watchdog.cycle;
          change_last[copy] = watchdog.cycle;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_change_park
    always @(posedge clk) begin
      if (rst_n && test_name == "pass_change" && dut.u_quad_order.g_lane[lane].u_lane.park)
        change_parked[dut.u_quad_order.g_lane[lane].u_lane.s2_entry_r.copy]++;
    end
  end
