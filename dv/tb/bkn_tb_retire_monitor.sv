// Return to tile buffer latency monitor

module bkn_tb_retire_monitor
  import bkn_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic           [LANES-1:0] i_quad_valid,
    input logic           [LANES-1:0] i_quad_ready,
    input quad_dispatch_t [LANES-1:0] i_quad,
    input logic                       i_prim_valid,
    input logic                       i_prim_ready,
    input prim_planes_t               i_prim,
    input logic           [LANES-1:0] i_ret_valid,
    input quad_return_t   [LANES-1:0] i_ret,
    input logic           [LANES-1:0] i_retire_valid,
    input retire_t        [LANES-1:0] i_retire,
    input logic           [LANES-1:0] i_retire_beat_valid,
    input retire_beat_t   [LANES-1:0] i_retire_beat,
    input logic           [LANES-1:0] i_color_wr_en
);

  import bkn_tb_pkg::*;

  // Kind of a quad at dispatch, by the specification's rule
  typedef enum {
    QUAD_FREE,
    QUAD_INDEPENDENT,
    QUAD_DEPENDENT
  } quad_kind_e;

  typedef struct {
    longint unsigned position;
    int unsigned     targets;
    bit              late;
    quad_kind_e      kind;
    bit              written;
    int unsigned     beats_returned;
    longint unsigned last_return;
    longint unsigned last_write;
    bit              write_seen;
    bit              last_entered;
  } quad_record_t;

  // More pending quads than this make a quad dependent whatever its mask
  localparam int unsigned WINDOW = 16;

  // Blend writes a beat's first colour word this many clocks after the beat enters it, and its
  // further words in the clocks after that
  localparam int unsigned BLEND_WRITE = 5;

  // Retire beat of a lane, kept until its last word's clock has passed
  typedef struct {
    longint unsigned id;
    bit              last;
    longint unsigned entry;
  } beat_entry_t;

  // Set by a test whose passes give every retire beat the same interval, in colour words. Free
  // quads are always held to 10 cycles, independent ones only with check_independent set.
  bit active = 0;
  int unsigned words_per_beat = 1;
  bit check_independent = 1;

  copy_t slot_copy[PRIM_SLOTS];
  quad_record_t records[longint unsigned];
  longint unsigned lane_tag[LANES][int unsigned];
  longint unsigned pending[longint unsigned][$];
  longint unsigned released[longint unsigned][$];
  logic [15:0] coverage[longint unsigned];
  beat_entry_t entered_beats[LANES][$];

  // Retire notices of quads whose last beat may never enter, with their clock
  typedef struct {
    longint unsigned id;
    longint unsigned seen;
  } notice_t;

  notice_t notices[$];
  longint unsigned next_id = 0;
  longint unsigned edge_count = 0;

  // Presentation on each lane: the clock the quad at o_quad was first valid, and the first and
  // handshake clocks of the quad before it
  bit presenting[LANES];
  longint unsigned presented_since[LANES];
  bit ahead_seen[LANES];
  longint unsigned ahead_first[LANES];
  longint unsigned ahead_handshake[LANES];
  longint unsigned decide_earliest[LANES];
  longint unsigned decide_latest[LANES];

  // Figures of a step, early quads in index 0 and late ones in index 1, for free quads and apart
  // for independent ones
  int unsigned measured[2];
  int unsigned independent[2];
  longint unsigned worst_independent[2];
  longint unsigned total_independent[2];
  longint unsigned worst[2];
  longint unsigned worst_entry[2];
  longint unsigned total[2];
  int unsigned left_out;
  int unsigned not_written;
  longint unsigned entry_to_write_min;
  longint unsigned entry_to_write_max;
  int unsigned stray_writes;

  function automatic void clear_figures();
    measured = '{0, 0};
    independent = '{0, 0};
    worst_independent = '{0, 0};
    total_independent = '{0, 0};
    worst = '{0, 0};
    worst_entry = '{0, 0};
    total = '{0, 0};
    left_out = 0;
    not_written = 0;
    entry_to_write_min = '1;
    entry_to_write_max = 0;
    stray_writes = 0;
  endfunction

  initial clear_figures();

  function automatic void reset_state();
    records.delete();
    pending.delete();
    released.delete();
    coverage.delete();
    foreach (lane_tag[lane]) lane_tag[lane].delete();
    foreach (entered_beats[lane]) entered_beats[lane].delete();
    notices.delete();
  endfunction

  // Count the quads pending at a position in a clock. A quad released in that clock still counts.
  function automatic int unsigned pending_at(longint unsigned position, longint unsigned clock);
    int unsigned count = 0;
    if (pending.exists(position)) count = pending[position].size();
    if (released.exists(position)) foreach (released[position][i]) if (released[position][i] >= clock) count++;
    return count;
  endfunction

  // The kind is decided in a clock between earliest and latest that the ports do not show, so a
  // quad is measured only when no clock of the window makes it dependent. Later quads take the
  // coverage of the window's first clock, which is never smaller than that of a later one. A
  // measured quad counts as free when nothing is pending in the window's last clock.
  function automatic void take(int unsigned lane, quad_dispatch_t quad, longint unsigned earliest,
                               longint unsigned latest);
    quad_record_t record;
    longint unsigned id = next_id++;
    int unsigned ahead;
    record.position = {slot_copy[quad.prim_slot], quad.qx, quad.qy};
    record.targets = quad.targets_m1 + 1;
    record.late = quad.late;
    record.written = 0;
    record.beats_returned = 0;
    record.last_return = 0;
    record.last_write = 0;
    record.write_seen = 0;
    record.last_entered = 0;
    ahead = pending_at(record.position, earliest);
    if (ahead == 0) begin
      record.kind = QUAD_FREE;
      coverage[record.position] = quad.mask;
    end else begin
      if (ahead > WINDOW || (coverage[record.position] & quad.mask) != 0) record.kind = QUAD_DEPENDENT;
      else if (pending_at(record.position, latest) == 0) record.kind = QUAD_FREE;
      else record.kind = QUAD_INDEPENDENT;
      coverage[record.position] |= quad.mask;
    end
    pending[record.position].push_back(id);

    // Drop releases before the window, because a later quad's window starts after this one's
    while (released.exists(record.position) && released[record.position].size() != 0 &&
           released[record.position][0] < earliest)
      void'(released[record.position].pop_front());
    if (quad.interval != words_per_beat) begin
      fail("retire", $sformatf("lane %0d tag %0d has interval %0d; the latency monitor needs %0d",
                               lane, quad.tag, quad.interval, words_per_beat));
      active = 0;
    end
    records[id] = record;
    lane_tag[lane][quad.tag] = id;
  endfunction

  function automatic void returned(int unsigned lane, quad_return_t beat);
    longint unsigned id;
    if (!lane_tag[lane].exists(beat.tag)) return;
    id = lane_tag[lane][beat.tag];
    records[id].beats_returned++;
    if (records[id].beats_returned == records[id].targets) records[id].last_return = edge_count;
  endfunction

  function automatic void entered(int unsigned lane, retire_beat_t beat);
    if (!lane_tag[lane].exists(beat.tag)) begin
      fail("retire", $sformatf("lane %0d retire beat of tag %0d, which is not in flight", lane,
                               beat.tag));
      return;
    end
    entered_beats[lane].push_back('{id: lane_tag[lane][beat.tag], last: beat.last, entry: edge_count});
    if (beat.last) records[lane_tag[lane][beat.tag]].last_entered = 1;
  endfunction

  // A colour write belongs to the latest beat of its lane that entered BLEND_WRITE or more clocks
  // before it, because beats enter at least their interval apart. A beat whose samples were all
  // discarded or failed the late test writes nothing.
  function automatic void written(int unsigned lane);
    int index = -1;
    beat_entry_t beat;
    foreach (entered_beats[lane][i]) if (entered_beats[lane][i].entry + BLEND_WRITE <= edge_count) index = i;
    if (index < 0) begin
      stray_writes++;
      fail("retire", $sformatf("lane %0d colour write with no retire beat 5 clocks before it", lane));
      return;
    end
    beat = entered_beats[lane][index];
    if (edge_count - beat.entry < entry_to_write_min) entry_to_write_min = edge_count - beat.entry;
    if (edge_count - beat.entry > entry_to_write_max) entry_to_write_max = edge_count - beat.entry;
    if (!beat.last || !records.exists(beat.id)) return;
    records[beat.id].last_write = edge_count;
    records[beat.id].write_seen = 1;
  endfunction

  // Release the written quads at the head of a position. They were last pending in the clock
  // before this edge.
  function automatic void drain(longint unsigned position);
    while (pending[position].size() != 0 && records[pending[position][0]].written) begin
      records.delete(pending[position].pop_front());
      released[position].push_back(edge_count - 1);
    end
  endfunction

  // A quad is written once the clock of its last beat's last word has passed
  function automatic void finish(longint unsigned id);
    quad_record_t record = records[id];
    longint unsigned delay;
    records[id].written = 1;
    if (record.kind == QUAD_DEPENDENT) begin
      left_out++;
    end else if (!record.write_seen) begin
      not_written++;
    end else begin
      delay = record.last_write - record.last_return;
      if (record.kind == QUAD_INDEPENDENT) begin
        independent[record.late]++;
        total_independent[record.late] += delay;
        if (delay > worst_independent[record.late]) worst_independent[record.late] = delay;
      end else begin
        measured[record.late]++;
        total[record.late] += delay;
        if (delay > worst[record.late]) worst[record.late] = delay;
      end
      if (delay > 10 && (record.kind == QUAD_FREE || check_independent))
        target_miss("retire_latency", $sformatf(
             "quad at (%0d, %0d), %0s and %0s, reached the tile buffer %0d cycles after its last return, above 10",
             record.position[2*QUAD_COORD_WIDTH-1:QUAD_COORD_WIDTH], record.position[QUAD_COORD_WIDTH-1:0],
             record.late ? "late" : "early", record.kind == QUAD_FREE ? "free" : "independent", delay));
    end
    drain(record.position);
  endfunction

  function automatic void age_beats(int unsigned lane);
    while (entered_beats[lane].size() != 0 &&
           entered_beats[lane][0].entry + BLEND_WRITE + words_per_beat <= edge_count) begin
      beat_entry_t beat = entered_beats[lane].pop_front();
      if (beat.last && records.exists(beat.id) && !records[beat.id].written) begin
        if (beat.entry >= records[beat.id].last_return && records[beat.id].kind != QUAD_DEPENDENT &&
            beat.entry - records[beat.id].last_return > worst_entry[records[beat.id].late])
          worst_entry[records[beat.id].late] = beat.entry - records[beat.id].last_return;
        finish(beat.id);
      end
    end
  endfunction

  // A quad whose last beat had no samples leaves no last retire beat, so its retire notice ends
  // it once any last beat would have entered and written
  function automatic void retired(int unsigned lane, retire_t notice);
    if (lane_tag[lane].exists(notice.tag)) notices.push_back('{id: lane_tag[lane][notice.tag], seen: edge_count});
  endfunction

  function automatic void age_notices();
    while (notices.size() != 0 && notices[0].seen + BLEND_WRITE + words_per_beat + 4 <= edge_count) begin
      notice_t notice = notices.pop_front();
      if (records.exists(notice.id) && !records[notice.id].written && !records[notice.id].last_entered)
        finish(notice.id);
    end
  endfunction

  // Retire beats still within their write clocks at the end of a step
  function automatic int unsigned unwritten();
    int unsigned count = 0;
    foreach (entered_beats[lane]) count += entered_beats[lane].size();
    return count;
  endfunction

  always @(posedge i_clk) begin
    edge_count++;

    // Find the clocks in which dispatch can have decided each accepted quad's kind: the clock
    // before its first presentation, or any clock from the first presentation of a quad ahead
    // that was still waiting for ready then
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_quad_valid[lane]) begin
        if (!presenting[lane]) presented_since[lane] = edge_count;
        decide_latest[lane] = presented_since[lane] - 1;
        decide_earliest[lane] = (ahead_seen[lane] && ahead_handshake[lane] == decide_latest[lane]) ?
            ahead_first[lane] : decide_latest[lane];
      end
    end

    if (!i_rst_n || !active) begin
      reset_state();
    end else begin
      for (int lane = 0; lane < LANES; lane++) if (i_color_wr_en[lane]) written(lane);
      for (int lane = 0; lane < LANES; lane++) age_beats(lane);
      age_notices();
      for (int lane = 0; lane < LANES; lane++)
      if (i_retire_beat_valid[lane]) entered(lane, i_retire_beat[lane]);
      for (int lane = 0; lane < LANES; lane++) if (i_retire_valid[lane]) retired(lane, i_retire[lane]);
      for (int lane = 0; lane < LANES; lane++) if (i_ret_valid[lane]) returned(lane, i_ret[lane]);
      for (int lane = 0; lane < LANES; lane++)
      if (i_quad_valid[lane] && i_quad_ready[lane])
        take(lane, i_quad[lane], decide_earliest[lane], decide_latest[lane]);
    end
    if (i_prim_valid && i_prim_ready) slot_copy[i_prim.slot] = i_prim.copy;

    for (int lane = 0; lane < LANES; lane++) begin
      if (!i_rst_n) begin
        presenting[lane] = 0;
        ahead_seen[lane] = 0;
      end else if (i_quad_valid[lane] && i_quad_ready[lane]) begin
        presenting[lane] = 0;
        ahead_seen[lane] = 1;
        ahead_first[lane] = presented_since[lane];
        ahead_handshake[lane] = edge_count;
      end else begin
        presenting[lane] = i_quad_valid[lane];
      end
    end
  end

endmodule
