-- Quad ordering message model

const
  POSITIONS: 1;
  TAGS: 3;
  CREDITS: 2;
  TARGETS: 2;
  SAMPLES: 2;

  -- tickets after the retire ticket that an independent quad may hold
  WINDOW: 1;

  -- 1: a beat parks while an earlier beat of its quad is parked (0 drops the check)
  SAME_QUAD_CHECK: 1;

  -- 1: credits go back early once the retire ticket has landed on the quad
  -- 0: once the quad with the ticket before it has retired
  GIVE_BACK_RULE: 1;

  -- 1: the retire ticket moves one ticket per step over a run of retired tickets
  WALK: 0;

  TICKETS: TAGS + WINDOW + 1;
  -- sample masks, 2 to the power SAMPLES
  MASKS: 4;

type
  position_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  slot_t: scalarset(CREDITS);
  ticket_t: 0 .. TICKETS - 1;
  target_t: 0 .. TARGETS - 1;
  count_t: 0 .. TARGETS;
  width_t: 1 .. TARGETS;
  mask_t: 1 .. MASKS - 1;
  union_t: 0 .. MASKS - 1;
  offset_t: 0 .. WINDOW;

  entry_t: record
    position: position_t;
    ticket: ticket_t;
    targets: width_t;
    mask: mask_t;
    dependent: boolean;
    credited: boolean;
    returned: count_t;
    retired: count_t;
    parked: count_t;
    linked: boolean;
    successor: tag_t;
  end;

  parking_t: record
    tag: tag_t;
    target: target_t;
    ready: boolean;
  end;

  notice_t: record
    tag: tag_t;
    position: position_t;
    credits: count_t;
    advanced: boolean;
    retire_ticket: ticket_t;
  end;

var
  -- dispatch
  issue_ticket: array [position_t] of ticket_t;
  seen_retire_ticket: array [position_t] of ticket_t;
  coverage: array [position_t] of union_t;
  last_dependent: array [position_t] of tag_t;
  tag_busy: array [tag_t] of boolean;
  free_credits: 0 .. CREDITS;
  credits_returning: 0 .. CREDITS;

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

  -- retire notices from order unit to dispatch
  notices: array [0 .. TAGS - 1] of notice_t;
  notice_count: 0 .. TAGS;

  -- issue order per position, kept for the checks only
  issued: array [position_t] of array [0 .. TAGS - 1] of tag_t;
  issued_count: array [position_t] of 0 .. TAGS;

-- include order_common.m

-- Whether the quad's credits may go back early
function can_give_back(t: tag_t): boolean;
var
  p: position_t;
  predecessor_live: boolean;
begin
  if !(entry[t].credited & entry[t].returned = 0) then
    return false;
  end;
  if GIVE_BACK_RULE = 1 then
    return holds_ticket(t);
  end;
  p := entry[t].position;
  predecessor_live := false;
  for y: tag_t do
    if active[y] then
      if entry[y].position = p & next_ticket(entry[y].ticket) = entry[t].ticket then
        predecessor_live := true;
      end;
    end;
  end;
  return !predecessor_live;
end;

procedure push_ready(s: slot_t);
begin
  assert ready_count < CREDITS "ready queue overflow";
  assert !parking[s].ready "parked beat made ready twice";
  parking[s].ready := true;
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
    end;
  end;
end;

-- include order_advance.m

procedure retire_beat(t: tag_t; b: target_t);
var
  p: position_t;
  offset: ticket_t;
begin
  p := entry[t].position;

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

    -- advance the ticket, or mark the ticket retired
    offset := distance(retire_ticket[p], entry[t].ticket);
    if offset = 0 then
      advance(p);
    else
      assert !entry[t].dependent "dependent quad retires out of turn";
      assert offset <= WINDOW "independent quad outside the window";
      retired_after[p][offset] := true;
    end;

    -- send tag and credits back to dispatch
    assert notice_count < TAGS "retire notice queue overflow";
    notices[notice_count].tag := t;
    notices[notice_count].position := p;
    notices[notice_count].credits := credits_held(t);
    notices[notice_count].advanced := offset = 0;
    if offset = 0 then
      notices[notice_count].retire_ticket := retire_ticket[p];
    else
      undefine notices[notice_count].retire_ticket;
    end;
    notice_count := notice_count + 1;

    active[t] := false;
    undefine entry[t];
  end;
end;

startstate "reset"
begin
  for p: position_t do
    issue_ticket[p] := 0;
    seen_retire_ticket[p] := 0;
    coverage[p] := 0;
    undefine last_dependent[p];
    retire_ticket[p] := 0;
    for i: offset_t do
      retired_after[p][i] := false;
    end;
    waiter_valid[p] := false;
    undefine waiter[p];
    undefine issued[p];
    issued_count[p] := 0;
  end;
  for t: tag_t do
    tag_busy[t] := false;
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
  credits_returning := 0;
  undefine ready_queue;
  ready_count := 0;
  undefine notices;
  notice_count := 0;
end;

-- Dispatch a quad at a position with one beat per target and a sample mask
ruleset p: position_t; t: tag_t; n: width_t; m: mask_t do
  rule "dispatch"
    !tag_busy[t]
    & (issue_ticket[p] = seen_retire_ticket[p]
       | (!meets(coverage[p], m) & distance(seen_retire_ticket[p], issue_ticket[p]) <= WINDOW)
       | free_credits >= n)
  ==>
  var
    pending: boolean;
    dependent: boolean;
    l: tag_t;
  begin
    assert !active[t] "free tag still has a live entry";

    -- classify against the position's coverage
    pending := issue_ticket[p] != seen_retire_ticket[p];
    dependent := pending
                 & (meets(coverage[p], m)
                    | distance(seen_retire_ticket[p], issue_ticket[p]) > WINDOW);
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
        cover "stale pending view at dispatch" true;
      else
        waiter_valid[p] := true;
        waiter[p] := t;
        if !isundefined(last_dependent[p]) then
          cover "dependent quad waits behind one that took the ticket at issue" true;
        end;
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
    entry[t].returned := 0;
    entry[t].retired := 0;
    entry[t].parked := 0;
    entry[t].linked := false;
    undefine entry[t].successor;

    tag_busy[t] := true;
    issue_ticket[p] := next_ticket(issue_ticket[p]);
    issued[p][issued_count[p]] := t;
    issued_count[p] := issued_count[p] + 1;
    shader_next[t] := 0;
    shader_targets[t] := n;
  end;
end;

-- Return the next beat of a quad from the shader array
ruleset t: tag_t do
  rule "return"
    shader_next[t] < shader_targets[t]
  ==>
  var
    b: target_t;
    p: position_t;
    head: boolean;
    found: boolean;
    s: slot_t;
  begin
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

    p := entry[t].position;
    head := holds_ticket(t);
    if !entry[t].dependent | (head & (SAME_QUAD_CHECK = 0 | entry[t].parked = 0)) then
      retire_beat(t, b);
    else
      assert entry[t].credited "beat must park but its quad holds no credit";
      if head then
        cover "beat parks behind a ready beat of its quad" true;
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
      parking[s].ready := false;
      entry[t].parked := entry[t].parked + 1;
      if head then
        push_ready(s);
      end;
    end;
  end;
end;

-- Retire the oldest ready parked beat
rule "retire parked"
  ready_count > 0
==>
var
  s: slot_t;
  t: tag_t;
  b: target_t;
begin
  s := ready_queue[0];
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
  retire_beat(t, b);
end;

-- Move the retire ticket one step over a retired ticket (walking variant only)
ruleset p: position_t do
  rule "walk"
    WALK = 1 & retired_after[p][0]
  ==>
  begin
    step(p);
    if !retired_after[p][0] then
      land(p);
    end;
  end;
end;

-- Give the credits of a quad that can no longer park back early
ruleset t: tag_t do
  rule "give back"
    active[t] & can_give_back(t)
  ==>
  begin
    cover "credits given back early" true;
    credits_returning := credits_returning + entry[t].targets;
    entry[t].credited := false;
  end;
end;

rule "credit return"
  credits_returning > 0
==>
begin
  free_credits := free_credits + credits_returning;
  credits_returning := 0;
end;

-- Deliver a retire notice to dispatch
rule "notice"
  notice_count > 0
==>
var
  t: tag_t;
  p: position_t;
begin
  t := notices[0].tag;
  p := notices[0].position;
  assert tag_busy[t] "notice frees a free tag";
  tag_busy[t] := false;
  free_credits := free_credits + notices[0].credits;
  if notices[0].advanced then
    seen_retire_ticket[p] := notices[0].retire_ticket;
    if seen_retire_ticket[p] = issue_ticket[p] then
      coverage[p] := 0;
    end;
  end;

  for i: 0 .. TAGS - 2 do
    if i + 1 < notice_count then
      notices[i] := notices[i + 1];
    end;
  end;
  undefine notices[notice_count - 1];
  notice_count := notice_count - 1;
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
  for i: 0 .. TAGS - 1 do
    if i < notice_count then
      n := n + notices[i].credits;
    end;
  end;
  return n;
end;

function busy_tags(): 0 .. TAGS;
var
  n: 0 .. TAGS;
begin
  n := 0;
  for t: tag_t do
    if tag_busy[t] then
      n := n + 1;
    end;
  end;
  return n;
end;

function live_entries(): 0 .. TAGS;
var
  n: 0 .. TAGS;
begin
  n := 0;
  for t: tag_t do
    if active[t] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- include order_checks.m

-- Retire ticket that dispatch will hold once every notice in flight has arrived
function retire_ticket_seen_later(p: position_t): ticket_t;
var
  r: ticket_t;
begin
  r := seen_retire_ticket[p];
  for i: 0 .. TAGS - 1 do
    if i < notice_count then
      if notices[i].position = p & notices[i].advanced then
        r := notices[i].retire_ticket;
      end;
    end;
  end;
  return r;
end;

invariant "credits conserved"
  free_credits + credits_returning + credits_out() = CREDITS;

invariant "tags conserved"
  busy_tags() = live_entries() + notice_count;

invariant "live entry only on a busy tag"
  forall t: tag_t do active[t] -> tag_busy[t] end;

-- A walking retire ticket moves after its notice has gone, so the walking variant skips this check
invariant "dispatch view follows the retire ticket"
  WALK = 1 | forall p: position_t do retire_ticket_seen_later(p) = retire_ticket[p] end;

liveness "every quad can retire"
  forall t: tag_t do !tag_busy[t] end;
