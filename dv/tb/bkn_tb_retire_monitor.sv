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
    input logic           [LANES-1:0] i_retire_beat_valid,
    input retire_beat_t   [LANES-1:0] i_retire_beat,
    input logic           [LANES-1:0] i_color_wr_en
);

  import bkn_tb_pkg::*;

  typedef struct {
    longint unsigned position;
    int unsigned     targets;
    bit              late;
    bit              clear_at_dispatch;
    int unsigned     beats_returned;
    longint unsigned last_return;
  } quad_record_t;

  // Retire beat waiting for its colour write, in lane order
  typedef struct {
    longint unsigned id;
    bit              last;
    longint unsigned entry;
  } beat_entry_t;

  // Set by a test whose passes give every retire beat the same interval, in colour words. Only
  // words that hold a sample of the beat's mask are written, sample i of a quad in word
  // i * words / 16.
  bit active = 0;
  int unsigned words_per_beat = 1;

  copy_t slot_copy[PRIM_SLOTS];
  quad_record_t records[longint unsigned];
  longint unsigned lane_tag[LANES][int unsigned];
  int unsigned pending[longint unsigned];
  beat_entry_t waiting[LANES][$];
  longint unsigned next_id = 0;
  longint unsigned edge_count = 0;

  // Figures of a step, early quads in index 0 and late ones in index 1
  int unsigned measured[2];
  longint unsigned worst[2];
  longint unsigned total[2];
  int unsigned left_out;
  longint unsigned entry_to_write_min;
  longint unsigned entry_to_write_max;
  int unsigned stray_writes;

  function automatic void clear_figures();
    measured = '{0, 0};
    worst = '{0, 0};
    total = '{0, 0};
    left_out = 0;
    entry_to_write_min = '1;
    entry_to_write_max = 0;
    stray_writes = 0;
  endfunction

  initial clear_figures();

  function automatic void reset_state();
    records.delete();
    pending.delete();
    foreach (lane_tag[lane]) lane_tag[lane].delete();
    foreach (waiting[lane]) waiting[lane].delete();
  endfunction

  // A quad is pending at its position from its dispatch until its last beat is written
  function automatic void take(int unsigned lane, quad_dispatch_t quad);
    quad_record_t record;
    longint unsigned id = next_id++;
    record.position = {slot_copy[quad.prim_slot], quad.qx, quad.qy};
    record.targets = quad.targets_m1 + 1;
    record.late = quad.late;
    record.clear_at_dispatch = !pending.exists(record.position) || pending[record.position] == 0;
    record.beats_returned = 0;
    record.last_return = 0;
    if (!pending.exists(record.position)) pending[record.position] = 0;
    pending[record.position]++;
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
    int unsigned written_words = 0;
    int unsigned samples_per_word = 16 / words_per_beat;
    if (!lane_tag[lane].exists(beat.tag)) begin
      fail("retire", $sformatf("lane %0d retire beat of tag %0d, which is not in flight", lane,
                               beat.tag));
      return;
    end
    for (int unsigned word = 0; word < words_per_beat; word++)
    if (((beat.mask >> (word * samples_per_word)) & ((1 << samples_per_word) - 1)) != 0)
      written_words++;
    for (int unsigned word = 0; word < written_words; word++)
    waiting[lane].push_back('{id: lane_tag[lane][beat.tag], last: beat.last && word + 1 == written_words,
                              entry: edge_count});
  endfunction

  // Each colour write of a lane belongs to the oldest retire beat of that lane not yet written
  function automatic void written(int unsigned lane);
    beat_entry_t beat;
    quad_record_t record;
    longint unsigned delay;
    if (waiting[lane].size() == 0) begin
      stray_writes++;
      fail("retire", $sformatf("lane %0d colour write with no retire beat waiting", lane));
      return;
    end
    beat = waiting[lane].pop_front();
    if (edge_count - beat.entry < entry_to_write_min) entry_to_write_min = edge_count - beat.entry;
    if (edge_count - beat.entry > entry_to_write_max) entry_to_write_max = edge_count - beat.entry;
    if (!beat.last) return;
    record = records[beat.id];
    pending[record.position]--;
    records.delete(beat.id);
    if (!record.clear_at_dispatch) begin
      left_out++;
      return;
    end
    delay = edge_count - record.last_return;
    measured[record.late]++;
    total[record.late] += delay;
    if (delay > worst[record.late]) worst[record.late] = delay;
    if (delay > 10)
      fail("retire", $sformatf(
           "lane %0d %0s quad at (%0d, %0d) reached the tile buffer %0d cycles after its last return, above 10 (last beat entered retire %0d cycles after the return, %0d words of the lane still waiting)",
           lane, record.late ? "late" : "early",
           record.position[2*QUAD_COORD_WIDTH-1:QUAD_COORD_WIDTH],
           record.position[QUAD_COORD_WIDTH-1:0], delay, longint'(beat.entry) - longint'(record.last_return),
           waiting[lane].size()));
  endfunction

  // Beats that never reached a colour write at the end of a step
  function automatic int unsigned unwritten();
    int unsigned count = 0;
    foreach (waiting[lane]) count += waiting[lane].size();
    return count;
  endfunction

  always @(posedge i_clk) begin
    edge_count++;
    if (!i_rst_n || !active) begin
      reset_state();
    end else begin
      for (int lane = 0; lane < LANES; lane++) if (i_color_wr_en[lane]) written(lane);
      for (int lane = 0; lane < LANES; lane++)
      if (i_retire_beat_valid[lane]) entered(lane, i_retire_beat[lane]);
      for (int lane = 0; lane < LANES; lane++) if (i_ret_valid[lane]) returned(lane, i_ret[lane]);
      for (int lane = 0; lane < LANES; lane++)
      if (i_quad_valid[lane] && i_quad_ready[lane]) take(lane, i_quad[lane]);
    end
    if (i_prim_valid && i_prim_ready) slot_copy[i_prim.slot] = i_prim.copy;
  end

endmodule
