sx_cpl
======

``sx_cpl`` keeps the completion state of every slot and a pending list per CQ,
builds each CQE and writes it through the host mux. ``sx_cpl_list`` owns the
lists and the pick. ``sx_cpl_cq`` owns CQ configuration, tails, phases and the
head doorbell check.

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

- During ``drain`` a built CQE is not written and its slot is freed.
- ``clear`` empties lists, pipeline and FIFO and deletes every CQ. It is expected only while the unit is idle.
- Doorbell events go out before CQE write error events. A second write error that arrives while one still waits is lost.

Not built
---------

- FTL abort answers (kind 1) are accepted and dropped, and an assertion flags them.
- Deleting a CQ with completions still on its list is not handled.
