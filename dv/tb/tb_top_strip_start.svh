// Strip pass start and stream rule tests of tb_top

  function automatic bit strip_start_test(string name);
    case (name)
      "strip_start_idle", "strip_start_queued": return 1;
      default: return 0;
    endcase
  endfunction

  // Passes in fetch order since the latest reset, as the ports show them. A pass is known from
  // the AR handshake of its descriptor read (ID 0 in the ring), and its state table is read in
  // full at the R handshake that brings the last of its beats. The stream can reach a pass before
  // its descriptor read, which then fills in the entry that the stream made.
  typedef struct {
    logic [31:0]     pass_id;
    addr_t           state_low;
    addr_t           state_high;
    logic [127:0]    beats_missing;
    longint unsigned posted;
    longint unsigned fetched;
    longint unsigned loaded;
    longint unsigned first_ready;
    longint unsigned first_beat;
    longint unsigned last_beat;
    int unsigned     beats;
    int unsigned     early_beats;
    int unsigned     early_ready;
  } stream_pass_t;
  stream_pass_t stream_passes[$];

  // ID 0 bursts outstanding on each manager, and the next beat of the oldest
  addr_t stream_reads[2][$];
  int unsigned stream_read_beat[2] = '{0, 0};

  // Clocks numbered at each rising edge, as checks_clock, and the stream's place
  longint unsigned stream_clock = 0;
  longint unsigned stream_reset_end = 0;
  longint unsigned stream_ring_tail = 0;
  int unsigned stream_after_reset = 0;
  int unsigned stream_current = 0;
  int unsigned stream_described = 0;
  bit stream_first_cycle_valid = 0;

  // Passes are tracked in every test, and errors raised only while armed
  bit stream_rule_on = 0;
  int unsigned stream_rule_first = 0;
  int unsigned stream_early_beats = 0;
  int unsigned stream_early_ready = 0;

  function automatic string stream_pass_name(int unsigned index);
    if (index >= stream_described) return $sformatf("pass %0d after the latest reset", index);
    return $sformatf("pass 0x%0h", stream_passes[index].pass_id);
  endfunction

  // The pass that takes beats is open once the clock of its state table's last R beat has passed
  function automatic bit stream_open();
    return stream_current < stream_described && stream_passes[stream_current].loaded != 0 &&
        stream_passes[stream_current].loaded < stream_clock;
  endfunction

  function automatic string stream_closed_reason();
    stream_pass_t pass;
    if (stream_current >= stream_described)
      return (stream_current == 0) ? "no descriptor has been read since reset" :
          "the pass before has taken its TLAST and no further descriptor has been read";
    pass = stream_passes[stream_current];
    if (pass.loaded == 0)
      return $sformatf("its state table read has not completed (descriptor read in clock %0d)",
                       pass.fetched);
    return "its state table's last R beat is taken in the same clock";
  endfunction

  // Mark a beat of a state table read, and the table complete with its last one
  function automatic void stream_table_beat(addr_t address);
    for (int k = 0; k < stream_described; k++) begin
      if (stream_passes[k].beats_missing == 0 || address < stream_passes[k].state_low ||
          address >= stream_passes[k].state_high)
        continue;
      stream_passes[k].beats_missing[(address-stream_passes[k].state_low)/32] = 1'b0;
      if (stream_passes[k].beats_missing == 0) stream_passes[k].loaded = stream_clock;
      return;
    end
  endfunction

  // Count a clock of TREADY high, and a handshake, while the pass is not open
  function automatic void stream_closed_ready();
    if (stream_rule_on && stream_early_ready == 0)
      fail("stream", $sformatf("TREADY high in clock %0d for %s, whose beats may not be taken yet: %s",
           stream_clock, stream_pass_name(stream_current), stream_closed_reason()));
    if (stream_rule_on && tri_tvalid && stream_early_beats == 0)
      fail("stream", $sformatf("beat taken in clock %0d for %s, which is not open: %s",
           stream_clock, stream_pass_name(stream_current), stream_closed_reason()));
    if (stream_rule_on) stream_early_ready++;
    if (stream_rule_on && tri_tvalid) stream_early_beats++;
    stream_passes[stream_current].early_ready++;
    if (tri_tvalid) stream_passes[stream_current].early_beats++;
  endfunction

  always @(posedge clk) begin
    stream_clock++;
    if (!rst_n) begin
      stream_passes.delete();
      stream_reads[0].delete();
      stream_reads[1].delete();
      stream_read_beat = '{0, 0};
      stream_current = 0;
      stream_described = 0;
      stream_after_reset = 0;
      stream_rule_first = 0;
    end else begin
      stream_after_reset++;
      if (stream_after_reset == 1) stream_reset_end = stream_clock + 1;
      if (stream_after_reset == 2) stream_first_cycle_valid = tri_tvalid;
      if (psel && penable && pready && pwrite && paddr == REG_RING_TAIL)
        stream_ring_tail = stream_clock;

      // Descriptor and state table reads
      for (int m = 0; m < 2; m++) begin
        if (arvalid[m] && arready[m] && arid[m] == AXI_ID_CMD) begin
          stream_reads[m].push_back(araddr[m]);
          if (araddr[m] >= RING_BASE && araddr[m] < RING_BASE + addr_t'(256 * RING_ENTRIES)) begin
            automatic logic [31:0] state_word = memory_read32(araddr[m] + 40'd28);
            automatic int unsigned state_beats = 2 * (int'(state_word[13:8]) + 1);
            automatic stream_pass_t pass = '{default: 0};
            if (stream_described < stream_passes.size()) pass = stream_passes[stream_described];
            pass.pass_id = memory_read32(araddr[m] + 40'd88);
            pass.state_low = {state_word[7:0], memory_read32(araddr[m] + 40'd24)};
            pass.state_high = pass.state_low + addr_t'(32 * state_beats);
            pass.beats_missing = (128'd1 << state_beats) - 128'd1;
            pass.posted = stream_ring_tail;
            pass.fetched = stream_clock;
            if (stream_described < stream_passes.size()) stream_passes[stream_described] = pass;
            else stream_passes.push_back(pass);
            stream_described++;
          end
        end
        if (rvalid[m] && rready[m] && rid[m] == AXI_ID_CMD && stream_reads[m].size() != 0) begin
          stream_table_beat(stream_reads[m][0] + addr_t'(32 * stream_read_beat[m]));
          stream_read_beat[m]++;
          if (rlast[m]) begin
            void'(stream_reads[m].pop_front());
            stream_read_beat[m] = 0;
          end
        end
      end

      // TREADY and handshakes against the pass that takes beats
      if (tri_tready) begin
        if (stream_current >= stream_passes.size()) stream_passes.push_back('{default: 0});
        if (stream_passes[stream_current].first_ready == 0)
          stream_passes[stream_current].first_ready = stream_clock;
        if (!stream_open()) stream_closed_ready();
        if (tri_tvalid) begin
          if (stream_passes[stream_current].beats == 0)
            stream_passes[stream_current].first_beat = stream_clock;
          stream_passes[stream_current].beats++;
          if (tri_tlast) begin
            stream_passes[stream_current].last_beat = stream_clock;
            stream_current++;
          end
        end
      end
    end
  end

  // Check the stream rule from here on, for the passes whose descriptors are read from now
  function automatic void stream_rule_arm();
    stream_rule_on = 1;
    stream_rule_first = stream_described;
    stream_early_beats = 0;
    stream_early_ready = 0;
  endfunction

  function automatic void stream_rule_disarm();
    stream_rule_on = 0;
  endfunction

  // Give the clocks of each pass fetched since the last report, counted from the RING_TAIL write
  // that posted it
  function automatic void stream_rule_report(string what);
    if (!stream_rule_on) fail("stream", $sformatf("%s: the stream rule was not armed", what));
    if (stream_described <= stream_rule_first)
      fail("stream", $sformatf("%s: no descriptor read seen", what));
    for (int k = stream_rule_first; k < stream_described; k++) begin
      stream_pass_t pass = stream_passes[k];
      longint signed posted = longint'(pass.posted);
      if (pass.beats == 0 || pass.loaded == 0) begin
        fail("stream", $sformatf("%s: %s: %0d beats taken, state table %0s", what,
             stream_pass_name(k), pass.beats, pass.loaded ? "read" : "not read in full"));
        continue;
      end
      note("stream", $sformatf(
           "%s: %s: from its RING_TAIL write, descriptor read (AR) in clock %0d, state table read in full (last R) in %0d, TREADY high from %0d, first beat taken in %0d, TLAST in %0d; %0d beats, %0d taken and %0d clocks of TREADY high before the pass opened",
           what, stream_pass_name(k), longint'(pass.fetched) - posted,
           longint'(pass.loaded) - posted, longint'(pass.first_ready) - posted,
           longint'(pass.first_beat) - posted, longint'(pass.last_beat) - posted, pass.beats,
           pass.early_beats, pass.early_ready));
    end
    stream_rule_first = stream_described;
  endfunction

  // A beat offered in the first cycle after the latest reset, and when its pass took it
  function automatic void stream_reset_report(string what);
    if (!stream_first_cycle_valid)
      fail("stream", $sformatf("%s: no beat offered in the first cycle after reset", what));
    if (stream_described == 0 || stream_passes[0].beats == 0) begin
      fail("stream", $sformatf("%s: the beat offered after reset was not taken", what));
      return;
    end
    note("stream", $sformatf(
         "%s: the beat offered from the first cycle after reset was taken %0d clocks after it, %0d after the RING_TAIL write and %0d after its pass's state table was read in full",
         what, longint'(stream_passes[0].first_beat) - longint'(stream_reset_end),
         longint'(stream_passes[0].first_beat) - longint'(stream_passes[0].posted),
         longint'(stream_passes[0].first_beat) - longint'(stream_passes[0].loaded)));
  endfunction

  // The strip pass of top_strip_latency_restart on a block just out of the power-up reset, idle
  // for 6,000 clocks after a frame pass, and just after ABORT_DONE
  task automatic test_strip_start_idle();
    longint unsigned abort_clock;
    setup_ring();
    checks_restart_setup();
    stream_rule_arm();
    note("start", "memory 100 clocks for reads and writes, READY always high, shader 20 to 60 clocks, strip beats sent from the RING_TAIL write on");

    // Just out of the power-up reset
    checks_restart_strip("after the power-up reset", checks_reset_end, "the first cycle after reset");
    stream_rule_report("after the power-up reset");

    // Idle for 6,000 clocks after a frame pass
    checks_restart_frame("before the idle time");
    repeat (6000) @(posedge clk);
    checks_restart_strip("6,000 clocks after a frame pass", checks_clock, "the end of the idle time");
    stream_rule_report("6,000 clocks after a frame pass");

    // Right after ABORT_DONE
    checks_abort_render(abort_clock);
    checks_restart_strip("after ABORT_DONE", abort_clock, "the access phase of the ABORT write");
    stream_rule_report("after ABORT_DONE");
    stream_rule_disarm();
  endtask

  // Two frame passes of 128 x 128 and the strip pass of top_strip_latency_restart posted
  // together, the strip pass's beats right behind the second frame pass's TLAST. Its descriptor
  // can be read only once the first frame pass frees its pass copy.
  task automatic test_strip_start_queued();
    stream_beat_t frame[$];
    int unsigned lasts = last_beats_accepted + 3;
    logic [31:0] done_before;
    setup_ring();
    checks_restart_setup();
    shader.latency_min = 64;
    shader.latency_max = 256;

    // Frame passes of one RGBA8 target without depth, then the strip pass
    group_size = 3;
    for (int k = 0; k < 2; k++) begin
      frame.delete();
      group_pass[k] = pass_builder::make_pass(128, 128, 0, 0, 0);
      foreach (group_states[k][s]) group_states[k][s] = default_state();
      random_scene(random, 150, 128, 128, 20, 800, 1, frame);
      group_beats[k] = frame;
    end
    checks_restart_strip_plan(2, 3);
    group_pass[2] = plan_pass;
    group_states[2] = plan_states;
    group_beats[2] = plan_beats;
    for (int k = 0; k < 3; k++) group_place(k);
    plan_pass = group_pass[2];
    note("start", "two frame passes of 128 x 128 (16x16 tiles, one RGBA8 target, no depth, 150 triangles of 20 to 800 pixels) and a strip pass of 960 x 32 (two 60-tile strips, three triangles each), posted by one RING_TAIL write with every beat sent back to back; memory 100 clocks for reads and writes, READY always high, shader 64 to 256 clocks");

    // Every pass at once, with the strip latency logs on
    checks_strip_log_start();
    register_read(REG_PASS_DONE_COUNT, done_before);
    stream_rule_arm();
    submit_group();
    finish_group(lasts, done_before, 0);
    void'(check_lists(group_pass[2]));
    stream_rule_report("frame, frame, strip");
    stream_rule_disarm();
    if (stream_described != 3) begin
      fail("start", $sformatf("%0d descriptor reads since reset, expected 3", stream_described));
      return;
    end

    // Strip latency, also from the second frame pass's TLAST
    if (checks_strip_figures("strip pass behind two frame passes", stream_passes[1].last_beat,
                             "the second frame pass's TLAST"))
      measure("strip_latency");
  endtask

  task automatic strip_start_steps(string name);
    case (name)
      "strip_start_idle": test_strip_start_idle();
      default: test_strip_start_queued();
    endcase
  endtask
