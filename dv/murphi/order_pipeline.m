-- Quad ordering retire pipeline model

const
  POSITIONS: 2;
  TAGS: 3;
  CREDITS: 2;
  TARGETS: 2;
  SAMPLES: 2;
  MAX_INTERVAL: 4;
  FRAME: 64;
  RESERVED: 4;

  -- tickets after the retire ticket that an independent quad may hold
  WINDOW: 1;

  -- sample masks, 2 to the power SAMPLES
  MASKS: 4;

  -- 1: a beat parks while an earlier beat of its quad is parked (0 drops the check)
  SAME_QUAD_CHECK: 1;

  -- 1: a parked beat of any interval starts in any gap proved free
  -- 0: a longer parked beat starts only inside the reserved clocks
  GAP_RULE: 1;

  -- 1: credits go back early once the retire ticket has landed on the quad
  -- 0: once the quad with the ticket before it has retired
  GIVE_BACK_RULE: 1;

  -- clocks from the landing of the retire ticket to the early give-back
  GIVE_BACK_DELAY: 2;

  -- 1: the retire ticket moves one ticket per clock over a run of retired tickets
  WALK: 0;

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

  TICKETS: TAGS + WINDOW + 1;

  TRACE_CYCLES: 255;

type
  position_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  slot_t: scalarset(CREDITS);
  ticket_t: 0 .. TICKETS - 1;
  target_t: 0 .. TARGETS - 1;
  count_t: 0 .. TARGETS;
  width_t: 1 .. TARGETS;
  interval_t: 1 .. MAX_INTERVAL;
  mask_t: 1 .. MASKS - 1;
  union_t: 0 .. MASKS - 1;
  offset_t: 0 .. WINDOW;
  countdown_t: 0 .. GIVE_BACK_DELAY;
  busy_t: 0 .. MAX_INTERVAL - 1;
  clock_t: 0 .. FRAME - 1;
  ahead_t: 0 .. CREDITS - 1;
  missed_t: 0 .. CREDITS;

  entry_t: record
    position: position_t;
    ticket: ticket_t;
    targets: width_t;
    mask: mask_t;
    dependent: boolean;
    credited: boolean;
    give_back: countdown_t;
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
  coverage: array [position_t] of union_t;
  last_dependent: array [position_t] of tag_t;
  free_credits: 0 .. CREDITS;

  -- shader array
  shader_next: array [tag_t] of count_t;
  shader_targets: array [tag_t] of count_t;

  -- order unit
  retire_ticket: array [position_t] of ticket_t;
  retired_after: array [position_t] of array [offset_t] of boolean;
  waiter_valid: array [position_t] of boolean;
  waiter: array [position_t] of tag_t;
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
  trace_dispatch_mask: mask_t;
  trace_give_back_tag: tag_t;
  trace_give_back_credits: count_t;
  trace_return_tag: tag_t;
  trace_return_target: target_t;
  trace_return_interval: interval_t;
  trace_return_parked: boolean;
  trace_retire_tag: tag_t;
  trace_retire_target: target_t;
  trace_retire_parked: boolean;

-- include order_common.m

-- Dependent quad at a position whose quads meet the new quad's mask or lie outside the window
function classify(p: position_t; m: mask_t): boolean;
begin
  return issue_ticket[p] != retire_ticket[p]
         & (meets(coverage[p], m) | distance(retire_ticket[p], issue_ticket[p]) > WINDOW);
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

-- Start the give-back check of a dependent quad
procedure arm_give_back(t: tag_t);
begin
  if entry[t].credited & entry[t].returned = 0 then
    entry[t].give_back := GIVE_BACK_DELAY;
  end;
end;

-- Wake the waiting dependent quad when the retire ticket lands on it
procedure land(p: position_t);
var
  w: tag_t;
begin
  if waiter_valid[p] then
    w := waiter[p];
    assert active[w] & entry[w].dependent & entry[w].position = p "waiter is not a live dependent quad";
    if entry[w].ticket = retire_ticket[p] then
      if entry[w].parked > 0 then
        cover "parked dependent quad woken" true;
      end;
      wake(w);
      if GIVE_BACK_RULE = 1 then
        arm_give_back(w);
      end;
    end;
  end;
end;

-- include order_advance.m

-- Enter the retire pipeline. Retire is atomic here because the pipeline forwards its writes.
procedure retire_beat(t: tag_t; b: target_t; parked: boolean);
var
  p: position_t;
  offset: ticket_t;
begin
  p := entry[t].position;
  if TRACE = 1 then
    trace_retire_tag := t;
    trace_retire_target := b;
    trace_retire_parked := parked;
  end;

  -- check data and order against every earlier quad at the position
  assert b = entry[t].retired "beat retires ahead of an earlier beat of its quad";
  for y: tag_t do
    if active[y] & y != t then
      if entry[y].position = p
         & distance(retire_ticket[p], entry[y].ticket)
           < distance(retire_ticket[p], entry[t].ticket) then
        assert !entry[t].dependent "dependent quad retires ahead of an earlier quad";
        assert !meets(entry[y].mask, entry[t].mask) | entry[y].retired > b | entry[y].targets <= b
          "sample written out of submission order";
        cover "independent quad retires ahead of an earlier quad" true;
      end;
    end;
  end;
  if entry[t].dependent then
    assert holds_ticket(t) "dependent beat retires without the retire ticket";
  end;
  entry[t].retired := entry[t].retired + 1;

  if entry[t].retired = entry[t].targets then
    assert entry[t].parked = 0 "quad retires with a beat still parked";

    -- drop from the issue order
    for i: 0 .. TAGS - 1 do
      if i < issued_count[p] then
        if issued[p][i] = t then
          for j: 0 .. TAGS - 2 do
            if j >= i & j + 1 < issued_count[p] then
              issued[p][j] := issued[p][j + 1];
            end;
          end;
        end;
      end;
    end;
    undefine issued[p][issued_count[p] - 1];
    issued_count[p] := issued_count[p] - 1;

    -- pass the waiter on to the next dependent quad
    if waiter_valid[p] & waiter[p] = t then
      if entry[t].linked then
        waiter[p] := entry[t].successor;
      else
        waiter_valid[p] := false;
        undefine waiter[p];
      end;
    end;
    if !isundefined(last_dependent[p]) then
      if last_dependent[p] = t then
        undefine last_dependent[p];
      end;
    end;

    -- the variant keyed to the predecessor arms its successor by ticket
    if GIVE_BACK_RULE = 0 then
      for y: tag_t do
        if active[y] & y != t then
          if entry[y].position = p & entry[y].ticket = next_ticket(entry[t].ticket) then
            arm_give_back(y);
          end;
        end;
      end;
    end;

    -- advance the ticket, or mark the ticket retired
    offset := distance(retire_ticket[p], entry[t].ticket);
    if offset = 0 then
      advance(p);
    else
      assert !entry[t].dependent "dependent quad retires out of turn";
      assert offset <= WINDOW "independent quad outside the window";
      retired_after[p][offset] := true;
    end;
    if retire_ticket[p] = issue_ticket[p] then
      coverage[p] := 0;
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
  head := holds_ticket(t);
  if !entry[t].dependent | (head & (SAME_QUAD_CHECK = 0 | entry[t].parked = 0)) then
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

-- Dispatch a quad. Its class and credits come from the tables as they stood at the clock start.
procedure dispatch(p: position_t; t: tag_t; n: width_t; m: mask_t; pending: boolean;
                   dependent: boolean);
var
  l: tag_t;
  predecessor_live: boolean;
begin
  if pending & !dependent then
    cover "independent quad dispatched behind a pending quad" true;
  end;
  if pending & !meets(coverage[p], m) & dependent then
    cover "disjoint quad outside the window is dependent" true;
  end;
  if pending then
    coverage[p] := combine(coverage[p], m);
  else
    coverage[p] := m;
  end;

  -- take credits and join the position's dependent quads
  if dependent then
    free_credits := free_credits - n;
    if waiter_valid[p] then
      l := last_dependent[p];
      assert !isundefined(l) "no last dependent quad while one waits";
      assert active[l] & entry[l].dependent & entry[l].position = p "last dependent quad is not live";
      assert !entry[l].linked "dependent quad linked twice";
      entry[l].linked := true;
      entry[l].successor := t;
    elsif retire_ticket[p] = issue_ticket[p] then
      cover "predecessor retires in the dispatch clock" true;
    else
      waiter_valid[p] := true;
      waiter[p] := t;
    end;
    last_dependent[p] := t;
  end;

  -- write the entry
  active[t] := true;
  entry[t].position := p;
  entry[t].ticket := issue_ticket[p];
  entry[t].targets := n;
  entry[t].mask := m;
  entry[t].dependent := dependent;
  entry[t].credited := dependent;
  undefine entry[t].give_back;
  entry[t].returned := 0;
  entry[t].retired := 0;
  entry[t].parked := 0;
  entry[t].linked := false;
  undefine entry[t].successor;
  if dependent & holds_ticket(t) then
    arm_give_back(t);
  end;
  if dependent & GIVE_BACK_RULE = 0 then
    -- the variant keyed to the predecessor arms a quad whose predecessor is gone
    predecessor_live := false;
    for y: tag_t do
      if active[y] & y != t then
        if entry[y].position = p & next_ticket(entry[y].ticket) = entry[t].ticket then
          predecessor_live := true;
        end;
      end;
    end;
    if !predecessor_live then
      arm_give_back(t);
    end;
  end;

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
    trace_dispatch_credited := dependent;
    trace_dispatch_mask := m;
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
    undefine trace_dispatch_mask;
    undefine trace_give_back_tag;
    undefine trace_give_back_credits;
    undefine trace_return_tag;
    undefine trace_return_target;
    undefine trace_return_interval;
    undefine trace_return_parked;
    undefine trace_retire_tag;
    undefine trace_retire_target;
    undefine trace_retire_parked;
  end;

  -- move a walking retire ticket one step, a clock after the retire
  if WALK = 1 then
    for p: position_t do
      if retired_after[p][0] then
        step(p);
        if !retired_after[p][0] then
          land(p);
        end;
      end;
    end;
  end;

  -- give credits back where no beat has come since the check started
  for t: tag_t do
    if active[t] then
      if !isundefined(entry[t].give_back) then
        if entry[t].give_back > 1 then
          entry[t].give_back := entry[t].give_back - 1;
        else
          if entry[t].returned = 0 then
            cover "credits given back early" true;
            assert entry[t].credited "credits given back twice";
            free_credits := free_credits + entry[t].targets;
            entry[t].credited := false;
            if TRACE = 1 then
              trace_give_back_tag := t;
              trace_give_back_credits := entry[t].targets;
            end;
          end;
          undefine entry[t].give_back;
        end;
      end;
    end;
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

function can_dispatch(p: position_t; t: tag_t; n: width_t; m: mask_t): boolean;
begin
  return !active[t] & (!classify(p, m) | free_credits >= n);
end;

-- Stimulus of a replayed case. The case tool rewrites the bodies of these four.
function replay_dispatch(c: 0 .. TRACE_CYCLES; p: position_t; t: tag_t; n: width_t; m: mask_t): boolean;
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

function allow_dispatch(p: position_t; t: tag_t; n: width_t; m: mask_t): boolean;
begin
  return can_dispatch(p, t, n, m) & (REPLAY = 0 | replay_dispatch(trace_cycle, p, t, n, m));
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
    coverage[p] := 0;
    undefine last_dependent[p];
    for i: offset_t do
      retired_after[p][i] := false;
    end;
    waiter_valid[p] := false;
    undefine waiter[p];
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
  undefine trace_dispatch_mask;
  undefine trace_give_back_tag;
  undefine trace_give_back_credits;
  undefine trace_return_tag;
  undefine trace_return_target;
  undefine trace_return_interval;
  undefine trace_return_parked;
  undefine trace_retire_tag;
  undefine trace_retire_target;
  undefine trace_retire_parked;
end;

-- One clock with no returning beat
ruleset leave: boolean; dp: position_t; dt: tag_t; dn: width_t; dm: mask_t do
  rule "clock with dispatch"
    allow_leave(leave) & allow_dispatch(dp, dt, dn, dm) & allow_no_return()
  ==>
  var
    pending: boolean;
    dependent: boolean;
    busy: busy_t;
  begin
    pending := issue_ticket[dp] != retire_ticket[dp];
    dependent := classify(dp, dm);
    busy := pipe_busy;
    begin_clock();
    start_parked();
    dispatch(dp, dt, dn, dm, pending, dependent);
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

  ruleset dp: position_t; dt: tag_t; dn: width_t; dm: mask_t do
    rule "clock with return and dispatch"
      allow_leave(leave) & allow_return(rt, rk) & allow_dispatch(dp, dt, dn, dm)
    ==>
    var
      pending: boolean;
      dependent: boolean;
    begin
      pending := issue_ticket[dp] != retire_ticket[dp];
      dependent := classify(dp, dm);
      begin_clock();
      intake(rt, rk);
      dispatch(dp, dt, dn, dm, pending, dependent);
      end_clock(true, leave);
    end;
  end;
end;

-- Counting helpers for the invariants

-- include order_checks.m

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

invariant "credits conserved"
  free_credits + credits_out() = CREDITS;

invariant "replay ends"
  REPLAY = 0 | trace_cycle < TRACE_CYCLES;

invariant "folded clocks end before the counted window"
  FAR_END < WINDOW_OPEN;

invariant "no interval runs into the reserved clocks"
  channel_busy = 0 | frame_clock + channel_busy <= LAST_BEAT_CLOCK + 1;

liveness "every quad can retire"
  DRAIN_CHECK = 0 | forall t: tag_t do !active[t] end;
