-- Helpers shared by the quad ordering models

function next_ticket(t: ticket_t): ticket_t;
begin
  return (t + 1) % TICKETS;
end;

function distance(first: ticket_t; last: ticket_t): ticket_t;
begin
  return (last + TICKETS - first) % TICKETS;
end;

-- Whether two sample masks share a sample
function meets(a: union_t; b: union_t): boolean;
var
  x: union_t;
  y: union_t;
begin
  x := a;
  y := b;
  for i: 0 .. SAMPLES - 1 do
    if x % 2 = 1 & y % 2 = 1 then
      return true;
    end;
    x := x / 2;
    y := y / 2;
  end;
  return false;
end;

-- Union of two sample masks
function combine(a: union_t; b: union_t): union_t;
var
  x: union_t;
  y: union_t;
  n: union_t;
  bit: union_t;
begin
  x := a;
  y := b;
  n := 0;
  bit := 1;
  for i: 0 .. SAMPLES - 1 do
    if x % 2 = 1 | y % 2 = 1 then
      n := n + bit;
    end;
    x := x / 2;
    y := y / 2;
    if i < SAMPLES - 1 then
      bit := bit * 2;
    end;
  end;
  return n;
end;

function credits_held(t: tag_t): count_t;
begin
  if entry[t].credited then
    return entry[t].targets;
  end;
  return 0;
end;

-- Whether a live quad of an earlier ticket is still pending at the quad's position
function earlier_pending(t: tag_t): boolean;
var
  p: position_t;
begin
  p := entry[t].position;
  for y: tag_t do
    if active[y] & y != t then
      if entry[y].position = p
         & distance(retire_ticket[p], entry[y].ticket)
           < distance(retire_ticket[p], entry[t].ticket) then
        return true;
      end;
    end;
  end;
  return false;
end;

function holds_ticket(t: tag_t): boolean;
begin
  return entry[t].ticket = retire_ticket[entry[t].position];
end;

-- Move the retire ticket one ticket on
procedure step(p: position_t);
begin
  retire_ticket[p] := next_ticket(retire_ticket[p]);
  for i: offset_t do
    if i < WINDOW then
      retired_after[p][i] := retired_after[p][i + 1];
    end;
  end;
  retired_after[p][WINDOW] := false;
end;
