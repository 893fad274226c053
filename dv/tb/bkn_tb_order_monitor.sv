// Quad ordering monitor

module bkn_tb_order_monitor
  import bkn_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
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
    input retire_beat_t   [LANES-1:0] i_retire_beat
);

  import bkn_tb_pkg::*;

  typedef struct {
    int unsigned     lane;
    longint unsigned position;
    int unsigned     targets;
    bit              late;
    bit              credit_seen;
    bit              credit_taken;
    int unsigned     beats_returned;
    int unsigned     beats_retired;
    longint unsigned first_return;
    longint unsigned last_return;
    longint unsigned retire_edge;
    longint unsigned last_beat_edge;
    logic [15:0]     mask;
    longint signed   turn_edge;
    bit              credits_back;
    longint unsigned beat_return[4];
    longint unsigned beat_entry[4];
    bit              beat_entered[4];
  } quad_record_t;

  // A parked beat that has entered retire, kept for the count of beats ahead of later ones
  typedef struct {
    longint unsigned id;
    int unsigned     target;
    longint unsigned ready;
    bit              woken;
    longint unsigned entry;
  } parked_beat_t;

  // Parked beats kept per lane for the count
  int unsigned history_depth = 4000;

  // Quads that took credits, whose turn came at the given clock
  typedef struct {
    longint unsigned id;
    longint unsigned since;
  } give_back_t;

  give_back_t give_back_queue[$];

  // Dispatch is quiet when no quad has been taken for this many clocks
  int unsigned quiet_clocks = 400;

  // Pass copy of each primitive slot, so that two passes' quads at one position stay apart
  copy_t slot_copy[PRIM_SLOTS];

  // A quad behind more pending quads than this is dependent whatever its mask
  localparam int unsigned WINDOW = 16;

  // Quads in flight and, per position, the quads not yet returned or not yet retired, and the
  // coverage since the position was last free
  quad_record_t records[longint unsigned];
  logic [15:0] coverage[longint unsigned];
  longint unsigned lane_tag[LANES][int unsigned];
  longint unsigned unreturned[longint unsigned][$];
  longint unsigned unretired[longint unsigned][$];
  parked_beat_t parked_history[LANES][$];
  longint unsigned next_id = 0;
  longint unsigned edge_count = 0;
  longint unsigned last_dispatch = 0;

  // Credits seen at the ports and credits from the retire notices
  int unsigned credits_lower = 0;
  int unsigned credits_exact = 0;

  // Figures of a step
  int unsigned max_credits_lower;
  int unsigned max_credits_exact;
  longint unsigned credits_sum;
  longint unsigned credits_clocks;
  int unsigned quads_taken;
  int unsigned quads_parked;
  int unsigned returns_seen;
  bit first_quiet_seen;
  int unsigned first_quiet_credits;
  int unsigned first_quiet_quads;
  int unsigned woken_measured;
  longint unsigned worst_wake_delay;
  int unsigned worst_wake_ahead;
  longint signed worst_wake_slack;
  int unsigned worst_slack_ahead;
  longint unsigned worst_slack_delay;
  int unsigned credits_given_back;
  int unsigned order_errors;

  function automatic void clear_figures();
    max_credits_lower = credits_lower;
    max_credits_exact = credits_exact;
    credits_sum = 0;
    credits_clocks = 0;
    quads_taken = 0;
    quads_parked = 0;
    returns_seen = 0;
    first_quiet_seen = 0;
    first_quiet_credits = 0;
    first_quiet_quads = 0;
    woken_measured = 0;
    worst_wake_delay = 0;
    worst_wake_ahead = 0;
    worst_wake_slack = 1 << 30;
    worst_slack_ahead = 0;
    worst_slack_delay = 0;
    credits_given_back = 0;
    order_errors = 0;
  endfunction

  initial clear_figures();

  // The specification's bound from a parked beat becoming ready to its entry into retire
  function automatic longint unsigned wake_bound(int unsigned beats_ahead);
    return 64 * (beats_ahead + 1) + 6;
  endfunction

  function automatic void order_error(string message);
    order_errors++;
    fail("order", message);
  endfunction

  function automatic void take(int unsigned lane, quad_dispatch_t quad);
    quad_record_t record;
    longint unsigned id = next_id++;
    longint unsigned position = {slot_copy[quad.prim_slot], quad.qx, quad.qy};
    record.lane = lane;
    record.position = position;
    record.targets = quad.targets_m1 + 1;
    record.late = quad.late;
    record.beats_returned = 0;
    record.beats_retired = 0;
    record.first_return = 0;
    record.last_return = 0;
    record.retire_edge = 0;
    record.last_beat_edge = 0;
    record.credits_back = 0;
    record.beat_return = '{0, 0, 0, 0};
    record.beat_entry = '{0, 0, 0, 0};
    record.beat_entered = '{0, 0, 0, 0};

    // A quad takes credits when it is dependent: earlier quads are pending and its mask meets the
    // coverage, or more than the window of them are pending. An earlier quad still in the shader
    // array is surely pending, so such a quad surely takes credits. Pending is taken from the
    // retire notices here, a few clocks shorter than at the tile buffer, so the count of
    // dependent quads can fall short of PERF_PARKED but never exceed it.
    record.mask = quad.mask;
    record.turn_edge = -1;
    if (!unretired.exists(position) || unretired[position].size() == 0) begin
      record.credit_taken = 0;
      record.turn_edge = edge_count;
      coverage[position] = quad.mask;
    end else begin
      record.credit_taken = unretired[position].size() > WINDOW || (coverage[position] & quad.mask) != 0;
      coverage[position] |= quad.mask;
    end
    record.credit_seen = record.credit_taken && unreturned.exists(position) && unreturned[position].size() != 0;
    if (record.credit_seen) credits_lower += record.targets;
    if (record.credit_taken) begin
      credits_exact += record.targets;
      quads_parked++;
    end
    unreturned[position].push_back(id);
    unretired[position].push_back(id);
    records[id] = record;
    lane_tag[lane][quad.tag] = id;
    quads_taken++;
    last_dispatch = edge_count;
  endfunction

  function automatic void returned(int unsigned lane, quad_return_t beat);
    longint unsigned id;
    longint unsigned position;
    if (!lane_tag[lane].exists(beat.tag)) return;
    id = lane_tag[lane][beat.tag];
    position = records[id].position;
    if (records[id].beats_returned < 4) records[id].beat_return[records[id].beats_returned] = edge_count;
    records[id].beats_returned++;
    if (records[id].beats_returned == 1) records[id].first_return = edge_count;
    if (records[id].beats_returned < records[id].targets) return;
    records[id].last_return = edge_count;
    returns_seen++;

    // Quads leave the unreturned list once they and every earlier quad at the position are back.
    // A quad whose earlier quads are all back may give its credits back before it returns itself,
    // so its credits are no longer surely in use.
    while (unreturned[position].size() != 0 &&
           records[unreturned[position][0]].beats_returned == records[unreturned[position][0]].targets)
    begin
      longint unsigned done = unreturned[position].pop_front();
      if (records[done].credit_seen) begin
        credits_lower -= records[done].targets;
        records[done].credit_seen = 0;
      end
    end
    if (unreturned[position].size() != 0 && records[unreturned[position][0]].credit_seen) begin
      credits_lower -= records[unreturned[position][0]].targets;
      records[unreturned[position][0]].credit_seen = 0;
    end
  endfunction

  // A beat parks at the end of its second clock after the return and enters retire one clock later
  // when it goes straight. It is ready once it has parked and its quad's turn has come, the retire
  // of the last earlier quad at its position, and a wake in the clock of a park puts the woken
  // beats ahead of it.
  function automatic bit ready_of(longint unsigned id, int unsigned target, output longint unsigned ready,
                                  output bit woken);
    longint unsigned wake_edge = 0;
    // A quad without credits can retire before its turn, and then it never parked
    if (records[id].turn_edge >= 0) wake_edge = longint'(records[id].turn_edge);
    else if (records[id].credit_taken) return 0;
    ready = records[id].beat_return[target] + 2;
    woken = wake_edge > ready;
    if (woken) ready = wake_edge;
    return 1;
  endfunction

  // Count the ready parked beats ahead of a beat, which must enter retire at least three clocks
  // after it became ready, because a pick in the ready clock enters two clocks later
  function automatic int unsigned count_ahead(int unsigned lane, longint unsigned id, int unsigned target,
                                              longint unsigned ready, bit woken);
    int unsigned ahead = 0;
    foreach (parked_history[lane][i]) begin
      parked_beat_t other = parked_history[lane][i];
      if (other.entry < ready + 3) continue;
      if (other.id == id) begin
        if (other.target < target) ahead++;
      end else if (other.ready < ready || (other.ready == ready && other.woken && !woken)) begin
        ahead++;
      end
    end

    // Beats still waiting, including those without samples, which leave no retire beat
    foreach (lane_tag[lane][tag]) begin
      longint unsigned other = lane_tag[lane][tag];
      if (other == id) continue;
      for (int unsigned beat = 0; beat < records[other].beats_returned && beat < 4; beat++) begin
        longint unsigned other_ready;
        bit other_woken;
        if (records[other].beat_entered[beat]) continue;
        if (!ready_of(other, beat, other_ready, other_woken)) continue;
        if (other_ready < ready || (other_ready == ready && other_woken && !woken)) ahead++;
      end
    end
    return ahead;
  endfunction

  // Check a parked beat against the bound when it enters retire
  function automatic void beat_entered(int unsigned lane, int unsigned tag, longint unsigned id,
                                      int unsigned target, bit seen);
    longint unsigned ready;
    bit woken;
    int unsigned ahead;
    longint unsigned delay;
    longint signed slack;
    records[id].beat_entered[target] = 1;
    records[id].beat_entry[target] = edge_count;
    if (edge_count <= records[id].beat_return[target] + 3) return;
    if (!ready_of(id, target, ready, woken)) begin
      if (!seen) return;
      order_error($sformatf("lane %0d tag %0d target %0d entered retire before its turn", lane, tag,
                            target));
      return;
    end
    // Keep a beat seen only at its quad's retire notice, with that clock as its latest entry
    if (!seen) begin
      parked_history[lane].push_back('{id: id, target: target, ready: ready, woken: woken, entry: edge_count});
      return;
    end

    ahead = count_ahead(lane, id, target, ready, woken);
    delay = edge_count - ready;
    slack = longint'(wake_bound(ahead)) - longint'(delay);
    woken_measured++;
    if (delay > worst_wake_delay) begin
      worst_wake_delay = delay;
      worst_wake_ahead = ahead;
    end
    if (slack < worst_wake_slack) begin
      worst_wake_slack  = slack;
      worst_slack_ahead = ahead;
      worst_slack_delay = delay;
    end
    if (slack < 0)
      order_error($sformatf(
                  "lane %0d tag %0d target %0d entered retire %0d cycles after it became ready, above %0d for %0d beats ahead",
                  lane,
                  tag,
                  target,
                  delay,
                  wake_bound(
                      ahead
                  ),
                  ahead
                  ));
    parked_history[lane].push_back('{id: id, target: target, ready: ready, woken: woken, entry: edge_count});
    if (parked_history[lane].size() > history_depth) void'(parked_history[lane].pop_front());
  endfunction

  function automatic void beat_retired(int unsigned lane, retire_beat_t beat);
    longint unsigned id;
    if (!lane_tag[lane].exists(beat.tag)) return;
    id = lane_tag[lane][beat.tag];
    records[id].beats_retired++;
    records[id].last_beat_edge = edge_count;
    if (beat.target < records[id].beats_returned && !records[id].beat_entered[beat.target])
      beat_entered(lane, beat.tag, id, beat.target, 1);
  endfunction

  function automatic void retired(int unsigned lane, retire_t notice);
    longint unsigned id;
    longint unsigned position;
    quad_record_t record;
    if (!lane_tag[lane].exists(notice.tag)) begin
      order_error($sformatf("lane %0d retire of tag %0d, which is not in flight", lane, notice.tag));
      return;
    end
    id = lane_tag[lane][notice.tag];
    record = records[id];
    position = record.position;
    if (record.beats_returned != record.targets)
      order_error($sformatf(
                  "lane %0d tag %0d retired after %0d of its %0d beats",
                  lane,
                  notice.tag,
                  record.beats_returned,
                  record.targets
                  ));
    // Only quads of disjoint coverage may pass each other, and a quad with credits passes none
    foreach (unretired[position][i]) begin
      longint unsigned earlier = unretired[position][i];
      if (earlier == id) break;
      if ((records[earlier].mask & record.mask) != 0 || record.credit_taken)
        order_error($sformatf(
                    "lane %0d tag %0d at quad (%0d, %0d) retired ahead of an earlier quad there (masks %04h and %04h%0s)",
                    lane,
                    notice.tag,
                    position[2*QUAD_COORD_WIDTH-1:QUAD_COORD_WIDTH],
                    position[QUAD_COORD_WIDTH-1:0],
                    records[earlier].mask,
                    record.mask,
                    record.credit_taken ? ", with credits" : ""
                    ));
    end
    foreach (unretired[position][i]) begin
      if (unretired[position][i] == id) begin
        unretired[position].delete(i);
        break;
      end
    end
    if (record.credit_taken && !record.credits_back) credits_exact -= record.targets;

    // Beats without samples enter retire unseen, the last one with the retire notice
    for (int unsigned target = 0; target < record.targets && target < 4; target++) begin
      if (!records[id].beat_entered[target])
        beat_entered(lane, notice.tag, id, target, target + 1 == record.targets);
    end

    records[id].retire_edge = edge_count;
    lane_tag[lane].delete(notice.tag);
    records.delete(id);

    // The turn of the next quad comes when every earlier quad has retired. It gives its credits
    // back if none of its beats has returned by the clock after that.
    if (unretired[position].size() != 0 && records[unretired[position][0]].turn_edge < 0) begin
      longint unsigned next = unretired[position][0];
      records[next].turn_edge = edge_count;
      if (records[next].credit_taken) give_back_queue.push_back('{id: next, since: edge_count});
    end
  endfunction

  function automatic void check_give_back();
    give_back_t waiting[$];
    foreach (give_back_queue[i]) begin
      give_back_t item = give_back_queue[i];
      if (edge_count <= item.since + 1) begin
        waiting.push_back(item);
      end else if (records.exists(item.id) && !records[item.id].credits_back &&
                   (records[item.id].beats_returned == 0 || records[item.id].first_return > item.since + 1)) begin
        records[item.id].credits_back = 1;
        credits_exact -= records[item.id].targets;
        credits_given_back += records[item.id].targets;
      end
    end
    give_back_queue = waiting;
  endfunction

  function automatic void reset_state();
    records.delete();
    unreturned.delete();
    unretired.delete();
    coverage.delete();
    foreach (lane_tag[lane]) lane_tag[lane].delete();
    foreach (parked_history[lane]) parked_history[lane].delete();
    give_back_queue.delete();
    credits_lower = 0;
    credits_exact = 0;
  endfunction

  always @(posedge i_clk) begin
    edge_count++;
    if (!i_rst_n) begin
      reset_state();
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_retire_beat_valid[lane]) beat_retired(lane, i_retire_beat[lane]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_retire_valid[lane]) retired(lane, i_retire[lane]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_ret_valid[lane]) returned(lane, i_ret[lane]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_quad_valid[lane] && i_quad_ready[lane]) take(lane, i_quad[lane]);
      end
      if (i_prim_valid && i_prim_ready) slot_copy[i_prim.slot] = i_prim.copy;
      check_give_back();

      // An abort's clear drops the quads that have not retired, parked beats included
      if (i_clear) reset_state();

      // Credits never exceed the pool, and the first quiet dispatch side shows the pool short
      if (credits_lower > max_credits_lower) max_credits_lower = credits_lower;
      if (credits_exact > max_credits_exact) max_credits_exact = credits_exact;

      // Mean credits over the clocks with quads in flight
      if (records.size() != 0) begin
        credits_sum += credits_exact;
        credits_clocks++;
      end
      if (credits_lower > PARK_CREDITS)
        order_error($sformatf(
                    "%0d credits surely in use, above the %0d of the pool", credits_lower, PARK_CREDITS
                    ));
      if (!first_quiet_seen && returns_seen == 0 && quads_taken != 0 &&
          edge_count - last_dispatch >= quiet_clocks) begin
        first_quiet_seen = 1;
        first_quiet_credits = credits_lower;
        first_quiet_quads = quads_taken;
      end
    end
  end

endmodule
