const
  WAYS: 2;
  LAG_MAX: 2;
  HISTORY_DEPTH: 8;

  -- Variant switches, rewritten by model.mk for the variant runs
  LOOKUP_RULE: 0;         -- 1 every event looks up at W+3 phase 2 and bypasses only its own window
  FORWARD_RULE: 0;        -- 1 forwarding takes the youngest write not yet landed
  DROP_RULE: 0;           -- 1 no write is ever dropped

type
  way_t: 0..WAYS - 1;
  phase_t: 0..3;
  age_t: 2..5;            -- windows since arrival, once the array has been read
  slot_t: 0..1;           -- apply sub-slot, 0 is A and 1 is B
  history_index_t: 0..HISTORY_DEPTH - 1;
  history_age_t: 0..HISTORY_DEPTH;   -- HISTORY_DEPTH means evicted
  lane_t: enum { ORDER, REPORT };

  -- Every write adds one to its way. A copy of a way is held as the number
  -- of applied writes it is missing, saturating at LAG_MAX, so 0 is the
  -- value the serial machine holds.
  lag_t: 0..LAG_MAX;
  image_t: array [way_t] of lag_t;

  -- Index 0 is the youngest write
  entry_t: record
    valid: boolean;
    way: way_t;
    lag: lag_t;
    landed: boolean;      -- kept only under FORWARD_RULE 1
  end;

  event_t: record
    present: boolean;
    lane: lane_t;
    operand: image_t;     -- array row at W+2, then history hits over it
    looked_up: boolean;
    applied: boolean;
    writes: boolean;
    way: way_t;
    lag: lag_t;
    history_age: history_age_t;
    written: boolean;
    overtaken: boolean;   -- a younger write to its way has landed
  end;

var
  phase: phase_t;
  array_row: image_t;
  history: array [history_index_t] of entry_t;
  pipe: array [age_t] of array [slot_t] of event_t;

-- HELPERS

procedure clear_event(var e: event_t);
begin
  undefine e;
  e.present := false;
end;

procedure new_event(var e: event_t; lane: lane_t);
begin
  undefine e;
  e.present := true;
  e.lane := lane;
  e.looked_up := false;
  e.applied := false;
end;

function write_pending(e: event_t): boolean;
begin
  return e.present & e.applied & e.writes & !e.written;
end;

function older(x: lag_t): lag_t;
begin
  if x = LAG_MAX then return LAG_MAX; end;
  return x + 1;
end;

-- Youngest entry for a way, or HISTORY_DEPTH when there is none
function youngest_entry(w: way_t; skip_landed: boolean): history_age_t;
begin
  for i: history_index_t do
    if history[i].valid & !isundefined(history[i].way) then
      if history[i].way = w & !(skip_landed & history[i].landed) then
        return i;
      end;
    end;
  end;
  return HISTORY_DEPTH;
end;

-- ARRAY READ AT W+2

procedure array_read(lane: lane_t);
begin
  for s: slot_t do
    if pipe[2][s].present then
      if pipe[2][s].lane = lane then
        pipe[2][s].operand := array_row;
      end;
    end;
  end;
end;

-- HISTORY LOOKUP

-- At the sample every older event has applied except the one in the
-- sub-slot being bypassed, so the history and the array read together
-- must already give the serial value.
procedure lookup(var e: event_t);
var i: history_age_t;
begin
  if !e.present then return; end;
  for w: way_t do
    i := youngest_entry(w, FORWARD_RULE = 1);
    if i < HISTORY_DEPTH then
      e.operand[w] := history[i].lag;
    end;
    assert e.operand[w] = 0 "history and array read miss an older write";
  end;
  e.looked_up := true;
end;

-- SERIAL MACHINE STEP

-- Every copy of the way falls one write further behind
procedure age_copies(w: way_t);
begin
  array_row[w] := older(array_row[w]);
  for i: history_index_t do
    if history[i].valid & !isundefined(history[i].way) then
      if history[i].way = w then
        history[i].lag := older(history[i].lag);
      end;
    end;
  end;
  for a: age_t do
    for s: slot_t do
      if pipe[a][s].present then
        if !pipe[a][s].applied then
          -- the report lane has not read the array yet in phase 0 of W+2
          if !isundefined(pipe[a][s].operand[w]) then
            pipe[a][s].operand[w] := older(pipe[a][s].operand[w]);
          end;
        elsif write_pending(pipe[a][s]) then
          if pipe[a][s].way = w then
            pipe[a][s].lag := older(pipe[a][s].lag);
          end;
        end;
      end;
    end;
  end;
end;

-- HISTORY INSERT

procedure insert_history(w: way_t);
begin
  -- Evicting the oldest entry must not lose a write still to land
  for a: age_t do
    for s: slot_t do
      if write_pending(pipe[a][s]) then
        assert pipe[a][s].history_age < HISTORY_DEPTH - 1
          "history entry evicted before its write landed";
      end;
    end;
  end;

  for i: history_index_t do
    if i > 0 then
      history[HISTORY_DEPTH - i] := history[HISTORY_DEPTH - i - 1];
    end;
  end;
  undefine history[0];
  history[0].valid := true;
  history[0].way := w;
  history[0].lag := 0;
  if FORWARD_RULE = 1 then
    history[0].landed := false;
  end;

  for a: age_t do
    for s: slot_t do
      if write_pending(pipe[a][s]) then
        pipe[a][s].history_age := pipe[a][s].history_age + 1;
      end;
    end;
  end;

  -- An entry behind a younger write to its way can never be selected
  -- again, so its contents leave the model state.
  if FORWARD_RULE = 0 then
    for i: history_index_t do
      if i > 0 & history[i].valid & !isundefined(history[i].way) then
        if history[i].way = w then
          undefine history[i].way;
          undefine history[i].lag;
        end;
      end;
    end;
  end;
end;

-- APPLY IN SUB-SLOT A OR B OF W+4

function bypass_event(s: slot_t): event_t;
var none: event_t;
begin
  if s = 1 then return pipe[4][0]; end;
  if LOOKUP_RULE = 1 then
    clear_event(none);
    return none;
  end;
  return pipe[5][1];
end;

procedure apply(s: slot_t; choice: 0..WAYS);
var e: event_t;
var previous: event_t;
var w: way_t;
begin
  e := pipe[4][s];
  if !e.present then return; end;
  assert e.looked_up "apply before the history lookup";
  previous := bypass_event(s);

  for x: way_t do
    if previous.present then
      if previous.applied & previous.writes then
        if previous.way = x then
          e.operand[x] := previous.lag;
        end;
      end;
    end;
    assert e.operand[x] = 0 "event operand differs from the serial machine";
  end;

  undefine e.operand;
  e.applied := true;
  e.writes := false;
  pipe[4][s] := e;
  if choice != 0 then
    w := choice - 1;
    age_copies(w);
    insert_history(w);
    pipe[4][s].writes := true;
    pipe[4][s].way := w;
    pipe[4][s].lag := 0;
    pipe[4][s].written := false;
    pipe[4][s].overtaken := false;
    pipe[4][s].history_age := 0;
  end;
end;

-- ARRAY WRITE AT W+5

procedure array_write(lane: lane_t);
var e: event_t;
var younger: boolean;
begin
  for s: slot_t do
    e := pipe[5][s];
    if write_pending(e) then
      if e.lane = lane then
        assert e.history_age < HISTORY_DEPTH "own history entry evicted before the write";
        younger := false;
        for i: history_index_t do
          if i < e.history_age & history[i].valid then
            if !isundefined(history[i].way) then
              if history[i].way = e.way then younger := true; end;
            end;
          end;
        end;

        if younger & DROP_RULE = 0 then
          -- dropped, the younger write carries the change
        else
          assert !e.overtaken "write lands after a younger write to the same way";
          array_row[e.way] := e.lag;
          if FORWARD_RULE = 1 then
            history[e.history_age].landed := true;
          end;
          -- Older writes to this way still in flight are now behind it
          for a: age_t do
            for t: slot_t do
              if write_pending(pipe[a][t]) then
                if pipe[a][t].way = e.way & pipe[a][t].history_age > e.history_age then
                  pipe[a][t].overtaken := true;
                end;
              end;
            end;
          end;
        end;
        undefine e;
        e.present := true;
        e.lane := lane;
        e.applied := true;
        e.writes := true;
        e.written := true;
        pipe[5][s] := e;
      end;
    end;
  end;
end;

-- WINDOW BOUNDARY

-- Pattern 0 idle, 1 order alone, 2 report alone, 3 order then report,
-- 4 report first (or in the same cycle) then order. The first arrival
-- takes sub-slot A.
procedure next_window(pattern: 0..4);
begin
  for s: slot_t do
    assert !write_pending(pipe[5][s]) "event retired with its write pending";
  end;
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  for s: slot_t do
    clear_event(pipe[2][s]);
  end;
  switch pattern
  case 1: new_event(pipe[2][0], ORDER);
  case 2: new_event(pipe[2][0], REPORT);
  case 3: new_event(pipe[2][0], ORDER); new_event(pipe[2][1], REPORT);
  case 4: new_event(pipe[2][0], REPORT); new_event(pipe[2][1], ORDER);
  end;
end;

function applying(s: slot_t): boolean;
begin
  return pipe[4][s].present;
end;

function drained(): boolean;
begin
  for a: age_t do
    for s: slot_t do
      if write_pending(pipe[a][s]) then return false; end;
    end;
  end;
  return true;
end;

-- START

startstate "empty pipeline"
begin
  phase := 0;
  for w: way_t do
    array_row[w] := 0;
  end;
  for i: history_index_t do
    undefine history[i];
    history[i].valid := false;
  end;
  for a: age_t do
    for s: slot_t do
      clear_event(pipe[a][s]);
    end;
  end;
end;

-- ONE CLOCK CYCLE

-- Arrivals of a window are drawn when it reaches the array read, because
-- nothing in this model happens to an event before W+2. The way an event
-- writes, if any, is drawn when it applies. Within a cycle a lookup samples
-- the history before that cycle's array write or insert.
ruleset pattern: 0..4; choice: 0..WAYS do
  rule "cycle"
    (phase = 3 | pattern = 0)
    & (choice = 0 | (phase = 1 & applying(0)) | (phase = 3 & applying(1)))
  ==>
  begin
    switch phase
    case 0:
      array_read(ORDER);
      if LOOKUP_RULE = 0 then lookup(pipe[4][1]); end;
      phase := 1;
    case 1:
      array_read(REPORT);
      apply(0, choice);
      phase := 2;
    case 2:
      lookup(pipe[3][0]);
      if LOOKUP_RULE = 1 then lookup(pipe[3][1]); end;
      array_write(ORDER);
      phase := 3;
    case 3:
      array_write(REPORT);
      apply(1, choice);
      next_window(pattern);
      phase := 0;
    end;
  end;
end;

-- PROPERTIES

invariant "array and history hold the serial state"
  forall w: way_t do
    youngest_entry(w, false) < HISTORY_DEPTH
      ? history[youngest_entry(w, false)].lag = 0
      : array_row[w] = 0
  end;

invariant "drained array equals the serial state"
  drained() -> forall w: way_t do array_row[w] = 0 end;

cover "report in A dropped behind the order in B"
  phase = 0 & pipe[5][0].present & pipe[5][1].present
  & pipe[5][0].lane = REPORT & pipe[5][0].writes & pipe[5][1].writes
  & pipe[5][0].way = pipe[5][1].way;

cover "sub-slot A takes the previous window's B from the bypass"
  phase = 1 & pipe[4][0].present & write_pending(pipe[5][1])
  & pipe[4][0].operand[pipe[5][1].way] != 0;

cover "sub-slot B takes its own window's A from the bypass"
  phase = 3 & pipe[4][1].present & write_pending(pipe[4][0])
  & pipe[4][1].operand[pipe[4][0].way] != 0;
