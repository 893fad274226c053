-- Quad ordering message model

const
  POSITIONS: 2;
  TAGS: 3;
  CREDITS: 2;
  TARGETS: 2;

  -- 1: a beat parks while an earlier beat of its quad is parked (0 drops the check)
  SAME_QUAD_CHECK: 1;

type
  position_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  slot_t: scalarset(CREDITS);
  ticket_t: 0 .. TAGS - 1;
  target_t: 0 .. TARGETS - 1;
  count_t: 0 .. TARGETS;
  width_t: 1 .. TARGETS;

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

  parking_t: record
    tag: tag_t;
    target: target_t;
    ready: boolean;
  end;

  notice_t: record
    tag: tag_t;
    position: position_t;
    credits: count_t;
  end;

var
  -- dispatch
  issue_ticket: array [position_t] of ticket_t;
  seen_retire_ticket: array [position_t] of ticket_t;
  last_tag: array [position_t] of tag_t;
  tag_busy: array [tag_t] of boolean;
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

  -- retire notices from order unit to dispatch
  notices: array [0 .. TAGS - 1] of notice_t;
  notice_count: 0 .. TAGS;

  -- issue order per position, kept for the checks only
  issued: array [position_t] of array [0 .. TAGS - 1] of tag_t;
  issued_count: array [position_t] of 0 .. TAGS;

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

procedure retire_beat(t: tag_t; b: target_t);
var
  p: position_t;
  n: tag_t;
begin
  p := entry[t].position;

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

    -- send tag and credits back to dispatch
    assert notice_count < TAGS "retire notice queue overflow";
    notices[notice_count].tag := t;
    notices[notice_count].position := p;
    notices[notice_count].credits := credits_held(t);
    notice_count := notice_count + 1;

    -- wake the successor
    if entry[t].linked then
      n := entry[t].successor;
      assert active[n] "link names a free tag";
      assert entry[n].position = p "link names a quad at another position";
      assert entry[n].ticket = retire_ticket[p] "link names a quad without the next ticket";
      if entry[n].parked > 0 then
        cover "parked successor woken" true;
      end;
      wake(n);
    end;

    active[t] := false;
    undefine entry[t];
  end;
end;

startstate "reset"
begin
  for p: position_t do
    issue_ticket[p] := 0;
    seen_retire_ticket[p] := 0;
    retire_ticket[p] := 0;
    undefine last_tag[p];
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
  undefine ready_queue;
  ready_count := 0;
  undefine notices;
  notice_count := 0;
end;

-- Dispatch a quad at a position with one beat per target
ruleset p: position_t; t: tag_t; n: width_t do
  rule "dispatch"
    !tag_busy[t] & (issue_ticket[p] = seen_retire_ticket[p] | free_credits >= n)
  ==>
  var
    pending: boolean;
    l: tag_t;
  begin
    pending := issue_ticket[p] != seen_retire_ticket[p];
    assert !active[t] "free tag still has a live entry";

    -- take credits and link behind the last quad at the position
    if pending then
      free_credits := free_credits - n;
      l := last_tag[p];
      if active[l] then
        assert entry[l].position = p "last tag sits at another position";
        assert next_ticket(entry[l].ticket) = issue_ticket[p] "last tag is not the predecessor";
        assert !entry[l].linked "predecessor linked twice";
        entry[l].linked := true;
        entry[l].successor := t;
      else
        -- retired but not yet noticed by dispatch
        assert retire_ticket[p] = issue_ticket[p] "predecessor gone while the quad is not at the head";
        cover "stale pending view at dispatch" true;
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

    tag_busy[t] := true;
    last_tag[p] := t;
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
    head := entry[t].ticket = retire_ticket[p];
    if head & (SAME_QUAD_CHECK = 0 | entry[t].parked = 0) then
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
  seen_retire_ticket[p] := next_ticket(seen_retire_ticket[p]);
  if seen_retire_ticket[p] = issue_ticket[p] then
    undefine last_tag[p];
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

function notices_at(p: position_t): 0 .. TAGS;
var
  n: 0 .. TAGS;
begin
  n := 0;
  for i: 0 .. TAGS - 1 do
    if i < notice_count then
      if notices[i].position = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "credits conserved"
  free_credits + credits_out() = CREDITS;

invariant "tags conserved"
  busy_tags() = live_entries() + notice_count;

invariant "live entry only on a busy tag"
  forall t: tag_t do active[t] -> tag_busy[t] end;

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

invariant "dispatch view counts its busy tags"
  forall p: position_t do
    (issue_ticket[p] + TAGS - seen_retire_ticket[p]) % TAGS
    = (issued_count[p] + notices_at(p)) % TAGS
  end;

liveness "every quad can retire"
  forall t: tag_t do !tag_busy[t] end;
