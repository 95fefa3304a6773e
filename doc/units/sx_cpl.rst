sx_cpl
======

``sx_cpl`` keeps the completion state of every slot and a pending list per CQ,
builds each CQE and writes it through the host mux. ``sx_cpl_list`` owns the
lists and the pick. ``sx_cpl_cq`` owns CQ configuration, tails, phases and the
head doorbell check. ``sx_cpl_out`` owns the CQE FIFO, the AW and W offer, the
B FIFO, the slot and post returns and the event port.

==================  ==============================  ===========================
per-slot state      written at                      kept in
==================  ==============================  ===========================
CQID                ``slot_info``                   RAM, read at append
CID, SQID           ``slot_info``                   RAM, read at pop
status, DW0         append                          RAM, read at pop
link                append to a non-empty list      RAM, read at pop
error flag          first ``slot_err`` of the slot  flops, cleared at ``slot_info``
error kind, code    first ``slot_err`` of the slot  RAM, read at pop
==================  ==============================  ===========================

Per CQ, the base, vector and IEN sit in a RAM that is written at create and
read at pop, because only the CQE build needs them. Size, tails, phase, head
and the valid bit stay in flops, since the pop and the head doorbell check
read them in the cycle they act. Each next tail is computed once for the
addressed CQ rather than per queue. The posted tail is set from the entry of
the CQE just written and a last-entry flag taken at pop, so the post reads no
per-CQ state. This holds because CQEs post in the order their entries were
allocated and a drain always ends in a clear. An assertion checks it.

On the client build the CQID RAM is one bit wider than a CQID needs. The spare
bit brings the array to 256 x 8, which the RAM wrapper maps to a macro instead
of flops.

Pipeline
--------

An FTL completion on an idle unit reaches AW valid in 7 cycles (unit test).

- Accept: the three sources are served round robin, one per cycle, and never stall. Status and DW0 are written and the CQID is read.
- CQID: the RAM word is registered.
- Link: the slot becomes the head of an empty list or the link of the old tail.
- Pick: round robin over CQs with a non-empty list and no pop in flight.
- Pop: the head comes from flops, the link, slot, error and CQ field RAMs are read, and the entry index and phase are allocated from the CQ's allocation tail.
- Read: RAM words are registered, and the error flag selects the error kind or none.
- Build: base + entry x 16 is added, the error overrides the status, the SQ head comes from ``sx_arb``, and the CQE enters a five-entry FIFO.
- Write: AW and W are offered together. Once both are taken, the posted tail advances, and ``slot_free`` and ``posted`` follow a cycle later. Up to 32 writes wait for B.

FTL completions of kind ``SX_CPL_ABORT`` are answers to abort requests, not
completions. They are accepted like any other entry, appended nowhere, and
leave a cycle later on ``ftl_abort_valid_o`` / ``ftl_abort_o`` for ``sx_adm``,
which takes one per cycle.

The pick runs only while the stages after it and the FIFO hold fewer than
five entries, so no stage between them stalls.

Hazards
-------

- A CQ leaves the pick from the cycle it is picked until its new head is written.
- A list whose head equals its tail holds one entry. Its pop clears the non-empty bit at once, and an append in that cycle writes the head.
- An error written in the pop cycle of its slot misses the error RAM read, so it is forwarded to the read stage. An error that arrives after the pop cycle is too late for that CQE.
- A link read that meets a link write of the same slot takes the written value. The rule above makes this case unreachable (the unit test counts it and sees none), and the forward is kept as a guard.
- Entry indices are allocated at pop, in pop order, so two CQEs of one CQ in flight never share an entry.
- A head doorbell is judged on a snapshot of its own cycle, so a CQE posted in that cycle does not count. A head committed by the previous doorbell is forwarded. A doorbell that meets a create or delete of its CQ is invalid.

Special cases
-------------

- While ``run`` is low and ``drain`` is not set (after a normal shutdown has completed), the pick stops, so completions wait on their lists, and no CQE write starts. Appends go on, and an offer already made is finished.
- During ``drain`` the pick runs, a CQE not yet offered is not written and its slot is freed.
- ``clear`` empties lists, pipeline and FIFO and deletes every CQ. It is expected only while the unit is idle.
- A CQ set-up with ``create`` = 0 deletes the CQ. Its tail, phase and head go back to zero, one and zero, and its base, vector and IEN word is written with zeros. Its credit is cleared in ``sx_arb``.
- Head doorbell events carry ``detail`` 0 for a missing queue and 1 for a bad value.

Not built
---------

- Deleting a CQ with completions still on its list is not handled. Such a
  completion would be popped for a CQ that no longer exists (an assertion
  flags it) and written with the zeroed base. ``sx_adm`` runs Delete I/O CQ
  only when no SQ uses the CQ, which leaves only completions that reached the
  unit but were not yet posted.

Events
------

CQE write errors wait in a four-entry FIFO, and a head doorbell event waits in
one register. When both wait they take the event port in turn. An event that
finds its place taken is dropped and counted on ``ev_lost_o`` (0 to 2 per
cycle), which is meant for the lost-event count of ``sx_regs``. Doorbell events
come at most one per cycle and B responses at most one per cycle, so a loss
needs both at full rate for several cycles.

``idle_o`` is low while any stage, the CQE or B FIFO, an event, an abort answer
or a ``slot_free``, ``posted`` or ``credit`` pulse is in flight, and while any
list holds a completion.

Verification
------------

``dv/unit/cpl`` runs three sources into the unit against a model of slots and
CQs: bursts on one CQ, random completions with transfer errors, head
doorbells and backpressure, abort answers mixed into the FTL stream (each must
leave on ``ftl_abort_o`` in order and never as a CQE), CQE write errors on
every B response while invalid doorbells arrive (every event must be reported
and none lost), ``run`` held low with completions waiting (nothing may be
written or freed, all are posted after), deletion and re-creation of a CQ, a
drain and a clear. ``dv/unit/cpl_once`` runs the same testbench with the
exactly-once checker of ``dv/formal`` bound in.
