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
the next, so two creates of the same queue never both succeed. A create result
takes the completion FIFO ahead of a firmware answer. ``ctl.clear`` clears the
bitmaps, the buffers and both queues.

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
