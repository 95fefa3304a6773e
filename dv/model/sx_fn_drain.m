-- Function drains against the shared fetch, slot and mailbox reservations.

-- CONFIGURATION

const
  FN_COUNT: 2;    -- function 0 is the PF
  SLOT_COUNT: 2;
  TAG_COUNT: 2;
  ROOM_COUNT: 1;  -- mailbox entries
  CMD_LIMIT: 3;   -- entries each function rings in one run
  RESET_LIMIT: 1; -- drains of each function in one run

-- TYPES

type
  fn_t: 0..FN_COUNT-1;
  slot_t: 0..SLOT_COUNT-1;
  slot_count_t: 0..SLOT_COUNT;
  tag_count_t: 0..TAG_COUNT;
  fetch_index_t: 0..TAG_COUNT-1;
  room_count_t: 0..ROOM_COUNT;
  cmd_count_t: 0..CMD_LIMIT;

  kind_t: enum {K_IO, K_ADMIN};
  -- FN_DRAIN covers CC.EN clear, abrupt shutdown, VF FLR and a fatal error
  fn_mode_t: enum {FN_OFF, FN_READY, FN_DRAIN};
  -- F_RETURNED holds the tag for the cycles after the last beat
  fetch_state_t: enum {F_GRANTED, F_ISSUED, F_RETURNED};
  -- S_MBX: in the mailbox, S_FW: taken by firmware, S_CQ: waits for its CQE
  slot_stage_t: enum {S_FREE, S_FTL, S_MBX, S_FW, S_CQ};

  fetch_t: record
    fn: fn_t;
    kind: kind_t;
    state: fetch_state_t;
  end;

  slot_state_t: record
    stage: slot_stage_t;
    fn: fn_t;
  end;

-- STATE

var
  mode: array[fn_t] of fn_mode_t;
  resets: array[fn_t] of 0..RESET_LIMIT;
  rung: array[fn_t] of cmd_count_t;               -- entries rung so far
  waiting: array[fn_t] of array[kind_t] of boolean; -- rung, not yet granted
  completed: array[fn_t] of cmd_count_t;           -- CQEs written
  fetches: array[fetch_index_t] of fetch_t;       -- holding a tag, in grant order
  fetch_count: tag_count_t;
  slots: array[slot_t] of slot_state_t;
  free_slots: slot_count_t;                       -- sx_arb counters
  free_tags: tag_count_t;
  room: room_count_t;

-- HELPERS

function holds_reservation(f: fetch_t): boolean;
begin
  return f.state != F_RETURNED;
end;

function reserved_slots(): slot_count_t;
var n: slot_count_t;
begin
  n := 0;
  for i: fetch_index_t do
    if i < fetch_count & holds_reservation(fetches[i]) then n := n + 1; endif;
  endfor;
  return n;
end;

function reserved_room(): room_count_t;
var n: room_count_t;
begin
  n := 0;
  for i: fetch_index_t do
    if i < fetch_count & holds_reservation(fetches[i]) & fetches[i].kind = K_ADMIN then n := n + 1; endif;
  endfor;
  for s: slot_t do
    if slots[s].stage = S_MBX then n := n + 1; endif;
  endfor;
  return n;
end;

function free_listed(): slot_count_t;
var n: slot_count_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].stage = S_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function fn_busy(f: fn_t): boolean;
begin
  for i: fetch_index_t do
    if i < fetch_count & fetches[i].fn = f then return true; endif;
  endfor;
  for s: slot_t do
    if slots[s].stage != S_FREE & slots[s].fn = f then return true; endif;
  endfor;
  return false;
end;

function block_idle(): boolean;
begin
  return fetch_count = 0 & free_listed() = SLOT_COUNT;
end;

-- Each function has one SQ of each kind, and the reads of one SQ share an
-- ID, so they are presented and return in grant order.
function older_in_state(i: fetch_index_t; st: fetch_state_t): boolean;
begin
  for j: fetch_index_t do
    if j < i & fetches[j].fn = fetches[i].fn & fetches[j].kind = fetches[i].kind & fetches[j].state = st then
      return true;
    endif;
  endfor;
  return false;
end;

procedure release_tag(i: fetch_index_t);
begin
  for j: fetch_index_t do
    if j >= i & j + 1 < fetch_count then fetches[j] := fetches[j + 1]; endif;
  endfor;
  fetch_count := fetch_count - 1;
  undefine fetches[fetch_count];
  free_tags := free_tags + 1;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].stage := S_FREE;
  undefine slots[s].fn;
  free_slots := free_slots + 1;
end;

function first_free_slot(): slot_t;
begin
  for s: slot_t do
    if slots[s].stage = S_FREE then return s; endif;
  endfor;
  error "no free slot for a reserved fetch";
  return 0;
end;

-- START

startstate "reset"
begin
  for f: fn_t do
    mode[f] := FN_READY;
    resets[f] := 0;
    rung[f] := 0;
    completed[f] := 0;
    for k: kind_t do waiting[f][k] := false; endfor;
  endfor;
  undefine fetches;
  fetch_count := 0;
  for s: slot_t do
    slots[s].stage := S_FREE;
    undefine slots[s].fn;
  endfor;
  free_slots := SLOT_COUNT;
  free_tags := TAG_COUNT;
  room := ROOM_COUNT;
end;

-- HOST

ruleset f: fn_t; k: kind_t do
  rule "host rings an entry"
    mode[f] = FN_READY & !waiting[f][k] & rung[f] < CMD_LIMIT
  ==>
    waiting[f][k] := true;
    rung[f] := rung[f] + 1;
  end;
end;

-- Drains start at any point. Entries not yet granted are gone with the
-- queue state.
ruleset f: fn_t do
  rule "function drain starts"
    mode[f] = FN_READY & resets[f] < RESET_LIMIT
  ==>
    mode[f] := FN_DRAIN;
    resets[f] := resets[f] + 1;
    for k: kind_t do waiting[f][k] := false; endfor;
  end;

  rule "function drain ends"
    mode[f] = FN_DRAIN & !fn_busy(f)
  ==>
    mode[f] := FN_OFF;
  end;

  rule "function enabled again"
    mode[f] = FN_OFF
  ==>
    mode[f] := FN_READY;
  end;
end;

-- ARBITER
-- The check and the update of every shared counter are one step.

ruleset f: fn_t; k: kind_t do
  rule "grant"
    mode[f] = FN_READY & waiting[f][k] & free_tags > 0 & free_slots > 0 &
    (k = K_IO | room > 0)
  ==>
    waiting[f][k] := false;
    fetches[fetch_count].fn := f;
    fetches[fetch_count].kind := k;
    fetches[fetch_count].state := F_GRANTED;
    fetch_count := fetch_count + 1;
    free_tags := free_tags - 1;
    free_slots := free_slots - 1;
    if k = K_ADMIN then room := room - 1; endif;
  end;
end;

-- HOST READS

ruleset i: fetch_index_t do
  rule "SQE read presented"
    i < fetch_count & fetches[i].state = F_GRANTED & mode[fetches[i].fn] = FN_READY
    & !older_in_state(i, F_GRANTED)
  ==>
    fetches[i].state := F_ISSUED;
  end;

  -- A discarded read gives back its tag, slot count and room at once.
  rule "SQE read discarded before issue"
    i < fetch_count & fetches[i].state = F_GRANTED & mode[fetches[i].fn] = FN_DRAIN
  ==>
    free_slots := free_slots + 1;
    if fetches[i].kind = K_ADMIN then room := room + 1; endif;
    release_tag(i);
  end;

  -- A read held in the AR register at drain start is answered with error
  -- beats that can pass an older read of its ID, so in a drain the reads of
  -- an SQ end in any order. The entry of a draining function is dropped at
  -- the parser with its slot count and mailbox room.
  rule "SQE read returns"
    i < fetch_count & fetches[i].state = F_ISSUED
    & (mode[fetches[i].fn] = FN_DRAIN | !older_in_state(i, F_ISSUED))
  ==>
  var s: slot_t;
  begin
    assert mode[fetches[i].fn] != FN_OFF "SQE read of a function whose drain has ended";
    if mode[fetches[i].fn] = FN_READY then
      s := first_free_slot();
      slots[s].fn := fetches[i].fn;
      if fetches[i].kind = K_IO then
        slots[s].stage := S_FTL;
      else
        slots[s].stage := S_MBX;
      endif;
    else
      free_slots := free_slots + 1;
      if fetches[i].kind = K_ADMIN then room := room + 1; endif;
    endif;
    fetches[i].state := F_RETURNED;
  end;
end;

ruleset i: fetch_index_t do
  rule "fetch tag returns"
    i < fetch_count & fetches[i].state = F_RETURNED
  ==>
    release_tag(i);
  end;
end;

-- FTL, FIRMWARE AND COMPLETION

ruleset s: slot_t do
  -- In a drain this is the FTL's answer to the abort-all.
  rule "FTL completes"
    slots[s].stage = S_FTL
  ==>
    slots[s].stage := S_CQ;
  end;

  rule "firmware takes the entry"
    slots[s].stage = S_MBX & mode[slots[s].fn] = FN_READY
  ==>
    slots[s].stage := S_FW;
    room := room + 1;
  end;

  rule "firmware answers"
    slots[s].stage = S_FW & mode[slots[s].fn] = FN_READY
  ==>
    slots[s].stage := S_CQ;
  end;

  -- Reset release: the entries of the function are collected with their room.
  rule "entry collected in a drain"
    slots[s].stage = S_MBX & mode[slots[s].fn] = FN_DRAIN
  ==>
    room := room + 1;
    free_slot(s);
  end;

  rule "firmware releases in a drain"
    slots[s].stage = S_FW & mode[slots[s].fn] = FN_DRAIN
  ==>
    free_slot(s);
  end;

  rule "CQE written or dropped"
    slots[s].stage = S_CQ
  ==>
    assert mode[slots[s].fn] != FN_OFF "CQE of a function whose drain has ended";
    if mode[slots[s].fn] = FN_READY then
      completed[slots[s].fn] := completed[slots[s].fn] + 1;
    endif;
    free_slot(s);
  end;
end;

-- A finished run starts the next one, so a deadlock is a run that is stuck
-- with work left.
rule "next run"
  block_idle() &
  forall f: fn_t do mode[f] != FN_DRAIN & !waiting[f][K_IO] & !waiting[f][K_ADMIN] endforall
==>
  for f: fn_t do
    mode[f] := FN_READY;
    resets[f] := 0;
    rung[f] := 0;
    completed[f] := 0;
  endfor;
end;

-- INVARIANTS

invariant "slot count matches the free list"
  free_slots + reserved_slots() = free_listed();

invariant "tag count matches the fetches"
  free_tags + fetch_count = TAG_COUNT;

invariant "mailbox room matches its reservations"
  room + reserved_room() = ROOM_COUNT;

invariant "an idle block has every slot, tag and mailbox entry free"
  block_idle() -> (free_slots = SLOT_COUNT & free_tags = TAG_COUNT & room = ROOM_COUNT);

invariant "a function that has finished its drain holds nothing"
  forall f: fn_t do mode[f] = FN_OFF -> !fn_busy(f) endforall;
