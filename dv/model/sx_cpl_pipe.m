-- CONFIGURATION

const
  CQ_COUNT: 2;
  CQ_SIZE: 3;
  SLOT_COUNT: 3;
  WAIT_LIMIT: 2;  -- cycles a waiting CQ may be passed over

-- TYPES

type
  cq_t: 0..CQ_COUNT-1;
  cq_index_t: 0..CQ_SIZE-1;
  cq_count_t: 0..CQ_SIZE;
  slot_t: scalarset(SLOT_COUNT);
  slot_count_t: 0..SLOT_COUNT;
  list_index_t: 0..SLOT_COUNT-1;
  wait_t: 0..WAIT_LIMIT;

  owner_t: enum {OWN_FREE, OWN_FTL, OWN_LIST};

  list_t: record
    nonempty: boolean;
    head: slot_t;
    tail: slot_t;
    busy: boolean;  -- link read of a pop in flight
  end;

  link_read_t: record
    valid: boolean;
    cq: cq_t;
    data: slot_t;
  end;

  expected_t: record
    count: slot_count_t;
    entry: array[list_index_t] of slot_t;
  end;

  memory_cqe_t: record
    fresh: boolean;
    phase: boolean;
  end;

-- STATE

var
  -- sx_cpl flops and link RAM
  list: array[cq_t] of list_t;
  link: array[slot_t] of slot_t;
  link_read: link_read_t;
  pick_next: cq_t;
  cq_tail: array[cq_t] of cq_index_t;
  cq_phase: array[cq_t] of boolean;
  cq_head: array[cq_t] of cq_index_t;

  -- sx_arb credit and the slot owners around sx_cpl
  cq_credit: array[cq_t] of cq_count_t;
  owner: array[slot_t] of owner_t;
  slot_cq: array[slot_t] of cq_t;

  -- reference lists in append order
  expected: array[cq_t] of expected_t;
  waited: array[cq_t] of wait_t;

  -- host
  cq_memory: array[cq_t] of array[cq_index_t] of memory_cqe_t;
  host_head: array[cq_t] of cq_index_t;
  host_phase: array[cq_t] of boolean;

-- HELPERS

function cq_dist(origin: cq_index_t; target: cq_index_t): cq_count_t;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function held_by_ftl(c: cq_t): slot_count_t;
var
  total: slot_count_t;
begin
  total := 0;
  for s: slot_t do
    if owner[s] = OWN_FTL & slot_cq[s] = c then
      total := total + 1;
    end;
  end;
  return total;
end;

function eligible(c: cq_t): boolean;
begin
  return list[c].nonempty & !list[c].busy;
end;

function pick(): 0..CQ_COUNT;
var
  c: cq_t;
begin
  for step: 0..CQ_COUNT-1 do
    c := (pick_next + step) % CQ_COUNT;
    if eligible(c) then
      return c;
    end;
  end;
  return CQ_COUNT;
end;

-- The hardware list, read from the head through the link RAM, must equal
-- the reference list. While a pop's link read is in flight the next head
-- is the read data.
function list_matches(c: cq_t): boolean;
var
  cursor: slot_t;
  position: 0..SLOT_COUNT;
begin
  if expected[c].count = 0 then
    return !list[c].nonempty & !list[c].busy;
  end;

  if list[c].busy then
    if !link_read.valid | link_read.cq != c then
      return false;
    end;
    cursor := link_read.data;
  else
    if !list[c].nonempty then
      return false;
    end;
    cursor := list[c].head;
  end;

  position := 0;
  while position < expected[c].count do
    if cursor != expected[c].entry[position] then
      return false;
    end;
    if position + 1 = expected[c].count then
      return list[c].nonempty & cursor = list[c].tail;
    end;
    if isundefined(link[cursor]) then
      return false;
    end;
    cursor := link[cursor];
    position := position + 1;
  end;
  return false;
end;

-- REFERENCE LISTS

procedure expect_append(c: cq_t; s: slot_t);
begin
  expected[c].entry[expected[c].count] := s;
  expected[c].count := expected[c].count + 1;
end;

procedure expect_pop(c: cq_t; s: slot_t);
begin
  if expected[c].count = 0 then
    error "pop of an empty list";
  end;
  if expected[c].entry[0] != s then
    error "pop out of append order";
  end;
  for i: list_index_t do
    if i + 1 < expected[c].count then
      expected[c].entry[i] := expected[c].entry[i + 1];
    end;
  end;
  expected[c].count := expected[c].count - 1;
  undefine expected[c].entry[expected[c].count];
end;

-- CLOCK

-- One clock edge. Every decision reads the flops as they were at the start
-- of the cycle. The link RAM has no forward, so a read and a write of one
-- address in the same cycle is an error.
procedure cycle(appending: boolean; appended: slot_t; ready: boolean);
var
  chosen: 0..CQ_COUNT;
  c: cq_t;
  target: cq_t;
  popped: slot_t;
  single_pop: boolean;
  read_now: boolean;
  read_address: slot_t;
  write_now: boolean;
  write_address: slot_t;
  next_list: array[cq_t] of list_t;
  next_read: link_read_t;
begin
  next_list := list;
  undefine next_read;
  next_read.valid := false;
  read_now := false;
  write_now := false;
  single_pop := false;

  -- link read return
  if link_read.valid then
    next_list[link_read.cq].head := link_read.data;
    next_list[link_read.cq].busy := false;
  end;

  -- round-robin pick and pop
  chosen := pick();
  if ready & chosen < CQ_COUNT then
    c := chosen;
    popped := list[c].head;
    expect_pop(c, popped);
    if cq_dist(cq_head[c], cq_tail[c]) >= CQ_SIZE - 1 then
      error "CQE posted to a full CQ";
    end;
    if cq_memory[c][cq_tail[c]].fresh then
      error "CQE overwrote an entry the host has not consumed";
    end;
    cq_memory[c][cq_tail[c]].fresh := true;
    cq_memory[c][cq_tail[c]].phase := cq_phase[c];
    cq_tail[c] := (cq_tail[c] + 1) % CQ_SIZE;
    if cq_tail[c] = 0 then
      cq_phase[c] := !cq_phase[c];
    end;

    if list[c].head = list[c].tail then
      single_pop := true;
      next_list[c].nonempty := false;
      undefine next_list[c].head;
      undefine next_list[c].tail;
    else
      read_now := true;
      read_address := popped;
      next_list[c].busy := true;
    end;
    pick_next := (c + 1) % CQ_COUNT;
  end;

  -- append
  if appending then
    target := slot_cq[appended];
    expect_append(target, appended);
    owner[appended] := OWN_LIST;
    if !list[target].nonempty | (single_pop & chosen = target) then
      -- empty list, or its only entry leaves this cycle: write the head
      next_list[target].nonempty := true;
      next_list[target].head := appended;
      next_list[target].tail := appended;
    else
      write_now := true;
      write_address := list[target].tail;
      next_list[target].tail := appended;
    end;
  end;

  -- link RAM port timing
  if read_now then
    next_read.valid := true;
    next_read.cq := c;
    if write_now & write_address = read_address then
      error "link read meets a link write of the same slot";
    end;
    next_read.data := link[read_address];
  end;
  if write_now then
    link[write_address] := appended;
  end;

  -- popped slot back to the free list
  if ready & chosen < CQ_COUNT then
    undefine link[popped];
    owner[popped] := OWN_FREE;
    undefine slot_cq[popped];
  end;

  -- starvation count
  for w: cq_t do
    if expected[w].count > 0 & ready & !(chosen = w) then
      if waited[w] = WAIT_LIMIT then
        error "CQ with waiting slots passed over too long";
      end;
      waited[w] := waited[w] + 1;
    elsif chosen = w | expected[w].count = 0 then
      waited[w] := 0;
    end;
  end;

  list := next_list;
  link_read := next_read;
end;

-- START

startstate "reset"
begin
  for c: cq_t do
    list[c].nonempty := false;
    list[c].busy := false;
    undefine list[c].head;
    undefine list[c].tail;
    cq_tail[c] := 0;
    cq_phase[c] := true;
    cq_head[c] := 0;
    cq_credit[c] := CQ_SIZE - 1;
    expected[c].count := 0;
    undefine expected[c].entry;
    waited[c] := 0;
    for i: cq_index_t do
      cq_memory[c][i].fresh := false;
      cq_memory[c][i].phase := false;
    end;
    host_head[c] := 0;
    host_phase[c] := true;
  end;
  undefine link;
  undefine link_read;
  link_read.valid := false;
  pick_next := 0;
  for s: slot_t do
    owner[s] := OWN_FREE;
  end;
  undefine slot_cq;
end;

-- ENVIRONMENT

-- sx_arb grants one command on CQ c and it reaches the FTL.
ruleset s: slot_t; c: cq_t do
  rule "command fetched"
    owner[s] = OWN_FREE & cq_credit[c] > 0
  ==>
  begin
    cq_credit[c] := cq_credit[c] - 1;
    owner[s] := OWN_FTL;
    slot_cq[s] := c;
  end;
end;

-- One append port: an FTL completion or a local error completion.
ruleset s: slot_t; ready: boolean do
  rule "cycle with append"
    owner[s] = OWN_FTL
  ==>
  begin
    cycle(true, s, ready);
  end;
end;

ruleset ready: boolean do
  rule "cycle without append"
    true
  ==>
  var
    unused: slot_t;
  begin
    undefine unused;
    cycle(false, unused, ready);
  end;
end;

-- HOST

ruleset c: cq_t do
  rule "host consumes CQE"
    cq_memory[c][host_head[c]].phase = host_phase[c]
  ==>
  begin
    assert cq_memory[c][host_head[c]].fresh "phase tag matched a stale entry";
    cq_memory[c][host_head[c]].fresh := false;
    host_head[c] := (host_head[c] + 1) % CQ_SIZE;
    if host_head[c] = 0 then
      host_phase[c] := !host_phase[c];
    end;
  end;

  rule "host rings CQ head doorbell"
    host_head[c] != cq_head[c]
  ==>
  begin
    if cq_dist(cq_head[c], host_head[c]) > cq_dist(cq_head[c], cq_tail[c]) then
      error "valid CQ head doorbell rejected";
    end;
    cq_credit[c] := cq_credit[c] + cq_dist(cq_head[c], host_head[c]);
    cq_head[c] := host_head[c];
  end;
end;

-- INVARIANTS

invariant "hardware lists equal append order"
  forall c: cq_t do list_matches(c) end;

invariant "each slot has exactly one owner"
  forall s: slot_t do
    (owner[s] = OWN_LIST)
      = exists c: cq_t do
          exists i: list_index_t do i < expected[c].count & expected[c].entry[i] = s end
        end
  end
  & forall c: cq_t do
      forall i: list_index_t do
        forall j: list_index_t do
          i < j & j < expected[c].count -> expected[c].entry[i] != expected[c].entry[j]
        end
      end
    end;

invariant "CQ busy exactly while its link read is in flight"
  forall c: cq_t do list[c].busy = (link_read.valid & link_read.cq = c) end;

invariant "CQ credit accounts for every entry"
  forall c: cq_t do
    cq_credit[c] + held_by_ftl(c) + expected[c].count + cq_dist(cq_head[c], cq_tail[c]) = CQ_SIZE - 1
  end;

liveness "every list can drain"
  forall c: cq_t do expected[c].count = 0 end;
