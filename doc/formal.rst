Formal proofs
=============

Two properties of the command-slot life cycle are checked with SymbiYosys at
a small configuration: slot ownership in ``sx_sqf`` and exactly-once
completion in ``sx_cpl``. Each checker is a module bound into its unit, so it
sees the ports and, where an invariant needs them, the unit's own flops. The
RTL is not changed for the proofs.

The same checker files run in simulation. With ``FORMAL`` defined they use
immediate assertions and assumptions, which ``read_slang`` accepts. Without
it they carry the same properties as concurrent SVA, and the assumptions
become assertions on the testbench. ``make test`` runs them through the unit
testbenches ``dv/unit/sqf_slots`` and ``dv/unit/cpl_once``, which bind the
checkers into the existing random testbenches of ``sx_sqf`` and ``sx_cpl`` at
the client size.

Configuration
-------------

The proofs read ``rtl/sx_pkg.sv`` with ``SX_FORMAL`` defined, which selects
``SX_CFG_FORMAL``. The data width cannot go below 128 bits, because ``sx_cpl``
writes a whole CQE in one beat.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - AXI data width
     - 128 (4 beats per SQE)
   * - I/O queue pairs
     - 3 (4 CQs with the admin CQ)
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
  never both, and a free tag has neither (``tags_tracked``).

The proof is by k-induction. The invariants that the induction step needs
about the unit's own state are assertions in ``sx_sqf`` and in its free-list
module ``sx_sqf_slots`` (instance ``u_slots``, through which the checker also
reads the free list), so they run in every simulation of the unit as well:

- the AR FIFO's count, flags and pointers agree, and each queued read names a
  distinct busy tag of the SQE class that has received no beat, with the
  tag's last beat as its length (``ar_fifo_ok``);
- a busy tag's beat counter has not passed its last beat (``tags_ok``). The
  last beat always ends an entry, because the tag keeps its entry count and
  the last beat is derived from it;
- a valid place of the head window that lies inside the free list holds that
  list entry (``window_ok``);
- with a window as large as the slot count, every free-list entry is valid in
  the window (``window_holds_list``).

``tags_tracked`` stays in the checker, because it needs the record of reads
taken on AR, which is environment state.

The environment is assumed to:

- grant 1 to 8 entries and never more than the slots that are neither handed
  out nor reserved, which is what the free-slot counter in ``sx_arb`` does;
- return only handed-out slots, with ``cpl_free`` and ``drop`` never naming
  the same slot in one cycle;
- send read data only for a busy fetch tag of the SQE class, and only after
  that tag's read was taken on ``sqe_ar``, as AXI requires (RVALID follows the
  AR handshake). A read discarded from the AR FIFO in a drain was never taken
  and gets no beats. The checker tracks the taken reads in ``issued_q``, set
  at the AR handshake and cleared at the last beat of the fetch;
- pulse ``ctl_i.clear`` only with no slot handed out and no entry reserved.

Exactly-once completion in sx_cpl
---------------------------------

The checker names a CQ by its function and global number, as the unit does,
and expects the SQID local to the slot's function in the CQE (the same as the
global SQID with one function, the size of the proofs). It records, per slot,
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
- every freed slot had its CQE written, unless a drain has been seen
  (``free_has_cqe``), and no second CQE is written before the first slot is
  freed (``one_write_per_free``);
- the CQE carries the slot's CID, SQID, DW0 and status, with the transfer
  fault replacing the status as the NVMe generic codes require, and the phase
  of the CQ model (``cqe_matches``);
- with no drain seen, the CQE is written at the CQ base plus the modelled tail
  times 16 (``cqe_in_place``).

The environment is assumed to:

- give ``slot_info`` before the append of a slot, never for a pending slot,
  and only for an existing CQ;
- append a slot only after its ``slot_info`` and at most once while it is
  pending, with no two sources offering the same slot;
- report transfer faults only between ``slot_info`` and the append;
- configure a CQ only when no parsed or pending slot uses it, and pulse
  ``ctl_i.clear`` of a function only when no slot of that function is parsed
  or pending and no ``slot_info`` of it arrives in the same cycle;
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

- every queue entry names a pending slot and its CQ, no slot twice, and the
  queue pointers differ by the count (``queue_ok``);
- the append stages hold pending slots with their CQ, the parsed word holds
  the CQ of every parsed or pending slot, and no slot is parsed and pending at
  once (``pipe_ok``);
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
- with no drain seen, the queued entries of each CQ follow the modelled tail
  one after another with their phase, and the allocation tail is the entry
  after the last of them (``place_ok``).

Its base case passes to depth 8, but the induction step gave no answer in
900 s at depth 8, nor in 1,200 s at depth 3. The task is therefore not in
``RUNS``, and the bounded run ``cpl_once:cqe`` (12 steps, with the two
invariants asserted as well) stands for the CQE contents.

Results
-------

Every run below is a task of ``make -C dv/formal``. Times are wall clock on 2
cores.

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
     - slot ownership
     - ``sx_sqf``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - proved
     - 17 s
   * - ``sqf_slots:bmc``
     - slot ownership
     - ``sx_sqf``
     - abc bmc3
     - 10
     - passed
     - 19 s
   * - ``sqf_slots:cover``
     - every slot held, a reused slot handed out
     - ``sx_sqf``
     - smtbmc yices
     - 24
     - both reached (steps 8 and 7)
     - 3 s
   * - ``cpl_once:prove``
     - exactly once, in order per CQ, link read and write apart, with the
       invariants above
     - ``sx_cpl``
     - smtbmc yices, k-induction
     - unbounded (induction at 8)
     - passed
     - 229 s
   * - ``cpl_once:cqe``
     - CQE contents and position
     - ``sx_cpl``
     - abc bmc3
     - 12
     - passed
     - 112 s
   * - ``cpl_once:cover``
     - append to a list whose only entry is being popped
     - ``sx_cpl``
     - smtbmc yices
     - 16
     - reached at step 7
     - 5 s

The ``sx_sqf`` rows were run two tasks at a time on 2 cores, and the
``cpl_once`` rows one at a time on a loaded machine. Every ``cpl_once`` task
reads the design through ``memory_map``, because the walk along the link RAM
reads a RAM word at an address taken from another word of the same RAM, which
the SMT back end otherwise rejects as a loop.

Slot ownership in ``sx_sqf`` and exactly-once completion in ``sx_cpl`` are
proved for every depth. The CQE contents stay bounded (see above).

We checked by hand, with no make target, that the ``sx_sqf`` induction is not
vacuous by proving two planted faults on copies of ``sx_sqf`` (the pop reading the window place after the
head, and a drop push that skips the window when a completion push comes in
the same cycle). Both runs end undecided with a failed induction step and
therefore fail the target.

Left out
--------

- At the proof size the head window of the free list (eight places, at most
  the slot count) holds every free slot, so the path that refills the window
  from the free-list RAM is never used in the proof. That path is covered by
  the window assertions in simulation at the client size only, and the claim
  that an entry reaches the window before it is popped is argued, not proved.
- The ``sx_sqf`` checker reads the free list through the simulation copy
  ``list_q`` and the list pointers, not through the free-list RAM.
- The order queue and head retirement of ``sx_sqf`` are not part of the
  property.
- The CQE contents and position of ``sx_cpl`` are proved to 12 steps only.
  A slot needs about nine cycles from append to free, so 12 steps cover the
  first CQEs and no reuse of a slot.
- Progress is not proved. That every appended slot leaves within a bound
  needs fairness on AW, W and B and was not attempted.
- The SQ head field of the CQE comes from ``sx_arb`` through a lookup and is
  not checked.
- The CQ position and the phase bit are not checked once a drain has been seen,
  because a drained entry takes a CQ entry that is never written.
- The counter bounds of ``sx_arb`` (DR-01) are not covered here.
- A failing ``abc bmc3`` run reports the failing frame, but the trace
  conversion of this SymbiYosys version stops with an error on these designs.
  To get a waveform, the task is run again with ``smtbmc yices``.
