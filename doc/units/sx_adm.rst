sx_adm
======

``sx_adm`` collects admin entries in two 64-byte buffers, runs Create and
Delete I/O SQ and CQ and Abort itself (``sx_adm_queue``) and hands every other
admin command to firmware through the mailbox.
``sx_arb`` reserves mailbox room for every admin entry at grant, and the room
is returned only when a buffer is freed, so a buffer is always free at beat 0.

The admin SQs of every function (eight on the client build, one on boot)
feed the same two buffers, the same mailbox and the same hardware queue.
Every buffer keeps the function of its entry (``sqe_i.fn``), local queue
numbers are translated with the function's ranges from ``fw_cfg_i.fn[f]``,
and the Abort table, the park limit and the drain release are divided by
function so that no function takes the room of another.

Ports
-----

F is ``functions``, A is ``SX_ABORT_ENTRIES`` (4 + F - 1) and ``PARK_W`` is
``SX_PARK_W``. Ports marked new were added for functions.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctl_i``, ``fw_cfg_i`` (new)
     - in
     - controller state per function, and the function ranges
   * - ``sqe_valid_i``, ``sqe_i``
     - in
     - admin beats from ``sx_cmd``, with the function in ``sqe_i.fn``
   * - ``sq_cfg_valid_o``, ``sq_cfg_o``, ``cq_cfg_valid_o``, ``cq_cfg_o``,
       ``cq_cfg_ready_i``
     - out, in
     - queue set-up with global QID, CQID and vector and the function in
       ``fn``
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out, in
     - admin completions to ``sx_cpl``
   * - ``mbx_room_free_o``
     - out
     - one mailbox entry returned to ``sx_arb``
   * - ``mbx_count_o``, ``mbx_slot_o``, ``mbx_fn_o`` (new)
     - out
     - entries in the mailbox, slot and function of the head (MBX_HEAD)
   * - ``mbx_rd_index_i``, ``mbx_rd_data_o``, ``mbx_pop_i``
     - in, out, in
     - firmware reads and pops of the head entry
   * - ``mbx_answer_valid_i``, ``mbx_answer_ready_o``, ``mbx_answer_i``
     - in, out, in
     - firmware answers
   * - ``park_valid_i``, ``park_slot_i``
     - in
     - MBX_PARK
   * - ``park_return_o``, ``park_take_valid_o``, ``park_take_ready_i``,
       ``park_fn_o`` (new)
     - out, out, in, out
     - admin CQ entry given back at a park, and taken back for a parked
       answer, of function ``park_fn_o``
   * - ``parked_count_o``, ``fn_parked_o[F]`` (new)
     - out
     - parked slots in all and per function
   * - ``held_set_valid_o``, ``held_set_slot_o``, ``held_set_fn_o`` (new),
       ``held_clear_valid_o``, ``held_clear_slot_o``
     - out
     - changes of the slots firmware holds, to ``sx_dma``
   * - ``fw_drain_ack_i[F]`` (one bit per function, new width)
     - in
     - reset release of each function (FN_CTRL[1], FW_CTRL[1] for the PF)
   * - ``release_valid_o``, ``release_ready_i``, ``release_slot_o``,
       ``release_fn_o`` (new)
     - out, in, out, out
     - admin slots given back to ``sx_sqf`` without a CQE
   * - ``sq_del_o``, ``mark_o``, ``marked_busy_i``, ``del_fetch_busy_i``
     - out, out, in, in
     - Delete I/O SQ, with the global SQID
   * - ``abort_valid_o[A]``, ``abort_sqid_o[A]``, ``abort_cid_o[A]``,
       ``abort_fn_o[A]`` (new)
     - out
     - the Abort table, global SQID and function per entry
   * - ``abort_hit_valid_i``, ``abort_hit_i``
     - in
     - a command met an entry at dispatch
   * - ``abort_req_valid_o``, ``abort_req_ready_i``, ``abort_req_o``
     - out, in, out
     - kind-1 request, with ``fn`` and the global SQID
   * - ``ftl_abort_valid_i``, ``ftl_abort_i``
     - in
     - the FTL's kind-1 answers
   * - ``idle_o``
     - out
     - exact idle

Entry buffers
-------------

Beat 0 of an entry takes the lowest free buffer and records its tag, slot and
function. Later beats find the buffer that is filling for their tag and
function, so entries on two tags can interleave. The function takes part in
the match because a buffer left filling by a drained function keeps its tag
until that function is cleared, and ``sx_sqf`` may give the tag to another
function meanwhile. At the last beat the entry is complete:

- an entry with a fetch error on any beat is discarded;
- Create I/O CQ (0x05), Create I/O SQ (0x01), Delete I/O CQ (0x04), Delete
  I/O SQ (0x00) and Abort (0x08) join the hardware queue;
- every other opcode joins the mailbox queue.

Both queues keep buffer numbers in completion order. A mailbox entry joins
its queue one cycle after its last beat, when that beat is in the RAM.
Firmware sees the oldest mailbox entry on ``mbx_rd_data``, ``mbx_slot`` and
``mbx_fn``, and frees it with ``mbx_pop``. The mailbox is a count and a head
buffer, because with two buffers the entry behind the head is always the
other one, and a drain acknowledgement can remove the entries of one
function from either place. Its answer on ``mbx_answer`` is forwarded to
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
register (the queue base, then CDW10, CDW11, the error bit, the opcode, the
function and the slot), and the second one frees the buffer. A command thus
reaches the register 3 cycles after it is emptied when the port is free. The
queue maps below are read while the command waits there, and the check
follows one cycle after the read. It checks the fields against the created
bits of the maps, updates them, and pulses ``sq_cfg`` or ``cq_cfg`` one cycle
later. Both carry the same registered word, which is meaningful only while
its valid is high, and at most one of the two valids is high in a cycle.
Commands are checked one at a time, in entry order, and the map written by
one is seen by the next, so two creates of one queue never both succeed.

QID, CQID and IV are local to the entry's function f. With the ranges of
``fw_cfg_i.fn[f]``, local queue q (1 to ``sq_count``) is global queue
``sq_base`` + q - 1 and local vector v is global vector ``vec_base`` + v.
With one function the ranges are those of the build (base 1, every queue and
vector), whatever ``fw_cfg_i`` holds. ``sq_cfg`` and ``cq_cfg`` carry the
global QID, CQID and vector and the function in ``fn``. Creates are checked in
this order, and each failure sets DNR:

.. list-table::
   :header-rows: 1

   * - check
     - status
   * - QID is 0, above the function's queue count, or already created
     - Invalid Queue Identifier (SCT 1, SC 0x01)
   * - SQ only: CQID is 0, above the function's queue count, or not created
     - Completion Queue Invalid (SCT 1, SC 0x00)
   * - QSIZE is 0 or above the largest queue size
     - Invalid Queue Size (SCT 1, SC 0x02)
   * - PC is clear, or PRP1 has bits 11:0 or bits above 51 set
     - Invalid Field in Command (SCT 0, SC 0x02)
   * - CQ only: IV at or above the function's vector count
     - Invalid Interrupt Vector (SCT 1, SC 0x08)

Deletes and Aborts are checked as below. A failure of a delete sets DNR.

.. list-table::
   :header-rows: 1

   * - command and check
     - status
   * - Delete I/O SQ or CQ: QID 0, above the function's queue count, or not
       created
     - Invalid Queue Identifier (SCT 1, SC 0x01)
   * - Delete I/O CQ: a created SQ names it as its CQ
     - Invalid Queue Deletion (SCT 1, SC 0x0C)
   * - Abort: the function's Aborts are at its limit (4 for the PF, 1 for a
       VF)
     - Abort Command Limit Exceeded (SCT 1, SC 0x03), DW0 bit 0 set
   * - Abort: SQID (all 16 bits) past the function's queue count
     - success, DW0 bit 0 set (not found)

The CQ of every created SQ and the number of created SQs on every CQ are two
1R1W RAMs indexed by global QID - 1, and each word also holds the queue's
created bit. On the client build each is 64 x 8 bits, widened to 16 bits,
which the RAM wrapper folds two to a word of one ``fakeregfile_32x46``. On
boot each is 8 x 5 bits in flops. A command in the field register reads both
in the first cycle in which it is not blocked and is checked one cycle later.
Every created bit a check needs lies in a word that is read anyway: the SQ's
bit in the CQ map at its QID, and the CQ's bit in the count map at the QID of
a CQ command or at the CQID of a Create I/O SQ, which reads its CQ's count.
The Delete I/O CQ check is one read of the CQ's count.

Create I/O SQ writes its CQ with its created bit and the incremented count of
that CQ, Create I/O CQ writes a zero count with its created bit, and Delete
I/O CQ writes the word back as zero and not created. Delete I/O SQ clears the
SQ's created bit at its check, reads its CQ's count when it starts and writes
it back decremented a cycle later. The maps take their write address and data
from the pending decrement, the command kind and the walk below alone, and
only their write enables wait for the check, because the low address bit
picks the mask lane of the folded word and the check result would reach the
mask pins too late.

The maps have no reset. After ``rst_n`` and every clear of all functions a
walk writes every word as not created, one per cycle, and with several
functions a clear of one function walks that function's words the same way,
one function at a time. The walk writes only in cycles in which no command
holds read maps and no decrement is pending, so it never delays a map write
of a command. A full walk takes one cycle per I/O queue (64 on the client
build, 8 on boot).

CSTS.RDY of a function falls in the cycle of its ``ctl.clear``, and firmware
can move its queues to another function from then on, long before a walk
that waits behind others would start. So the clear of f keeps the first queue
and count of f from that cycle (``clear_base_q`` and ``clear_count_q``, 12
flops per function), and the walk of f runs over that copy. A clear of f
while its walk has not started keeps the first copy, because f has created
nothing since. A clear with a count of 0 asks for no walk.

No command reads the maps while any walk is pending or running, whatever its
function. A Create of the new owner on a moved queue therefore finds it not
created and is never walked over later. A command that read its maps before
the walk was asked for is still checked, since it belongs to another function
and names none of the walked queues, and the walk waits for it. After a clear
of one function, hardware commands of every function therefore wait until
every pending walk has ended, one cycle per queue walked plus the cycles in
which a command writes the maps.

A delete holds back later commands of its own function and every other
Delete I/O SQ until it ends (see below). Commands of other functions name
other queues, so they pass it: a Create or Delete I/O CQ or SQ or an Abort of
another function in the field register is checked and completes while the
delete waits.

A Create or Delete I/O CQ is blocked like a command behind a delete while
``cq_cfg_ready_i`` is low. ``sx_arb`` holds a Create I/O CQ for the credit
table for as long as its doorbell hold or back-to-back CQ head returns keep
the credit port busy, and it has room for one create only. The ready is read
in the cycle of the check, one cycle before ``cq_cfg`` leaves, which is
enough because two checks are at least 2 cycles apart (``a_config_spacing``).

A check result, the end of a delete and the end of an Abort share one output
register in that order, which feeds the completion FIFO.

A clear of every function at once clears the buffers, both queues, the
delete and the Abort table, and starts the full walk. A clear of one function
ends its delete, drops what is left of its Abort entries, frees its buffers
that were still filling and starts its walk.

Delete I/O SQ
-------------

A delete that passes its check holds later hardware commands of its
function, and every other Delete I/O SQ, back until it completes. It runs in
four steps:

1. ``sq_del`` goes active with the global SQID. ``sx_arb`` goes on granting
   the SQ up to the tail it had and ignores its later doorbells, ``sx_cmd``
   completes its entries and undispatched commands locally with Command
   Aborted due to SQ Deletion and sends the FTL one abort-SQ request, and
   ``sx_prp`` answers its transfers as aborted.
2. We wait four cycles, which covers the grants and doorbells already inside
   ``sx_arb``, and then until ``del_fetch_busy`` is low. ``sx_nvme`` forms it
   from ``del_unfetched`` of ``sx_arb`` (entries left to fetch while the
   function may fetch) and ``del_fetch_busy`` of ``sx_sqf`` (a read of the SQ
   queued or in flight, or a head report of the SQ on its way). Every fetched
   entry of the SQ
   then holds a slot, and no head of the old SQ can reach the SQ once it is
   created again. A normal shutdown stops the fetch, so the delete then goes
   on without the entries left.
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
client build, 128 on boot), their set and clear decoders and a small state
machine here. We keep
no per-SQ counters, because their decrement needs the SQ of every freed
slot, which would take a second table read on the completion path. In a
drain of its function the delete waits for neither the fetches nor the
marked slots, so it ends soon after its four-cycle wait, and ``sx_cpl``
discards its completion with the function's others, so it ends with no CQE.

Abort
-----

The SQID of an Abort is local: 0 names the function's admin SQ (global 0
with the function), and 1 to ``sq_count`` name global ``sq_base`` + SQID - 1.
An Abort whose SQID, taken as all 16 bits, is past the function's queue
count completes at its check (which waits, as for every Abort, for the
request of the one before to leave), with no table entry and no request. So
129, 257 and 32,769 on the client never name a queue. An SQID inside the
count, created or not, goes on.

The table has 4 + F - 1 entries (``SX_ABORT_ENTRIES``): entries 0 to 3 belong
to the PF and entry 3 + f to VF f, so the limit is 4 for the PF and 1 for
each VF and no function takes the room of another. ``abort_fn`` gives the
owner of each entry, a constant. An Abort that passes its check takes the
lowest free entry of its function (global SQID, CID from CDW10 bits 31:16,
the Abort's slot). The table goes to ``sx_cmd`` as ``abort_valid``,
``abort_sqid``, ``abort_cid`` and ``abort_fn``, and an entry matches a
command of that function, global SQID and CID. One kind-1 request (the
Abort's slot, function, global SQID and CID) goes to ``sx_cmd`` on
``abort_req``, which queues it to the FTL behind every command already read
for dispatch. A later Abort, of any function, waits for that request to
leave, but not for the completion of an Abort refused or withdrawn before it.
Its request can therefore leave while that completion still waits on
``done``.

A command that meets an entry at dispatch ends locally with Command Abort
Requested and ``abort_hit`` names the entry. The FTL's kind-1 answer, passed
on by ``sx_cpl`` as ``ftl_abort``, matches an entry by slot. The entry then
completes with success and DW0 bit 0 clear if the FTL found the command or a
hit was seen, and set otherwise. The entry is offered up to the cycle in
which it completes, so a hit in that cycle is counted in DW0 as it is built,
because the found flag would take it only at the edge that frees the entry.

An entry is offered to ``sx_cmd`` only until it has found its command, that
is, until its first hit or a kind-1 answer with ``found`` set. A command that
reuses the CID after that is not killed.

In a drain of its function, an entry whose request is still here is withdrawn
and completes at once, because the FTL gets an abort-all, and its completion
is discarded by ``sx_cpl``. An entry whose request ``sx_cmd`` has taken waits
for its answer, which the FTL sends for every kind-1 request it gets, and
keeps its slot, so the function's drain does not end before it. A late answer
would otherwise match a new Abort given the same slot after the next enable.

Drain release
-------------

During a drain of function f, the first reset release of f
(``fw_drain_ack[f]``) gives back every slot firmware holds for f, and later
ones in the same drain are ignored. Entries of f still in the mailbox are
collected in that cycle and their buffers freed, and a scan of the held bit
vector, one slot per cycle, sends each held slot of f to ``sx_sqf`` on
``release`` with ``release_fn``, with no completion. A release of another
function during the scan adds it and starts the scan again from slot 0.
Answers of parked commands of f that are waiting for their admin CQ entry
leave on ``release`` too, any time in the drain of f. A firmware answer for a
slot that is not held is taken and dropped. So is an answer that arrives in
the cycle the scan shows its slot, and the slot stays held until the scan
releases it, so it is freed only by the release.

With several functions, the function of every admin slot is kept in a
256 x 3 RAM (widened to 4 bits and folded into one ``fakeregfile_32x46``),
written at beat 0 of each admin entry, long before firmware can hold the
slot. The scan reads it one slot ahead, and a park takes the read port first,
so the scan waits a cycle whenever a park arrives. With one function every
slot belongs to the PF and the scan reads no RAM.

``fn_parked[f]`` (the parked slots of f, from the park until the completion
leaves on ``done`` or the slot is released) goes to ``sx_ctl`` for the
normal shutdown of f, and ``parked_count`` (their sum) for the shutdown with
one function.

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
   * - ``held_set_valid_o``, ``held_set_slot_o``, ``held_set_fn_o``
     - 1, ``SX_SLOT_W``, ``SX_FN_W``
     - the cycle after the last beat of an entry for firmware, which is the
       cycle the entry joins the mailbox, with the entry's function
   * - ``held_clear_valid_o``, ``held_clear_slot_o``
     - 1, ``SX_SLOT_W``
     - the cycle after the answer of a held slot is taken, parked answers
       included

An answer of a slot that is not held (given up in a drain) and one taken in
the cycle of a clear of every function make no report. The drain release
makes none either, because ``sx_dma`` drops the admin slots of a function at
its clear, by the function it was given with each set.

Completions
-----------

One two-entry FIFO drives ``done``. When several sources are ready in the
same cycle, it takes them in this order:

1. a parked answer whose admin CQ entry is back;
2. the output of ``sx_adm_queue``;
3. a firmware answer of a command that is not parked.

Parked commands
---------------

A slot is held by firmware from its mailbox push until its answer is taken.
``park_valid`` on a held slot marks it parked and pulses ``park_return`` one
cycle after the park acts, with ``park_fn`` set to the slot's function, so
``sx_arb`` adds the entry back to that function's admin CQ credit. With one
function the park acts in the cycle it arrives. With several it acts one
cycle later, after the function of its slot has been read from the slot
RAM, and every rule below is then applied in that cycle.

The limit is 4 parked slots for the PF and 1 for each VF
(``SX_PARK_LIMIT`` = 4 + F - 1 entries, entries 0 to 3 for the PF and entry
3 + f for VF f). A slot counts from its park until its completion leaves on
``done`` or the drain releases it, and a park past its function's limit is
ignored, as is a park of a slot that is not held or already parked. A park in
the cycle that the answer of the same slot is taken is ignored too, and the
answer completes as an ordinary one. So is a park in the cycle that the drain
scan releases its slot, because the slot is no longer held once the release
is taken. A park can take the entry whose completion leaves in the same cycle.

Each entry keeps the slot number and, once the answer is taken, the answer.
The answer and the park request each compare their slot with every entry of
the table, and the drain scan compares its slot with them to free a parked
slot it releases. The answer of a parked slot is always taken at once: its
status and DW0 go into a RAM by entry (flops for the four entries on boot, a
32 x 47 RAM in two ``fakeregfile_32x46`` on the client), so answers never
stall on admin CQ credit. This matters because a parked answer waiting for
credit in the answer path would block the next answer, whose CQE may be the
one the host has to consume before credit comes back. The PF's answers wait
in answer order in a four-entry list of entry numbers, and a VF has one
entry, so its answer needs no order.

Each function with an answer waiting and ``run`` high asks for an entry of
its own admin CQ with ``park_take_valid`` and ``park_fn``, from flops. With
one function the offer holds until ``park_take_ready``, as a valid/ready
pair. With several, an offer that is not taken moves on, in the next cycle,
to the next function with an answer waiting (round robin from the function
after the one offered), so a function whose admin CQ is full never holds up
the parked answers of another. ``sx_arb`` grants from the registered credit
of ``park_fn`` in the same cycle and keeps no state of an offer it did not
take. An offer waits while ``park_return`` of another function is shown,
because ``park_fn`` names one function. One take is in flight at a time: the
answer is read from the RAM at the take and moves to ``done`` at the earliest
one cycle after it. A clear of every function drops parked answers that are
still waiting, like answers in the mailbox answer queue.

Idle
----

``idle_o`` is high when every entry buffer is free, no hardware command,
delete, Abort entry or kind-1 request is open, no park is on its way to its
decision, and no completion, room return or release is being driven. Slots
that firmware holds or has parked do not count. In a drain the free slot
count of ``sx_sqf`` waits for them, and a normal shutdown counts parked slots
as settled. The walk of the queue maps does not count either, because it
holds no work of another unit.

Mailbox room
------------

The room that ``sx_arb`` reserves for an admin entry at grant comes back
exactly once, from one of three units:

- ``sx_sqf`` returns it for an entry that binds no slot (a fetch discarded
  before issue, or a first beat that arrives in a drain of its function), and
  none of its beats reach ``sx_adm``.
- ``sx_cmd`` returns it (``adm_drop``) for an entry that arrives failed,
  either with an SQE read error or with beats that a drain of its function
  marked. ``sx_adm`` frees the buffer of such an entry at its last beat and
  returns nothing.
- ``sx_adm`` returns it on ``mbx_room_free`` for every other entry, when its
  buffer is freed by a mailbox pop, by a hardware command whose last word goes
  into the field register, by a collection at a drain release, or by the clear
  of a function that left the buffer filling.

The returns of ``sx_adm`` go on during a drain of one function, because the
count in ``sx_arb`` is shared with running functions. They stop during a
global drain (a PF FLR with several functions, any drain with one), because
the clear at its end resets the count. Two buffers can be freed in one cycle,
and ``mbx_room_free`` pulses at most once per cycle, so the rest are counted
and returned in the following cycles.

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
completion. The testbench plays ``sx_cmd`` for the mailbox room, so an entry
with an error beat returns its room at its last beat, and a second return
fails the run. Directed drains also check a kind-1 request that is still
waiting when the drain begins, which must be withdrawn in the first cycle of
the drain, and a park written in the cycle the scan releases its slot, which
must be ignored. The held-slot reports are checked against the model's pushes and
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
low. The release 1.0 cases run on both builds with the PF's ranges set to
the whole build, and their drains are global (``ctl.all`` with every drain
bit on the client build).

On the client build five functions then get ranges of their own (40, 8, 4,
2 and 10 queue pairs, as many vectors, VFs 5 to 7 none), and the model
translates and checks every local QID, CQID, IV and SQID with the ranges of
the entry's function. A random phase draws entries of all five functions at
once, so the mailbox holds entries of several functions (``mbx_fn`` and
``held_set_fn`` are checked against the model on every cycle) and
past-count refusals, Abort limits, park limits and takes are met per
function. The park model follows the one-cycle park decision, checks
``park_fn`` with every return and take, and checks ``fn_parked`` and
``parked_count`` against its own counts on every cycle. Directed cases
check:

- two Aborts of a VF with slow FTL answers, the second refused, and four of
  the PF taken meanwhile;
- parks of a VF stopped at one while the PF parks four, and a parked answer
  of a function whose admin CQ is full (``park_take_ready`` low for its
  ``park_fn``) passed by the parked answers of the other, both ways round;
- a drain of VF 1 while firmware holds VF 1 and VF 4 slots in the mailbox,
  popped, parked and parked with an answer waiting: exactly the VF 1 slots
  are released with ``release_fn`` 1, the VF 4 entry stays alone in the
  mailbox, and without any global clear the mailbox room of the collected
  entries comes back before VF 4 completes its commands;
- a Delete I/O SQ of VF 2 waiting for its marked slots while a Create I/O
  CQ and an Abort of VF 4 complete before it, and a Delete I/O CQ of VF 2
  completes after it;
- a Delete I/O SQ of VF 2 that ends within a few cycles of a drain of VF 2,
  with its marked slots still busy;
- the PF and VF 1 cleared in one cycle with queues created, then from the
  next cycle queues 41 to 48 given to VF 5 and 33 to 40 to VF 1, and VF 1
  cleared again. VF 5 creates on the old queues of VF 1 while their walk
  waits behind the PF's, must get Completion Queue Invalid for a CQ that only
  VF 1 had created, and finds its own creates in place after every walk.

Deliberate faults, each applied to a copy of the RTL, are caught by these
cases: no rotation of the take offer (the VF answer behind a full PF), a
drain release that collects every function's mailbox entries, a PF Abort
limit taken over the whole table, a walk that reads the range when it starts
instead of at the clear, commands blocked only by the walk of their own
function, and a second clear that replaces the kept range.

Not built
---------

- The Abort table has no snapshot of the slots in use when its entry is
  written. The once-only match is the only guard against a reused CID, so a
  command submitted after the Abort can still be killed once when the target
  had completed before the Abort was checked.
- A Delete I/O SQ that waits for its entries to be fetched and its
  outstanding commands still holds back every later hardware command of its
  function and every other Delete I/O SQ. The fetches need CQ credit, so the
  wait lasts as long as the host leaves the SQ's CQ full. Because the hardware queue checks in entry order through one field
  register, a command of the deleting function, or a second Delete I/O SQ of
  any function, that reaches the field register also holds back the commands
  of other functions behind it until the delete ends. Commands of other
  functions pass the delete only while the field register holds one of
  theirs.
- With several functions a park acts one cycle after it reaches ``sx_adm``.
  A park that arrives one cycle before the answer of its slot is taken is
  therefore ignored, and the answer completes as an ordinary one, where the
  firmware register rules take the park.
