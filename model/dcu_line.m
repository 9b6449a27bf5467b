const
  VALUES: 4;
  DELAY_LIMIT: 2;              -- stands for the 128-cycle reservation hold
  HOLD_ATOMIC_WINDOW: true;    -- snoops wait from an AMO read or SC check to its write
  HOLD_MISS_ON_EVICTION: true; -- a miss waits for the eviction buffer's write response
  HOLD_ARRIVED_FILL: true;     -- snoops wait for a fill that has sent its RACK
  ALLOW_ERRORS: true;

type
  value_t: 0..VALUES-1;
  mesi_t: enum { MESI_I, MESI_S, MESI_E, MESI_M };
  request_t: enum { REQ_NONE, REQ_READ_NSD, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE };
  snoop_t: enum { SNP_READ_ONCE, SNP_READ_SHARED, SNP_READ_CLEAN, SNP_READ_NSD,
                  SNP_READ_UNIQUE, SNP_CLEAN_SHARED, SNP_CLEAN_INVALID,
                  SNP_MAKE_INVALID };
  home_t: enum { HOME_IDLE, HOME_WAIT_RACK, HOME_WAIT_WACK, HOME_PEER };
  amo_t: enum { AMO_IDLE, AMO_WANT, AMO_LOCKED };

  read_resp_t: record
    valid: boolean;
    data: value_t;
    shared: boolean;
    dirty: boolean;
    err: boolean;
  end;

  snoop_resp_t: record
    valid: boolean;
    data_transfer: boolean;
    pass_dirty: boolean;
    is_shared: boolean;
    data: value_t;
  end;

-- Every write is an increment, so a line's value counts the writes
var
  latest: value_t;             -- value after the newest completed write
  memory: value_t;

  -- OUR D-CACHE
  state: mesi_t;
  data: value_t;
  mshr: request_t;
  mshr_sent: boolean;
  mshr_for_store: boolean;
  evict_valid: boolean;
  evict_data: value_t;
  evict_sent: boolean;
  evict_live: boolean;         -- cleared when a snoop takes the victim
  store_pending: boolean;
  amo: amo_t;
  amo_value: value_t;
  reserved: boolean;
  sc_passed: boolean;
  delay: 0..DELAY_LIMIT;
  error_reported: boolean;

  -- CHANNELS
  ar_valid: boolean;
  ar_kind: request_t;
  r: read_resp_t;
  fill: read_resp_t;           -- arrived in the MSHR, RACK sent, not installed
  rack: boolean;
  aw_valid: boolean;
  aw_data: value_t;
  b_valid: boolean;
  b_err: boolean;
  wack: boolean;
  ac_valid: boolean;
  ac_kind: snoop_t;
  cr: snoop_resp_t;

  -- PEER AND L2
  peer_state: mesi_t;
  peer_data: value_t;
  home: home_t;
  home_snoop: snoop_t;
  ours_unique: boolean;        -- L2 records our core as unique holder

function inc(v: value_t): value_t;
begin
  return (v + 1) % VALUES;
end;

function owned(s: mesi_t): boolean;
begin
  return s = MESI_E | s = MESI_M;
end;

procedure clear_read_resp();
begin
  r.valid := false;
  undefine r.data;
  r.shared := false;
  r.dirty := false;
  r.err := false;
end;

procedure clear_fill();
begin
  fill.valid := false;
  undefine fill.data;
  fill.shared := false;
  fill.dirty := false;
  fill.err := false;
end;

procedure clear_snoop_resp();
begin
  cr.valid := false;
  cr.data_transfer := false;
  cr.pass_dirty := false;
  cr.is_shared := false;
  undefine cr.data;
end;

procedure drop_line();
begin
  state := MESI_I;
  undefine data;
  reserved := false;
  delay := 0;
end;

startstate
begin
  latest := 0;
  memory := 0;
  state := MESI_I;
  undefine data;
  mshr := REQ_NONE;
  mshr_sent := false;
  mshr_for_store := false;
  evict_valid := false;
  undefine evict_data;
  evict_sent := false;
  evict_live := false;
  store_pending := false;
  amo := AMO_IDLE;
  undefine amo_value;
  reserved := false;
  sc_passed := false;
  delay := 0;
  error_reported := false;
  ar_valid := false;
  ar_kind := REQ_NONE;
  clear_read_resp();
  clear_fill();
  rack := false;
  aw_valid := false;
  undefine aw_data;
  b_valid := false;
  b_err := false;
  wack := false;
  ac_valid := false;
  ac_kind := SNP_READ_ONCE;
  clear_snoop_resp();
  peer_state := MESI_I;
  undefine peer_data;
  home := HOME_IDLE;
  home_snoop := SNP_READ_ONCE;
  ours_unique := false;
end;

-- ===========================================================================
-- LOADS, STORES AND OWNERSHIP
-- ===========================================================================
rule "load miss"
  state = MESI_I & mshr = REQ_NONE
==>
begin
  mshr := REQ_READ_NSD;
  mshr_sent := false;
  mshr_for_store := false;
end;

rule "store issue"
  !store_pending & amo = AMO_IDLE & !sc_passed
==>
begin
  store_pending := true;
end;

rule "ownership request"
  (store_pending | amo = AMO_WANT) & !owned(state) & mshr = REQ_NONE
==>
begin
  if state = MESI_S then
    mshr := REQ_CLEAN_UNIQUE;
  else
    mshr := REQ_READ_UNIQUE;
  end;
  mshr_sent := false;
  mshr_for_store := true;
end;

rule "store drain"
  store_pending & owned(state)
==>
begin
  data := inc(data);
  latest := inc(latest);
  state := MESI_M;
  store_pending := false;
end;

rule "send read"
  mshr != REQ_NONE & !mshr_sent & !ar_valid
  & !(HOLD_MISS_ON_EVICTION & evict_valid)
==>
begin
  ar_valid := true;
  ar_kind := mshr;
  mshr_sent := true;
end;

-- RACK leaves when the last beat arrives, before the line pipe installs it
rule "read response"
  r.valid & !fill.valid
==>
begin
  fill := r;
  clear_read_resp();
  rack := true;
end;

rule "fill install"
  fill.valid
==>
begin
  if fill.err then
    -- nothing installed, a waiting store is discarded and reported
    if mshr_for_store then
      store_pending := false;
      if amo = AMO_WANT then
        amo := AMO_IDLE;
      end;
      error_reported := true;
    end;
    mshr := REQ_NONE;
  elsif mshr = REQ_READ_NSD then
    if fill.shared & fill.dirty then
      error "SharedDirty returned to ReadNotSharedDirty";
    end;
    if state != MESI_I then
      error "fill for a line already present";
    end;
    data := fill.data;
    if fill.shared then
      state := MESI_S;
    elsif fill.dirty then
      state := MESI_M;
    else
      state := MESI_E;
    end;
    mshr := REQ_NONE;
  elsif mshr = REQ_READ_UNIQUE then
    if fill.shared then
      error "ReadUnique answered shared";
    end;
    data := fill.data;
    state := (fill.dirty ? MESI_M : MESI_E);
    mshr := REQ_NONE;
  elsif mshr = REQ_CLEAN_UNIQUE then
    if state = MESI_S then
      state := MESI_E;
      mshr := REQ_NONE;
    elsif state = MESI_E | state = MESI_M then
      -- already owned: a ReadUnique would refill over our stores
      mshr := REQ_NONE;
    else
      -- a snoop took the line while CleanUnique was in flight
      mshr := REQ_READ_UNIQUE;
      mshr_sent := false;
    end;
  else
    error "read response without a request";
  end;
  clear_fill();
end;

-- ===========================================================================
-- EVICTION
-- ===========================================================================
rule "evict"
  state != MESI_I & mshr = REQ_NONE & !evict_valid & amo != AMO_LOCKED
  & !sc_passed & !store_pending
==>
begin
  if state = MESI_M then
    evict_valid := true;
    evict_data := data;
    evict_sent := false;
    evict_live := true;
  end;
  drop_line();
end;

rule "send write-back"
  evict_valid & !evict_sent & !aw_valid
==>
begin
  aw_valid := true;
  aw_data := evict_data;
  evict_sent := true;
end;

rule "write response"
  b_valid
==>
begin
  if !evict_valid then
    error "write response without an eviction";
  end;
  if b_err then
    -- the dirty line is gone; it is reported, not silent
    error_reported := true;
    latest := memory;
  end;
  evict_valid := false;
  undefine evict_data;
  evict_sent := false;
  evict_live := false;
  b_valid := false;
  b_err := false;
  wack := true;
end;

-- ===========================================================================
-- ATOMICS
-- ===========================================================================
rule "amo start"
  amo = AMO_IDLE & !store_pending & !sc_passed & !reserved
==>
begin
  amo := AMO_WANT;
end;

rule "amo read"
  amo = AMO_WANT & owned(state)
==>
begin
  amo := AMO_LOCKED;
  amo_value := data;
end;

rule "amo write"
  amo = AMO_LOCKED
==>
begin
  if !owned(state) then
    error "AMO write without the line";
  end;
  data := inc(amo_value);
  latest := inc(latest);
  state := MESI_M;
  amo := AMO_IDLE;
  undefine amo_value;
end;

rule "load reserved"
  owned(state) & !reserved & amo = AMO_IDLE & !store_pending
==>
begin
  reserved := true;
  delay := 0;
end;

rule "sc check"
  reserved & !sc_passed
==>
begin
  sc_passed := true;
end;

rule "sc write"
  sc_passed
==>
begin
  if !owned(state) then
    error "SC reported success without the line";
  end;
  data := inc(data);
  latest := inc(latest);
  state := MESI_M;
  sc_passed := false;
  reserved := false;
  delay := 0;
end;

rule "reservation clear"
  reserved & !sc_passed
==>
begin
  reserved := false;
  delay := 0;
end;

-- ===========================================================================
-- SNOOPS
-- ===========================================================================
function snoop_held(): boolean;
begin
  return (HOLD_ATOMIC_WINDOW & (amo = AMO_LOCKED | sc_passed))
       | (reserved & delay < DELAY_LIMIT);
end;

rule "reservation delay"
  ac_valid & !cr.valid & reserved & delay < DELAY_LIMIT
==>
begin
  delay := delay + 1;
end;

rule "snoop"
  ac_valid & !cr.valid & !snoop_held() & !(HOLD_ARRIVED_FILL & fill.valid)
==>
var keeps: boolean;
begin
  cr.valid := true;
  cr.data_transfer := false;
  cr.pass_dirty := false;
  cr.is_shared := false;
  keeps := false;
  if evict_valid & evict_live then
    -- the victim answers from the eviction buffer
    if ac_kind != SNP_MAKE_INVALID then
      cr.data_transfer := true;
      cr.data := evict_data;
      cr.pass_dirty := (ac_kind != SNP_READ_ONCE);
    end;
    -- ReadOnce leaves the write-back owed, so the L2 must still store it
    keeps := (ac_kind = SNP_READ_ONCE);
    evict_live := keeps;
  elsif state = MESI_S then
    keeps := (ac_kind = SNP_READ_ONCE | ac_kind = SNP_READ_SHARED
              | ac_kind = SNP_READ_CLEAN | ac_kind = SNP_READ_NSD
              | ac_kind = SNP_CLEAN_SHARED);
  elsif state = MESI_E | state = MESI_M then
    switch ac_kind
      case SNP_READ_ONCE:
        keeps := true;
        cr.data_transfer := true;
        cr.data := data;
      case SNP_READ_SHARED, SNP_READ_CLEAN, SNP_READ_NSD:
        keeps := true;
        cr.data_transfer := true;
        cr.data := data;
        cr.pass_dirty := (state = MESI_M);
        state := MESI_S;
      case SNP_READ_UNIQUE, SNP_CLEAN_INVALID:
        cr.data_transfer := true;
        cr.data := data;
        cr.pass_dirty := (state = MESI_M);
      case SNP_CLEAN_SHARED:
        keeps := true;
        if state = MESI_M then
          cr.data_transfer := true;
          cr.data := data;
          cr.pass_dirty := true;
          state := MESI_E;
        end;
      case SNP_MAKE_INVALID:
        keeps := false;
    end;
  end;
  cr.is_shared := keeps;
  if ac_kind = SNP_READ_ONCE & (cr.data_transfer ? cr.data : memory) != latest then
    error "ReadOnce returned stale data";
  end;
  if !keeps & state != MESI_I then
    drop_line();
  end;
  if keeps & ac_kind != SNP_READ_ONCE & ac_kind != SNP_CLEAN_SHARED then
    reserved := false;
    delay := 0;
  end;
end;

-- ===========================================================================
-- L2
-- ===========================================================================
ruleset fail: boolean do
rule "L2 takes our read"
  home = HOME_IDLE & ar_valid & (!fail | (ALLOW_ERRORS & ar_kind != REQ_CLEAN_UNIQUE))
==>
begin
  r.valid := true;
  r.err := fail;
  if !fail then
    switch ar_kind
      case REQ_READ_NSD:
        if peer_state = MESI_M then
          memory := peer_data;
        end;
        if peer_state != MESI_I then
          peer_state := MESI_S;
          r.shared := true;
        end;
        r.data := memory;
        ours_unique := !r.shared;
      case REQ_READ_UNIQUE:
        if peer_state = MESI_M then
          r.data := peer_data;
          r.dirty := true;
        else
          r.data := memory;
        end;
        peer_state := MESI_I;
        undefine peer_data;
        ours_unique := true;
      case REQ_CLEAN_UNIQUE:
        if peer_state = MESI_M then
          memory := peer_data;
        end;
        peer_state := MESI_I;
        undefine peer_data;
        ours_unique := true;
        undefine r.data;
    end;
  end;
  ar_valid := false;
  ar_kind := REQ_NONE;
  home := HOME_WAIT_RACK;
end;
end;

rule "L2 takes read acknowledge"
  home = HOME_WAIT_RACK & rack
==>
begin
  rack := false;
  home := HOME_IDLE;
end;

ruleset fail: boolean do
rule "L2 takes our write-back"
  home = HOME_IDLE & aw_valid & (!fail | (ALLOW_ERRORS & ours_unique))
==>
begin
  -- a write-back from a core that no longer owns the line is not stored
  if ours_unique & !fail then
    memory := aw_data;
  end;
  ours_unique := false;
  aw_valid := false;
  undefine aw_data;
  b_valid := true;
  b_err := fail;
  home := HOME_WAIT_WACK;
end;
end;

rule "L2 takes write acknowledge"
  home = HOME_WAIT_WACK & wack
==>
begin
  wack := false;
  home := HOME_IDLE;
end;

ruleset kind: snoop_t do
rule "peer request"
  home = HOME_IDLE & !ac_valid
  & (peer_state = MESI_I
     | (peer_state = MESI_S & (kind = SNP_READ_UNIQUE | kind = SNP_MAKE_INVALID)))
==>
begin
  home := HOME_PEER;
  home_snoop := kind;
  ac_valid := true;
  ac_kind := kind;
end;
end;

rule "L2 takes snoop response"
  home = HOME_PEER & cr.valid
==>
var line: value_t;
begin
  if cr.data_transfer then
    line := cr.data;
  else
    line := memory;
  end;
  if cr.pass_dirty & home_snoop != SNP_READ_UNIQUE then
    memory := line;
  end;
  -- CleanShared and ReadOnce leave a unique holder unique
  if !cr.is_shared
     | (home_snoop != SNP_READ_ONCE & home_snoop != SNP_CLEAN_SHARED) then
    ours_unique := false;
  end;
  switch home_snoop
    case SNP_READ_ONCE:
    case SNP_READ_SHARED, SNP_READ_CLEAN, SNP_READ_NSD:
      peer_state := (cr.is_shared ? MESI_S : MESI_E);
      peer_data := line;
    case SNP_READ_UNIQUE:
      if cr.is_shared then
        error "copy kept after ReadUnique";
      end;
      peer_state := (cr.pass_dirty ? MESI_M : MESI_E);
      peer_data := line;
    case SNP_CLEAN_SHARED:
    case SNP_CLEAN_INVALID:
      if cr.is_shared then
        error "copy kept after CleanInvalid";
      end;
    case SNP_MAKE_INVALID:
      if cr.is_shared then
        error "copy kept after MakeInvalid";
      end;
      -- the peer writes the whole line
      latest := inc(latest);
      peer_state := MESI_M;
      peer_data := latest;
  end;
  ac_valid := false;
  clear_snoop_resp();
  home := HOME_IDLE;
end;

-- ===========================================================================
-- PEER
-- ===========================================================================
rule "peer write"
  owned(peer_state)
==>
begin
  peer_data := inc(peer_data);
  latest := inc(latest);
  peer_state := MESI_M;
end;

rule "peer drop"
  peer_state = MESI_S | peer_state = MESI_E
==>
begin
  peer_state := MESI_I;
  undefine peer_data;
end;

rule "peer write-back"
  peer_state = MESI_M & home = HOME_IDLE
==>
begin
  memory := peer_data;
  peer_state := MESI_I;
  undefine peer_data;
end;

-- ===========================================================================
-- PROPERTIES
-- ===========================================================================
invariant "one writer"
  !(owned(state) & peer_state != MESI_I) & !(owned(peer_state) & state != MESI_I);

invariant "our copy is current"
  state = MESI_I | data = latest;

invariant "peer copy is current"
  peer_state = MESI_I | peer_data = latest;

invariant "memory is current when nobody is dirty"
  (state = MESI_M | peer_state = MESI_M | evict_valid | aw_valid | cr.valid
   | (r.valid & r.dirty) | (fill.valid & fill.dirty) | amo = AMO_LOCKED)
  | memory = latest;

liveness "store completes"
  !store_pending;

liveness "miss completes"
  mshr = REQ_NONE;

liveness "eviction completes"
  !evict_valid;

liveness "L2 returns to idle"
  home = HOME_IDLE;
