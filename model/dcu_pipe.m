const
  LINES: 3;
  WAYS: 2;
  STA_COMPARES_EVENT: true;    -- an STA in A2 drops its way on a matching event
  DRAIN_GUARD: true;           -- refuse a drain to a way the line pipe holds
  STALE_REJECT: true;          -- reject an STA whose set was written after its read
  MISS_STALE_REFUSE: true;     -- refuse a miss whose set is written before it allocates

type
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  pipe_t: 0..1;
  lp_op_t: enum { LP_NONE, LP_FILL, LP_SNOOP, LP_OWN };
  event_t: enum { EV_NONE, EV_FILL, EV_INVAL };

  lp_stage_t: record
    op: lp_op_t;
    line: line_t;
    way: way_t;
    found: boolean;              -- LP_SNOOP and LP_OWN: line present
  end;

  sta_stage_t: record
    valid: boolean;
    line: line_t;
    pipe: pipe_t;
    tags: array [way_t] of line_t;
    stale: boolean;
  end;

var
  -- ARRAYS
  tag_copy: array [pipe_t] of array [way_t] of line_t;
  owned: array [way_t] of boolean;   -- state flops, M or E
  present: array [way_t] of boolean; -- state flops, not I
  way_has_store: array [way_t] of boolean;
  memory_has_store: array [line_t] of boolean;

  -- MISS AND EVICTION
  mshr_valid: boolean;
  mshr_line: line_t;
  mshr_sent: boolean;
  mshr_filling: boolean;
  evict_valid: boolean;
  evict_line: line_t;
  evict_has_store: boolean;

  -- PIPES
  lp0: lp_stage_t;
  lp1: lp_stage_t;
  event: event_t;
  event_way: way_t;
  event_line: line_t;
  a0: sta_stage_t;
  a1: sta_stage_t;
  a2: sta_stage_t;

  -- STORE QUEUE ENTRY
  sq_valid: boolean;
  sq_line: line_t;
  sq_way_valid: boolean;
  sq_way: way_t;
  sq_written: boolean;         -- drained into the cache
  own_pending: boolean;        -- ownership request waiting for the line pipe
  stored_valid: boolean;       -- newest drained store, followed to memory
  stored_line: line_t;

procedure clear_lp(var s: lp_stage_t);
begin
  s.op := LP_NONE;
  undefine s.line;
  undefine s.way;
  s.found := false;
end;

procedure clear_sta(var s: sta_stage_t);
begin
  s.valid := false;
  undefine s.line;
  undefine s.pipe;
  undefine s.tags;
  s.stale := false;
end;

function hit_way(line: line_t): way_t;
begin
  for w: way_t do
    if present[w] & tag_copy[0][w] = line then
      return w;
    end;
  end;
  return 0;
end;

function is_present(line: line_t): boolean;
begin
  for w: way_t do
    if present[w] & tag_copy[0][w] = line then
      return true;
    end;
  end;
  return false;
end;

startstate
begin
  for p: pipe_t do
    for w: way_t do
      tag_copy[p][w] := 0;
    end;
  end;
  for w: way_t do
    owned[w] := false;
    present[w] := false;
    way_has_store[w] := false;
  end;
  for l: line_t do
    memory_has_store[l] := false;
  end;
  mshr_valid := false;
  undefine mshr_line;
  mshr_sent := false;
  mshr_filling := false;
  evict_valid := false;
  undefine evict_line;
  evict_has_store := false;
  clear_lp(lp0);
  clear_lp(lp1);
  event := EV_NONE;
  undefine event_way;
  undefine event_line;
  clear_sta(a0);
  clear_sta(a1);
  clear_sta(a2);
  sq_valid := false;
  undefine sq_line;
  sq_way_valid := false;
  undefine sq_way;
  sq_written := false;
  own_pending := false;
  stored_valid := false;
  undefine stored_line;
end;

function store_kept(): boolean;
begin
  for w: way_t do
    if present[w] & tag_copy[0][w] = stored_line then
      return way_has_store[w];
    end;
  end;
  if evict_valid & evict_line = stored_line then
    return evict_has_store;
  end;
  return memory_has_store[stored_line];
end;

-- One firing is one clock, and the parameters are that cycle's inputs.
-- Updates inside the rule follow the order of the edges in hardware.
ruleset sta_line: line_t; new_sta: boolean;
        snoop_line: line_t; snoop: boolean; fill: boolean; drain: boolean;
        victim: way_t; evict_done: boolean do
rule "cycle"
  (new_sta | sta_line = 0)
  & (snoop | snoop_line = 0)
  & (fill | victim = 0)
  & (!snoop | lp0.op = LP_NONE)
  & (!fill | (mshr_valid & mshr_sent & !mshr_filling & lp0.op = LP_NONE & !snoop))
  & (!drain | (sq_valid & sq_way_valid & !sq_written))
  & (!evict_done | evict_valid)
  & (!new_sta | (!sq_valid & !a0.valid & !a1.valid & !a2.valid))
==>
var
  next_lp0: lp_stage_t;
  next_lp1: lp_stage_t;
  next_event: event_t;
  next_event_way: way_t;
  next_event_line: line_t;
  next_a0: sta_stage_t;
  next_a1: sta_stage_t;
  next_a2: sta_stage_t;
  lp_write_set: boolean;
  lp_tag_edge: boolean;
  drain_ok: boolean;
  way: way_t;
  take_fill: boolean;
  lp0_hold: boolean;
  lp1_writes: boolean;
begin
  -- LINE PIPE ARBITRATION
  clear_lp(next_lp0);
  take_fill := fill & mshr_valid & mshr_sent & !mshr_filling & lp0.op = LP_NONE;
  if snoop & lp0.op = LP_NONE then
    next_lp0.op := LP_SNOOP;
    next_lp0.line := snoop_line;
  elsif take_fill & !snoop then
    mshr_filling := true;
    next_lp0.op := LP_FILL;
    next_lp0.line := mshr_line;
    next_lp0.way := victim;
  elsif own_pending & lp0.op = LP_NONE then
    next_lp0.op := LP_OWN;
    next_lp0.line := sq_line;
    own_pending := false;
  end;

  -- LP0: read tags and victim data at the end of the cycle
  clear_lp(next_lp1);
  lp_tag_edge := false;
  -- one-port tag RAMs: no read on the edge LP1 writes
  lp1_writes := lp1.op = LP_FILL | (lp1.op = LP_SNOOP & lp1.found);
  lp0_hold := (lp0.op = LP_FILL & present[lp0.way] & owned[lp0.way] & evict_valid)
              | (lp0.op != LP_NONE & lp1_writes);
  if lp0_hold then
    next_lp0 := lp0;
  elsif lp0.op != LP_NONE then
    next_lp1 := lp0;
    if lp0.op != LP_FILL then
      next_lp1.found := is_present(lp0.line);
      next_lp1.way := hit_way(lp0.line);
    end;
    lp_tag_edge := true;
  end;

  -- LP1: write tags, states and data
  next_event := EV_NONE;
  undefine next_event_way;
  undefine next_event_line;
  lp_write_set := false;
  switch lp1.op
    case LP_FILL:
      way := lp1.way;
      if present[way] & owned[way] then
        evict_valid := true;
        evict_line := tag_copy[0][way];
        evict_has_store := way_has_store[way];
      end;
      for p: pipe_t do
        tag_copy[p][way] := lp1.line;
      end;
      present[way] := true;
      owned[way] := true;
      way_has_store[way] := memory_has_store[lp1.line];
      mshr_valid := false;
      undefine mshr_line;
      mshr_sent := false;
      mshr_filling := false;
      next_event := EV_FILL;
      next_event_way := way;
      next_event_line := lp1.line;
      lp_write_set := true;
    case LP_SNOOP:
      if lp1.found then
        way := lp1.way;
        if owned[way] then
          memory_has_store[lp1.line] := way_has_store[way];
        end;
        present[way] := false;
        owned[way] := false;
        way_has_store[way] := false;
        next_event := EV_INVAL;
        next_event_way := way;
        next_event_line := lp1.line;
        lp_write_set := true;
      end;
      if evict_valid & evict_line = lp1.line then
        memory_has_store[lp1.line] := evict_has_store;
      end;
    case LP_OWN:
      if lp1.found & owned[lp1.way] then
        next_event := EV_FILL;
        next_event_way := lp1.way;
        next_event_line := lp1.line;
      elsif !mshr_valid then
        mshr_valid := true;
        mshr_line := lp1.line;
        mshr_sent := false;
      else
        own_pending := true;
      end;
  end;

  -- STORE DRAIN
  drain_ok := drain & sq_valid & sq_written = false & sq_way_valid;
  if drain_ok & DRAIN_GUARD then
    if (lp0.op = LP_FILL & lp0.way = sq_way) | (lp1.op = LP_FILL & lp1.way = sq_way)
       | (lp1.op = LP_SNOOP & lp1.found & lp1.way = sq_way)
       | (event != EV_NONE & event_way = sq_way) then
      drain_ok := false;
    end;
  end;
  if drain_ok & (lp0.op = LP_FILL & lp0.way = sq_way & lp_tag_edge) then
    -- victim read takes the bank this cycle
    drain_ok := false;
  end;
  if drain_ok then
    if !(present[sq_way] & owned[sq_way] & tag_copy[0][sq_way] = sq_line) then
      error "drain into a way that does not hold the store's line";
    end;
    way_has_store[sq_way] := true;
    sq_written := true;
    stored_valid := true;
    stored_line := sq_line;
  end;

  -- SQ ENTRY: events and ownership
  if sq_valid & !sq_written & event != EV_NONE then
    if sq_way_valid & event_way = sq_way then
      sq_way_valid := false;
    end;
    if event = EV_FILL & event_line = sq_line then
      sq_way_valid := true;
      sq_way := event_way;
    end;
  end;
  if sq_valid & !sq_written & !sq_way_valid & !own_pending
     & !(mshr_valid & mshr_line = sq_line)
     & lp0.op != LP_OWN & lp1.op != LP_OWN & next_lp0.op != LP_OWN then
    own_pending := true;
  end;

  -- STA PIPE
  clear_sta(next_a0);
  if new_sta then
    next_a0.valid := true;
    next_a0.line := sta_line;
    next_a0.pipe := 1;
  end;
  next_a1 := a0;
  if a0.valid then
    if lp_write_set & lp1.op != LP_NONE then
      -- the line pipe writes the tags on this edge: the read is lost
      clear_sta(next_a1);
    else
      for w: way_t do
        next_a1.tags[w] := tag_copy[a0.pipe][w];
      end;
    end;
  end;
  next_a2 := a1;
  if a1.valid & lp_write_set & STALE_REJECT then
    next_a2.stale := true;
  end;
  if a2.valid & !a2.stale then
    sq_valid := true;
    sq_line := a2.line;
    sq_written := false;
    sq_way_valid := false;
    for w: way_t do
      if present[w] & owned[w] & a2.tags[w] = a2.line then
        sq_way_valid := true;
        sq_way := w;
      end;
    end;
    if STA_COMPARES_EVENT & sq_way_valid & event != EV_NONE & event_way = sq_way then
      sq_way_valid := false;
    end;
    -- early ownership request
    if !sq_way_valid & !mshr_valid & !(MISS_STALE_REFUSE & lp_write_set) then
      mshr_valid := true;
      mshr_line := a2.line;
      mshr_sent := false;
    end;
  end;

  -- MISS SENT AND EVICTION BUFFER
  if mshr_valid & !mshr_sent & !(evict_valid & evict_line = mshr_line) then
    mshr_sent := true;
  end;
  if evict_done & evict_valid then
    memory_has_store[evict_line] := evict_has_store;
    evict_valid := false;
    undefine evict_line;
    evict_has_store := false;
  end;

  -- STORE RETIRES
  if sq_valid & sq_written then
    sq_valid := false;
    undefine sq_line;
    sq_way_valid := false;
    undefine sq_way;
    sq_written := false;
  end;

  lp0 := next_lp0;
  lp1 := next_lp1;
  event := next_event;
  if next_event = EV_NONE then
    undefine event_way;
    undefine event_line;
  else
    event_way := next_event_way;
    event_line := next_event_line;
  end;
  a0 := next_a0;
  a1 := next_a1;
  a2 := next_a2;
  if !sq_valid then
    own_pending := false;
  end;
end;
end;

invariant "drained store is kept"
  !stored_valid | store_kept();

invariant "tag copies agree"
  forall w: way_t do tag_copy[0][w] = tag_copy[1][w] end;

invariant "one way per line"
  forall v: way_t do forall w: way_t do
    (v = w | !present[v] | !present[w] | tag_copy[0][v] != tag_copy[0][w])
  end end;

