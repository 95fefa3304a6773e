sx_arb
======

``sx_arb`` keeps every SQ in flops (valid, size, CQ, priority, tail, fetch
pointer, retired head, fetchable count), a credit per CQ, and three global
counters: free slots, free tags and mailbox room (2). A grant takes from all of
them and the owners return increments. SQ bases sit in a small
``sx_ram_1r1w`` read once per pick. The fetchable count is the smallest of the
entries up to the tail, the ring end and the next 4 KiB boundary
(``64 - fetch[5:0]``, the ring being 4 KiB aligned), MRRS / 64 and 8.

Per-queue logic
---------------

Most of the area is per-queue state and its read ports, so we keep the work
done for all 65 queues at once to the few things the pick needs:

- Each pointer and configuration field has exactly one write source under a
  per-queue enable. The enables come from shared two-level decoders of the
  queue number.
- Set-up and ``clear`` do not rewrite the fetch pointer and head. They set a
  per-queue zero flag, and every read of the field returns 0 while the flag
  is set. The next pointer update or head report clears it.
- The tail is not zeroed at all. It is read only by the refresh after a
  grant, and the first grant on a new queue always follows a doorbell that
  wrote the tail.
- The new fetch pointer is computed once, in S3, from the ring size that S2
  registered for the granted SQ. The second refresh lane takes that pointer
  and size from registers instead of reading them back.
- A read of a per-queue field is written as a binary tree of 2:1 muxes on the
  queue number.

Pipeline
--------

- Doorbell (D1). ``sq_db`` is checked in its own cycle (created queue, value
  below the entry count), the tail is written and both distances are
  registered, clipped to 8. A bad one raises ``SX_EV_SQ_DOORBELL`` (info is
  the value).
- Refresh (D2). The fetchable count is written.
- Pick (S1). Round robin over SQs that are valid, have a non-zero count and
  carry a credit flag for their CQ, while slots and tags are free and ``run``
  is high. SQ 0 also needs mailbox room. The SQ in the batch stage is masked.
- Batch (S2). The batch is the minimum of the fetchable count, the per-grant
  limit, free slots, CQ credit and, for SQ 0, mailbox room. If it is at least
  1 and a tag is free, every counter is updated, the count is zeroed and the
  grant register takes ``base + index x 64``.
- Fetch pointer (S3). The pointer moves by the batch and wraps at the ring
  end, and D1 and D2 run again for this SQ on a second lane. A set-up of the
  SQ in this cycle drops that refresh, because the set-up has zeroed the
  count already.

Each round-robin grant is one turn, so the burst (``2^arb_burst``, 7 for no
limit) and MRRS / 64 form one registered per-grant limit.

Hazards
-------

- Back-to-back grants never see stale counts, because S2 reads and writes
  every counter in the same cycle. Returns are registered first and added in
  S2, and a return and a grant to the same CQ are merged into one write.
- A refresh write is dropped when a newer refresh of the SQ is in a first
  stage, the SQ is in S2 or S3, or it is created or deleted. A newer refresh
  always follows. The grant zeroes the count, so the SQ waits for it.
- Credit flags only steer the pick and are refreshed a cycle after a change.
- ``sx_sqf`` reports ``index + count`` as the head, and ``sx_arb``, which owns
  the size, stores 0 when it equals the entry count.

Not built yet
-------------

Weighted round robin with the urgent class is not built. The priority is
stored, and WRR replaces the S1 request vector and adds a turn counter.

Verification
------------

``dv/unit/arb`` checks every grant against a testbench model of rings,
credits and pools: random doorbells on seven SQs (two share an eight-entry
CQ), delayed returns, backpressure, four MRRS and burst settings, a second
doorbell at every offset around a grant, ``run`` low, ``clear`` and exact pool
limits. It measures 4 cycles from doorbell to ``grant_valid`` (``make test``).
