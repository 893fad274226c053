// Strip flush trace of tb_top

  // Trace list writer steps for +strip_trace
  typedef struct {
    longint unsigned cycle;
    string           text;
  } strip_trace_event_t;
  strip_trace_event_t strip_trace_events[$];
  bit strip_trace_on = $test$plusargs("strip_trace");
  logic [3:0][2:0] strip_trace_state;

  always @(posedge clk) begin
    if (strip_trace_on && rst_n) begin
      longint unsigned now = gen_memory[0].memory.cycle;
      if (dut.u_list_writer.in_push && dut.u_list_writer.i_bin_hits.kind == BIN_END_STRIP)
        strip_trace_events.push_back('{now, "end token enters the list writer"});
      if (dut.u_list_writer.token_close)
        strip_trace_events.push_back('{now, $sformatf("update stage closes slot %0d",
                                       dut.u_list_writer.cur_slot_r)});
      for (int d = 0; d < 4; d++) begin
        if (dut.u_list_writer.dom_state_r[d] != strip_trace_state[d])
          strip_trace_events.push_back('{now, $sformatf("slot %0d state %0d", d,
                                         dut.u_list_writer.dom_state_r[d])});
        strip_trace_state[d] = dut.u_list_writer.dom_state_r[d];
      end
    end
  end

  // Print one manager's places at a strip end and its writes up to the last response
  function automatic void strip_trace_manager(int strip, int m, ref write_record_t log[$],
                                              input longint unsigned start, longint unsigned stop);
    int unsigned held[16];
    foreach (log[i]) if (log[i].request_cycle <= start && log[i].response_cycle > start) held[log[i].id]++;
    note("trace", $sformatf("strip %0d m%0d places held at the end: bin %0d flush %0d store %0d",
         strip, m, held[AXI_ID_BIN], held[AXI_ID_FLUSH], held[AXI_ID_STORE]));
    foreach (log[i]) begin
      if (log[i].response_cycle > start && log[i].request_cycle < stop)
        note("trace", $sformatf("strip %0d m%0d id %0d 0x%0h len %0d aw %0d b %0d", strip, m,
             log[i].id, log[i].addr, log[i].len + 1, longint'(log[i].request_cycle) - longint'(start),
             longint'(log[i].response_cycle) - longint'(start)));
    end
  endfunction

  // Print each strip's steps and the writes of both managers from its end to its last response
  function automatic void strip_trace_print();
    if (!strip_trace_on) return;
    for (int strip = 0; strip < strip_end_cycles.size(); strip++) begin
      longint unsigned start = strip_end_cycles[strip];
      longint unsigned stop = start + 600;
      foreach (strip_trace_events[i]) begin
        if (strip_trace_events[i].cycle + 60 >= start && strip_trace_events[i].cycle <= stop)
          note("trace", $sformatf("strip %0d %0d %0s", strip,
               longint'(strip_trace_events[i].cycle) - longint'(start), strip_trace_events[i].text));
      end
      strip_trace_manager(strip, 0, gen_memory[0].memory.write_log, start, stop);
      strip_trace_manager(strip, 1, gen_memory[1].memory.write_log, start, stop);
    end
    strip_trace_events.delete();
  endfunction
