// Pipeline occupancy probe of tb_top

  // Figures summed once per clock
  typedef enum int unsigned {
    PROBE_CLOCKS,
    PROBE_PAIRS,
    PROBE_PAIR_WAIT,
    PROBE_PAIR_EMPTY,
    PROBE_SETUPS,
    PROBE_SETUP_WAIT,
    PROBE_RASTER_QUADS,
    PROBE_RASTER_WAIT,
    PROBE_RASTER_EMPTY,
    PROBE_TOKEN_WAIT,
    PROBE_ZS_QUADS,
    PROBE_ZS_WAIT,
    PROBE_DISPATCHED,
    PROBE_SHADER_WAIT,
    PROBE_STALL_OUTPUT,
    PROBE_STALL_TAG,
    PROBE_STALL_PLANES,
    PROBE_STALL_CREDIT,
    PROBE_CREDITS,
    PROBE_TAGS,
    PROBE_RETIRES,
    PROBE_OPEN_TILES,
    PROBE_READER_TILES,
    PROBE_SLOTS_USED,
    PROBE_ZS_SLOTS_USED,
    PROBE_SLOTS_READY,
    PROBE_SLOTS_DRAINING,
    PROBE_ADMIT_WAIT,
    PROBE_WRITE_PLACES,
    PROBE_WRITES_FULL,
    PROBE_FIGURES
  } probe_figure_e;

  longint unsigned probe_window[PROBE_FIGURES];
  longint unsigned probe_pending[PROBE_FIGURES];
  bit probe_started = 0;
  int unsigned probe_open_tiles = 0;
  logic [TILE_SLOTS-1:0] probe_draining = '0;

  // Clear the figures before a measured pass
  function automatic void probe_clear();
    foreach (probe_window[i]) probe_window[i] = 0;
    foreach (probe_pending[i]) probe_pending[i] = 0;
    probe_started = 0;
  endfunction

  // Sample the dispatch lane stall causes
  logic [LANES-1:0] probe_lane_held;
  logic [LANES-1:0] probe_lane_output;
  logic [LANES-1:0] probe_lane_tag;
  logic [LANES-1:0] probe_lane_planes;
  logic [LANES-1:0] probe_lane_credit;
  int unsigned probe_lane_tags[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe_lane
    assign probe_lane_held[lane] = dut.u_quad_dispatch.g_lane[lane].u_lane.b_valid_r &&
        !dut.u_quad_dispatch.g_lane[lane].u_lane.b_to_c;
    assign probe_lane_output[lane] = !dut.u_quad_dispatch.g_lane[lane].u_lane.c_ready;
    assign probe_lane_tag[lane] = dut.u_quad_dispatch.g_lane[lane].u_lane.tag_free_r == '0;
    assign probe_lane_planes[lane] = !dut.u_quad_dispatch.g_lane[lane].u_lane.planes_out;
    assign probe_lane_credit[lane] = dut.u_quad_dispatch.g_lane[lane].u_lane.dependent;
    assign probe_lane_tags[lane] = TAGS_PER_LANE -
        $countones(dut.u_quad_dispatch.g_lane[lane].u_lane.tag_free_r);
  end

  // Count each clock, and move the counts into the window at each dispatch
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_open_tiles = 0;
      probe_draining = '0;
    end else begin
      automatic longint unsigned now[PROBE_FIGURES];
      automatic bit dispatch = |(quad_valid & quad_ready);
      foreach (now[i]) now[i] = 0;

      // Open tiles between their start and end pairs
      if (dut.pair_valid && dut.pair_ready) begin
        if (dut.pair.kind == PAIR_TILE_START) probe_open_tiles++;
        if (dut.pair.kind == PAIR_TILE_END && probe_open_tiles != 0) probe_open_tiles--;
      end
      if (dut.slot_done_valid) probe_draining[dut.slot_done] = 1'b1;
      if (dut.slot_free_valid) probe_draining[dut.slot_free] = 1'b0;

      // Sample the handshakes and occupancy
      now[PROBE_CLOCKS] = 1;
      now[PROBE_PAIRS] = dut.pair_valid && dut.pair_ready && dut.pair.kind == PAIR_TRIANGLE;
      now[PROBE_PAIR_WAIT] = dut.pair_valid && !dut.pair_ready;
      now[PROBE_PAIR_EMPTY] = !dut.pair_valid;
      now[PROBE_SETUPS] = dut.setup_valid && dut.setup_ready;
      now[PROBE_SETUP_WAIT] = dut.setup_valid && !dut.setup_ready;
      now[PROBE_TOKEN_WAIT] = dut.prim_token_valid && !dut.prim_token_ready;
      for (int lane = 0; lane < LANES; lane++) begin
        now[PROBE_RASTER_QUADS] += dut.raster_quad_valid[lane] && dut.raster_quad_ready[lane];
        now[PROBE_RASTER_WAIT] += dut.raster_quad_valid[lane] && !dut.raster_quad_ready[lane];
        now[PROBE_RASTER_EMPTY] += !dut.raster_quad_valid[lane];
        now[PROBE_ZS_QUADS] += dut.zs_quad_valid[lane] && dut.zs_quad_ready[lane];
        now[PROBE_ZS_WAIT] += dut.zs_quad_valid[lane] && !dut.zs_quad_ready[lane];
        now[PROBE_DISPATCHED] += quad_valid[lane] && quad_ready[lane];
        now[PROBE_SHADER_WAIT] += quad_valid[lane] && !quad_ready[lane];
        now[PROBE_RETIRES] += dut.retire_beat_valid[lane];
        now[PROBE_TAGS] += probe_lane_tags[lane];

        // Name one cause per held lane, output first
        if (probe_lane_held[lane]) begin
          if (probe_lane_output[lane]) now[PROBE_STALL_OUTPUT]++;
          else if (probe_lane_tag[lane]) now[PROBE_STALL_TAG]++;
          else if (probe_lane_planes[lane]) now[PROBE_STALL_PLANES]++;
          else if (probe_lane_credit[lane]) now[PROBE_STALL_CREDIT]++;
        end
      end
      now[PROBE_CREDITS] = PARK_CREDITS - dut.u_quad_dispatch.credits_r;
      now[PROBE_OPEN_TILES] = probe_open_tiles;
      now[PROBE_READER_TILES] = $countones(dut.u_list_reader.busy_r);
      now[PROBE_SLOTS_USED] = $countones(dut.u_tile_sched.used[0]);
      now[PROBE_ZS_SLOTS_USED] = $countones(dut.u_tile_sched.used[1]);
      now[PROBE_SLOTS_READY] = $countones(dut.slot_ready);
      now[PROBE_SLOTS_DRAINING] = $countones(probe_draining);
      now[PROBE_ADMIT_WAIT] = dut.u_list_reader.admit_r != dut.u_list_reader.tile_start_r &&
          dut.u_list_reader.admit_r != dut.u_list_reader.large_start_r &&
          !dut.u_list_reader.admit_valid;
      now[PROBE_WRITE_PLACES] = dut.u_mem_port.u_write.outstanding_r[0] +
          dut.u_mem_port.u_write.outstanding_r[1];
      now[PROBE_WRITES_FULL] = dut.u_mem_port.u_write.outstanding_r[0] >= 16 ||
          dut.u_mem_port.u_write.outstanding_r[1] >= 16;

      // Keep the window from the first dispatch to the last
      if (probe_started || dispatch) begin
        foreach (now[i]) probe_pending[i] += now[i];
        if (dispatch) begin
          foreach (probe_pending[i]) begin
            probe_window[i] += probe_pending[i];
            probe_pending[i] = 0;
          end
        end
        probe_started = 1;
      end
    end
  end

  // Mean of a figure per clock of the window
  function automatic real probe_mean(probe_figure_e figure);
    if (probe_window[PROBE_CLOCKS] == 0) return 0.0;
    return $itor(probe_window[figure]) / $itor(probe_window[PROBE_CLOCKS]);
  endfunction

  function automatic real probe_open_mean();
    return probe_mean(PROBE_OPEN_TILES);
  endfunction

  function automatic real probe_credit_mean();
    return probe_mean(PROBE_CREDITS);
  endfunction

  // Print the probe figures of a measured pass
  function automatic void probe_report(string source);
    real lanes = $itor(LANES);
    if (probe_window[PROBE_CLOCKS] == 0) begin
      note(source, "probe: no dispatch seen");
      return;
    end
    note(source, $sformatf(
         "probe over %0d clocks: %0.1f open tiles, %0.1f parking credits in use, %0.0f quads in flight on average",
         probe_window[PROBE_CLOCKS], probe_mean(PROBE_OPEN_TILES), probe_mean(PROBE_CREDITS),
         probe_mean(PROBE_TAGS)));
    note(source, $sformatf(
         "probe flow per clock: %0.3f triangle pairs, %0.3f setups, %0.2f raster quads, %0.2f depth quads, %0.2f dispatched quads, %0.2f retire beats",
         probe_mean(PROBE_PAIRS), probe_mean(PROBE_SETUPS), probe_mean(PROBE_RASTER_QUADS),
         probe_mean(PROBE_ZS_QUADS), probe_mean(PROBE_DISPATCHED), probe_mean(PROBE_RETIRES)));
    note(source, $sformatf(
         "probe front: no pair offered %0.1f%%, pair held by setup %0.1f%%, setup held by the rasterizer %0.1f%%, primitive token held %0.1f%%, next tile waiting for its slot %0.1f%%",
         100.0 * probe_mean(PROBE_PAIR_EMPTY), 100.0 * probe_mean(PROBE_PAIR_WAIT),
         100.0 * probe_mean(PROBE_SETUP_WAIT), 100.0 * probe_mean(PROBE_TOKEN_WAIT),
         100.0 * probe_mean(PROBE_ADMIT_WAIT)));
    note(source, $sformatf(
         "probe lanes (share of lane clocks): raster lane empty %0.1f%%, raster quad held by depth %0.1f%%, depth quad held by dispatch %0.1f%%, quad held by the shader %0.1f%%",
         100.0 * probe_mean(PROBE_RASTER_EMPTY) / lanes, 100.0 * probe_mean(PROBE_RASTER_WAIT) / lanes,
         100.0 * probe_mean(PROBE_ZS_WAIT) / lanes, 100.0 * probe_mean(PROBE_SHADER_WAIT) / lanes));
    note(source, $sformatf(
         "probe dispatch stalls (share of lane clocks): output %0.1f%%, no tag %0.1f%%, planes not sent %0.1f%%, no parking credit %0.1f%%",
         100.0 * probe_mean(PROBE_STALL_OUTPUT) / lanes, 100.0 * probe_mean(PROBE_STALL_TAG) / lanes,
         100.0 * probe_mean(PROBE_STALL_PLANES) / lanes,
         100.0 * probe_mean(PROBE_STALL_CREDIT) / lanes));
    note(source, $sformatf(
         "probe slots and memory: %0.1f colour slots and %0.1f depth-stencil slots in use, %0.1f ready, %0.1f draining after their last retire, %0.1f list reader tiles, %0.1f write places in use, 16 writes on a manager %0.1f%%",
         probe_mean(PROBE_SLOTS_USED), probe_mean(PROBE_ZS_SLOTS_USED), probe_mean(PROBE_SLOTS_READY),
         probe_mean(PROBE_SLOTS_DRAINING), probe_mean(PROBE_READER_TILES),
         probe_mean(PROBE_WRITE_PLACES), 100.0 * probe_mean(PROBE_WRITES_FULL)));
  endfunction
