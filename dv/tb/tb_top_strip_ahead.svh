// Strip binning far ahead of rendering

  function automatic bit strip_ahead_test(string name);
    return name == "strip_far_ahead" || name == "strip_far_ahead_depth";
  endfunction

  // First list write and first target store of every strip, as requests on the memory model's
  // clock. Each list line belongs to the strip given in line_strip.
  function automatic void strip_ahead_scan(ref write_record_t log[$], ref int unsigned line_strip[addr_t],
                                           ref longint unsigned first_list[$],
                                           ref longint unsigned first_store[$]);
    addr_t base = plan_pass.target_base[0];
    addr_t limit = base + addr_t'(plan_pass.target_pitch[0] * plan_pass.height);
    foreach (log[i]) begin
      if (log[i].id == AXI_ID_STORE && log[i].addr >= base && log[i].addr < limit) begin
        int unsigned strip = int'((log[i].addr - base) / addr_t'(plan_pass.target_pitch[0])) / 16;
        if (log[i].request_cycle < first_store[strip]) first_store[strip] = log[i].request_cycle;
      end else if (log[i].id == AXI_ID_BIN || log[i].id == AXI_ID_FLUSH) begin
        for (int beat = 0; beat <= log[i].len; beat++) begin
          addr_t line = log[i].addr + addr_t'(32 * beat);
          if (line_strip.exists(line) && log[i].request_cycle < first_list[line_strip[line]])
            first_list[line_strip[line]] = log[i].request_cycle;
        end
      end
    end
  endfunction

  // Clocks from a strip's end_of_strip handshake to a later event, or -1 without one
  function automatic longint signed strip_ahead_after(longint unsigned event_cycle, int strip);
    if (event_cycle == '1) return -1;
    return longint'(event_cycle) - longint'(strip_end_cycles[strip]);
  endfunction

  // 64 strips of 60 tiles, each with one small triangle in each of its first three tiles (RGBA8
  // stored linear, no depth) or first six tiles (RGBA8 and D24S8 stored), all beats sent at once
  task automatic strip_ahead_steps(string name);
    bit depth = name == "strip_far_ahead_depth";
    int unsigned strips = 64;
    int unsigned triangles = depth ? 6 : 3;
    longint unsigned held_before;
    longint unsigned latencies[$];
    longint unsigned first_list[$];
    longint unsigned first_store[$];
    int unsigned line_strip[addr_t];
    longint unsigned worst = 0;
    int unsigned worst_strip = 0;
    longint unsigned total = 0;
    int unsigned late = 0;
    string conditions;

    // Plan the pass and its logs
    setup_ring();
    checks_restart_setup();
    checks_restart_strip_plan(strips, triangles);
    if (depth) begin
      plan_pass.depth_format = 1;
      mode_builder::finish_layout(plan_pass);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func = 1;
      plan_states[0].depth_write = 1;
    end
    plan_lists = 0;
    strip_log_start();
    conditions = $sformatf(
        "%0d strips of 60 16x16 tiles, %0d one-tile triangles per strip sent back to back, %0s stored linear, memory 100 clocks, READY high, shader 20 to 60 clocks",
        strips, triangles, depth ? "RGBA8 and D24S8" : "RGBA8 without depth");
    note("strip_ahead", conditions);

    // Run the pass, then check its lists and images against the model
    held_before = closure_stream_held;
    execute_plan();
    void'(check_lists(plan_pass));
    if (strip_end_cycles.size() != strips) begin
      fail("strip_ahead", $sformatf("%0d end_of_strip handshakes, expected %0d",
           strip_end_cycles.size(), strips));
      return;
    end
    note("strip_ahead", $sformatf(
         "end_of_strip handshakes over %0d clocks, TREADY low for %0d clocks while a beat was offered, PASS_DONE seen %0d clocks after the first end_of_strip",
         strip_end_cycles[strips-1] - strip_end_cycles[0], closure_stream_held - held_before,
         gen_memory[0].memory.cycle - strip_end_cycles[0]));

    // Find each strip's first list write and first store
    for (int strip = 0; strip < strips; strip++) begin
      bit lines[addr_t];
      scoreboard::domain_lines(plan_pass, strip, lines);
      foreach (lines[line]) line_strip[line] = strip;
      first_list.push_back('1);
      first_store.push_back('1);
    end
    strip_ahead_scan(gen_memory[0].memory.write_log, line_strip, first_list, first_store);
    strip_ahead_scan(gen_memory[1].memory.write_log, line_strip, first_list, first_store);

    // Latency of every strip, against the specification's 320
    strip_each_latency(latencies);
    foreach (latencies[strip]) begin
      note("strip_ahead", $sformatf(
           "strip %0d: end_of_strip taken %0d clocks after strip 0's, first list write %0d and first store %0d clocks after it, latency %0d",
           strip, strip_end_cycles[strip] - strip_end_cycles[0],
           strip_ahead_after(first_list[strip], strip), strip_ahead_after(first_store[strip], strip),
           latencies[strip]));
      if (latencies[strip] > 320) begin
        target_miss("strip_latency", $sformatf(
                    "strip %0d acknowledged %0d clocks after its end_of_strip handshake, above 320",
                    strip, latencies[strip]));
        late++;
      end
      if (latencies[strip] > worst) begin
        worst = latencies[strip];
        worst_strip = strip;
      end
      total += latencies[strip];
    end
    note("strip_latency", $sformatf(
         "worst %0d clocks (strip %0d), mean %0.1f over %0d strips, %0d strips above 320 (%0s)",
         worst, worst_strip, $itor(total) / $itor(strips), strips, late, conditions));
    gen_memory[0].memory.log_writes = 0;
    gen_memory[1].memory.log_writes = 0;
  endtask
