sx_adm
======

``sx_adm`` collects admin entries in two 64-byte buffers, creates I/O queues
itself and hands every other admin command to firmware through the mailbox.
``sx_arb`` reserves mailbox room for every admin entry at grant, and the room
is returned only when a buffer is freed, so a buffer is always free at beat 0.

Entry buffers
-------------

Beat 0 of an entry takes the lowest free buffer and records its tag and slot.
Later beats find the buffer that is filling for their tag, so entries on two
tags can interleave. At the last beat the entry is complete:

- an entry with a fetch error on any beat is discarded;
- Create I/O CQ (0x05) and Create I/O SQ (0x01) join the create queue;
- every other opcode joins the mailbox queue.

Both queues keep buffer numbers in completion order. Firmware sees the oldest
mailbox entry on ``mbx_rd_data`` (any dword, read straight from the buffer
flops) and ``mbx_slot``, and frees it with ``mbx_pop``. Its answer on
``mbx_answer`` is forwarded to ``done``.

Queue creation
--------------

A create takes two stages. The first copies QID, QSIZE, CDW11 and PRP1 out of
the buffer. The second checks them against the created-queue bitmaps, pushes
the status into the completion FIFO, updates the bitmap and pulses
``sq_cfg`` or ``cq_cfg`` one cycle later. Checks are made in this order, and
each failure sets DNR:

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

Creates are handled one at a time, and the bitmap written by one is seen by
the next, so two creates of the same queue never both succeed. ``ctl.clear``
clears the bitmaps, the buffers and both queues.

Completions
-----------

One two-entry FIFO drives ``done``. When several sources are ready in the
same cycle, it takes them in this order:

1. the head of the parked answer queue, once its admin CQ entry is back;
2. a create result;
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

The answer of a parked slot is always taken at once into a 4-entry parked
answer queue. Its head raises ``park_take_valid`` from flops and holds it
until ``park_take_ready``, and it moves to ``done`` at the earliest one cycle
after the take. The queue has a place for every parked slot, so answers never
stall on admin CQ credit. This matters because a parked answer waiting for
credit in the answer path would block the next answer, whose CQE may be the
one the host has to consume before credit comes back. ``ctl.clear`` drops
parked answers that are still queued, like answers in the mailbox answer
queue.

Mailbox room
------------

A discarded entry, a mailbox pop and a handled create can free three buffers
in one cycle. ``mbx_room_free`` pulses at most once per cycle, so the rest are
counted and returned in the following cycles.

Not built yet
-------------

- Delete I/O SQ and CQ, Abort and Asynchronous Event Request go to firmware
  like any other opcode. The pending-abort list for ``sx_cmd`` and the
  deletion drain are not built.
