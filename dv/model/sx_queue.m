-- CONFIGURATION

const
  SQ_COUNT: 2;
  SQ_SIZE: 3;
  CQ_SIZE: 3;
  SLOT_COUNT: 2;
  TAG_COUNT: 2;
  BATCH_MAX: 2;
  CID_COUNT: 2;

-- TYPES

type
  sq_t: 0..SQ_COUNT-1;
  sq_index_t: 0..SQ_SIZE-1;
  sq_count_t: 0..SQ_SIZE;
  cq_index_t: 0..CQ_SIZE-1;
  cq_count_t: 0..CQ_SIZE;
  slot_t: scalarset(SLOT_COUNT);
  slot_count_t: 0..SLOT_COUNT;
  list_index_t: 0..SLOT_COUNT-1;
  tag_t: scalarset(TAG_COUNT);
  id_t: scalarset(TAG_COUNT);
  ahead_t: 0..TAG_COUNT-1;
  batch_t: 0..BATCH_MAX;
  cid_t: 0..CID_COUNT-1;

  status_t: enum {ST_SUCCESS, ST_ABORTED};
  ftl_state_t: enum {FTL_NONE, FTL_BUSY, FTL_DONE};
  -- CTRL_SHUTDOWN is a normal shutdown with SHST 01b, CTRL_SHUT_DONE is SHST 10b
  ctrl_mode_t: enum {CTRL_READY, CTRL_SHUTDOWN, CTRL_DRAIN, CTRL_SHUT_DONE, CTRL_OFF};
  host_mode_t: enum {HOST_RUN, HOST_SHUT_WAIT, HOST_WAIT, HOST_SHUT_DONE, HOST_OFF};

  slot_state_t: record
    sq: sq_t;
    cid: cid_t;
    status: status_t;
  end;

  tag_state_t: record
    busy: boolean;
    id: id_t;
    ahead: ahead_t;  -- reads of the same ID issued earlier and still in flight
    sq: sq_t;
    start: sq_index_t;
    count: batch_t;
    arrived: batch_t;
  end;

  sq_state_t: record
    valid: boolean;
    deleting: boolean;
    tail: sq_index_t;
    fetch: sq_index_t;
    head: sq_index_t;
    outstanding: cq_count_t;  -- fetched, CQE not yet issued
  end;

  cqe_t: record
    sq: sq_t;
    cid: cid_t;
    status: status_t;
    sqhd: sq_index_t;
    phase: boolean;
  end;

  host_sq_t: record
    write_tail: sq_index_t;
    known_head: sq_index_t;
    ring: array[sq_index_t] of cid_t;
    entry: array[cid_t] of sq_index_t;  -- ring position of each outstanding CID
    busy: array[cid_t] of boolean;
    data: array[cid_t] of boolean;
    delete_sent: boolean;
    deleted: boolean;
    late: boolean;  -- an entry was rung after fetching had to stop
    late_index: sq_index_t;
  end;

  memory_cqe_t: record
    fresh: boolean;
    entry: cqe_t;
  end;

-- STATE

var
  -- controller: sx_arb
  mode: ctrl_mode_t;
  sq: array[sq_t] of sq_state_t;
  cq_credit: cq_count_t;
  free_slots: slot_count_t;

  -- controller: sx_sqf and the command path
  tag: array[tag_t] of tag_state_t;
  free_list: array[slot_t] of boolean;
  slot: array[slot_t] of slot_state_t;
  ftl: array[slot_t] of ftl_state_t;

  -- controller: sx_cpl
  pending: array[list_index_t] of slot_t;
  pending_count: slot_count_t;
  cq_head: cq_index_t;
  cq_tail: cq_index_t;
  cq_phase: boolean;
  cqe_staged: boolean;
  cqe_stage_position: cq_index_t;
  cqe_stage: cqe_t;

  -- controller: sx_irq and sx_regs
  fire: boolean;
  masked: boolean;
  pba: boolean;
  send: boolean;
  unsignalled: boolean;

  -- host
  host_mode: host_mode_t;
  host_sq: array[sq_t] of host_sq_t;
  cq_memory: array[cq_index_t] of memory_cqe_t;
  host_cq_head: cq_index_t;
  host_phase: boolean;

-- HELPERS

function sq_dist(origin: sq_index_t; target: sq_index_t): sq_count_t;
begin
  return (target + SQ_SIZE - origin) % SQ_SIZE;
end;

function cq_dist(origin: cq_index_t; target: cq_index_t): cq_count_t;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function min2(a: 0..SQ_SIZE; b: 0..SQ_SIZE): 0..SQ_SIZE;
begin
  if a < b then
    return a;
  else
    return b;
  end;
end;

function batch(q: sq_t): 0..SQ_SIZE;
var
  count: 0..SQ_SIZE;
begin
  count := min2(sq_dist(sq[q].fetch, sq[q].tail), SQ_SIZE - sq[q].fetch);
  count := min2(count, BATCH_MAX);
  count := min2(count, free_slots);
  count := min2(count, cq_credit);
  return count;
end;

function reserved_slots(): slot_count_t;
var
  total: 0..TAG_COUNT*BATCH_MAX;
begin
  total := 0;
  for t: tag_t do
    if tag[t].busy then
      total := total + tag[t].count - tag[t].arrived;
    end;
  end;
  return total;
end;

function listed(s: slot_t): slot_count_t;
var
  total: slot_count_t;
begin
  total := 0;
  for i: list_index_t do
    if i < pending_count then
      if pending[i] = s then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

function free_listed(): slot_count_t;
var
  total: slot_count_t;
begin
  total := 0;
  for s: slot_t do
    if free_list[s] then
      total := total + 1;
    end;
  end;
  return total;
end;

function outstanding_total(): 0..SQ_COUNT*CQ_SIZE;
var
  total: 0..SQ_COUNT*CQ_SIZE;
begin
  total := 0;
  for q: sq_t do
    if sq[q].valid then
      total := total + sq[q].outstanding;
    end;
  end;
  return total;
end;

-- The second SQ keeps one command outstanding.
function cid_limit(q: sq_t): 1..CID_COUNT;
begin
  if q = 0 then
    return CID_COUNT;
  else
    return 1;
  end;
end;

function lowest_free_cid(q: sq_t): 0..CID_COUNT;
begin
  for c: cid_t do
    if !host_sq[q].busy[c] & c < cid_limit(q) then
      return c;
    end;
  end;
  return CID_COUNT;
end;

function free_cids(q: sq_t): 0..CID_COUNT;
var
  total: 0..CID_COUNT;
begin
  total := 0;
  for c: cid_t do
    if !host_sq[q].busy[c] & c < cid_limit(q) then
      total := total + 1;
    end;
  end;
  return total;
end;

-- An SQ with a read in flight keeps its ID, and one with none takes a free ID.
function id_fits(q: sq_t; i: id_t): boolean;
begin
  if exists u: tag_t do tag[u].busy & tag[u].sq = q end then
    return exists u: tag_t do tag[u].busy & tag[u].sq = q & tag[u].id = i end;
  else
    return forall u: tag_t do !tag[u].busy | tag[u].id != i end;
  end;
end;

function queued_on(i: id_t): ahead_t;
var
  total: 0..TAG_COUNT;
begin
  total := 0;
  for u: tag_t do
    if tag[u].busy then
      if tag[u].id = i then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

function tags_idle(): boolean;
begin
  return forall t: tag_t do !tag[t].busy end;
end;

function slots_idle(): boolean;
begin
  return forall s: slot_t do free_list[s] end;
end;

-- Commands already fetched run to completion in a normal shutdown.
function running(): boolean;
begin
  return mode = CTRL_READY | mode = CTRL_SHUTDOWN;
end;

-- No host write may leave after CSTS.RDY reads 0 or SHST reads 10b.
function host_closed(): boolean;
begin
  return host_mode = HOST_OFF | host_mode = HOST_SHUT_DONE;
end;

function deletes_idle(): boolean;
begin
  return forall q: sq_t do !sq[q].valid | !sq[q].deleting end;
end;

-- CONTROLLER ACTIONS

procedure free_slot(s: slot_t);
begin
  free_list[s] := true;
  free_slots := free_slots + 1;
  undefine slot[s];
end;

procedure append_pending(s: slot_t);
begin
  pending[pending_count] := s;
  pending_count := pending_count + 1;
end;

procedure pop_pending();
begin
  for i: list_index_t do
    if i + 1 < pending_count then
      pending[i] := pending[i + 1];
    end;
  end;
  pending_count := pending_count - 1;
  undefine pending[pending_count];
end;

-- Reads queued behind a read on its ID move up when it leaves flight.
procedure end_read(t: tag_t);
begin
  for u: tag_t do
    if u != t & tag[u].busy then
      if tag[u].id = tag[t].id & tag[u].ahead > tag[t].ahead then
        tag[u].ahead := tag[u].ahead - 1;
      end;
    end;
  end;
  undefine tag[t];
  tag[t].busy := false;
end;

-- Entries leave the endpoint in AXI order, so the next one must be at the head.
procedure take_entry(t: tag_t);
var
  q: sq_t;
  index: sq_index_t;
begin
  q := tag[t].sq;
  index := (tag[t].start + tag[t].arrived) % SQ_SIZE;
  if index != sq[q].head then
    error "SQE arrived out of SQ order";
  end;
  sq[q].head := (index + 1) % SQ_SIZE;
  tag[t].arrived := tag[t].arrived + 1;
end;

procedure create_queues();
begin
  mode := CTRL_READY;
  for q: sq_t do
    sq[q].valid := true;
    sq[q].deleting := false;
    sq[q].tail := 0;
    sq[q].fetch := 0;
    sq[q].head := 0;
    sq[q].outstanding := 0;
  end;
  cq_credit := CQ_SIZE - 1;
  cq_head := 0;
  cq_tail := 0;
  cq_phase := true;
end;

procedure clear_controller();
begin
  undefine sq;
  for q: sq_t do
    sq[q].valid := false;
  end;
  undefine cq_credit;
  undefine cq_head;
  undefine cq_tail;
  undefine cq_phase;
  free_slots := SLOT_COUNT;
  undefine tag;
  for t: tag_t do
    tag[t].busy := false;
  end;
  undefine slot;
  for s: slot_t do
    free_list[s] := true;
    ftl[s] := FTL_NONE;
  end;
  undefine pending;
  pending_count := 0;
  cqe_staged := false;
  undefine cqe_stage_position;
  undefine cqe_stage;
  fire := false;
  pba := false;
  send := false;
  unsignalled := false;
end;

procedure reset_host();
begin
  host_mode := HOST_RUN;
  undefine host_sq;
  for q: sq_t do
    host_sq[q].write_tail := 0;
    host_sq[q].known_head := 0;
    for c: cid_t do
      host_sq[q].busy[c] := false;
      host_sq[q].data[c] := false;
    end;
    host_sq[q].delete_sent := false;
    host_sq[q].deleted := false;
    host_sq[q].late := false;
  end;
  undefine cq_memory;
  for i: cq_index_t do
    cq_memory[i].fresh := false;
    cq_memory[i].entry.phase := false;
  end;
  host_cq_head := 0;
  host_phase := true;
end;

-- The host reads no CQE once it has cleared CC.EN or seen SHST 10b.
procedure forget_completions();
begin
  undefine cq_memory;
  undefine host_cq_head;
  undefine host_phase;
  for q: sq_t do
    undefine host_sq[q].ring;
    undefine host_sq[q].entry;
    undefine host_sq[q].data;
    undefine host_sq[q].deleted;
  end;
end;

-- Nothing reads these again before the next enable.
procedure forget_queue_state();
begin
  for q: sq_t do
    if sq[q].valid then
      undefine sq[q].tail;
      undefine sq[q].outstanding;
      undefine sq[q].deleting;
    end;
  end;
  undefine cq_credit;
  undefine cq_head;
  undefine cq_tail;
  undefine cq_phase;
end;

procedure start_drain();
begin
  mode := CTRL_DRAIN;
  forget_queue_state();
  undefine slot;
  cqe_staged := false;
  undefine cqe_stage_position;
  undefine cqe_stage;
  fire := false;
  send := false;
  unsignalled := false;

  -- The PBA bit is cleared at the end of the drain in the RTL. The host
  -- cannot unmask meanwhile, so it is cleared here to save states.
  pba := false;
end;

procedure cq_head_doorbell(value: cq_index_t);
begin
  if cq_dist(cq_head, value) <= cq_dist(cq_head, cq_tail) then
    cq_credit := cq_credit + cq_dist(cq_head, value);
    cq_head := value;
  else
    error "valid CQ head doorbell rejected";
  end;
end;

-- HOST MEMORY

procedure host_takes_data(q: sq_t; c: cid_t);
begin
  if host_closed() then
    error "host write after CSTS.RDY fell or SHST reached 10b";
  end;
  if !host_sq[q].busy[c] | host_sq[q].deleted then
    error "data write for a command that is not outstanding";
  end;
  host_sq[q].data[c] := true;
end;

procedure host_takes_cqe(position: cq_index_t; entry: cqe_t);
begin
  if host_closed() then
    error "host write after CSTS.RDY fell or SHST reached 10b";
  end;
  if host_sq[entry.sq].deleted then
    error "CQE after its SQ was deleted";
  end;
  if cq_memory[position].fresh then
    error "CQE overwrote an entry the host has not consumed";
  end;
  cq_memory[position].fresh := true;
  cq_memory[position].entry := entry;
end;

procedure host_takes_msix();
begin
  if host_closed() then
    error "host write after CSTS.RDY fell or SHST reached 10b";
  end;
end;

-- The ring of a deleted SQ is of no further use once its last CQE is consumed.
procedure forget_deleted_sq(q: sq_t);
begin
  if host_sq[q].deleted & forall c: cid_t do !host_sq[q].busy[c] end then
    undefine host_sq[q].write_tail;
    undefine host_sq[q].known_head;
    undefine host_sq[q].ring;
    undefine host_sq[q].entry;
    undefine host_sq[q].late;
    undefine host_sq[q].late_index;
  end;
end;

-- START

startstate "reset"
begin
  clear_controller();
  create_queues();
  masked := false;
  reset_host();
end;

-- SX_ARB: FETCH GRANT

-- The read is shown to the endpoint in the step it is granted.
ruleset q: sq_t; t: tag_t; i: id_t do
  rule "grant fetch"
    mode = CTRL_READY & sq[q].valid & !tag[t].busy & batch(q) > 0 & id_fits(q, i)
  ==>
  var
    count: batch_t;
  begin
    count := batch(q);
    if host_sq[q].late then
      if sq_dist(sq[q].fetch, host_sq[q].late_index) < count then
        error "SQE read after fetching had to stop";
      end;
    end;
    tag[t].ahead := queued_on(i);
    tag[t].busy := true;
    tag[t].id := i;
    tag[t].sq := q;
    tag[t].start := sq[q].fetch;
    tag[t].count := count;
    tag[t].arrived := 0;
    sq[q].fetch := (sq[q].fetch + count) % SQ_SIZE;
    sq[q].outstanding := sq[q].outstanding + count;
    free_slots := free_slots - count;
    cq_credit := cq_credit - count;
  end;
end;

-- SX_SQF: SQE ARRIVAL AND SLOT BINDING

ruleset t: tag_t; s: slot_t do
  rule "SQE arrives"
    running() & tag[t].busy & tag[t].ahead = 0 & tag[t].arrived < tag[t].count & free_list[s]
  ==>
  var
    q: sq_t;
    index: sq_index_t;
  begin
    q := tag[t].sq;
    index := (tag[t].start + tag[t].arrived) % SQ_SIZE;
    if isundefined(host_sq[q].ring[index]) then
      error "SQE read from an entry the host has already reused";
    end;

    free_list[s] := false;
    slot[s].sq := q;
    slot[s].cid := host_sq[q].ring[index];
    take_entry(t);

    if sq[q].deleting then
      slot[s].status := ST_ABORTED;
      append_pending(s);
    else
      slot[s].status := ST_SUCCESS;
      ftl[s] := FTL_BUSY;
    end;

    if tag[t].arrived = tag[t].count then
      end_read(t);
    end;
  end;
end;

ruleset t: tag_t do
  -- No SQ head moves in a drain.
  rule "SQE dropped in drain"
    mode = CTRL_DRAIN & tag[t].busy & tag[t].ahead = 0 & tag[t].arrived < tag[t].count
  ==>
  begin
    tag[t].arrived := tag[t].arrived + 1;
    free_slots := free_slots + 1;
    if tag[t].arrived = tag[t].count then
      end_read(t);
    end;
  end;

  -- A read with no beat back and no later read of its SQ behind it may
  -- still have been waiting for its AR handshake when the drain began.
  rule "SQE read discarded in drain"
    mode = CTRL_DRAIN & tag[t].busy & tag[t].arrived = 0 & tag[t].ahead + 1 = queued_on(tag[t].id)
  ==>
  begin
    free_slots := free_slots + tag[t].count;
    end_read(t);
  end;
end;

-- FTL AND DATA TRANSFER

ruleset s: slot_t do
  rule "transfer answered as aborted"
    running() & ftl[s] = FTL_BUSY & sq[slot[s].sq].deleting
  ==>
  begin
    slot[s].status := ST_ABORTED;
    ftl[s] := FTL_DONE;
  end;

  rule "transfer ended by the drain"
    mode = CTRL_DRAIN & ftl[s] = FTL_BUSY
  ==>
  begin
    ftl[s] := FTL_DONE;
  end;

  rule "FTL completion"
    ftl[s] = FTL_DONE
  ==>
  begin
    ftl[s] := FTL_NONE;
    append_pending(s);
  end;
end;

-- SX_CPL: CQE BUILD

rule "CQE build"
  running() & pending_count > 0 & !cqe_staged
==>
var
  s: slot_t;
  q: sq_t;
begin
  s := pending[0];
  q := slot[s].sq;
  if cq_dist(cq_head, cq_tail) >= CQ_SIZE - 1 then
    error "CQE posted to a full CQ";
  end;

  cqe_staged := true;
  cqe_stage_position := cq_tail;
  cqe_stage.sq := q;
  cqe_stage.cid := slot[s].cid;
  cqe_stage.status := slot[s].status;
  cqe_stage.sqhd := sq[q].head;
  cqe_stage.phase := cq_phase;

  cq_tail := (cq_tail + 1) % CQ_SIZE;
  if cq_tail = 0 then
    cq_phase := !cq_phase;
  end;

  pop_pending();
  free_slot(s);
end;

rule "pending slot released in drain"
  mode = CTRL_DRAIN & pending_count > 0
==>
var
  s: slot_t;
begin
  s := pending[0];
  pop_pending();
  free_slot(s);
end;

-- SX_REGS: GRANT OR PEND

rule "MSI-X grant or pend"
  running() & fire
==>
begin
  fire := false;
  if masked then
    pba := true;
  else
    send := true;
    unsignalled := false;
  end;
end;

-- HOST WRITE MUX

-- Same-ID posted writes land in issue order, so each write reaches host
-- memory when it is issued. A later landing only looks like a slower host.
ruleset s: slot_t do
  rule "issue data write"
    running() & ftl[s] = FTL_BUSY & !sq[slot[s].sq].deleting
  ==>
  begin
    host_takes_data(slot[s].sq, slot[s].cid);
    -- B answers the transfer
    ftl[s] := FTL_DONE;
  end;
end;

rule "issue CQE"
  running() & cqe_staged
==>
begin
  host_takes_cqe(cqe_stage_position, cqe_stage);
  sq[cqe_stage.sq].outstanding := sq[cqe_stage.sq].outstanding - 1;
  cqe_staged := false;
  undefine cqe_stage_position;
  undefine cqe_stage;
  fire := true;
  unsignalled := true;
end;

rule "issue MSI-X"
  running() & send
==>
begin
  host_takes_msix();
  send := false;
end;

-- SX_ADM: DELETE I/O SQ COMPLETION

ruleset q: sq_t do
  -- The SQ is fetched up to its tail first, unless a shutdown stopped the
  -- grants. Every command the host rung then has its CQE in host memory.
  rule "issue Delete I/O SQ completion"
    running() & sq[q].valid & sq[q].deleting & sq[q].outstanding = 0
    & (sq[q].fetch = sq[q].tail | mode != CTRL_READY)
  ==>
  begin
    assert forall s: slot_t do free_list[s] | slot[s].sq != q end "deleted SQ still owns a slot";
    if mode = CTRL_READY then
      assert forall c: cid_t do
          !host_sq[q].busy[c] | exists p: cq_index_t do
            cq_memory[p].fresh & cq_memory[p].entry.sq = q & cq_memory[p].entry.cid = c
          end
        end "Delete I/O SQ completed before a command of its SQ";
    end;
    if host_closed() then
      error "host write after CSTS.RDY fell or SHST reached 10b";
    end;
    host_sq[q].deleted := true;
    forget_deleted_sq(q);
    undefine sq[q];
    sq[q].valid := false;
  end;
end;

-- SX_CTL: END OF DRAIN AND SHUTDOWN

rule "drain ends"
  mode = CTRL_DRAIN & tags_idle() & slots_idle() & pending_count = 0
==>
begin
  assert free_slots = SLOT_COUNT "free-slot count leaked in drain";
  clear_controller();
  mode := CTRL_OFF;
end;

rule "normal shutdown completes"
  mode = CTRL_SHUTDOWN & tags_idle() & slots_idle() & pending_count = 0 & !cqe_staged
  & !fire & !send & deletes_idle()
==>
begin
  assert free_slots = SLOT_COUNT "free-slot count leaked in shutdown";
  mode := CTRL_SHUT_DONE;
end;

-- HOST: SUBMISSION

-- Entries written but not yet rung are invisible to the controller, so
-- writing and ringing are one step.
ruleset q: sq_t; count: 1..BATCH_MAX do
  rule "host submits SQEs and rings SQ tail doorbell"
    host_mode = HOST_RUN & !host_sq[q].delete_sent
    & sq_dist(host_sq[q].known_head, host_sq[q].write_tail) + count < SQ_SIZE
    & free_cids(q) >= count
  ==>
  var
    c: cid_t;
  begin
    for i: 1..BATCH_MAX do
      if i <= count then
        c := lowest_free_cid(q);
        assert isundefined(host_sq[q].ring[host_sq[q].write_tail]) "host overwrote a live SQE";
        host_sq[q].ring[host_sq[q].write_tail] := c;
        host_sq[q].entry[c] := host_sq[q].write_tail;
        host_sq[q].busy[c] := true;
        host_sq[q].write_tail := (host_sq[q].write_tail + 1) % SQ_SIZE;
      end;
    end;

    assert sq[q].valid "SQ doorbell for a missing queue";
    sq[q].tail := host_sq[q].write_tail;
  end;
end;

-- Only SQ 0, which has batches, is deleted.
rule "host sends Delete I/O SQ"
  host_mode = HOST_RUN & !host_sq[0].delete_sent
==>
begin
  host_sq[0].delete_sent := true;
  sq[0].deleting := true;
end;

-- HOST: COMPLETION

rule "host consumes CQE"
  (host_mode = HOST_RUN | host_mode = HOST_SHUT_WAIT)
  & cq_memory[host_cq_head].entry.phase = host_phase
==>
var
  e: cqe_t;
begin
  e := cq_memory[host_cq_head].entry;
  assert cq_memory[host_cq_head].fresh "phase tag matched a stale entry";
  undefine cq_memory[host_cq_head];
  cq_memory[host_cq_head].fresh := false;
  cq_memory[host_cq_head].entry.phase := host_phase;

  if !host_sq[e.sq].busy[e.cid] then
    error "CQE for a command that is not outstanding";
  end;
  if e.status = ST_SUCCESS & !host_sq[e.sq].data[e.cid] then
    error "successful CQE before its data";
  end;
  if sq_dist(host_sq[e.sq].known_head, e.sqhd) > sq_dist(host_sq[e.sq].known_head, host_sq[e.sq].write_tail) then
    error "SQ head in CQE outside the submitted entries";
  end;
  while host_sq[e.sq].known_head != e.sqhd do
    undefine host_sq[e.sq].entry[host_sq[e.sq].ring[host_sq[e.sq].known_head]];
    undefine host_sq[e.sq].ring[host_sq[e.sq].known_head];
    host_sq[e.sq].known_head := (host_sq[e.sq].known_head + 1) % SQ_SIZE;
  end;

  -- The host keeps the ring position of a command until the head passes it.
  if !isundefined(host_sq[e.sq].entry[e.cid]) then
    error "SQ head in CQE behind the entry of its own command";
  end;

  host_sq[e.sq].busy[e.cid] := false;
  host_sq[e.sq].data[e.cid] := false;
  forget_deleted_sq(e.sq);

  host_cq_head := (host_cq_head + 1) % CQ_SIZE;
  if host_cq_head = 0 then
    host_phase := !host_phase;
  end;
end;

rule "host rings CQ head doorbell"
  (host_mode = HOST_RUN | host_mode = HOST_SHUT_WAIT) & host_cq_head != cq_head
==>
begin
  cq_head_doorbell(host_cq_head);
end;

-- A tail doorbell written during a shutdown or a drain, or after a completed
-- shutdown, must never lead to a fetch. Only a running controller takes it.
ruleset q: sq_t do
  rule "host rings SQ tail doorbell while stopping"
    (host_mode = HOST_SHUT_WAIT | host_mode = HOST_WAIT | host_mode = HOST_SHUT_DONE)
    & sq[q].valid & !host_sq[q].delete_sent
    & host_sq[q].write_tail = host_sq[q].known_head & free_cids(q) >= 1
  ==>
  var
    c: cid_t;
  begin
    c := lowest_free_cid(q);
    if host_mode = HOST_SHUT_WAIT then
      host_sq[q].ring[host_sq[q].write_tail] := c;
      host_sq[q].entry[c] := host_sq[q].write_tail;
    end;
    host_sq[q].busy[c] := true;
    host_sq[q].late := true;
    host_sq[q].late_index := host_sq[q].write_tail;
    host_sq[q].write_tail := (host_sq[q].write_tail + 1) % SQ_SIZE;
    if running() then
      sq[q].tail := host_sq[q].write_tail;
    end;
  end;
end;

-- HOST: MSI-X MASK

-- Masking matters only while a message is being decided or sent.
rule "host masks vector"
  host_mode = HOST_RUN & !masked & (fire | send)
==>
begin
  masked := true;
end;

rule "host unmasks vector"
  (host_mode = HOST_RUN | host_mode = HOST_SHUT_WAIT | host_mode = HOST_SHUT_DONE) & masked
==>
begin
  masked := false;
  if pba then
    pba := false;
    send := true;
    unsignalled := false;
  end;
end;

-- HOST: CONTROLLER RESET

rule "host clears CC.EN"
  host_mode = HOST_RUN | host_mode = HOST_SHUT_WAIT | host_mode = HOST_SHUT_DONE
==>
begin
  host_mode := HOST_WAIT;
  forget_completions();
  start_drain();
end;

rule "host requests a normal shutdown"
  host_mode = HOST_RUN
==>
begin
  host_mode := HOST_SHUT_WAIT;
  mode := CTRL_SHUTDOWN;
end;

rule "host reads CSTS.RDY low"
  host_mode = HOST_WAIT & mode = CTRL_OFF
==>
begin
  host_mode := HOST_OFF;
end;

rule "host reads SHST 10b"
  host_mode = HOST_SHUT_WAIT & mode = CTRL_SHUT_DONE
==>
begin
  host_mode := HOST_SHUT_DONE;
  forget_completions();
  forget_queue_state();
  for q: sq_t do
    if sq[q].valid then
      undefine sq[q].fetch;
      undefine sq[q].head;
    end;
  end;
end;

rule "host enables and creates queues"
  host_mode = HOST_OFF
==>
begin
  reset_host();
  create_queues();
  masked := false;
end;

-- INVARIANTS

invariant "each slot has exactly one owner"
  forall s: slot_t do
    (free_list[s] ? 1 : 0) + (ftl[s] != FTL_NONE ? 1 : 0) + listed(s) = 1
  end;

invariant "free-slot count matches the free list"
  free_slots + reserved_slots() = free_listed();

invariant "CQ credit accounts for every entry"
  !running()
  | cq_credit + outstanding_total() + cq_dist(cq_head, cq_tail) - (cqe_staged ? 1 : 0) = CQ_SIZE - 1;

invariant "SQ head never passes an unfetched entry"
  forall t: tag_t do
    !tag[t].busy
    | !sq[tag[t].sq].valid
    | sq_dist(sq[tag[t].sq].head, (tag[t].start + tag[t].arrived) % SQ_SIZE)
        + tag[t].count - tag[t].arrived
        <= sq_dist(sq[tag[t].sq].head, sq[tag[t].sq].fetch)
  end;

invariant "SQ head is past every arrived entry"
  !running()
  | forall t: tag_t do
      !tag[t].busy
      | tag[t].arrived = 0
      | !sq[tag[t].sq].valid
      | sq[tag[t].sq].head = (tag[t].start + tag[t].arrived) % SQ_SIZE
    end;

invariant "reads in flight share an ID exactly when they share an SQ"
  forall t: tag_t do
    forall u: tag_t do
      !tag[t].busy | !tag[u].busy
      | ((tag[t].sq = tag[u].sq) -> (tag[t].id = tag[u].id))
        & ((tag[t].id = tag[u].id) -> (tag[t].sq = tag[u].sq))
    end
  end;

invariant "reads on one ID hold distinct queue places"
  forall t: tag_t do
    forall u: tag_t do
      t = u | !tag[t].busy | !tag[u].busy | tag[t].id != tag[u].id
      | tag[t].ahead != tag[u].ahead
    end
  end;

-- The last CQE of an SQ reports every entry before it consumed, so a host
-- with nothing outstanding on the SQ can fill it again.
invariant "an SQ with no command outstanding shows every entry consumed"
  host_mode != HOST_RUN
  | forall q: sq_t do
      host_sq[q].delete_sent
      | (exists c: cid_t do host_sq[q].busy[c] end)
      | host_sq[q].known_head = host_sq[q].write_tail
    end;

invariant "pending MSI-X only on a masked vector"
  pba -> masked;

invariant "every issued CQE is signalled or pending"
  unsignalled -> (fire | pba);

liveness "controller can return to idle"
  pending_count = 0 & !cqe_staged & !send & !fire & tags_idle() & slots_idle()
  & forall q: sq_t do
      host_sq[q].delete_sent | forall c: cid_t do !host_sq[q].busy[c] end
    end;
