-- Checks shared by the quad ordering models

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

function retired_at(p: position_t): 0 .. WINDOW + 1;
var
  n: 0 .. WINDOW + 1;
begin
  n := 0;
  for i: offset_t do
    if retired_after[p][i] then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "parking within the quad's credits"
  forall t: tag_t do
    active[t] -> (entry[t].credited | entry[t].parked = 0)
  end;

invariant "parking storage matches parked beats"
  used_slots() = parked_beats();

invariant "parked beat is ready exactly when its quad is at the head"
  forall s: slot_t do
    slot_used[s] -> (parking[s].ready = holds_ticket(parking[s].tag))
  end;

invariant "parked beat is ready once its earlier quads have retired"
  forall s: slot_t do
    slot_used[s] -> (parking[s].ready = !earlier_pending(parking[s].tag))
  end;

invariant "ready count matches ready beats"
  ready_count = ready_slots();

invariant "issue order holds every live quad"
  forall p: position_t do issued_count[p] = live_at(p) end;

invariant "issue order follows the tickets"
  forall p: position_t do
    forall i: 0 .. TAGS - 2 do
      i + 1 < issued_count[p] ->
        distance(retire_ticket[p], entry[issued[p][i]].ticket)
        < distance(retire_ticket[p], entry[issued[p][i + 1]].ticket)
    end
  end;

invariant "tickets count the live and early retired quads"
  forall p: position_t do
    distance(retire_ticket[p], issue_ticket[p]) = live_at(p) + retired_at(p)
  end;

invariant "waiter is the oldest waiting dependent quad"
  forall p: position_t do
    forall t: tag_t do
      (active[t] & entry[t].position = p & entry[t].dependent & !holds_ticket(t))
      -> (waiter_valid[p]
          & distance(retire_ticket[p], entry[waiter[p]].ticket)
            <= distance(retire_ticket[p], entry[t].ticket))
    end
  end;
