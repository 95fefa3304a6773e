sx_adm
======

``sx_adm`` collects admin entries in two 64-byte buffers, runs Create and
Delete I/O SQ and CQ and Abort itself (``sx_adm_queue``) and hands every other
admin command to firmware through the mailbox.
``sx_arb`` reserves mailbox room for every admin entry at grant, and the room
is returned only when a buffer is freed, so a buffer is always free at beat 0.

Entry buffers
-------------

Beat 0 of an entry takes the lowest free buffer and records its tag and slot.
Later beats find the buffer that is filling for their tag, so entries on two
tags can interleave. At the last beat the entry is complete:

- an entry with a fetch error on any beat is discarded;
- Create I/O CQ (0x05), Create I/O SQ (0x01), Delete I/O CQ (0x04), Delete
  I/O SQ (0x00) and Abort (0x08) join the hardware queue;
- every other opcode joins the mailbox queue.

Both queues keep buffer numbers in completion order. A mailbox entry joins
its queue one cycle after its last beat, when that beat is in the RAM.
Firmware sees the oldest mailbox entry on ``mbx_rd_data`` and ``mbx_slot``,
and frees it with ``mbx_pop``. Its answer on ``mbx_answer`` is forwarded to
``done``.

Entry RAM
---------

The entry data of both buffers is one ``sx_ram_1r1w`` with a word per beat,
addressed by buffer and beat. Every admin beat writes its word in the cycle it
arrives. Tags, slots, states and error bits stay in flops.

.. list-table::
   :header-rows: 1

   * - build
     - words x bits
     - macros (``make synth TOP=sx_adm``)
   * - client
     - 4 x 256
     - 6 ``fakeregfile_32x46``, 1,104 bytes
   * - boot
     - 8 x 128
     - 3 ``fakeregfile_32x46``, 552 bytes

The read port serves the mailbox first. In every cycle it reads the word that
holds dword ``mbx_rd_index`` of the head of the next cycle, so ``mbx_rd_data``
is the dword addressed in the cycle before, taken from the entry that
``mbx_slot`` shows in the cycle it arrives. The next head is the current one,
the other buffer after a pop (with two buffers the entry behind the head is
always the other one), or the entry joining an empty mailbox.
``mbx_rd_data`` is zero while the mailbox is empty. ``sx_regs`` holds an
MBX_SQE read for one cycle before it answers, and answers with the values of
that cycle, so MBX_SQE and MBX_HEAD agree in every cycle.

The port is lent to the hardware queue (below) in a cycle in which the
mailbox is empty and nothing joins it, or in which the mailbox keeps its head
(no pop) and ``mbx_rd_index`` equals that of the cycle before. In the second
case the dword of the cycle is kept in 32 flops and shown again in the next,
which is the dword the mailbox would have read. ``sx_regs`` holds each index
for at least two cycles, so while firmware reads an entry the port is free at
least every other cycle, except in the cycle of a pop.

Beside the RAM, each buffer keeps only a 3-bit opcode code (bits 3, 2 and 0
of the five hardware opcodes, 111b for every other opcode), which decides at
the last beat which queue the entry joins, and one bit that PRP1 has bits
11:0 or above 51 set, taken as its beat arrives. The hardware command reads
its other fields from the RAM.

We rely on these cases:

- A beat is written only into a buffer that is filling, never into the
  mailbox head or the next head, so a firmware read never meets a write of
  its own word. The one-cycle delay of the mailbox push is what keeps the
  last beat out of the read of an entry joining an empty mailbox.
- The RAM has no reset. Its stale data is never seen, because the dword is
  zero while the mailbox is empty.
- The hardware queue reads only the buffer at its head, whose state is
  ``BUF_CREATE``, so it never meets a write either.

Hardware commands
-----------------

Once the field register of ``sx_adm_queue`` is empty, the head of the hardware
queue reads the beat that holds PRP1 and then the beat that holds CDW10 and
CDW11 (beats 1 and 2 on boot, 0 and 1 on the client), each in a cycle in which
the port is lent. Each word goes from the RAM output straight into the field
register (the queue base, then CDW10, CDW11, the error bit, the opcode and the
slot), and the second one frees the buffer. A command thus reaches the
register 3 cycles after it is emptied when the port is free. The queue maps
below are read while the command waits there, and the check follows one cycle
after the read. It checks the fields against the created-queue bitmaps,
updates them, and pulses ``sq_cfg`` or ``cq_cfg`` one cycle later. Both carry
the same registered word, which is meaningful only while its valid is high,
and at most one of the two valids is high in a cycle. Commands are checked one
at a time, in entry order, and the bitmap written by one is seen by the next,
so two creates of one queue never both succeed. Creates are checked in this
order, and each failure sets DNR:

.. list-table::
   :header-rows: 1

   * - check
     - status
   * - QID is 0, above the I/O queue count, or already created
     - Invalid Queue Identifier (SCT 1, SC 0x01)
   * - SQ only: CQID is 0 or not created
     - Completion Queue Invalid (SCT 1, SC 0x00)
   * - QSIZE is 0 or above the largest queue size
     - Invalid Queue Size (SCT 1, SC 0x02)
   * - PC is clear, or PRP1 has bits 11:0 or bits above 51 set
     - Invalid Field in Command (SCT 0, SC 0x02)
   * - CQ only: IV at or above the vector count
     - Invalid Interrupt Vector (SCT 1, SC 0x08)

Deletes and Aborts are checked as below. A failure of a delete sets DNR.

.. list-table::
   :header-rows: 1

   * - command and check
     - status
   * - Delete I/O SQ or CQ: QID 0, above the I/O queue count, or not created
     - Invalid Queue Identifier (SCT 1, SC 0x01)
   * - Delete I/O CQ: a created SQ names it as its CQ
     - Invalid Queue Deletion (SCT 1, SC 0x0C)
   * - Abort: four Aborts pending
     - Abort Command Limit Exceeded (SCT 1, SC 0x03), DW0 bit 0 set
   * - Abort: SQID (all 16 bits) past the I/O queue count
     - success, DW0 bit 0 set (not found)

The CQ of every created SQ and the number of created SQs on every CQ are two
1R1W RAMs indexed by QID - 1. On the client build each is 64 x 7 bits, widened
to 16 bits, which the RAM wrapper folds two to a word of one
``fakeregfile_32x46``. On boot each is 8 x 4 bits in flops. A command in the
field register reads both in the first cycle in which it is not blocked and is
checked one cycle later, so the Delete I/O CQ check is one read of the CQ's
count. Create I/O SQ writes its CQ and the incremented count of that CQ, and
Create I/O CQ writes a zero count, so a count left from before ``ctl.clear``
is never read. Delete I/O SQ reads its CQ's count when it starts and writes it
back decremented a cycle later. The count RAM takes its write address and data
from the pending decrement and the command kind alone, and only its write
enable waits for the check, because the low address bit picks the mask lane of
the folded word and the check result would reach the mask pins too late. The
delete blocks every later hardware command until it ends, so none of them can
see the count before the SQ is gone. Delete I/O CQ clears the bitmap bit and
sends ``cq_cfg`` with ``create`` = 0.

A Create or Delete I/O CQ is blocked like a command behind a delete while
``cq_cfg_ready_i`` is low. ``sx_arb`` holds a Create I/O CQ for the credit
table for as long as its doorbell hold or back-to-back CQ head returns keep
the credit port busy, and it has room for one create only. The ready is read
in the cycle of the check, one cycle before ``cq_cfg`` leaves, which is
enough because two checks are at least 2 cycles apart (``a_config_spacing``).

A check result, the end of a delete and the end of an Abort share one output
register in that order, which feeds the completion FIFO.

``ctl.clear`` clears the bitmaps, the buffers, both queues, the delete and the
Abort table.

Delete I/O SQ
-------------

A delete that passes its check holds later hardware commands back until it
completes. It runs in four steps:

1. ``sq_del`` goes active with the SQID. ``sx_arb`` stops granting the SQ,
   ``sx_cmd`` completes its entries and undispatched commands locally with
   Command Aborted due to SQ Deletion and sends the FTL one abort-SQ request,
   and ``sx_prp`` answers its transfers as aborted.
2. We wait four cycles, which covers a grant that ``sx_arb`` had already
   picked, and then until ``sx_sqf`` reports that no fetch of the SQ is
   outstanding or waiting to retire its head (``del_fetch_busy``). Every
   entry of the SQ then holds a slot, and no head of the old SQ can reach
   the SQ once it is created again.
3. ``mark`` pulses. ``sx_sqf`` copies its bit vector of I/O slots in use into
   a marked vector.
4. When no marked slot is in use and ``sx_prp`` has no list read of the SQ
   out (``marked_busy`` low, which ``sx_nvme`` forms from both), the
   delete's CQE goes out, ``sq_cfg`` with ``create`` = 0 clears the SQ in
   ``sx_arb`` and ``sq_del`` falls.

The marked vector covers every I/O command outstanding when the delete
reached step 3, on any SQ, which is a superset of the SQ's own. Admin slots
are left out, because a parked Asynchronous Event Request may never complete
before the delete. A slot leaves the vector when ``sx_sqf`` gets it back, that
is, after its CQE has been taken by the host mux or after it was dropped. The
cost is two bit vectors of one bit per slot in ``sx_sqf`` (512 flops on the
client build, 128 on boot), their set and clear decoders, a 6-bit order
count in ``sx_sqf`` on both builds and a small state machine here. We keep
no per-SQ counters, because their decrement needs the SQ of every freed
slot, which would take a second table read on the completion path. In a
drain the delete waits for neither the fetches nor the marked slots, so it
ends soon after its four-cycle wait.

Abort
-----

An Abort whose SQID is past the I/O queue count completes at its check (which
waits, as for every Abort, for the request of the one before to leave), with
no table entry and no request, because the table and the request keep only
the low SQID bits. The whole 16-bit SQID is compared, so 129, 257 and 32,769
on the client never name SQ 1. An SQID inside the count, created or not,
goes on.

An Abort that passes its check takes a free entry of a four-entry table
(SQID from CDW10 bits 15:0, CID from bits 31:16, the Abort's slot). The table
goes to ``sx_cmd`` as ``abort_valid``, ``abort_sqid`` and ``abort_cid``, and
one kind-1 request (the Abort's slot, SQID, CID) goes to ``sx_cmd`` on
``abort_req``, which queues it to the FTL behind every command already read
for dispatch. A later Abort waits for that request to leave.

A command that meets an entry at dispatch ends locally with Command Abort
Requested and ``abort_hit`` names the entry. The FTL's kind-1 answer, passed
on by ``sx_cpl`` as ``ftl_abort``, matches an entry by slot. The entry then
completes with success and DW0 bit 0 clear if the FTL found the command or a
hit was seen, and set otherwise.

An entry is offered to ``sx_cmd`` only until it has found its command, that
is, until its first hit or a kind-1 answer with ``found`` set. A command that
reuses the CID after that is not killed.

In a drain, an entry whose request is still here is withdrawn and completes
at once, because the FTL gets an abort-all. An entry whose request
``sx_cmd`` has taken waits for its answer, which the FTL sends for every
kind-1 request it gets, and keeps ``idle_o`` low meanwhile. A late answer
would otherwise match a new Abort given the same slot after the next enable.

Drain release
-------------

During a drain, the first FW_CTRL[1] (``fw_drain_ack``) gives back every slot
firmware holds, and later ones in the same drain are ignored. Entries still in
the mailbox are dropped and their buffers freed, and a scan of the held bit
vector, one slot per cycle, sends each held slot to ``sx_sqf`` on ``release``
with no completion. Answers of parked commands that are waiting for their
admin CQ entry leave on ``release`` too, any time in a drain. A firmware
answer for a slot that is not held is taken and dropped. Mailbox room is not
returned during a drain, because ``clear`` resets the count in ``sx_arb``.

``parked_count`` (the parked slots, from the park until the completion leaves
on ``done``) goes to ``sx_ctl`` for the normal shutdown.

Held-slot reports
-----------------

The slot ownership table of ``sx_dma`` must know which admin slots firmware
holds. ``sx_adm`` reports each change of a held bit in the first cycle the bit
shows it, from flops:

.. list-table::
   :header-rows: 1

   * - port
     - width
     - high for one cycle
   * - ``held_set_valid_o``, ``held_set_slot_o``
     - 1, ``SX_SLOT_W``
     - the cycle after the last beat of an entry for firmware, which is the
       cycle the entry joins the mailbox
   * - ``held_clear_valid_o``, ``held_clear_slot_o``
     - 1, ``SX_SLOT_W``
     - the cycle after the answer of a held slot is taken, parked answers
       included

An answer of a slot that is not held (given up in a drain) and one taken in
the cycle of ``clear`` make no report. The drain release makes none either,
because the tables are cleared with ``ctl.clear``.

Completions
-----------

One two-entry FIFO drives ``done``. When several sources are ready in the
same cycle, it takes them in this order:

1. the head of the parked answer queue, once its admin CQ entry is back;
2. the output of ``sx_adm_queue``;
3. a firmware answer of a command that is not parked.

Parked commands
---------------

A slot is held by firmware from its mailbox push until its answer is taken.
``park_valid`` on a held slot marks it parked and pulses ``park_return`` one
cycle later, so ``sx_arb`` adds the entry back to CQ 0 credit. We allow 4
parked slots. A slot counts from its park until its completion leaves on
``done``, and a park that would make a fifth is ignored, as is a park of a slot
that is not held or already parked. A park in the cycle that the answer of the
same slot is taken is ignored too, and the answer completes as an ordinary one.

The parked slots are kept as a list of four slot numbers with a used bit each,
not as a bit per slot. The answer, the park request and the drain scan each
compare their slot with the four entries. An entry is freed when the slot's
answer is taken or the scan releases it, while the slot still counts until
its completion leaves, so the count never allows a park without a free entry.

The answer of a parked slot is always taken at once into a 4-entry parked
answer queue. Its head raises ``park_take_valid`` from flops and holds it
until ``park_take_ready``, and it moves to ``done`` at the earliest one cycle
after the take. The queue has a place for every parked slot, so answers never
stall on admin CQ credit. This matters because a parked answer waiting for
credit in the answer path would block the next answer, whose CQE may be the
one the host has to consume before credit comes back. ``ctl.clear`` drops
parked answers that are still queued, like answers in the mailbox answer
queue.

Idle
----

``idle_o`` is high when every entry buffer is free, no hardware command,
delete, Abort entry or kind-1 request is open, and no completion, room return
or release is being driven. Slots that firmware holds or has parked do not
count. In a drain the free slot count of ``sx_sqf`` waits for them, and a
normal shutdown counts parked slots as settled.

Mailbox room
------------

A discarded entry, a mailbox pop and a hardware command whose last word goes
into the field register each free one buffer, so two buffers can be freed in
one cycle. ``mbx_room_free`` pulses at most once per cycle, so the rest are
counted and returned in the following cycles.

Verification
------------

``dv/unit/adm`` checks creates, deletes and Aborts against a model of the
rules above, with stand-ins for ``sx_sqf`` (fetches of the deleting SQ, marked
slots), ``sx_cmd`` (requests, hits), the FTL (answers) and the credit table of
``sx_arb`` (``cq_cfg_ready_i`` low for 1 to 8 cycles after each Create I/O CQ
set-up). It checks that a delete never completes before its marked slots are
free, that the fifth Abort is refused only while the table is full, and that
an entry stops matching in the cycle after its hit. An Abort of an SQID past
the queue count, including ones whose low bits name a queue of the build, must
send no request and complete not found without waiting for the FTL, or with
the limit status when it meets a full table. Drain rounds check that every
held slot is released exactly once and that no released slot gets a
completion. The held-slot reports are checked against the model's pushes and
answers.

The firmware stand-in reads the head entry on every cycle, the first cycle
of each new head included, both after a pop and after an entry joins an
empty mailbox, and expects zero from an empty mailbox. It changes the index
in every cycle while it reads an entry, so hardware reads wait for the port.
The port is still lent while an entry waits in the mailbox, and both cases
are counted. Directed cases check that a parked answer never blocks the
answer whose CQE frees the admin CQ entry it waits for, the park limit,
that ``idle_o`` is high with only a held or parked slot, and that an Abort
whose request was taken before a drain waits for its answer with ``idle_o``
low.

Not built
---------

- The Abort table has no snapshot of the slots in use when its entry is
  written. The once-only match is the only guard against a reused CID, so a
  command submitted after the Abort can still be killed once when the target
  had completed before the Abort was checked.
