// Quad order replay of the ordering model cases

module tb_quad_order_case;

  import bkn_pkg::*;

  localparam int unsigned TILE_SLOT_COUNT = 2;
  localparam int unsigned POSITION_BITS = 2;
  localparam int unsigned INIT_CLOCKS = TILE_SLOT_COUNT << (2 * POSITION_BITS);
  localparam int unsigned STRAIGHT_CLOCKS = 3;
  localparam int unsigned MAX_EVENTS = 512;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  logic         [LANES-1:0] ret_valid;
  quad_return_t [LANES-1:0] ret;
  logic         [LANES-1:0] issue_valid;
  issue_t       [LANES-1:0] issue;
  logic         [LANES-1:0] retire_valid;
  retire_t      [LANES-1:0] retire;
  credit_count_t [LANES-1:0] credit_return;
  logic         [LANES-1:0] beat_valid;
  retire_beat_t [LANES-1:0] beat;
  logic                     slot_done_valid;
  tile_slot_t               slot_done;
  logic                     protocol_error;
  logic                     order_quiet;
  logic                     state_write_valid;
  state_write_t             state_write;

  bkn_quad_order #(
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
      .POSITION_BITS  (POSITION_BITS)
  ) u_order (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            ('0),
      .o_quiet            (order_quiet),
      .i_ret_valid        (ret_valid),
      .i_ret              (ret),
      .i_issue_valid      (issue_valid),
      .i_issue            (issue),
      .o_retire_valid     (retire_valid),
      .o_retire           (retire),
      .o_credit_return    (credit_return),
      .o_retire_beat_valid(beat_valid),
      .o_retire_beat      (beat),
      .o_slot_done_valid  (slot_done_valid),
      .o_slot_done        (slot_done),
      .o_protocol_error   (protocol_error),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write)
  );

  // One line of a case file
  typedef enum {
    EVENT_DISPATCH,
    EVENT_RETURN,
    EVENT_RETIRE,
    EVENT_GIVEBACK
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int          cycle;
    int          lane;
    int          position;
    int          tag;
    int          targets;
    int          interval;
    int          credits;
    int          target;
    bit          last;
    bit          parked;
    quad_mask_t  mask;
  } event_t;

  event_t events[$];
  string  case_name;
  longint cycle;
  longint base;
  int     failures;

  task automatic fail(string message);
    $display("TEST FAILED: %s: %s (cycle %0d)", case_name, message, cycle);
    $fatal(1, "%s", message);
  endtask

  // Read every event line, skipping comments
  task automatic read_case(string path);
    int    file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, file) != 0) begin
      event_t item;
      string  word;
      int     count;
      int     interval_list[4];
      string  from;
      if (line.len() < 5 || line.substr(0, 0) == "#") continue;
      item.kind = EVENT_DISPATCH;
      item.lane = 0;
      item.position = 0;
      item.tag = 0;
      item.targets = 0;
      item.interval = 0;
      item.credits = 0;
      item.target = 0;
      item.last = 0;
      item.parked = 0;
      item.mask = 16'h1111;
      count = $sscanf(line, "cycle %d %s", item.cycle, word);
      if (count != 2) fail($sformatf("unreadable line: %s", line));
      if (word == "dispatch") begin
        item.kind = EVENT_DISPATCH;
        interval_list = '{0, 0, 0, 0};
        count = $sscanf(line, "cycle %d dispatch lane %d pos %d tag %d targets %d intervals %d",
                        item.cycle, item.lane, item.position, item.tag, item.targets, interval_list[0]);
        if (count != 6) fail($sformatf("unreadable dispatch: %s", line));
        // The quad's interval is the largest of its targets, as the specification defines it
        if (item.targets == 1) begin
          count = $sscanf(line, "cycle %d dispatch lane %d pos %d tag %d targets %d intervals %d credits %d",
                          item.cycle, item.lane, item.position, item.tag, item.targets, interval_list[0],
                          item.credits);
        end else begin
          count = $sscanf(line, "cycle %d dispatch lane %d pos %d tag %d targets %d intervals %d %d credits %d",
                          item.cycle, item.lane, item.position, item.tag, item.targets, interval_list[0],
                          interval_list[1], item.credits);
        end
        if (count != 5 + item.targets + 1) fail($sformatf("unreadable dispatch: %s", line));
        // An optional sample mask follows the credits
        begin
          int   mask_at;
          int   mask_value;
          mask_at = -1;
          for (int index = 0; index + 4 < line.len(); index++) begin
            if (line.substr(index, index + 4) == "mask ") mask_at = index;
          end
          if (mask_at >= 0) begin
            if ($sscanf(line.substr(mask_at + 5, line.len() - 1), "0x%h", mask_value) != 1)
              fail($sformatf("unreadable mask: %s", line));
            item.mask = quad_mask_t'(mask_value);
          end
        end
        item.interval = interval_list[0];
        if (interval_list[1] > item.interval) item.interval = interval_list[1];
      end else if (word == "return") begin
        item.kind = EVENT_RETURN;
        count = $sscanf(line, "cycle %d return lane %d tag %d target %d last %d interval %d", item.cycle,
                        item.lane, item.tag, item.target, item.last, item.interval);
        if (count != 6) fail($sformatf("unreadable return: %s", line));
      end else if (word == "giveback") begin
        item.kind = EVENT_GIVEBACK;
        count = $sscanf(line, "cycle %d giveback lane %d tag %d credits %d", item.cycle, item.lane, item.tag,
                        item.credits);
        if (count != 4) fail($sformatf("unreadable giveback: %s", line));
      end else if (word == "retire") begin
        item.kind = EVENT_RETIRE;
        count = $sscanf(line, "cycle %d retire lane %d tag %d target %d from %s", item.cycle, item.lane,
                        item.tag, item.target, from);
        if (count != 5) fail($sformatf("unreadable retire: %s", line));
        item.parked = (from == "parking");
      end else if (word == "giveback") begin
        // The testbench takes credits by its own view of the retires, so it checks each early
        // give-back against its own expectation, not against the model's lines
        continue;
      end else begin
        fail($sformatf("unknown event %s", word));
      end
      events.push_back(item);
    end
    $fclose(file);
  endtask

  // Quad instances: each dispatch line is one quad
  typedef struct {
    int     position;
    int     lane;
    int     targets;
    int     ticket;
    bit     parked;
    bit     independent;
    quad_mask_t mask;
    longint holds;
    bit     gave_back;
  } quad_t;

  quad_t  quads             [$];
  int     live              [LANES] [int];
  int     position_count    [int];
  int     position_live     [int] [$];
  int     position_ordered  [int];

  // Parked quads whose predecessor has retired, and the credits due back early per lane and clock
  int     give_back_quads   [$];
  int     give_back_due     [LANES] [longint];

  // Expected and seen beats per position, as quad quad_number and target
  int     expect_position   [int] [$];
  int     seen_position     [int] [$];
  int     expect_lane       [LANES] [$];
  int     seen_lane         [LANES] [$];
  longint returned_at       [int];
  longint parked_ready      [$];
  longint parked_retired    [$];
  int     early_credits     [LANES];
  int     worst_delay;
  int     worst_ahead;
  int     parked_seen;

  function automatic int quad_coordinate_x(int lane, int position);
    return 2 * (position % 4) + (lane % 2);
  endfunction

  function automatic int quad_coordinate_y(int lane, int position);
    return 2 * (position / 4) + (lane / 2);
  endfunction

  int dispatch_positions[$];

  // Work out the model's beat order per position from its retire lines
  task automatic expected_order(int last_cycle);
    int number_of[LANES][int];
    int quad_number;
    quad_number = 0;
    // Dispatches of a clock come before its retires, because a tag is reused only after its retire
    for (int case_cycle = 0; case_cycle <= last_cycle; case_cycle++) begin
      foreach (events[index]) begin
        if (events[index].cycle == case_cycle && events[index].kind == EVENT_DISPATCH) begin
          number_of[events[index].lane][events[index].tag] = quad_number++;
          dispatch_positions.push_back(events[index].lane * 64 + events[index].position);
        end
      end
      foreach (events[index]) begin
        if (events[index].cycle == case_cycle && events[index].kind == EVENT_RETIRE) begin
          int quad;
          int key;
          quad = number_of[events[index].lane][events[index].tag];
          key = dispatch_positions[quad];
          expect_position[key].push_back(quad * 4 + events[index].target);
          expect_lane[events[index].lane].push_back(quad * 4 + events[index].target);
        end
      end
    end
  endtask

  // Drive one clock of stimulus from the case
  task automatic drive(longint case_cycle);
    logic         [LANES-1:0] issue_next_valid;
    issue_t       [LANES-1:0] issue_next;
    logic         [LANES-1:0] ret_next_valid;
    quad_return_t [LANES-1:0] ret_next;
    issue_next_valid = '0;
    issue_next = '0;
    ret_next_valid = '0;
    ret_next = '0;
    foreach (events[index]) begin
      event_t item;
      item = events[index];
      if (longint'(item.cycle) != case_cycle) continue;
      if (item.kind == EVENT_DISPATCH) begin
        issue_t data;
        quad_t  quad;
        int     key;
        key = item.lane * 64 + item.position;
        if (!position_count.exists(key)) position_count[key] = 0;
        if (!position_live.exists(key)) position_live[key] = {};
        data = '0;
        data.kind = PAIR_TRIANGLE;
        // Every quad gets a tag of its own, because the order unit frees a tag later than the model
        data.tag = tag_t'(quads.size());
        data.job.slot = '0;
        data.qx = quad_coord_t'(quad_coordinate_x(item.lane, item.position));
        data.qy = quad_coord_t'(quad_coordinate_y(item.lane, item.position));
        data.mask = 16'h1111;
        data.ticket = ticket_t'(position_count[key]);
        // Credits are taken as dispatch would, from the retires the order unit has reported. A quad
        // that the model dispatched without credits behind a pending quad is independent.
        data.mask = item.mask;
        // A quad that the model found free while the order unit still reports one pending here, because
        // its retires come later than the model's, meets the pending quad's samples and takes credits
        data.independent = (position_live[key].size() != 0) && (item.credits == 0);
        foreach (position_live[key][index]) begin
          if ((quads[position_live[key][index]].mask & item.mask) != '0) data.independent = 1'b0;
        end
        data.parked = (position_live[key].size() != 0) && !data.independent;
        data.predecessor = position_ordered.exists(key) ? tag_t'(position_ordered[key]) : '0;
        data.linked = 1'b0;
        foreach (position_live[key][index]) begin
          if (position_ordered.exists(key) && position_live[key][index] == position_ordered[key]) data.linked = 1'b1;
        end
        data.targets_m1 = 2'(item.targets - 1);
        data.interval = interval_t'(item.interval);
        data.prim_slot = prim_slot_t'(quads.size());
        quad = '{position: key, lane: item.lane, targets: item.targets, ticket: position_count[key],
                 parked: data.parked, independent: data.independent, mask: item.mask,
                 holds: (position_live[key].size() == 0) ? cycle : -1, gave_back: 0};
        if (!data.independent) position_ordered[key] = quads.size();
        live[item.lane][item.tag] = quads.size();
        position_live[key].push_back(quads.size());
        quads.push_back(quad);
        position_count[key]++;
        issue_next_valid[item.lane] = 1'b1;
        issue_next[item.lane] = data;
      end else if (item.kind == EVENT_RETURN) begin
        quad_return_t data;
        data = '0;
        data.tag = tag_t'(live[item.lane][item.tag]);
        data.target = 2'(item.target);
        data.last = item.last;
        data.color[0] = 64'(live[item.lane][item.tag] * 4 + item.target);
        returned_at[live[item.lane][item.tag] * 4 + item.target] = cycle;
        ret_next_valid[item.lane] = 1'b1;
        ret_next[item.lane] = data;
      end
    end
    issue_valid <= issue_next_valid;
    issue <= issue_next;
    ret_valid <= ret_next_valid;
    ret <= ret_next;
  endtask

  // Record what the order unit retires
  task automatic observe();
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_valid[lane]) begin
        int     quad;
        int     beat_key;
        int     latency;
        quad = int'(beat[lane].tag);
        beat_key = quad * 4 + int'(beat[lane].target);
        if (int'(beat[lane].color[0]) != beat_key)
          fail($sformatf("lane %0d tag %0d target %0d carries the data of another beat", lane, beat[lane].tag,
                         beat[lane].target));
        seen_position[quads[quad].position].push_back(beat_key);
        seen_lane[lane].push_back(beat_key);
        latency = int'(cycle - 1 - returned_at[beat_key]);
        if (latency > int'(STRAIGHT_CLOCKS)) begin
          longint ready;
          int     ahead;
          int     delay;
          ready = returned_at[beat_key] + STRAIGHT_CLOCKS;
          if (quads[quad].holds > ready) ready = quads[quad].holds;
          ahead = 0;
          foreach (parked_retired[index]) begin
            if (parked_retired[index] > ready && parked_ready[index] <= ready) ahead++;
          end
          delay = int'(cycle - ready);
          if (delay > 64 * (ahead + 1) + 6)
            fail($sformatf("parked beat retired %0d clocks after it became ready with %0d ahead", delay, ahead));
          if (delay > worst_delay) begin
            worst_delay = delay;
            worst_ahead = ahead;
          end
          parked_ready.push_back(ready);
          parked_retired.push_back(cycle);
          parked_seen++;
        end
      end
      if (retire_valid[lane]) begin
        int quad;
        int key;
        quad = int'(retire[lane].tag);
        key = quads[quad].position;
        // An ordered quad retires after every earlier quad at its position, an independent one after
        // every earlier quad whose samples it meets
        foreach (position_live[key][index]) begin
          int other;
          other = position_live[key][index];
          if (other == quad) begin
            position_live[key].delete(index);
            break;
          end
          if (!quads[quad].independent || (quads[other].mask & quads[quad].mask) != '0)
            fail("a quad retired ahead of an earlier quad at its position");
        end
        if (position_live[key].size() != 0 && quads[position_live[key][0]].holds < 0) begin
          quads[position_live[key][0]].holds = cycle;
          if (quads[position_live[key][0]].parked) give_back_quads.push_back(position_live[key][0]);
        end
        if (int'(retire[lane].credits) != ((quads[quad].parked && !quads[quad].gave_back) ? quads[quad].targets : 0))
          fail("retire notice returns the wrong credits");
      end
    end

    // A quad none of whose beats had returned by the clock after its predecessor's retire gives its
    // credits back two clocks after that retire
    begin
      int waiting[$];
      foreach (give_back_quads[index]) begin
        int     quad;
        longint since;
        quad  = give_back_quads[index];
        since = quads[quad].holds;
        if (cycle <= since) begin
          waiting.push_back(quad);
        end else if (!returned_at.exists(quad * 4) || returned_at[quad*4] > since) begin
          quads[quad].gave_back = 1'b1;
          if (!give_back_due[quads[quad].lane].exists(since + 2)) give_back_due[quads[quad].lane][since+2] = 0;
          give_back_due[quads[quad].lane][since+2] += quads[quad].targets;
        end
      end
      give_back_quads = waiting;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int expected;
      expected = give_back_due[lane].exists(cycle) ? give_back_due[lane][cycle] : 0;
      give_back_due[lane].delete(cycle);
      early_credits[lane] += int'(credit_return[lane]);
      if (int'(credit_return[lane]) != expected)
        fail($sformatf("lane %0d gave %0d credits back early, expected %0d", lane, credit_return[lane], expected));
    end
    if (protocol_error) fail("protocol error on a legal case");
  endtask

  initial begin
    string path;
    int    last_cycle;
    if (!$value$plusargs("case=%s", path)) path = "dv/tests/cases/order/same_quad_park.txt";
    case_name = path;
    cycle = 0;
    early_credits = '{default: 0};
    worst_delay = 0;
    worst_ahead = 0;
    parked_seen = 0;
    read_case(path);
    last_cycle = 0;
    foreach (events[index]) if (events[index].cycle > last_cycle) last_cycle = events[index].cycle;
    expected_order(last_cycle);
    $display("case %s: %0d events, last stimulus cycle %0d", path, events.size(), last_cycle);

    ret_valid = '0;
    ret = '0;
    issue_valid = '0;
    issue = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    // Count from the clock after the last reset edge, which is frame position 0
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    cycle = 0;

    // Start the case on a frame boundary after the ticket tables are cleared
    base = ((INIT_CLOCKS + 8 + 63) / 64) * 64;
    while (cycle < base) begin
      @(posedge i_clk);
      cycle++;
    end
    for (longint case_cycle = 0; case_cycle < longint'(last_cycle) + 400; case_cycle++) begin
      drive(case_cycle);
      @(posedge i_clk);
      cycle++;
      observe();
    end

    // Beats of each position retire in the model's order, and every beat retires
    foreach (expect_position[key]) begin
      int seen_at[int];
      if (!seen_position.exists(key) || seen_position[key].size() != expect_position[key].size())
        fail($sformatf("position %0d retired %0d beats, the model %0d", key,
                       seen_position.exists(key) ? seen_position[key].size() : 0, expect_position[key].size()));
      foreach (seen_position[key][index]) seen_at[seen_position[key][index]] = index;
      foreach (expect_position[key][first]) begin
        for (int second = first + 1; second < expect_position[key].size(); second++) begin
          int earlier;
          int later;
          earlier = expect_position[key][first];
          later = expect_position[key][second];
          if (((quads[earlier/4].mask & quads[later/4].mask) != '0 || earlier / 4 == later / 4) &&
              (!seen_at.exists(earlier) || !seen_at.exists(later) || seen_at[earlier] > seen_at[later]))
            fail($sformatf("position %0d retired its beats out of the model's order", key));
        end
      end
    end
    // The early credits follow the rule in the unit's own clocks, checked every clock above. The
    // model's giveback lines are in its clocks, where a retire comes 3 clocks sooner, so a beat can
    // arrive before or after the check there and not here. Print both totals.
    for (int lane = 0; lane < LANES; lane++) begin
      int expected;
      expected = 0;
      foreach (events[index])
        if (events[index].kind == EVENT_GIVEBACK && events[index].lane == lane) expected += events[index].credits;
      if (early_credits[lane] != 0 || expected != 0)
        $display("lane %0d gave %0d credits back early, the model %0d", lane, early_credits[lane], expected);
    end
    foreach (expect_lane[lane]) begin
      if (seen_lane[lane].size() != expect_lane[lane].size())
        fail($sformatf("lane %0d retired %0d beats, the model %0d", lane, seen_lane[lane].size(),
                       expect_lane[lane].size()));
      if (seen_lane[lane] != expect_lane[lane])
        $display("lane %0d: beats of different positions interleave differently from the model", lane);
    end
    if (!order_quiet) fail("the order unit is not quiet with every quad retired");
    $display("case %s: beat order per position as in the model, %0d parked beats, worst %0d clocks from ready to retire with %0d ahead (bound %0d)",
             path, parked_seen, worst_delay, worst_ahead, 64 * (worst_ahead + 1) + 6);
    $display("TEST PASSED");
    $finish;
  end

endmodule
