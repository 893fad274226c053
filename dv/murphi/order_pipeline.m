-- Quad ordering retire pipeline model

const
  POSITIONS: 2;
  TAGS: 3;
  CREDITS: 2;
  TARGETS: 2;
  MAX_INTERVAL: 4;
  FRAME: 64;
  RESERVED: 4;

  -- 1: a beat parks while an earlier beat of its quad is parked (0 drops the check)
  SAME_QUAD_CHECK: 1;

  -- 1: a parked beat of any interval starts in any gap proved free
  -- 0: a longer parked beat starts only inside the reserved clocks
  GAP_RULE: 1;

  -- 1: check that every quad can retire (slow at full frame length)
  DRAIN_CHECK: 0;

  -- 1: fold clocks 0 to FAR_END of a frame into one state that the model leaves
  -- after any number of clocks, which covers every frame length from FRAME - FAR_END
  ABSTRACT_FRAME: 1;

  -- 1: record each clock's events for trace conversion (adds states)
  TRACE: 0;

  -- 1: follow the stimulus of the replay functions only (needs TRACE = 1)
  REPLAY: 0;

  -- last clock a returning beat may occupy
  LAST_BEAT_CLOCK: FRAME - RESERVED - 1;

  -- last clock in which a beat of any interval may return
  FAR_END: LAST_BEAT_CLOCK - MAX_INTERVAL + 1;

  -- first clock of the window counted by the latency check. With GAP_RULE a parked
  -- beat started behind a parked arrival before it can still overlap the reserved clocks.
  WINDOW_OPEN: FRAME - RESERVED - GAP_RULE * (MAX_INTERVAL - 1);

  TRACE_CYCLES: 255;

type
  position_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  slot_t: scalarset(CREDITS);
  ticket_t: 0 .. TAGS - 1;
  target_t: 0 .. TARGETS - 1;
  count_t: 0 .. TARGETS;
  width_t: 1 .. TARGETS;
  interval_t: 1 .. MAX_INTERVAL;
  busy_t: 0 .. MAX_INTERVAL - 1;
  clock_t: 0 .. FRAME - 1;
  ahead_t: 0 .. CREDITS - 1;
  missed_t: 0 .. CREDITS;

  entry_t: record
    position: position_t;
    ticket: ticket_t;
    targets: width_t;
    credited: boolean;
    returned: count_t;
    retired: count_t;
    parked: count_t;
    linked: boolean;
    successor: tag_t;
  end;

  -- ahead, missed and counted only serve the latency check
  parking_t: record
    tag: tag_t;
    target: target_t;
    interval: interval_t;
    ready: boolean;
    ahead: ahead_t;
    missed: missed_t;
    counted: boolean;
  end;

var
  -- return channel timing
  frame_clock: clock_t;
  channel_busy: busy_t;
  pipe_busy: busy_t;

  -- dispatch
  issue_ticket: array [position_t] of ticket_t;
  last_tag: array [position_t] of tag_t;
  free_credits: 0 .. CREDITS;

  -- shader array
  shader_next: array [tag_t] of count_t;
  shader_targets: array [tag_t] of count_t;

  -- order unit
  retire_ticket: array [position_t] of ticket_t;
  active: array [tag_t] of boolean;
  entry: array [tag_t] of entry_t;
  slot_used: array [slot_t] of boolean;
  parking: array [slot_t] of parking_t;
  ready_queue: array [0 .. CREDITS - 1] of slot_t;
  ready_count: 0 .. CREDITS;

  -- issue order per position, kept for the checks only
  issued: array [position_t] of array [0 .. TAGS - 1] of tag_t;
  issued_count: array [position_t] of 0 .. TAGS;

  -- events of the last clock, kept only when TRACE = 1
  trace_cycle: 0 .. TRACE_CYCLES;
  trace_dispatch_tag: tag_t;
  trace_dispatch_position: position_t;
  trace_dispatch_targets: width_t;
  trace_dispatch_ticket: ticket_t;
  trace_dispatch_credited: boolean;
  trace_return_tag: tag_t;
  trace_return_target: target_t;
  trace_return_interval: interval_t;
  trace_return_parked: boolean;
  trace_retire_tag: tag_t;
  trace_retire_target: target_t;
  trace_retire_parked: boolean;

function next_ticket(t: ticket_t): ticket_t;
begin
  return (t + 1) % TAGS;
end;

function credits_held(t: tag_t): count_t;
begin
  if entry[t].credited then
    return entry[t].targets;
  end;
  return 0;
end;

-- Earliest clock of this frame (or FRAME) at which a returning beat can arrive after this one
function next_arrival(): 0 .. FRAME;
var
  c: 0 .. FRAME;
begin
  if channel_busy > 1 then
    c := frame_clock + channel_busy;
  else
    c := frame_clock + 1;
  end;
  if c > LAST_BEAT_CLOCK then
    c := FRAME;
  end;
  return c;
end;

procedure push_ready(s: slot_t);
begin
  assert ready_count < CREDITS "ready queue overflow";
  assert !parking[s].ready "parked beat made ready twice";
  parking[s].ready := true;
  parking[s].ahead := ready_count;
  parking[s].missed := 0;
  parking[s].counted := false;
  ready_queue[ready_count] := s;
  ready_count := ready_count + 1;
end;

-- Make every parked beat of a quad ready, in target order
procedure wake(t: tag_t);
begin
  for b: target_t do
    for s: slot_t do
      if slot_used[s] then
        if parking[s].tag = t & parking[s].target = b then
          push_ready(s);
        end;
      end;
    end;
  end;
end;

-- Enter the retire pipeline. Retire is atomic here because the pipeline forwards its writes.
procedure retire_beat(t: tag_t; b: target_t; parked: boolean);
var
  p: position_t;
  n: tag_t;
begin
  p := entry[t].position;
  if TRACE = 1 then
    trace_retire_tag := t;
    trace_retire_target := b;
    trace_retire_parked := parked;
  end;

  -- check order against issue order
  assert b = entry[t].retired "beat retires ahead of an earlier beat of its quad";
  assert issued_count[p] > 0 "beat retires at a position with nothing issued";
  assert issued[p][0] = t "beat retires ahead of an earlier quad at its position";
  assert entry[t].ticket = retire_ticket[p] "beat retires without the retire ticket";
  entry[t].retired := entry[t].retired + 1;

  if entry[t].retired = entry[t].targets then
    assert entry[t].parked = 0 "quad retires with a beat still parked";

    -- advance ticket and drop from the issue order
    retire_ticket[p] := next_ticket(retire_ticket[p]);
    for i: 0 .. TAGS - 2 do
      if i + 1 < issued_count[p] then
        issued[p][i] := issued[p][i + 1];
      end;
    end;
    undefine issued[p][issued_count[p] - 1];
    issued_count[p] := issued_count[p] - 1;
    if retire_ticket[p] = issue_ticket[p] then
      undefine last_tag[p];
    end;

    -- wake the successor
    if entry[t].linked then
      n := entry[t].successor;
      assert active[n] "link names a free tag";
      assert entry[n].position = p "link names a quad at another position";
      assert entry[n].ticket = retire_ticket[p] "link names a quad without the next ticket";
      wake(n);
    end;

    -- free credits and tag
    free_credits := free_credits + credits_held(t);
    active[t] := false;
    undefine entry[t];
  end;
end;

-- Take a returning beat straight to the retire pipeline or into parking
procedure intake(t: tag_t; k: interval_t);
var
  b: target_t;
  p: position_t;
  head: boolean;
  found: boolean;
  s: slot_t;
begin
  assert pipe_busy = 0 "returning beat meets a busy retire pipeline";
  b := shader_next[t];
  shader_next[t] := shader_next[t] + 1;
  if shader_next[t] = shader_targets[t] then
    shader_next[t] := 0;
    shader_targets[t] := 0;
  end;

  -- check the order unit expects the beat
  assert active[t] "beat for a tag with no entry";
  assert b = entry[t].returned "beat out of target order";
  assert b < entry[t].targets "beat beyond the quad's targets";
  entry[t].returned := entry[t].returned + 1;
  if TRACE = 1 then
    trace_return_tag := t;
    trace_return_target := b;
    trace_return_interval := k;
  end;

  p := entry[t].position;
  head := entry[t].ticket = retire_ticket[p];
  if head & (SAME_QUAD_CHECK = 0 | entry[t].parked = 0) then
    if TRACE = 1 then
      trace_return_parked := false;
    end;
    retire_beat(t, b, false);
    pipe_busy := k - 1;
  else
    assert entry[t].credited "beat must park but its quad holds no credit";
    if head then
      cover "beat parks behind a ready beat of its quad" true;
    end;
    if TRACE = 1 then
      trace_return_parked := true;
    end;

    -- park in a free slot
    found := false;
    for x: slot_t do
      if !found & !slot_used[x] then
        s := x;
        found := true;
      end;
    end;
    assert found "parking storage full";
    slot_used[s] := true;
    parking[s].tag := t;
    parking[s].target := b;
    parking[s].interval := k;
    parking[s].ready := false;
    undefine parking[s].ahead;
    undefine parking[s].missed;
    undefine parking[s].counted;
    entry[t].parked := entry[t].parked + 1;
    if head then
      push_ready(s);
    end;
  end;
  channel_busy := k - 1;
end;

-- Start the oldest ready parked beat if its interval fits before the next possible arrival
procedure start_parked();
var
  s: slot_t;
  t: tag_t;
  b: target_t;
  k: interval_t;
begin
  if pipe_busy = 0 & ready_count > 0 then
    s := ready_queue[0];
    k := parking[s].interval;
    if frame_clock + k <= next_arrival()
       & (GAP_RULE = 1 | k = 1 | frame_clock > LAST_BEAT_CLOCK) then
      if frame_clock < LAST_BEAT_CLOCK then
        cover "parked beat starts in an idle gap" true;
      end;
      if channel_busy > 1 then
        cover "parked beat starts behind a parked arrival" true;
      end;
      if k = 2 & frame_clock >= LAST_BEAT_CLOCK then
        cover "parked interval 2 beat starts in the reserved window" true;
      end;
      if k = MAX_INTERVAL & frame_clock >= LAST_BEAT_CLOCK then
        cover "parked interval 4 beat starts in the reserved window" true;
      end;
      if parking[s].missed > 0 then
        cover "parked beat retires after a missed window" true;
      end;

      for i: 0 .. CREDITS - 2 do
        if i + 1 < ready_count then
          ready_queue[i] := ready_queue[i + 1];
        end;
      end;
      undefine ready_queue[ready_count - 1];
      ready_count := ready_count - 1;

      assert slot_used[s] & parking[s].ready "ready queue names an idle slot";
      t := parking[s].tag;
      b := parking[s].target;
      slot_used[s] := false;
      undefine parking[s];
      entry[t].parked := entry[t].parked - 1;
      retire_beat(t, b, true);
      pipe_busy := k - 1;
    end;
  end;
end;

-- Dispatch a quad. Pending and credits come from the tables as they stood at the clock start.
procedure dispatch(p: position_t; t: tag_t; n: width_t; pending: boolean; l: tag_t);
begin
  -- take credits and link behind the last quad at the position
  if pending then
    free_credits := free_credits - n;
    if active[l] then
      assert entry[l].position = p "last tag sits at another position";
      assert next_ticket(entry[l].ticket) = issue_ticket[p] "last tag is not the predecessor";
      assert !entry[l].linked "predecessor linked twice";
      entry[l].linked := true;
      entry[l].successor := t;
    else
      -- predecessor retired in this clock
      assert retire_ticket[p] = issue_ticket[p] "predecessor gone while the quad is not at the head";
      cover "predecessor retires in the dispatch clock" true;
    end;
  end;

  -- write the entry
  active[t] := true;
  entry[t].position := p;
  entry[t].ticket := issue_ticket[p];
  entry[t].targets := n;
  entry[t].credited := pending;
  entry[t].returned := 0;
  entry[t].retired := 0;
  entry[t].parked := 0;
  entry[t].linked := false;
  undefine entry[t].successor;

  last_tag[p] := t;
  issue_ticket[p] := next_ticket(issue_ticket[p]);
  issued[p][issued_count[p]] := t;
  issued_count[p] := issued_count[p] + 1;
  shader_next[t] := 0;
  shader_targets[t] := n;
  if TRACE = 1 then
    trace_dispatch_tag := t;
    trace_dispatch_position := p;
    trace_dispatch_targets := n;
    trace_dispatch_ticket := entry[t].ticket;
    trace_dispatch_credited := pending;
  end;
end;

procedure begin_clock();
begin
  if TRACE = 1 then
    undefine trace_dispatch_tag;
    undefine trace_dispatch_position;
    undefine trace_dispatch_targets;
    undefine trace_dispatch_ticket;
    undefine trace_dispatch_credited;
    undefine trace_return_tag;
    undefine trace_return_target;
    undefine trace_return_interval;
    undefine trace_return_parked;
    undefine trace_retire_tag;
    undefine trace_retire_target;
    undefine trace_retire_parked;
  end;

  -- open the window of the latency check
  if frame_clock = WINDOW_OPEN then
    for s: slot_t do
      if slot_used[s] then
        if parking[s].ready then
          parking[s].counted := true;
        end;
      end;
    end;
  end;
end;

procedure end_clock(arrived: boolean; leave: boolean);
begin
  -- count a window missed by every beat still waiting
  if frame_clock = FRAME - 1 then
    for s: slot_t do
      if slot_used[s] then
        if parking[s].ready then
          if parking[s].counted then
            parking[s].missed := parking[s].missed + 1;
            assert parking[s].missed <= parking[s].ahead "parked beat waits past its bound";
            parking[s].counted := false;
          end;
        end;
      end;
    end;
  end;

  if !arrived & channel_busy > 0 then
    channel_busy := channel_busy - 1;
  end;
  if ABSTRACT_FRAME = 0 then
    frame_clock := (frame_clock + 1) % FRAME;
  elsif frame_clock != 0 then
    frame_clock := (frame_clock + 1) % FRAME;
  elsif leave then
    frame_clock := FAR_END + 1;
  end;
  if TRACE = 1 & trace_cycle < TRACE_CYCLES then
    trace_cycle := trace_cycle + 1;
  end;
end;

-- Count down the pipeline after a clock that started nothing new
procedure drain_pipe(started: boolean);
begin
  if !started & pipe_busy > 0 then
    pipe_busy := pipe_busy - 1;
  end;
end;

function can_return(t: tag_t; k: interval_t): boolean;
begin
  return shader_next[t] < shader_targets[t]
         & channel_busy = 0
         & frame_clock + k <= LAST_BEAT_CLOCK + 1;
end;

function can_dispatch(p: position_t; t: tag_t; n: width_t): boolean;
begin
  return !active[t] & (issue_ticket[p] = retire_ticket[p] | free_credits >= n);
end;

-- Stimulus of a replayed case. The case tool rewrites the bodies of these four.
function replay_dispatch(c: 0 .. TRACE_CYCLES; p: position_t; t: tag_t; n: width_t): boolean;
begin
  return true;
end;

function replay_return(c: 0 .. TRACE_CYCLES; t: tag_t; k: interval_t): boolean;
begin
  return true;
end;

function replay_no_dispatch(c: 0 .. TRACE_CYCLES): boolean;
begin
  return true;
end;

function replay_no_return(c: 0 .. TRACE_CYCLES): boolean;
begin
  return true;
end;

function allow_dispatch(p: position_t; t: tag_t; n: width_t): boolean;
begin
  return can_dispatch(p, t, n) & (REPLAY = 0 | replay_dispatch(trace_cycle, p, t, n));
end;

function allow_return(t: tag_t; k: interval_t): boolean;
begin
  return can_return(t, k) & (REPLAY = 0 | replay_return(trace_cycle, t, k));
end;

function allow_no_dispatch(): boolean;
begin
  return REPLAY = 0 | replay_no_dispatch(trace_cycle);
end;

function allow_no_return(): boolean;
begin
  return REPLAY = 0 | replay_no_return(trace_cycle);
end;

-- Leaving the folded clocks is a choice only at the folded clock
function allow_leave(leave: boolean): boolean;
begin
  return !leave | (ABSTRACT_FRAME = 1 & frame_clock = 0);
end;

startstate "reset"
begin
  frame_clock := 0;
  channel_busy := 0;
  pipe_busy := 0;
  for p: position_t do
    issue_ticket[p] := 0;
    retire_ticket[p] := 0;
    undefine last_tag[p];
    undefine issued[p];
    issued_count[p] := 0;
  end;
  for t: tag_t do
    active[t] := false;
    undefine entry[t];
    shader_next[t] := 0;
    shader_targets[t] := 0;
  end;
  for s: slot_t do
    slot_used[s] := false;
    undefine parking[s];
  end;
  free_credits := CREDITS;
  undefine ready_queue;
  ready_count := 0;
  undefine issued;
  if TRACE = 1 then
    trace_cycle := 0;
  else
    undefine trace_cycle;
  end;
  undefine trace_dispatch_tag;
  undefine trace_dispatch_position;
  undefine trace_dispatch_targets;
  undefine trace_dispatch_ticket;
  undefine trace_dispatch_credited;
  undefine trace_return_tag;
  undefine trace_return_target;
  undefine trace_return_interval;
  undefine trace_return_parked;
  undefine trace_retire_tag;
  undefine trace_retire_target;
  undefine trace_retire_parked;
end;

-- One clock with no returning beat
ruleset leave: boolean; dp: position_t; dt: tag_t; dn: width_t do
  rule "clock with dispatch"
    allow_leave(leave) & allow_dispatch(dp, dt, dn) & allow_no_return()
  ==>
  var
    pending: boolean;
    l: tag_t;
    busy: busy_t;
  begin
    pending := issue_ticket[dp] != retire_ticket[dp];
    if pending then
      l := last_tag[dp];
    end;
    busy := pipe_busy;
    begin_clock();
    start_parked();
    dispatch(dp, dt, dn, pending, l);
    drain_pipe(busy = 0 & pipe_busy > 0);
    end_clock(false, leave);
  end;
end;

ruleset leave: boolean do
  rule "clock"
    allow_leave(leave) & allow_no_dispatch() & allow_no_return()
  ==>
  var
    busy: busy_t;
  begin
    busy := pipe_busy;
    begin_clock();
    start_parked();
    drain_pipe(busy = 0 & pipe_busy > 0);
    end_clock(false, leave);
  end;
end;

-- One clock with a returning beat
ruleset leave: boolean; rt: tag_t; rk: interval_t do
  rule "clock with return"
    allow_leave(leave) & allow_return(rt, rk) & allow_no_dispatch()
  ==>
  begin
    begin_clock();
    intake(rt, rk);
    end_clock(true, leave);
  end;

  ruleset dp: position_t; dt: tag_t; dn: width_t do
    rule "clock with return and dispatch"
      allow_leave(leave) & allow_return(rt, rk) & allow_dispatch(dp, dt, dn)
    ==>
    var
      pending: boolean;
      l: tag_t;
    begin
      pending := issue_ticket[dp] != retire_ticket[dp];
      if pending then
        l := last_tag[dp];
      end;
      begin_clock();
      intake(rt, rk);
      dispatch(dp, dt, dn, pending, l);
      end_clock(true, leave);
    end;
  end;
end;

-- Counting helpers for the invariants
function credits_out(): 0 .. TAGS * TARGETS;
var
  n: 0 .. TAGS * TARGETS;
begin
  n := 0;
  for t: tag_t do
    if active[t] then
      n := n + credits_held(t);
    end;
  end;
  return n;
end;

function used_slots(): 0 .. CREDITS;
var
  n: 0 .. CREDITS;
begin
  n := 0;
  for s: slot_t do
    if slot_used[s] then
      n := n + 1;
    end;
  end;
  return n;
end;

function ready_slots(): 0 .. CREDITS;
var
  n: 0 .. CREDITS;
begin
  n := 0;
  for s: slot_t do
    if slot_used[s] then
      if parking[s].ready then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function parked_beats(): 0 .. TAGS * TARGETS;
var
  n: 0 .. TAGS * TARGETS;
begin
  n := 0;
  for t: tag_t do
    if active[t] then
      n := n + entry[t].parked;
    end;
  end;
  return n;
end;

function live_at(p: position_t): 0 .. TAGS;
var
  n: 0 .. TAGS;
begin
  n := 0;
  for t: tag_t do
    if active[t] then
      if entry[t].position = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "credits conserved"
  free_credits + credits_out() = CREDITS;

invariant "parking within the quad's credits"
  forall t: tag_t do
    active[t] -> (entry[t].credited | entry[t].parked = 0)
  end;

invariant "parking storage matches parked beats"
  used_slots() = parked_beats();

invariant "parked beat is ready exactly when its quad is at the head"
  forall s: slot_t do
    slot_used[s] ->
      (parking[s].ready
       = (entry[parking[s].tag].ticket = retire_ticket[entry[parking[s].tag].position]))
  end;

invariant "ready count matches ready beats"
  ready_count = ready_slots();

invariant "issue order holds every live quad"
  forall p: position_t do issued_count[p] = live_at(p) end;

invariant "issue order follows the tickets"
  forall p: position_t do
    forall i: 0 .. TAGS - 1 do
      i < issued_count[p] ->
        (active[issued[p][i]]
         & entry[issued[p][i]].position = p
         & entry[issued[p][i]].ticket = (retire_ticket[p] + i) % TAGS)
    end
  end;

invariant "tickets count the live quads"
  forall p: position_t do
    (issue_ticket[p] + TAGS - retire_ticket[p]) % TAGS = issued_count[p] % TAGS
  end;

invariant "replay ends"
  REPLAY = 0 | trace_cycle < TRACE_CYCLES;

invariant "folded clocks end before the counted window"
  FAR_END < WINDOW_OPEN;

invariant "no interval runs into the reserved clocks"
  channel_busy = 0 | frame_clock + channel_busy <= LAST_BEAT_CLOCK + 1;

liveness "every quad can retire"
  DRAIN_CHECK = 0 | forall t: tag_t do !active[t] end;
