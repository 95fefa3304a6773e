Formal proofs
=============

Three properties of the command-slot life cycle are checked with SymbiYosys
at a small configuration with two functions: slot ownership in ``sx_sqf``,
exactly-once completion in ``sx_cpl``, and the end of a function drain, which
``sx_ctl`` decides from the slot counts of ``sx_sqf``. Each checker is a module
bound into its unit, so it sees the ports and, where an invariant needs them,
the unit's own flops. The drain proof wires ``sx_ctl`` and ``sx_sqf`` together
in the harness ``dv/formal/sqf_drain.sv``, as ``sx_nvme`` does. The RTL is not
changed for the proofs.

The same checker files run in simulation. With ``FORMAL`` defined they use
immediate assertions and assumptions, which ``read_slang`` accepts. Without
it they carry the same properties as concurrent SVA, and the assumptions
become assertions on the testbench. ``make test`` runs them through the unit
testbenches ``dv/unit/sqf_slots``, ``dv/unit/cpl_once`` and
``dv/unit/ctl_drain``, which bind the checkers into the existing
testbenches of ``sx_sqf``, ``sx_cpl`` and ``sx_ctl``, on the client build (8
functions) and the boot build (1 function).

Configuration
-------------

The proofs read ``rtl/sx_pkg.sv`` with ``SX_FORMAL`` defined, which selects
``SX_CFG_FORMAL``. Only the ``.sby`` files of ``dv/formal`` define it. The data
width cannot go below 128 bits, because ``sx_cpl`` writes a whole CQE in one
beat.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - AXI data width
     - 128 (4 beats per SQE)
   * - PCIe functions
     - 2
   * - I/O queue pairs
     - 2 (4 CQs with the admin CQs of both functions)
   * - command slots
     - 4
   * - SQE fetch tags
     - 4
   * - queue entries
     - 16
   * - MSI-X vectors
     - 4

We started at 8 slots. At that size abc pdr gave no answer on ``sx_sqf`` in
ten minutes and the ``sx_cpl`` bounded check stalled at step 11, so the slots
were halved.

With two functions the I/O queues went from 3 to 2. ``sx_cpl`` numbers the
admin CQ of each function first, so 3 I/O queues make 5 CQs in a 3-bit index.
The induction step then starts from states in which a slot names CQ 5 to 7,
which no invariant excludes, and ``cpl_once:prove`` failed on ``pipe_ok`` at
once. Two I/O queues keep 4 CQs in a 2-bit index, as at one function. The
ranges of the functions are free inputs of the proofs.

Slot ownership in sx_sqf
------------------------

The checker keeps a bitmap of handed-out slots from the ports. A slot is set
when its first SQE beat leaves on ``sqe_o`` and cleared when it comes back on
``cpl_free`` or on the ``drop`` push, which also carries the admin slots
firmware gives back on ``release``. In a drain, an entry whose first beat
arrives binds no slot, and a read discarded from the AR FIFO returns its tag
with no beats. Both leave the count of reserved entries. A count of granted entries not yet bound to a slot
is kept the same way. The assertions are:

- every slot is in exactly one place: never handed out since reset, queued on
  the free list, on its way out on ``sqe_o``, or handed out, and the free list
  holds no slot twice (``every_slot_one_owner``);
- a slot is never handed out while the bitmap still holds it
  (``handed_out_once``);
- the free-list pointers, count and reset counter stay in range
  (``list_within_slots``);
- the granted-entry count matches the unbound entries of the busy fetch tags
  and never exceeds the free slots (``reserved_matches_tags``);
- a busy fetch tag has its read either still in the AR FIFO or taken on AR,
  never both, and a free tag has neither (``tags_tracked``);
- the count ``fn_held_o`` of each function equals the handed-out slots whose
  entry came from that function, with the slot on its way out on ``sqe_o``
  (``held_counts_match``, concurrent ``a_held_count``);
- a function whose ``fn_active_o`` bit is low has no busy fetch tag, so no
  entry of it can still bind a slot (``quiet_has_no_fetch``).

The checker records the function of a slot from ``sqe_o.fn`` when the slot is
handed out. A slot held by one function's command is therefore never counted
for another, and the ownership assertions above hold for slots of either
function while the drain bits of the two functions change independently
(``ctl_i`` is a free input in this proof).

The proof is by k-induction. The invariants that the induction step needs
about the unit's own state are assertions in ``sx_sqf`` and in its free-list
module ``sx_sqf_slots`` (instance ``u_slots``, through which the checker also
reads the free list), so they run in every simulation of the unit as well:

- the AR FIFO's count, flags and pointers agree with the tag and lane
  registers kept beside it, and each queued read names a distinct busy tag
  that has received no beat and is not issued, with the ID of its lane, the
  function of its tag and the tag's last beat as its length
  (``queue_ok``);
- a busy tag's beat counter has not passed its last beat, every busy tag is
  held and every issued tag busy, and the only held tag that is not busy is
  the one on its way back, with its function (``tags_ok``). The last beat
  always ends an entry, because the tag keeps its entry count and the last
  beat is derived from it;
- every busy tag sits in a lane in use that names its function and SQ, and
  no two lanes in use name the same SQ (``lanes_ok``), so reads queued or in
  flight share a lane exactly when they share an SQ (``sq_lanes_ok``);
- each lane list runs from the oldest issued read of its lane to the
  youngest, each read linking to the one taken on AR right after it, and a
  lane is live exactly when it has an issued read (``list_ok``). The AR order
  is kept in a shadow of the issued reads, apart from the lists;
- every beat goes to the oldest issued read of its lane (``beat_oldest``);
- a valid place of the head window that lies inside the free list holds that
  list entry (``window_ok``);
- with a window as large as the slot count, every free-list entry is valid in
  the window (``window_holds_list``).

``tags_tracked`` stays in the checker, because it needs the record of reads
taken on AR, which is environment state. So does ``fetches_ok``, which
``quiet_has_no_fetch`` needs: every busy tag is held until it returns, and
with several functions the fetch count of each function equals its held tags
plus the tag on its way back on ``tag_free_o``. The checker also asserts
that the tag the unit gives a beat is one whose read it saw taken on AR and
whose lane is the beat's ID (``beat_to_issued_tag``).

The environment is assumed to:

- grant 1 to 8 entries and never more than the slots that are neither handed
  out nor reserved, which is what the free-slot counter in ``sx_arb`` does;
- return only handed-out slots, with ``cpl_free`` and ``drop`` never naming
  the same slot in one cycle, and with the function that owns the slot;
- send read data only on an SQE read ID with a read taken on AR and not yet
  complete, as AXI requires (RVALID follows the AR handshake). A read
  discarded from the AR FIFO in a drain was never taken and gets no beats.
  The checker tracks the taken reads in ``issued_q``, set at the AR handshake
  and cleared at the last beat of the fetch. AXI order within an ID is not
  assumed. It follows from the unit's lane lists, which ``beat_oldest``
  checks. Because only the beat count of an ID is bounded, the proofs also
  cover the local SLVERR beats of a drain, which can pass an older read of
  the same ID;
- raise every bit of ``ctl_i.clear`` at once only with no slot handed out, no
  entry reserved and ``quiet_o`` high. In the drain proof ``sx_ctl`` drives
  the clear, and this rule is asserted there instead (see below).

Exactly-once completion in sx_cpl
---------------------------------

The checker names a CQ by its function and global number, as the unit does,
and expects in the CQE the SQID local to the slot's function (global SQID
minus the function's ``sq_base`` plus 1, or 0 for an admin SQ). It records, per slot,
the ``slot_info`` fields, the status and DW0
of the append, the first transfer fault, and which slots of the same CQ were
still pending when it was appended. It models each CQ's tail and phase from
the CQ configuration alone. A CQE is taken from the AW and W channels and
matched against the slot that ``slot_free_o`` names one cycle after both are
taken. The assertions are:

- a freed slot was appended and has not been freed since
  (``free_was_appended``);
- no slot is freed while an older slot of its CQ is pending
  (``free_in_order``);
- every freed slot had its CQE written, unless a drain of the slot's own
  function has been seen (``free_has_cqe``), and no second CQE is written
  before the first slot is freed (``one_write_per_free``);
- the CQE carries the slot's CID, SQID, DW0 and status, with the transfer
  fault replacing the status as the NVMe generic codes require, and the phase
  of the CQ model (``cqe_matches``);
- with no drain of the slot's function seen, the CQE is written at the CQ base
  plus the modelled tail times 16 (``cqe_in_place``).

A drain of one function therefore leaves these checks on for the slots and
CQs of the other.

The environment is assumed to:

- give ``slot_info`` before the append of a slot, never for a pending slot,
  and only for an existing CQ;
- append a slot only after its ``slot_info`` and at most once while it is
  pending, with no two sources offering the same slot;
- report transfer faults only between ``slot_info`` and the append;
- configure a CQ only when no parsed or pending slot uses it, and pulse
  ``ctl_i.clear`` of a function only when no slot of that function is parsed
  or pending and no ``slot_info`` of it arrives in the same cycle;
- start at most one function in a cycle (``start_ok``), and never set up a CQ
  in the cycle that clears its function (``cfg_not_cleared``);
- change the ``sq_base`` of a function only while none of its slots is parsed
  or pending (``range_stable``), because ranges change only while their
  function is disabled;
- return a B response only for a CQE write already taken.

The link RAM of ``sx_cpl_list`` has no forward. The assertion
``link_apart`` states that a link read and a link write never name the same
slot in one cycle, which holds because the append writes the link of the
tail, and a link is read only for a head that is not the tail. It is part of
the unbounded proof below. One cover shows that the other DR-02 bypass is
reached: an append to a list whose only entry is being popped, at step 7.

The unbounded proof is a k-induction at depth 8. It needs the unit's state
tied to the checker's shadow, so the checker reads the pipeline, list and
queue registers of ``sx_cpl`` and the words of its parsed-word and link RAMs. A
pending slot sits in exactly one place, and each place has a rank, from the
oldest to the newest:

#. the cycle of its ``slot_free_o``;
#. the turn queue, by position from its read pointer;
#. a pending list, by position along the links from the head, or from the
   link read in flight while its CQ waits for the new head;
#. the link stage of the append;
#. the CQID read of the append.

The invariants are:

- every queue entry names a pending slot, its CQ and its function, no slot
  twice, and the queue pointers differ by the count (``queue_ok``);
- the append stages hold pending slots with their CQ, the parsed word holds
  the CQ of every parsed or pending slot, that CQ exists and belongs to the
  slot's function, the unit's function of every existing CQ is the model's,
  and no slot is parsed and pending at once (``pipe_ok``);
- a CQ is non-empty exactly when it has listed slots, the walk along the
  links from its head visits exactly those slots and ends at its tail, and a
  CQ is in flight exactly while its pop or link read is (``list_ok``);
- a slot is older than another only while both are pending on one CQ, and
  the older one always has the lower rank (``order_ok``);
- the offer steps from read to capture to offer, the checker's half-taken
  write matches the unit's AW and W flags, and a written CQE is followed by
  its ``slot_free_o`` (``turn_ok``).

Each invariant is also a concurrent assertion of the checker, so
``dv/unit/cpl_once`` checks them at the client size in simulation.

The CQE contents and position are proved to a bounded depth only. The task
``cpl_once:cqe_prove`` of ``cpl_once.sby`` tries the unbounded proof. With the
invariants above alone, induction fails on ``cqe_in_place``, so it adds two
more, which ``dv/unit/cpl_once`` also checks:

- the parsed and result words hold the shadow's CID, SQID, status, DW0 and
  error for every parsed or pending slot, the CQ base, size and valid bit match the CQ model,
  every parsed or pending slot's CQ exists, and the RAM outputs (the parsed
  word only while it is read) and capture of the turn hold the values of the
  queue head (``data_ok``);
- for each CQ whose function has not been drained, the queued entries follow
  the modelled tail one after another with their phase, and the allocation
  tail is the entry after the last of them (``place_ok``).

At one function its base case passed to depth 8, but the induction step gave
no answer in 900 s at depth 8, nor in 1,200 s at depth 3. It has not been run
at two functions. The task is therefore not in
``RUNS``, and the bounded run ``cpl_once:cqe`` (12 steps, with the two
invariants asserted as well) stands for the CQE contents.

Function drain
--------------

A drain of function f ends when ``sx_ctl`` drops ``ctl.drain[f]`` (and pulses
``ctl.clear[f]``). Outside a global drain it decides this from the count
``fn_held[f]`` of ``sx_sqf`` and from ``fn_active[f]``, which ORs the activity of
f in ``sx_sqf`` with that of the other units. In a global drain it waits for
every unit to be idle. The harness ``sqf_drain`` connects ``sx_ctl`` to
``sx_sqf`` as ``sx_nvme`` does. Every other unit is folded into two free inputs:
one idle bit for the rest of the block, and one activity bit per function.
The controller inputs (CC, FLR requests, firmware acknowledgements, fatal
errors) are free as well. The slot checker is bound into ``sx_sqf`` with all
its assertions, and ``ctl_drain_check`` into ``sx_ctl``. The assertions are:

- when the drain bit of f falls, no slot of f is outside the free list (none
  handed out, none on its way out on ``sqe_o``) and no fetch tag of f is busy
  (``drain_ends_empty``);
- ``sx_ctl`` drops the drain bit of f only after a cycle in which every unit was
  idle, or f held no slot and showed no activity (``ends_when_empty`` of
  ``ctl_drain_check``);
- the clear bits of both functions are raised together only with no slot
  handed out, no entry reserved and ``sx_sqf`` quiet (``clear_at_rest``, an
  assumption in the slot proof);
- every assertion of the slot proof, so each slot keeps exactly one owner and
  one function through drains of either function, and ``fn_held`` of each
  function stays equal to the slots that function holds.

The environment is assumed to follow the slot proof's rules on grants, read
data and returns, and to offer no grant while the rest of the block reports
idle, since the idle bit of ``sx_arb`` covers its grant register
(``grant_when_busy``).

The proof is a k-induction at depth 4, and ``sqf_drain:bmc`` checks the same
assertions from reset to 16 steps with another engine. Two covers show a drain of one
function that held a slot during the drain ending while the other function
holds a slot, one for each function (``sqf_drain:cover``, both at step 10).
In the trace we read for function 0, a drain starts while function 0 holds one slot,
firmware releases that slot, and the drain ends in the cycle in which a slot
is handed out to an entry of function 1.

The harness is not simulated. Its property follows from two halves that run
in simulation with the slot checker: ``held_counts_match`` and
``quiet_has_no_fetch`` in ``dv/unit/sqf_slots``, and ``ends_when_empty`` in
``dv/unit/ctl_drain``.

Results
-------

Every run below is a task of ``make formal`` at the configuration above
(two functions). Times are wall clock from one ``make -C dv/formal JOBS=2``,
which took 499 s in all on a shared machine under the load of other builds.

.. list-table::
   :header-rows: 1

   * - run
     - property
     - unit
     - engine
     - depth
     - result
     - time
   * - ``sqf_slots:prove``
     - slot ownership, held count per function
     - ``sx_sqf``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - proved
     - 98 s
   * - ``sqf_slots:bmc``
     - slot ownership, held count per function
     - ``sx_sqf``
     - abc bmc3
     - 10
     - passed
     - 40 s
   * - ``sqf_slots:cover``
     - every slot held, a reused slot handed out
     - ``sx_sqf``
     - smtbmc yices
     - 24
     - both reached (steps 8 and 7)
     - 5 s
   * - ``sqf_drain:prove``
     - function drain ends with none of its slots outside the free list, slot
       ownership through drains
     - ``sx_ctl`` and ``sx_sqf``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - proved
     - 159 s
   * - ``sqf_drain:bmc``
     - the same assertions
     - ``sx_ctl`` and ``sx_sqf``
     - abc bmc3
     - 16
     - passed
     - 190 s
   * - ``sqf_drain:cover``
     - a drain that held a slot ends while the other function holds one
     - ``sx_ctl`` and ``sx_sqf``
     - smtbmc yices
     - 24
     - reached for both functions (step 10)
     - 12 s
   * - ``cpl_once:prove``
     - exactly once, in order per CQ, link read and write apart, with the
       invariants above
     - ``sx_cpl``
     - smtbmc yices, k-induction
     - unbounded (induction at 8)
     - proved
     - 229 s
   * - ``cpl_once:cqe``
     - CQE contents and position
     - ``sx_cpl``
     - abc bmc3
     - 12
     - passed
     - 211 s
   * - ``cpl_once:cover``
     - append to a list whose only entry is being popped
     - ``sx_cpl``
     - smtbmc yices
     - 16
     - reached at step 7
     - 5 s

Every ``cpl_once`` task
reads the design through ``memory_map``, because the walk along the link RAM
reads a RAM word at an address taken from another word of the same RAM, which
the SMT back end otherwise rejects as a loop.

Slot ownership in ``sx_sqf``, exactly-once completion in ``sx_cpl`` and the
drain end of each function are proved for every depth at two functions. The
CQE contents stay bounded (see above).

We checked by hand, with no make target, that the ``sx_sqf`` induction is not
vacuous by proving two planted faults on copies of ``sx_sqf`` (the pop reading the window place after the
head, and a drop push that skips the window when a completion push comes in
the same cycle). Both runs end undecided with a failed induction step and
therefore fail the target. These two runs were made before the read lanes
and have not been repeated. On the lanes, a copy whose last beat leaves the
lane head in place (``lane_head_q[beat_lane] <= beat_tag``) fails the
induction step of ``sqf_slots:prove``, and ``sqf_slots:bmc`` finds
``list_ok`` false at step 7. The drain proof was checked the same way at two
functions, with two deliberate test bugs on copies of the RTL:

.. list-table::
   :header-rows: 1

   * - file
     - old text
     - new text
     - ``sqf_drain:prove``
     - bounded check, 14 steps
   * - ``sx_ctl.sv``
     - ``fn_held_i[f] == '0``
     - ``fn_held_i[f] <= 1``
     - induction fails
     - ``ends_when_empty`` fails at step 10
   * - ``sx_sqf_slots.sv``
     - ``drop_valid_i ? drop_fn_i : release_fn_i``
     - ``drop_fn_i``
     - induction fails
     - ``held_counts_match`` fails at step 6

The ``sx_ctl`` bug also stops seed 1 of ``dv/unit/ctl_drain`` on the client
build with ``a_ends_when_empty``.

Left out
--------

- At the proof size the head window of the free list (eight places, at most
  the slot count) holds every free slot, so the path that refills the window
  from the free-list RAM is never used in the proof. That path is covered by
  the window assertions in simulation at the client size only, and the claim
  that an entry reaches the window before it is popped is argued, not proved.
- The ``sx_sqf`` checker reads the free list through the simulation copy
  ``list_q`` and the list pointers, not through the free-list RAM.
- The head values that ``sx_sqf`` reports are not part of the property. The
  proof covers the read lanes and the order of beats within a lane, and the
  head values are checked by SVA (``a_head_report``) and the testbenches in
  simulation only.
- The CQE contents and position of ``sx_cpl`` are proved to 12 steps only.
  A slot needs about nine cycles from append to free, so 12 steps cover the
  first CQEs and no reuse of a slot.
- Progress is not proved. That every appended slot leaves within a bound
  needs fairness on AW, W and B and was not attempted.
- The SQ head field of the CQE comes from ``sx_arb`` through a lookup and is
  not checked.
- The CQ position and the phase bit of a CQ are not checked once a drain of
  its function has been seen, because a drained entry takes a CQ entry that is
  never written.
- The counter bounds of ``sx_arb`` (DR-01) are not covered here.
- In the drain proof every unit other than ``sx_sqf`` is a free idle bit and
  a free activity bit per function. That a drain also waits for the host
  requests of f in ``sx_dma``, ``sx_irq`` and ``sx_regs`` rests on their
  ``fn_active`` outputs, which are not proved here.
- The end of a normal shutdown (``fn_held`` equal to ``fn_parked``) is not
  checked, nor does the drain proof claim progress: it shows that a drain ends
  only when f is empty, not that it ends.
- The ``sqf_drain`` harness runs only in the proof. Simulation checks its two
  halves in separate unit testbenches (see Function drain).
