-- Retire ticket advance of the quad ordering models

-- Advance the retire ticket over a quad retired in turn and the run of retired tickets after it
procedure advance(p: position_t);
begin
  step(p);
  if WALK = 0 then
    for i: offset_t do
      if retired_after[p][0] then
        cover "retire ticket advances over a retired quad" true;
        step(p);
      end;
    end;
  end;
  if !retired_after[p][0] then
    land(p);
  end;
end;
