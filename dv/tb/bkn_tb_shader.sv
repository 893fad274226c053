// Shader array model

module bkn_tb_shader
  import bkn_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic           [LANES-1:0] i_quad_valid,
    output logic           [LANES-1:0] o_quad_ready,
    input  quad_dispatch_t [LANES-1:0] i_quad,
    input  logic                       i_prim_valid,
    output logic                       o_prim_ready,
    input  prim_planes_t               i_prim,
    output logic           [LANES-1:0] o_ret_valid,
    output quad_return_t   [LANES-1:0] o_ret
);

  import bkn_tb_pkg::*;

  typedef struct {
    quad_dispatch_t  quad;
    prim_planes_t    planes;
    longint unsigned dispatch_cycle;
    longint unsigned ready_cycle;
    longint unsigned serial;
    int unsigned     lane_rank;
    int unsigned     next_target;
    bit              behind;
  } flight_t;

  typedef struct {
    int unsigned lane;
    int unsigned rank;
    int unsigned gap;
  } script_step_t;

  // Settings
  int unsigned latency_min = 64;
  int unsigned latency_max = 256;
  int unsigned ready_percent = 80;
  int unsigned prim_ready_percent = 80;
  int unsigned gap_percent = 10;
  return_order_e return_order = RETURN_RANDOM;
  bit hold = 0;

  // Hold every return until no quad has been taken for hold_quiet clocks, again after each
  // later dispatch when hold_repeat is set
  int unsigned hold_quiet = 0;
  bit hold_repeat = 0;
  bit quiet_released = 0;
  longint unsigned last_take_cycle = 0;
  int unsigned quiet_points = 0;
  longint unsigned quiet_cycle = 0;
  int unsigned quiet_dispatched = 0;

  // Scripted returns: beats go one at a time in script order, once script_quads are in flight
  // or dispatch has been quiet for script_wait clocks
  script_step_t script[$];
  int unsigned script_quads = 0;
  int unsigned script_wait = 2000;
  bit script_started = 0;
  longint unsigned script_next_cycle = 0;
  int unsigned lane_ranks[LANES];

  // Modes of each pass copy, for the dispatch checks
  bit modes_valid[PASS_COPIES];
  pass_config_t modes_pass[PASS_COPIES];
  state_config_t modes_states[PASS_COPIES][STATES];

  // Tile size for the per-tile return figures
  int unsigned tile_width = 16;
  int unsigned tile_height = 16;

  bit expect_violations = 0;
  int unsigned violations = 0;

  // Deliberate breaks of the return rules: one beat inside the interval of the lane's previous
  // beat (interval 2 or more), or one beat in the reserved clocks of a frame
  bit break_interval = 0;
  bit break_frame = 0;
  longint unsigned break_cycle = 0;
  longint unsigned lane_beat_cycle[LANES];
  int unsigned lane_beat_interval[LANES];

  // Frame of the return rule
  localparam int unsigned FRAME_OPEN = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;
  int unsigned frame_clock;

  // Beats of the model, and beats that a test drives between two edges
  logic [LANES-1:0] model_ret_valid;
  quad_return_t [LANES-1:0] model_ret;
  logic [LANES-1:0] early_valid = '0;
  quad_return_t [LANES-1:0] early_ret = '0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_ret_valid[lane] = model_ret_valid[lane] | early_valid[lane];
      o_ret[lane] = early_valid[lane] ? early_ret[lane] : model_ret[lane];
    end
  end

  // Primitive slots and quads in flight
  prim_planes_t planes[PRIM_SLOTS];
  bit planes_valid[PRIM_SLOTS];
  int unsigned slot_users[PRIM_SLOTS];
  flight_t flight[LANES][int unsigned];
  longint unsigned lane_free_cycle[LANES];
  longint unsigned dispatch_serial = 0;

  // Figures
  longint unsigned cycle = 0;
  int unsigned quads_dispatched = 0;
  int unsigned samples_dispatched = 0;
  int unsigned quads_returned = 0;
  int unsigned beats_returned = 0;
  int unsigned planes_taken = 0;
  longint unsigned first_dispatch_cycle = 0;
  longint unsigned last_dispatch_cycle = 0;
  longint unsigned last_return_cycle = 0;
  int unsigned out_of_order_returns = 0;
  int unsigned max_in_flight = 0;
  int unsigned positions[longint unsigned];
  longint unsigned tile_last_return[int unsigned];

  // Whether the quad of a tile's last return found an earlier quad of its position in flight
  bit tile_last_behind[int unsigned];

  random_source random;

  initial begin
    random = new({seed_name(), "/shader"});
    foreach (modes_valid[c]) modes_valid[c] = 0;
  end

  function automatic void set_modes(int unsigned copy, pass_config_t pass,
                                    state_config_t states[STATES]);
    modes_valid[copy] = 1;
    modes_pass[copy]  = pass;
    foreach (states[s]) modes_states[copy][s] = states[s];
  endfunction

  function automatic void clear_figures();
    quads_dispatched = 0;
    samples_dispatched = 0;
    quads_returned = 0;
    beats_returned = 0;
    planes_taken = 0;
    first_dispatch_cycle = 0;
    last_dispatch_cycle = 0;
    last_return_cycle = 0;
    out_of_order_returns = 0;
    max_in_flight = 0;
    positions.delete();
    quiet_points = 0;
    quiet_released = 0;
  endfunction

  // Number the quads of each lane from 1 as they are taken, and return them as scripted
  function automatic void script_arm(int unsigned quads);
    script.delete();
    script_quads = quads;
    script_started = 0;
    script_next_cycle = 0;
    foreach (lane_ranks[lane]) lane_ranks[lane] = 0;
  endfunction

  function automatic void script_beat(int unsigned lane, int unsigned rank, int unsigned gap);
    script_step_t step;
    step.lane = lane;
    step.rank = rank;
    step.gap  = gap;
    script.push_back(step);
  endfunction

  function automatic int unsigned in_flight();
    int unsigned count = 0;
    for (int lane = 0; lane < LANES; lane++) count += flight[lane].size();
    return count;
  endfunction

  function automatic void violation(string message);
    violations++;
    if (expect_violations) note("shader", {"expected violation: ", message});
    else fail("shader", message);
  endfunction

  // Side channel
  function automatic void take_planes();
    if (slot_users[i_prim.slot] != 0)
      violation($sformatf(
                "planes for slot %0d while %0d of its quads are in flight",
                i_prim.slot,
                slot_users[i_prim.slot]
                ));
    planes[i_prim.slot] = i_prim;
    planes_valid[i_prim.slot] = 1;
    planes_taken++;
  endfunction

  // Dispatch rules and the quad's modes
  function automatic void check_quad(int unsigned lane, quad_dispatch_t quad);
    string what = $sformatf("lane %0d tag %0d quad (%0d, %0d)", lane, quad.tag, quad.qx, quad.qy);
    if (lane_of(quad.qx, quad.qy) != 2'(lane)) violation({what, ": wrong lane for its class"});
    if (quad.mask == '0) violation({what, ": empty mask"});
    if (quad.interval == 0 || quad.interval > 4)
      violation($sformatf("%s: interval %0d", what, quad.interval));
    if (flight[lane].exists(quad.tag)) violation({what, ": tag already in flight"});
    if (!planes_valid[quad.prim_slot])
      violation($sformatf("%s: slot %0d has no planes", what, quad.prim_slot));
    if (planes_valid[quad.prim_slot] && modes_valid[planes[quad.prim_slot].copy]) begin
      prim_planes_t  prim = planes[quad.prim_slot];
      pass_config_t  pass = modes_pass[prim.copy];
      int unsigned   state_index = (prim.state_id < pass.state_count) ? prim.state_id : 0;
      state_config_t state = modes_states[prim.copy][state_index];
      int unsigned   samples = sample_count_of(pass);
      int unsigned   tile_x = 2 * quad.qx / tile_width_of(pass);
      int unsigned   tile_y = 2 * quad.qy / tile_height_of(pass);
      for (int pixel = 0; pixel < 4; pixel++) begin
        for (int sample = samples; sample < MAX_SAMPLES; sample ++) begin
          if (quad.mask[4*pixel+sample])
            violation($sformatf(
                      "%s: mask 0x%04h has sample %0d at %0dx", what, quad.mask, sample, samples));
        end
      end
      if (quad.targets_m1 != 2'(pass.targets - 1))
        violation($sformatf(
                  "%s: targets_m1 %0d for %0d targets", what, quad.targets_m1, pass.targets));
      if ((state.writes_depth || state.may_discard) && !quad.late)
        violation({what, ": early quad for a state that writes depth or discards"});
      if (quad.interval != 3'(quad_interval(pass, state, quad.late)))
        violation($sformatf(
                  "%s: interval %0d, expected %0d",
                  what,
                  quad.interval,
                  quad_interval(
                      pass, state, quad.late
                  )
                  ));
      if (tile_x != prim.tile_x || tile_y != prim.tile_y)
        violation($sformatf(
                  "%s: outside the tile (%0d, %0d) of slot %0d",
                  what,
                  prim.tile_x,
                  prim.tile_y,
                  quad.prim_slot
                  ));
    end
  endfunction

  function automatic void take_quad(int unsigned lane);
    flight_t entry;
    quad_dispatch_t quad = i_quad[lane];
    longint unsigned position = {quad.qx, quad.qy};
    check_quad(lane, quad);
    entry.quad = quad;
    entry.planes = planes[quad.prim_slot];
    entry.dispatch_cycle = cycle;
    entry.ready_cycle = cycle + random.range(latency_min, latency_max);
    entry.serial = ++dispatch_serial;
    entry.lane_rank = ++lane_ranks[lane];
    entry.next_target = 0;
    entry.behind = 0;
    foreach (flight[lane][other]) begin
      if (flight[lane][other].quad.qx == quad.qx && flight[lane][other].quad.qy == quad.qy &&
          flight[lane][other].planes.copy == entry.planes.copy)
        entry.behind = 1;
    end
    flight[lane][quad.tag] = entry;
    slot_users[quad.prim_slot]++;
    quads_dispatched++;
    samples_dispatched += $countones(quad.mask);
    if (first_dispatch_cycle == 0) first_dispatch_cycle = cycle;
    last_dispatch_cycle = cycle;
    last_take_cycle = cycle;
    if (hold_repeat) quiet_released = 0;
    if (positions.exists(position)) positions[position]++;
    else positions[position] = 1;
  endfunction

  // Choose a quad whose next beat can go now
  function automatic int pick(int unsigned lane);
    int candidates[$];
    longint unsigned best_serial = 0;
    int best = -1;
    foreach (flight[lane][tag]) begin
      if (flight[lane][tag].ready_cycle <= cycle) candidates.push_back(tag);
    end
    if (candidates.size() == 0) return -1;
    if (return_order == RETURN_RANDOM) return candidates[random.range(0, candidates.size()-1)];
    foreach (candidates[i]) begin
      longint unsigned serial = flight[lane][candidates[i]].serial;
      if (best < 0 || (return_order == RETURN_OLDEST ? serial < best_serial : serial > best_serial))
      begin
        best = candidates[i];
        best_serial = serial;
      end
    end
    return best;
  endfunction

  // Returns wait for a quiet dispatch side; the release is counted once per hold
  function automatic bit quiet_holding();
    if (hold_quiet == 0 || quiet_released) return 0;
    if (in_flight() == 0 || cycle - last_take_cycle < hold_quiet) return 1;
    quiet_released = 1;
    quiet_points++;
    quiet_cycle = cycle;
    quiet_dispatched = quads_dispatched;
    return 0;
  endfunction

  // The tag of the scripted quad when its beat is due on this lane, else -1
  function automatic int scripted(int unsigned lane);
    if (!script_started) begin
      if (in_flight() == 0 ||
          (in_flight() < script_quads && cycle - last_take_cycle < script_wait))
        return -1;
      if (in_flight() < script_quads)
        violation($sformatf("script started with %0d of its %0d quads in flight", in_flight(),
                            script_quads));
      script_started = 1;
      script_next_cycle = cycle + script[0].gap;
    end
    if (script[0].lane != lane || cycle < script_next_cycle) return -1;
    foreach (flight[lane][tag]) begin
      if (flight[lane][tag].lane_rank == script[0].rank) return tag;
    end
    violation($sformatf("script names quad %0d of lane %0d, which is not in flight", script[0].rank,
                        lane));
    void'(script.pop_front());
    return -1;
  endfunction

  function automatic void return_beat(int unsigned lane);
    quad_return_t beat;
    int tag;
    int unsigned interval;
    bit breaking = 0;
    model_ret_valid[lane] <= 1'b0;
    if (hold || quiet_holding()) return;

    // A deliberate break goes first, with a quad that is in flight
    if (flight[lane].size() != 0 &&
        ((break_interval && cycle == lane_beat_cycle[lane] + 1 && lane_beat_interval[lane] >= 2 &&
          frame_clock + 1 <= FRAME_OPEN) ||
         (break_frame && frame_clock == FRAME_OPEN + 1 && cycle >= lane_free_cycle[lane]))) begin
      int unsigned first;
      void'(flight[lane].first(first));
      tag = first;
      breaking = 1;
    end
    if (breaking) begin
      break_interval = 0;
      break_frame = 0;
      break_cycle = cycle + 1;
    end else if (cycle < lane_free_cycle[lane]) begin
      return;
    end else if (script.size() != 0) begin
      tag = scripted(lane);
      if (tag < 0) return;
    end else begin
      if (random.chance(gap_percent)) return;
      tag = pick(lane);
      if (tag < 0) return;
    end
    interval = flight[lane][tag].quad.interval;
    if (interval == 0) interval = 1;
    if (!breaking && frame_clock + interval > FRAME_OPEN) return;
    if (script.size() != 0 && !breaking) begin
      void'(script.pop_front());
      if (script.size() != 0) script_next_cycle = cycle + interval + script[0].gap;
    end

    beat.tag = tag_t'(tag);
    beat.target = 2'(flight[lane][tag].next_target);
    beat.last = (flight[lane][tag].next_target == flight[lane][tag].quad.targets_m1);
    for (int pixel = 0; pixel < 4; pixel++) begin
      int unsigned x = 2 * flight[lane][tag].quad.qx + (pixel % 2);
      int unsigned y = 2 * flight[lane][tag].quad.qy + (pixel / 2);
      bit discard;
      shader_function(flight[lane][tag].planes.prim_id, flight[lane][tag].planes.state_id, x, y,
                      beat.target, beat.color[pixel], beat.depth[pixel], discard);
      beat.discard[pixel] = discard;
      // Fields the block must ignore after the first beat
      if (beat.target != 0) begin
        beat.depth[pixel]   = random.next();
        beat.discard[pixel] = random.chance(50);
      end
    end
    model_ret_valid[lane] <= 1'b1;
    model_ret[lane] <= beat;
    beats_returned++;
    lane_free_cycle[lane] = cycle + interval;
    lane_beat_cycle[lane] = cycle;
    lane_beat_interval[lane] = interval;
    last_return_cycle = cycle;

    // The block samples the beat at the next edge
    tile_last_return[(2 * flight[lane][tag].quad.qy / tile_height) * 1024 +
                     2 * flight[lane][tag].quad.qx / tile_width] = cycle + 1;
    tile_last_behind[(2 * flight[lane][tag].quad.qy / tile_height) * 1024 +
                     2 * flight[lane][tag].quad.qx / tile_width] = flight[lane][tag].behind;

    if (beat.last) begin
      foreach (flight[lane][other]) begin
        if (flight[lane][other].serial < flight[lane][tag].serial) begin
          out_of_order_returns++;
          break;
        end
      end
      slot_users[flight[lane][tag].quad.prim_slot]--;
      flight[lane].delete(tag);
      quads_returned++;
    end else begin
      flight[lane][tag].next_target++;
    end
  endfunction

  // Drive a beat on a lane from now to the next call of early_clear. A test calls both from a
  // falling edge, so that the block takes the beat at one rising edge only. The beat overrides
  // the model's own beat of that clock.
  function automatic void early_beat(int unsigned lane, quad_return_t beat);
    early_valid[lane] = 1'b1;
    early_ret[lane] = beat;
  endfunction

  function automatic void early_clear();
    early_valid = '0;
  endfunction

  function automatic void reset_state();
    for (int lane = 0; lane < LANES; lane++) begin
      flight[lane].delete();
      lane_free_cycle[lane] = 0;
      lane_beat_cycle[lane] = 0;
      lane_beat_interval[lane] = 0;
    end
    foreach (planes_valid[s]) begin
      planes_valid[s] = 0;
      slot_users[s]   = 0;
    end
    frame_clock = RETURN_FRAME_CLOCKS - 1;
    script.delete();
    script_started = 0;
    foreach (lane_ranks[lane]) lane_ranks[lane] = 0;
    quiet_released = 0;
    o_quad_ready <= '0;
    o_prim_ready <= 1'b0;
    model_ret_valid <= '0;
    model_ret <= '0;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_state();
    end else begin
      frame_clock = (frame_clock + 1) % RETURN_FRAME_CLOCKS;

      // Quads before planes, so planes taken on the same edge do not count
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_quad_valid[lane] && o_quad_ready[lane]) take_quad(lane);
      end
      if (i_prim_valid && o_prim_ready) take_planes();
      if (in_flight() > max_in_flight) max_in_flight = in_flight();

      for (int lane = 0; lane < LANES; lane++) begin
        return_beat(lane);
        o_quad_ready[lane] <= random.chance(ready_percent);
      end
      o_prim_ready <= random.chance(prim_ready_percent);
    end
  end

endmodule
