Protocol models
===============

We model-check the NVMe queue protocol and the ``sx_cpl`` completion pipeline in
Murphi before their RTL is written. The models live in ``dv/model`` and run with
``make -C dv/model`` (called by ``make model``), which installs the ``rumur`` package
if it is missing, generates each verifier with two threads, compiles it with
``cc -O2 -mcx16`` and fails unless every model reports no error. Outputs go to
``build/model``. The models are not part of CI.

Queue model
-----------

``sx_queue.m`` is a message-level model of the controller and a host driver at the
smallest size at which requests collide: two I/O SQs of three entries on one CQ of
three entries.

The controller side follows the architecture:

- ``sx_arb`` keeps the SQ tail, fetch pointer and head, the free-slot count, the
  fetch tags and the CQ credit, and checks and updates them with the fetch pointer
  in one step. The batch is the smallest of the entries up to the tail, the entries
  up to the ring end, the batch limit, the free slots and the credit.
- A fetch is shown to the endpoint in the step it is granted, with a read ID. An
  SQ with a read in flight gives the new read the same ID, and an SQ with none
  takes an ID that no read in flight holds. The endpoint returns the reads of one
  ID in issue order and reads of different IDs in any order, one SQE at a time.
- A slot is bound from the free list when its SQE arrives, and the SQ head moves
  past the entry in the same step. The fetch tag returns with the last SQE of its
  read.
- The FTL holds each slot until its single data write has been accepted, then
  completes in any order. Completions go to the CQ pending list.
- ``sx_cpl`` builds the CQE at the tail with the phase and the SQ head,
  advances the tail, inverts the phase on wrap and frees the slot.
- ``sx_regs`` grants a firing vector or sets its PBA bit in one step, and an unmask
  with the PBA bit set grants at once.
- Delete I/O SQ, CC.EN clear and a normal shutdown may arrive at any point. In a
  normal shutdown (SHST 01b) grants stop, fetched commands run to completion with
  their CQEs and messages, and SHST becomes 10b once every slot and tag is free, no
  CQE or message is waiting and no deletion is under way. From then on nothing is
  posted. A CC.EN clear during or after the shutdown drains as usual.
- In a CC.EN drain, SQEs that arrive are dropped and no SQ head moves. A read with
  no SQE back and no later read of its SQ behind it may instead be discarded, as a
  read that was still waiting for its AR handshake when the drain began. It gives
  back its tag and slot count.

The host writes SQEs, rings SQ tail doorbells, consumes CQEs by phase, rings CQ head
doorbells, masks and unmasks the vector, deletes SQ 0, requests a normal shutdown and
clears and sets CC.EN. It also rings a tail doorbell while a drain or a shutdown is
under way and after SHST reads 10b, and unmasks the vector after SHST reads 10b.
Same-ID posted writes land in issue order, so a write reaches host memory when it is
issued. A later landing only looks like a slower host.

State that nothing reads again is undefined. Once the host has cleared CC.EN or read
SHST 10b, it drops its CQ and ring copies, and the controller drops its SQ tails,
outstanding counts, CQ pointers and credit until the next enable. A drain also drops
the slot contents, and the read of SHST 10b the SQ heads and fetch pointers. The ring
of a deleted SQ is dropped once its last CQE has been consumed.

The host checks every CQE it consumes: the CID is outstanding, a successful command
has its data in memory, the SQ head lies within the submitted entries and is past
the entry of the command, and an entry is never overwritten before it is consumed.
An SQE that arrives anywhere but at the SQ head is an error. A fetch that reads an entry the host has
already reused is an error, which is the data-level form of "the SQ head never passes
an unfetched entry". A write that reaches the host after CSTS.RDY has read 0 is an
error, and so is a write after SHST has read 10b, or a fetch of an entry rung after
fetching had to stop. When a Delete I/O SQ completes outside a shutdown, every command
the host rang on that SQ must have its CQE in host memory. The invariants are:

- each slot has exactly one owner (free list, FTL or pending list);
- the free-slot count plus the slots reserved by fetches equals the free list;
- CQ credit plus the commands fetched plus the CQEs posted and not yet freed by a
  head doorbell equals the CQ size less one;
- the SQ head is never past an entry that has not arrived, and while the
  controller runs it is past every entry that has;
- reads in flight carry the same ID exactly when they read the same SQ, and the
  reads of one ID hold distinct places in its return order;
- a PBA bit is set only on a masked vector, and every issued CQE has a grant or a
  PBA bit;
- while the host runs, an SQ on which it has no command outstanding (and has sent
  no Delete) shows every submitted entry consumed in the heads it has read, so the
  host can always fill it again.

A liveness property requires that from every state the controller can return to
idle with every command of a live SQ completed.

Pipeline model
--------------

``sx_cpl_pipe.m`` is a cycle-level model of the ``sx_cpl`` pending lists with two CQs
of three entries and three slots. Each step is one clock edge:

- a head, a tail, a non-empty bit and a busy bit per CQ in flops, and a link per slot
  in a RAM whose read address is registered and whose data is used in the next cycle;
- one append per cycle, to an empty list (writes head and tail) or to the tail (writes
  the link of the old tail);
- a round-robin pick among CQs that are non-empty and not busy, a pop when the output
  is ready, the CQE written at the tail with the phase, and the slot freed;
- a pop of a single-entry list clears the list, and a pop of a longer list starts a
  link read and marks the CQ busy until the read data becomes the head;
- CQ head doorbells return credit to ``sx_arb``, which grants a slot to a CQ only
  against its credit.

The model contains exactly the stalls and bypasses of the RTL: the CQ leaves the
pick while its link read is in flight, and an append to a list whose only entry is
being popped writes the head. The link RAM has no forward. A link read that meets a
link write of the same slot is an error in the model, and it is never reached,
because the link written is the tail's and a link is read only for a head that is
not the tail.

A reference list per CQ records the append order. Every pop must match its head,
and the linked list read from the flops and the RAM must equal it after every cycle.
The model also checks slot ownership, credit, that no pop finds an empty list, that
no CQE overwrites an unconsumed entry, and that a CQ with waiting slots is passed over
in at most two cycles in which the output is ready. A liveness property requires that
every list can drain.

Function drain model
--------------------

``sx_fn_drain.m`` is a message-level model of the reservations that the functions
of the client build share, at the smallest size at which two functions collide: a PF
and one VF, each with an admin and an I/O queue, two slots, two fetch tags and one
mailbox entry. It was written with the SR-IOV design, to check the two rules that
the function drain adds to the queue protocol:

- ``sx_arb`` reserves a tag, a slot count and, for an admin entry, mailbox room in
  the step that grants a fetch. The reads of one SQ share an ID, so they are
  presented and return in grant order, and a tag returns some time after the last
  beat of its own read, whatever other reads wait for;
- a fetch of a draining function that was not yet presented on the bus is
  discarded and gives back its tag, slot count and room at once. One already
  presented returns, in any order among the reads of its SQ, and its entry is
  dropped at the parser, which gives back the slot count and room;
- firmware takes mailbox entries of a running function (room returns) and answers
  them, and in a drain the function's entries are collected with their room and
  the slots firmware holds are released;
- the FTL ends every slot it holds, with the abort-all in a drain, and the CQE of a
  draining function is dropped;
- a drain ends when the function has no fetch in flight and holds no slot, and the
  function may then be enabled again.

Either function may start a drain at any point, once per run, and each rings three
entries per run. When a run ends idle, the next run starts. The model checks that
the free-slot count matches the free list less the reservations of fetches in
flight, that the tag count matches the fetches, that mailbox room matches the
granted admin fetches and the entries in the mailbox, that an idle block has every
slot, tag and mailbox entry free, that a function whose drain has ended holds
nothing and gets no SQE read or CQE, and, through Rumur's deadlock check, that no
run sticks with work left. Two faults applied to copies of the model were caught:
a discarded fetch that keeps its tag deadlocks both functions (DR-V1, 8,350 states),
and an admin entry dropped at the parser without its room breaks the room count
(DR-V2, 439 states).

It leaves out batches (each grant is one entry), SQ heads and entry contents, the
CQ credit, Abort and Delete, bus master enable (its fatal error drains as a CC.EN
clear does) and every timing within a unit. The 2 cycles before a tag returns are
an unbounded delay.

Results
-------

Measured with one ``make model`` run on two threads, on the 8-core development
machine with other jobs running beside it (load average about 5):

============== ======= ========== =========== ==========
model          result  states     rules fired time (s)
============== ======= ========== =========== ==========
sx_queue       pass    2,409,705  13,627,656  153
sx_cpl_pipe    pass    36,936     203,760     2
sx_fn_drain    pass    1,029,197  4,660,394   10
============== ======= ========== =========== ==========

The whole target took 185 s with compilation. Of the 153 s of ``sx_queue``, the
search took 64 s and the rest is Rumur's final liveness pass, which runs on one
thread whatever the thread count. Its time grows with the number of states that
the search could not already tie to an idle state (2,335,373 here), so a larger
queue model quickly passes five minutes again.

Rumur's deadlock detection cannot fire in the queue and pipeline models, because
some rule (mask and CC.EN in the queue model, an idle clock in the pipeline model)
is always enabled.
Progress is checked by the liveness properties and, in the pipeline, by the wait
bound.

Sizes and what is left out
--------------------------

=============================== ====================== =================
parameter                       sx_queue               sx_cpl_pipe
=============================== ====================== =================
I/O SQs                         2 of 3 entries         not modelled
CQs                             1 of 3 entries         2 of 3 entries
command slots                   2                      3
fetch tags, batch limit         2, 2                   not modelled
read IDs                        2                      not modelled
commands outstanding per SQ     2 on SQ 0, 1 on SQ 1   limited by credit
SQs that can be deleted         SQ 0                   not modelled
MSI-X vectors                   1                      not modelled
=============================== ====================== =================

With both SQs deletable and no state undefined, the queue model ended with no error
only after 543 s (10,451,502 states). Undefining the state that nothing reads again
brought it to 4,437,421 states, which took 465 s on one thread (182 s of it in the
liveness pass, in a version that still moved the SQ head in a drain). Limiting
deletion to SQ 0 brought it to the figure above. It leaves out:

- a Delete I/O SQ of SQ 1, and so two deletions in one enable. SQ 1 carries one
  command and no batches, and its deletion runs the same rules as that of SQ 0;
- the rule that beats of a draining function may count against any read of their
  ID. In a drain the model drops entries in ID order and moves no head. No CQE is
  built in a drain and the queues are cleared at its end, so no check of the
  model can see which read a dropped beat closed;
- the PBA bit between the start and the end of a drain. The model clears it when
  the drain starts, because the host cannot unmask the vector in a drain;
- a third slot: with one CQ of three entries at most two commands hold slots. On
  the model without its shutdown states, three slots gave the same 3,902,652
  states as two, so the free-slot term of the batch is never the smallest one
  here;
- local parse errors (they use the same append path as an FTL completion and are an
  append source in the pipeline model);
- the admin queue itself: Delete I/O SQ reaches ``sx_adm`` directly and its
  completion goes straight to host memory;
- SQ re-creation other than through a CC.EN cycle, Delete I/O CQ, Abort, FLR and
  bus master enable;
- the abrupt shutdown, which drains exactly as a CC.EN clear does and differs only in
  the SHST value at its end, and which doubled the drain states;
- a host that masks the vector during a shutdown (it unmasks then, which is the case
  that matters) and a tail doorbell while stopping on a ring that still holds entries
  (one late entry per SQ is enough to see a fetch that should not happen);
- coalescing, the function mask and more than one vector;
- the 4 KiB, MRRS and arbitration-burst terms of the batch, and SQ doorbells with
  bad values;
- the host write stream as a queue, as explained above;
- the time between a grant and its AR handshake. A read is shown when it is
  granted, and a drain may discard any read that could still have been waiting,
  as described above. The ID is therefore taken at grant, which changes no return
  order, because a read that is never shown never returns;
- the cycles between the last beat of an entry and the head that a CQE build reads
  (at most 3), and the 2 cycles before a fetch tag returns. The model moves the head
  and returns the tag in the step of the beat. A CQE built in those cycles reports
  an older head, which is safe for the host. The rule that a CQE always covers the
  entry of its own command is a timing property of the RTL and is checked at the
  ports by the top-level tests, not here;
- commands that firmware parks (an Asynchronous Event Request). Every FTL command
  completes, so the host-level form of the head rule (that an SQ whose only
  outstanding command is parked still shows the earlier entries consumed) is
  checked only through the per-CQE property above.

The pipeline model leaves out the CQE build after the pop (command-table read and
write mux), the CQID lookup ahead of the append port, and coalescing.

Decisions
---------

The architecture left these points open. The models assume them, and they should
become rules of the interface specification:

1. Reads of one SQ are shown in fetch order, and a read takes its ID when it is
   shown. Only then does the order of one ID give the order of the SQ.
2. A read granted before a normal shutdown is still shown, and its commands run
   to completion like other fetched commands. In a CC.EN drain only a read that no
   later read of its SQ follows can still be unshown, so a discard never leaves a
   gap that a later entry of the SQ must cross.
3. A CQ head doorbell is valid when it lies between the last valid head and the CQ
   tail, both included. It returns the entries between the old and the new head as
   credit.
4. ``sx_irq`` learns of a CQE when the host write mux accepts the CQE write, never when
   it is built. A fire request or grant that meets one not yet issued merges into it,
   and one MSI-X write is sent.
5. The per-SQ outstanding count rises by the batch at grant and falls when the CQE
   write is accepted. Delete I/O SQ keeps the SQ granted up to its tail and completes
   only when the count is zero and the tail has been reached, or grants have stopped
   for a normal shutdown.
6. Once Delete I/O SQ has started, a transfer request for that SQ is answered as
   aborted and sets the slot status to Command Aborted due to SQ Deletion, sticky over
   the FTL's status. A data write already accepted by the mux is not recalled, and a
   command already on a pending list keeps its status. An SQE of the SQ that arrives
   afterwards completes locally with the abort status.
7. In a CC.EN drain, ``sx_cpl`` keeps popping its lists and frees each slot with no
   CQE. A built CQE not yet accepted, a fire request and a granted MSI-X are dropped.
   The PBA bit is cleared at the end of the drain and the vector mask is kept,
   because it is PCI function state.
8. CSTS.RDY falls only when every fetch tag has returned, every slot is on the free
   list and the free-slot count equals the number of slots.
9. ``sx_cpl`` has one append port per cycle. FTL completions and local error
   completions are serialised ahead of it.
10. The pick, the pop decision and the link-read address fall in one cycle, and the
    link write of an append falls in the same cycle as its tail update.
11. A CQ whose link read is in flight stays out of the pick in the cycle the read data
    returns as well, so one CQ posts at most one CQE every two cycles.
12. A pop waits only for the output to be ready and for rule 11. There is no other
    stall.
13. With two CQs, a CQ with waiting slots is passed over in at most two cycles in
    which the output is ready. A bound of one fails.
14. Once a drain or a normal shutdown has begun, a tail doorbell may move the SQ tail
    (during SHST 01b) but never leads to a grant.
15. After SHST reads 10b nothing is posted. An unmask then grants as usual and its
    message is dropped, and a CC.EN clear drops anything still waiting, so no message
    of one enable is sent after the next.
16. A normal shutdown reports SHST 10b only after every deletion under way has
    posted its completion.

Note on rule 10: with this timing a link read never meets an append to the same
slot. The model raises an error on that meeting and finds none, so the RTL has no
forward for it. A forward would be needed only if the link write were registered a
cycle after the tail update.

Finding
-------

The earlier queue protocol, in which SQE reads returned in any order and the SQ head
retired per SQ in fetch order, failed the check that a CQE's SQ head is past the
entry of its own command. On a copy of the present model with that protocol, the
shortest trace (946 states) has one read of one SQ 0 entry, a Delete I/O SQ, the
entry arriving with the abort status, and a CQE that reports SQ head 0 because the
read has not yet retired. When a read instead retires in the step of its last
entry if no older read of its SQ is in flight, with a batch limit of one, the
same CQE follows from two reads of SQ 0 returning out of order (1,320 states). If
the only later command of the SQ is parked, the host never learns that the entries
were consumed. The present rules (one ID per SQ and a head that moves per entry)
come from this finding.

Counterexamples
---------------

Apart from that finding, the models found no fault in the plan as written. Each rule above that the plan left
open was checked by changing it on a copy of the model (deliberate test faults, not
part of the committed models), and each change gave a counterexample. These are the
scenarios, and each is written as a top-level test case in ``dv/tests/cases``:

.. list-table::
   :header-rows: 1

   * - case file
     - fault on the copy and what went wrong
     - rule
   * - ``model_msix_after_cqe.txt``
     - ``sx_irq`` told at CQE build: the MSI-X write was issued while the CQE waited
       at the mux
     - 4
   * - ``model_delete_sq_order.txt``
     - outstanding count taken off at build: the delete completed, then a CQE of the
       deleted SQ landed
     - 5
   * - ``model_delete_sq_aborted_transfer.txt``
     - abort does not set the slot status: a success CQE reached the host with no data
     - 6
   * - ``model_sq_head_in_order.txt``
     - head advanced by any finished tag, on the earlier fetch-order protocol: a fetch
       read an entry the host had already reused
     - earlier protocol
   * - ``model_drain_waits_for_slots.txt``
     - RDY falls without waiting for slots: the free-slot count was short at the end of
       the drain
     - 8
   * - ``model_shutdown_doorbell.txt``
     - grants allowed in a normal shutdown: an entry rung after SHST 01b was read
     - 14
   * - ``model_drain_doorbell.txt``
     - a doorbell in a drain reaches the tail and grants go on: an entry rung after
       the CC.EN clear was read
     - 14
   * - ``model_shutdown_unmask.txt``
     - MSI-X writes not stopped after SHST 10b: an unmask then sent a message
     - 15
   * - ``model_shutdown_delete_sq.txt``
     - the shutdown completes without waiting for a deletion whose completion is not
       held back: the Delete's CQE was written after SHST 10b
     - 16
   * - ``model_cpl_pop_link_read.txt``
     - busy CQ left in the pick: its stale head was popped again, out of append
       order. Append to a popping single-entry list sent to the link RAM: the linked
       list no longer matched the append order
     - DR-02

Three faults applied to copies of the present queue model were caught at once. A
read that always takes a free ID broke the ID invariant (93 states). A discarded
read that moves the SQ head passed an entry that had not arrived (413 states). A
head that moves only at the last beat of a read fell behind an arrived entry (46
states). Earlier faults applied to copies of the queue model were all caught: no credit taken
at grant, no grant on unmask with the PBA bit set, and no outstanding count taken off
at CQE issue. With the accounting invariants removed, a missing credit charge showed
up as a credit overflow and an out-of-order head as a reused SQE. One fault was not
caught and is equivalent: sending an SQE of a deleting SQ to the FTL instead of
completing it locally still ends in an abort CQE through rule 6.
