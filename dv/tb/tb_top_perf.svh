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
    PROBE_ZS_WAITING,
    PROBE_ZS_OPEN,
    PROBE_ZS_LIST_ENDED,
    PROBE_ZS_DEPTH_ENDED,
    PROBE_WRITE_PLACES,
    PROBE_WRITES_FULL,
    PROBE_FIGURES
  } probe_figure_e;

  longint unsigned probe_window[PROBE_FIGURES];
  longint unsigned probe_pending[PROBE_FIGURES];
  bit probe_started = 0;
  int unsigned probe_open_tiles = 0;
  logic [TILE_SLOTS-1:0] probe_draining = '0;

  // Depth-stencil slots by the state of their tile: open at the list reader's output, list ended
  // there, ended in the depth unit; the rest of the slots in use wait for their tile to open
  logic [TILE_SLOTS-1:0] probe_zs_open = '0;
  logic [TILE_SLOTS-1:0] probe_zs_list_ended = '0;
  logic [TILE_SLOTS-1:0] probe_zs_depth_ended = '0;

  // Channels of the rendering path, each counted as transfer, blocked or starved
  typedef enum int unsigned {
    CHANNEL_JOB,
    CHANNEL_PREP,
    CHANNEL_PAIR,
    CHANNEL_SETUP,
    CHANNEL_RASTER_LANE,
    CHANNEL_ZS_LANE = CHANNEL_RASTER_LANE + LANES,
    CHANNEL_SHADER_LANE = CHANNEL_ZS_LANE + LANES,
    CHANNEL_ZS_DEPTH_READ = CHANNEL_SHADER_LANE + LANES,
    CHANNEL_STORE_COLOR_READ,
    CHANNEL_STORE_COLOR2_READ,
    CHANNEL_STORE_DEPTH_READ,
    CHANNEL_LOAD_COLOR_WRITE,
    CHANNEL_LOAD_DEPTH_WRITE,
    CHANNELS
  } probe_channel_e;

  typedef enum int unsigned {
    FLOW_TRANSFER,
    FLOW_BLOCKED,
    FLOW_STARVED,
    FLOWS
  } probe_flow_e;

  localparam int unsigned PROBE_MANAGERS = 2;
  localparam int unsigned PROBE_READ_LIMIT = 32;

  longint unsigned probe_channel_window[CHANNELS][FLOWS];
  longint unsigned probe_channel_pending[CHANNELS][FLOWS];
  longint unsigned probe_reads_window[PROBE_MANAGERS][3];
  longint unsigned probe_reads_pending[PROBE_MANAGERS][3];
  longint unsigned probe_buffer_window[4];
  longint unsigned probe_buffer_pending[4];
  int unsigned probe_list_reads[PROBE_MANAGERS];
  bit probe_list_manager[$];

  // Tiles at the list reader's output in start order, for the gap from one list end to the next
  // tile's first pair
  typedef struct {
    int unsigned key;
    int unsigned zs_slot;
    longint unsigned start;
    longint unsigned first;
    longint unsigned last;
  } probe_tile_t;

  probe_tile_t probe_tiles[$];
  int probe_tile_at[int unsigned];
  longint unsigned probe_clock = 0;

  // Clear the figures before a measured pass
  function automatic void probe_clear();
    foreach (probe_window[i]) probe_window[i] = 0;
    foreach (probe_pending[i]) probe_pending[i] = 0;
    foreach (probe_channel_window[i, j]) probe_channel_window[i][j] = 0;
    foreach (probe_channel_pending[i, j]) probe_channel_pending[i][j] = 0;
    foreach (probe_reads_window[i, j]) probe_reads_window[i][j] = 0;
    foreach (probe_reads_pending[i, j]) probe_reads_pending[i][j] = 0;
    foreach (probe_buffer_window[i]) probe_buffer_window[i] = 0;
    foreach (probe_buffer_pending[i]) probe_buffer_pending[i] = 0;
    probe_tiles.delete();
    probe_tile_at.delete();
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

  // Add one clock of a channel
  function automatic void probe_flow(probe_channel_e channel, logic valid, logic ready);
    if (valid && ready) probe_channel_pending[channel][FLOW_TRANSFER]++;
    else if (valid) probe_channel_pending[channel][FLOW_BLOCKED]++;
    else probe_channel_pending[channel][FLOW_STARVED]++;
  endfunction

  // Track the list reader's reads in flight per manager, returned in order on its client
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (probe_list_reads[m]) probe_list_reads[m] = 0;
      probe_list_manager.delete();
    end else begin
      if (dut.list_rd_data_valid && dut.list_rd_data_ready && dut.list_rd_data.last &&
          probe_list_manager.size() != 0) begin
        automatic bit manager = probe_list_manager.pop_front();
        if (probe_list_reads[manager] != 0) probe_list_reads[manager]--;
      end
      if (dut.list_rd_req_valid && dut.list_rd_req_ready) begin
        probe_list_manager.push_back(dut.list_rd_req.addr[8]);
        probe_list_reads[dut.list_rd_req.addr[8]]++;
      end
    end
  end

  // Note each tile's start, first triangle and end at the list reader's output
  always @(posedge clk) begin
    probe_clock++;
    if (!rst_n) begin
      probe_tile_at.delete();
    end else if (dut.pair_valid && dut.pair_ready) begin
      automatic int unsigned key = {int'(dut.pair.job.copy), 16'(dut.pair.job.tile)};
      if (dut.pair.kind == PAIR_TILE_START) begin
        automatic probe_tile_t tile;
        tile.key = key;
        tile.zs_slot = int'(dut.pair.job.zs_slot);
        tile.start = probe_clock;
        tile.first = 0;
        tile.last = 0;
        probe_tile_at[key] = probe_tiles.size();
        probe_tiles.push_back(tile);
      end else if (probe_tile_at.exists(key)) begin
        automatic int index = probe_tile_at[key];
        if (dut.pair.kind == PAIR_TRIANGLE && probe_tiles[index].first == 0)
          probe_tiles[index].first = probe_clock;
        if (dut.pair.kind == PAIR_TILE_END) begin
          probe_tiles[index].last = probe_clock;
          probe_tile_at.delete(key);
        end
      end
    end
  end

  // Count each clock, and move the counts into the window at each dispatch
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_open_tiles = 0;
      probe_draining = '0;
      probe_zs_open = '0;
      probe_zs_list_ended = '0;
      probe_zs_depth_ended = '0;
    end else begin
      automatic longint unsigned now[PROBE_FIGURES];
      automatic bit dispatch = |(quad_valid & quad_ready);
      foreach (now[i]) now[i] = 0;

      // Open tiles between their start and end pairs
      if (dut.pair_valid && dut.pair_ready) begin
        if (dut.pair.kind == PAIR_TILE_START) probe_open_tiles++;
        if (dut.pair.kind == PAIR_TILE_END && probe_open_tiles != 0) probe_open_tiles--;
      end
      if (dut.pair_valid && dut.pair_ready && dut.pair.kind == PAIR_TILE_START)
        probe_zs_open[dut.pair.job.zs_slot] = 1'b1;
      if (dut.pair_valid && dut.pair_ready && dut.pair.kind == PAIR_TILE_END) begin
        probe_zs_open[dut.pair.job.zs_slot] = 1'b0;
        probe_zs_list_ended[dut.pair.job.zs_slot] = 1'b1;
      end
      if (dut.zs_end_valid) begin
        probe_zs_list_ended[dut.zs_end] = 1'b0;
        probe_zs_depth_ended[dut.zs_end] = 1'b1;
      end
      if (dut.zs_free_valid) probe_zs_depth_ended[dut.zs_free] = 1'b0;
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
      now[PROBE_ZS_OPEN] = $countones(probe_zs_open);
      now[PROBE_ZS_LIST_ENDED] = $countones(probe_zs_list_ended);
      now[PROBE_ZS_DEPTH_ENDED] = $countones(probe_zs_depth_ended);
      now[PROBE_ZS_WAITING] = $countones(dut.u_tile_sched.used[1] &
          ~(probe_zs_open | probe_zs_list_ended | probe_zs_depth_ended));
      now[PROBE_WRITE_PLACES] = dut.u_mem_port.u_write.outstanding_r[0] +
          dut.u_mem_port.u_write.outstanding_r[1];
      now[PROBE_WRITES_FULL] = dut.u_mem_port.u_write.outstanding_r[0] >= 16 ||
          dut.u_mem_port.u_write.outstanding_r[1] >= 16;

      // Keep the window from the first dispatch to the last
      if (probe_started || dispatch) begin
        foreach (now[i]) probe_pending[i] += now[i];
        probe_channels();
        if (dispatch) begin
          foreach (probe_pending[i]) begin
            probe_window[i] += probe_pending[i];
            probe_pending[i] = 0;
          end
          foreach (probe_channel_pending[i, j]) begin
            probe_channel_window[i][j] += probe_channel_pending[i][j];
            probe_channel_pending[i][j] = 0;
          end
          foreach (probe_reads_pending[i, j]) begin
            probe_reads_window[i][j] += probe_reads_pending[i][j];
            probe_reads_pending[i][j] = 0;
          end
          foreach (probe_buffer_pending[i]) begin
            probe_buffer_window[i] += probe_buffer_pending[i];
            probe_buffer_pending[i] = 0;
          end
        end
        probe_started = 1;
      end
    end
  end

  // Sample the channels and read places of one clock
  function automatic void probe_channels();
    probe_flow(CHANNEL_JOB, dut.job_valid, dut.job_ready);
    probe_flow(CHANNEL_PREP, dut.prep_valid, dut.prep_ready);
    probe_flow(CHANNEL_PAIR, dut.pair_valid, dut.pair_ready);
    probe_flow(CHANNEL_SETUP, dut.setup_valid, dut.setup_ready);
    for (int lane = 0; lane < LANES; lane++) begin
      probe_flow(probe_channel_e'(CHANNEL_RASTER_LANE + lane), dut.raster_quad_valid[lane],
                 dut.raster_quad_ready[lane]);
      probe_flow(probe_channel_e'(CHANNEL_ZS_LANE + lane), dut.zs_quad_valid[lane],
                 dut.zs_quad_ready[lane]);
      probe_flow(probe_channel_e'(CHANNEL_SHADER_LANE + lane), quad_valid[lane], quad_ready[lane]);
    end

    // Count a granted port when any lane is granted, blocked when lanes ask and none is
    probe_flow(CHANNEL_ZS_DEPTH_READ, |dut.zs_depth_rd_en,
               |(dut.zs_depth_rd_en & dut.zs_depth_rd_grant));
    probe_flow(CHANNEL_STORE_COLOR_READ, |dut.store_color_rd_en,
               |(dut.store_color_rd_en & dut.store_color_rd_grant));
    probe_flow(CHANNEL_STORE_COLOR2_READ, |dut.store_color2_rd_en,
               |(dut.store_color2_rd_en & dut.store_color2_rd_grant));
    probe_flow(CHANNEL_STORE_DEPTH_READ, |dut.store_depth_rd_en,
               |(dut.store_depth_rd_en & dut.store_depth_rd_grant));
    probe_flow(CHANNEL_LOAD_COLOR_WRITE, |dut.load_color_wr_en,
               |(dut.load_color_wr_en & dut.load_color_wr_grant));
    probe_flow(CHANNEL_LOAD_DEPTH_WRITE, |dut.load_depth_wr_en,
               |(dut.load_depth_wr_en & dut.load_depth_wr_grant));

    // Ports without a grant: lanes enabled per clock
    probe_buffer_pending[0] += $countones(dut.color_rd_en);
    probe_buffer_pending[1] += $countones(dut.color_wr_en);
    probe_buffer_pending[2] += $countones(dut.zs_depth_wr_en);
    probe_buffer_pending[3] += dut.clear_valid;

    // Reads in flight per manager: the list reader's, all clients', and clocks at the limit
    for (int m = 0; m < PROBE_MANAGERS; m++) begin
      probe_reads_pending[m][0] += probe_list_reads[m];
      probe_reads_pending[m][1] += dut.u_mem_port.u_read.outstanding_r[m];
      probe_reads_pending[m][2] += dut.u_mem_port.u_read.outstanding_r[m] >= PROBE_READ_LIMIT;
    end
  endfunction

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
         "probe front: no pair offered %0.1f%%, pair held by setup %0.1f%%, setup held by the rasterizer %0.1f%%, primitive token held %0.1f%%, next tile waiting for its clear or load %0.1f%%",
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
    note(source, $sformatf(
         "probe depth-stencil slots by tile state: %0.1f before the tile start pair, %0.1f open, %0.1f after the list end until the depth unit's tile end, %0.1f after that until freed",
         probe_mean(PROBE_ZS_WAITING), probe_mean(PROBE_ZS_OPEN), probe_mean(PROBE_ZS_LIST_ENDED),
         probe_mean(PROBE_ZS_DEPTH_ENDED)));
    probe_channel_report(source);
    probe_gap_report(source);
  endfunction

  // Measure the gap from each tile's list end to the first triangle pair of the tile started
  // after it, and count the next tiles that take the other depth-stencil slot
  function automatic void probe_gap_figures(output int count, output real mean,
                                            output longint worst, output int unsigned late,
                                            output int unsigned alternating);
    longint sum = 0;
    count = 0;
    worst = 0;
    late = 0;
    alternating = 0;
    for (int i = 0; i + 1 < probe_tiles.size(); i++) begin
      longint gap;
      if (probe_tiles[i].last == 0 || probe_tiles[i + 1].first == 0) continue;
      gap = longint'(probe_tiles[i + 1].first) - longint'(probe_tiles[i].last);
      if (gap < 0) gap = 0;
      sum += gap;
      if (gap > worst) worst = gap;
      if (gap > 1) late++;
      if (probe_tiles[i + 1].zs_slot != probe_tiles[i].zs_slot) alternating++;
      count++;
    end
    mean = (count == 0) ? 0.0 : $itor(sum) / $itor(count);
  endfunction

  function automatic void probe_gap_report(string source);
    int count;
    real mean;
    longint worst;
    int unsigned late;
    int unsigned alternating;
    probe_gap_figures(count, mean, worst, late, alternating);
    if (count == 0) begin
      note(source, "probe tile gap: no two tiles with triangles seen");
      return;
    end
    note(source, $sformatf(
         "probe tile gap: over %0d tiles, the next tile's first triangle pair came %0.1f clocks after a list end on average (0 when earlier), %0d at most, later than the next clock for %0d tiles; %0d of %0d next tiles took another depth-stencil slot",
         count + 1, mean, worst, late, alternating, count));
  endfunction

  // Share of the window's clocks of a channel flow
  function automatic real probe_share(probe_channel_e channel, probe_flow_e flow);
    return 100.0 * $itor(probe_channel_window[channel][flow]) / $itor(probe_window[PROBE_CLOCKS]);
  endfunction

  function automatic string probe_flow_text(string name, probe_channel_e channel);
    return $sformatf("%s %0.1f/%0.1f/%0.1f", name, probe_share(channel, FLOW_TRANSFER),
                     probe_share(channel, FLOW_BLOCKED), probe_share(channel, FLOW_STARVED));
  endfunction

  // Print each channel as transfer/blocked/starved percent of the window's clocks
  function automatic void probe_channel_report(string source);
    string lanes;
    real clocks = $itor(probe_window[PROBE_CLOCKS]);
    note(source, {"probe channels (transfer/blocked/starved %): ",
                  probe_flow_text("scheduler to list reader", CHANNEL_JOB), ", ",
                  probe_flow_text("clear or load", CHANNEL_PREP), ", ",
                  probe_flow_text("list reader to setup", CHANNEL_PAIR), ", ",
                  probe_flow_text("setup to rasterizer", CHANNEL_SETUP)});
    for (int kind = 0; kind < 3; kind++) begin
      probe_channel_e first = (kind == 0) ? CHANNEL_RASTER_LANE :
          (kind == 1) ? CHANNEL_ZS_LANE : CHANNEL_SHADER_LANE;
      string name = (kind == 0) ? "rasterizer to depth" :
          (kind == 1) ? "depth to dispatch" : "dispatch to shader";
      lanes = "";
      for (int lane = 0; lane < LANES; lane++) begin
        lanes = {lanes, (lane == 0) ? "" : ", ",
                 probe_flow_text($sformatf("lane %0d", lane), probe_channel_e'(first + lane))};
      end
      note(source, $sformatf("probe channels (transfer/blocked/starved %%) %s: %s", name, lanes));
    end
    note(source, {"probe tile buffer ports (transfer/blocked/starved %): ",
                  probe_flow_text("depth read", CHANNEL_ZS_DEPTH_READ), ", ",
                  probe_flow_text("store colour read", CHANNEL_STORE_COLOR_READ), ", ",
                  probe_flow_text("store colour second read", CHANNEL_STORE_COLOR2_READ), ", ",
                  probe_flow_text("store depth read", CHANNEL_STORE_DEPTH_READ), ", ",
                  probe_flow_text("load colour write", CHANNEL_LOAD_COLOR_WRITE), ", ",
                  probe_flow_text("load depth write", CHANNEL_LOAD_DEPTH_WRITE),
                  $sformatf(
                  "; lanes enabled per clock: colour read %0.2f, colour write %0.2f, depth write %0.2f, clears %0.3f",
                  $itor(probe_buffer_window[0]) / clocks, $itor(probe_buffer_window[1]) / clocks,
                  $itor(probe_buffer_window[2]) / clocks, $itor(probe_buffer_window[3]) / clocks)});
    for (int m = 0; m < PROBE_MANAGERS; m++) begin
      note(source, $sformatf(
           "probe reads on manager %0d: %0.1f list reads and %0.1f reads of all clients in flight, %0d-read limit reached %0.1f%%",
           m, $itor(probe_reads_window[m][0]) / clocks, $itor(probe_reads_window[m][1]) / clocks,
           PROBE_READ_LIMIT, 100.0 * $itor(probe_reads_window[m][2]) / clocks));
    end
  endfunction
