sx_sqf
======

``sx_sqf`` turns each grant into one host read, binds a slot to every entry as
its first beat arrives, and reports the SQ head past each entry as its last
beat arrives. The reads of one SQ share a read ID, so AXI returns them in
order. Every fetch carries the function of its SQ, and we keep per-function
counts of the slots held and the fetch tags held, so one function can drain
while the others run.

The unit is built from two modules. ``sx_sqf`` keeps the fetch tags, the read
IDs, the read requests, beat decode, the head reports and the fetch-error
event.
``sx_sqf_slots`` keeps the free-slot FIFO with its head window and the slot
accounting for Delete I/O SQ. The first beat of an entry outside a drain pops
the slot that ``sx_sqf_slots`` offers at the head of the list. The returned
slots and the accounting outputs pass through ``sx_sqf`` unchanged.

.. list-table:: ``sx_sqf_slots`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clear_i``
     - in
     - ``ctl_i.clear`` of ``sx_sqf``
   * - ``pop_i``
     - in
     - the head slot is bound to the entry whose first beat arrives
   * - ``pop_io_i``
     - in
     - that entry belongs to an I/O SQ (SQ not 0)
   * - ``head_o``
     - out
     - slot at the head of the free list, valid whenever a slot is free
   * - ``cpl_free``, ``drop``, ``release``
     - in (``release_ready_o`` out)
     - returned slots, as at the ``sx_sqf`` ports
   * - ``pop_fn_i``, ``cpl_free_fn_i``, ``drop_fn_i``, ``release_fn_i``
     - in
     - function of the popped and of each returned slot
   * - ``slot_free_o``, ``free_slots_o``, ``fn_held_o``, ``mark_i``, ``marked_busy_o``
     - in, out
     - as at the ``sx_sqf`` ports

Ports
-----

F is the number of functions (8 on the client, 1 on boot).

.. list-table:: ``sx_sqf`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk``, ``rst_n``, ``ctl_i``, ``sq_del_i``
     - in
     - clock, reset, controller state, SQ deletion
   * - ``grant_valid_i``, ``grant_ready_o``, ``grant_i``
     - in, out, in
     - fetch grant from ``sx_arb`` (``sx_grant_t`` with ``fn``)
   * - ``ar_valid_o``, ``ar_ready_i``, ``ar_o``
     - out, in, out
     - SQE read, ``ar_o.user`` is the grant's function
   * - ``r_valid_i``, ``r_i``
     - in
     - SQE read data
   * - ``sqe_valid_o``, ``sqe_o``
     - out
     - entry beats to ``sx_cmd``, with ``fn``
   * - ``tag_free_o``
     - out
     - one fetch tag returned (0 or 1)
   * - ``sq_head_valid_o``, ``sq_head_o``
     - out
     - head report, with ``fn``
   * - ``cpl_free_valid_i``, ``cpl_free_i``, ``cpl_free_fn_i``
     - in
     - slot freed after its CQE (``sx_cpl``)
   * - ``drop_valid_i``, ``drop_i``, ``drop_fn_i``
     - in
     - slot dropped by ``sx_cmd``
   * - ``release_valid_i``, ``release_ready_o``, ``release_i``, ``release_fn_i``
     - in, out, in, in
     - admin slot given up by firmware (``sx_adm``)
   * - ``slot_free_o``
     - out, 2 bits
     - slots pushed back on the free list in the previous cycle
   * - ``unbound_slots_o``
     - out, 4 bits
     - slot reservations returned for entries that bind no slot
   * - ``unbound_room_o``
     - out, 4 bits
     - mailbox reservations returned for admin entries that bind no slot
   * - ``free_slots_o``
     - out
     - slots on the free list or not yet handed out
   * - ``fn_held_o[F]``
     - out
     - slots bound to an entry of each function and not back on the list
   * - ``fn_active_o[F]``
     - out
     - a fetch of the function is offered or holds a tag
   * - ``mark_i``, ``marked_busy_o``, ``del_fetch_busy_o``
     - in, out, out
     - Delete I/O SQ accounting
   * - ``quiet_o``, ``idle_o``
     - out
     - idle without and with the slot count
   * - ``ev_valid_o``, ``ev_o``
     - out
     - ``SX_EV_SQE_FETCH`` with ``fn``

Grant and read
--------------

A grant is taken when a tag is free and the AR FIFO has room, using the
lowest free tag. The read (ID ``SX_ID_SQE + lane``, length
``count x 64 / (DW / 8) - 1``, INCR) leaves one cycle later. The grant
address is an entry address, so its low six bits are zero (checked by
assertion) and are not stored in the AR FIFO. Per tag we keep in flops the
next beat, the entry count less one (the last beat is that count followed by
ones), the slot of the entry in progress, an error flag and the link to the
next read of its lane. The ring index of the fetch is kept in a RAM.

Read IDs
--------

A lane is one of the 16 SQE read IDs. It belongs to one SQ from the grant
that opens it until no read of that SQ is queued in the AR FIFO or in flight,
and it keeps the function and SQ it serves. A grant compares its function
and SQ with every lane in use and joins the matching one, or else opens the
lowest lane not in use. Lanes in use never outnumber held tags, so a grant
with a free tag always finds a lane. A lane is in use while its list is not
empty or one of the two AR FIFO entries names it. The tag and lane of each
FIFO entry are kept beside the FIFO in two small registers.

Each lane keeps its issued reads as a list of tags in AR order: the lane
head (oldest), the lane tail (youngest) and a next link per tag. An AR
handshake appends the read at the tail. A discarded read never joins a list.
AXI returns the data of one ID in order, so every beat of a lane belongs to
its head read. The last beat of that read moves the head to the next link or
empties the list. When it empties the list in the cycle of an issue to the
same lane, the issued read becomes the head at once.

In a drain the beats of a lane can come out of AR order, because ``sx_dma``
answers a read still in its AR register with local SLVERR beats that can pass
an older read of the same ID. The beats are still counted against the lane
head, and a read closes once the lane's beats cover it, so every read of the
lane closes after the lane's total number of beats. Only beats of the
draining function can be counted against the wrong read, and they make no
head report.

Beats
-----

Every R beat is accepted. The lane comes from the read ID, the tag from the
lane head, and the tag's counter gives the beat within the entry. Beat 0
pops a slot, which the tag keeps for the other beats. The beat leaves on
``sqe`` one cycle later, with ``error`` set when RRESP is not OKAY and with
the function and SQ of its lane. The first error beat of a fetch raises
``SX_EV_SQE_FETCH`` (info is the ring index of the fetch, ``fn`` the
function) unless the function is draining. The last beat of an entry makes a
head report unless its function is draining.

Slots not handed out since reset or ``clear`` come from a counter, so no
reset sweep is needed. Returned slots go into a FIFO with two pushes per cycle
(``cpl_free``, ``drop``). ``slot_free`` counts them one cycle later.

Free-slot FIFO
--------------

The FIFO keeps its entries in an ``sx_ram_1r1w`` of two slots per word, so
entry ``i`` always sits in word ``i / 2``. The RAM has one write port and the
bit mask is used to write one half at a time:

- Each cycle writes the word of the oldest entry not yet written. When the
  two pushes of a cycle fall into two words, the second waits one cycle in a
  pending register and is written with the next cycle's pushes.
- The head window is eight entries in flops, placed by index modulo 8 with a
  valid bit each. A push whose index is inside the window is also written
  there, so a slot returned one cycle can be handed out the next.
- Entries behind the window are read from the RAM oldest first, one word per
  cycle, and registered into the window. Only entries whose RAM write has
  completed are read, because a read of a word being written returns the old
  data.

An entry that was pushed outside the window needs at least seven pops before
it reaches the head, at one pop per cycle at most, while its word is written,
read and registered within about four cycles of entering the window. Beat 0
therefore finds the head valid even when first beats of different tags arrive
back to back. This is argued here and checked by assertion at every pop, not
proved.

Head reports
------------

The last beat of each entry reads the ring index of its fetch from the RAM
and loads the function, the SQ and the number of entries of the fetch
arrived so far into a first register stage. In the next cycle the RAM word
is registered beside them, so no logic follows the RAM output, and
``sq_head_o.head`` is the sum of the two registers. ``sq_head_valid`` is
therefore high two cycles after the last beat of the entry, one report per
entry and at most one per cycle. The head can equal the ring size, which
``sx_arb`` turns into 0. Entries with an error response are reported like
any other.

The last beat of a read also returns its tag, on ``tag_free`` two cycles
later, which outside a drain is the cycle of that read's last report. A read
discarded in a drain returns its tag two cycles after the discard, with no
report.

``a_beat_oldest`` checks every beat against a shadow of the issued reads
that keeps their lane and AR order apart from the lists, and
``a_head_report`` checks every report against a shadow of the ring index
and entries arrived per tag. ``a_one_lane_per_sq`` checks that reads queued
or in flight share a lane exactly when they share an SQ.

The beat decode reads the lane head and then the tag's counter, two
16-to-1 selects in a row. Unit synthesis of ``sx_sqf`` on the client leaves
632 ps of setup slack at 360 MHz, on a path from ``r_i`` into the free-slot
window of ``u_slots``, so the R input is not registered (``make sta
TOP=sx_sqf BUILD=client`` after ``make synth``).

RAMs
----

.. list-table::
   :header-rows: 1

   * - table
     - entries x bits (client, boot)
     - written
     - read
     - macro, client and boot
   * - free-slot FIFO
     - 128 x 16, 32 x 12 (grown to 32 bits)
     - pushes, one word per cycle
     - window refill
     - two fakeregfile_32x46 with four entries a word (368 B),
       fakeregfile_32x46 (184 B)
   * - ring index per tag
     - 16 x 12 (grown to 32 x 32)
     - grant, at the free tag
     - last beat of an entry, first error beat
     - fakeregfile_32x46 (184 B) on both

A table of 128 to 1,023 bits is grown to 32 entries and 1,024 bits, the size
from which the RAM wrappers place a macro, because one fakeregfile_32x46 costs
less than the flops and their read mux. The proof configuration stays below
128 bits per table and keeps its flops. The macros in the table are the ones
that ``make synth TOP=sx_sqf`` places on each build.

Area
----

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - of which ``sx_sqf_slots``
     - flops
     - macro bytes
   * - client
     - 10,704
     - 4,330
     - 1,918
     - 552
   * - boot
     - 7,128
     - 1,919
     - 1,140
     - 368

The figures are from ``make synth BUILD=client TOP=sx_sqf`` and ``make synth
BUILD=boot TOP=sx_sqf``, where ``sx_sqf_slots`` stays a module of its own. In a
whole build it is flattened into ``sx_sqf``, so a whole build can count the
unit differently.

The client build misses its budget of 10,000 cells by 704 and the boot
build misses 7,000 by 128. Before functions the client took 9,640. The
per-function slot counts add about 520 cells to ``sx_sqf_slots`` and the
fetch counts per function and the unbound returns about 790 to ``sx_sqf``.
Leaving the clear off these counts (see Functions) saves about 630 cells.

The lanes cost 16 x 19 flops on the client (function, SQ, head and tail) and
a 4-bit link per tag, and the head report adds about 50 flops of pipeline.
The Delete I/O SQ vectors (2 x 256 flops) remain the largest block.

These measures took the client from 12,304 cells to 10,704 and the boot
build from 7,737 to 7,128, with the same flops:

- The tag and lane tables, the report and return fields, the window entries
  and the pending slot take no reset, because each is written before a valid
  bit or a lane list makes it visible. On ASAP7 a flop with reset has only an
  inverted output, and in the netlist before the change about 500 of these
  flops drove an inverter.
- The beat on ``sqe`` is registered in every cycle without an enable, because
  its receivers read it only under ``sqe_valid``.
- The Delete I/O SQ vectors take no clear, because a clear comes only with
  every slot free. A kept mark is ``busy_kept & (marked | mark)``, one gate a
  bit, which holds because the marked slots are a subset of the busy ones.
  The three slot selects are decoded in two halves of the slot number.

Hazards
-------

- The ring index RAM is written for the free tag and read for a held one,
  so the write never meets a read. A tag is busy for at least two cycles
  after its grant, so no beat reaches it before its word is written.
- A last beat of an entry and the first error beat of a fetch read the same
  RAM word, because they are the same beat or beats of one tag. The raw RAM
  word is the event's info in the cycle ``ev_valid_o`` is high, and the
  event's SQ is the SQ of ``sqe_o``, which holds the error beat then.
- A tag returning this cycle is still held in its flop, so it is not reused,
  and the grant of that cycle does not wait for it.
- A lane emptied by a last beat is still in use in that cycle, so a grant of
  another SQ cannot open it while its data is still arriving. The report
  stages carry the function and SQ, so a lane opened again in the next
  cycle does not change a report on its way.

Drain, release and slot accounting
----------------------------------

Drains are per function. A read at the head of the AR FIFO whose function is
draining is not offered and is discarded, one per cycle, even while bus
master enable holds it back. Reads of other functions ahead of it are issued
as usual, so it waits for them. A discarded read joins no lane list, moves
no SQ head and returns its tag. It may return it before older reads of its
SQ that are still in flight. A discard waits a cycle when a last beat
arrives, so that only one tag returns in a cycle.

An entry whose first beat arrives while its function drains gets no slot and
none of its beats is forwarded, so ``sx_cmd`` never sees it. An entry that
already holds a slot is forwarded to its end, and ``sx_cmd`` drops it. No
beat of a draining function makes a head report, because its beats may be
counted against the wrong read of its lane (see Read IDs), and the function's
queues are cleared at the end of the drain anyway. The tag returns after the
last beat, so no fetch is left open. Error beats of a draining function raise
no event, because ``sx_dma`` answers an SQE read that it drops before issue
with local SLVERR beats. ``a_beat_last_flag``, which compares RLAST with the
read's last beat, holds outside drains only.

``sx_arb`` reserved a slot for every entry of a grant and, for an admin SQ,
mailbox room as well. What is reserved for an entry that never binds a slot
comes back on ``unbound_slots`` and ``unbound_room`` one cycle later: every
entry of a discarded read, and each entry whose first beat arrives in a
drain. The counts are 0 to 9 in a cycle (a discard of 8 entries and a first
beat). Shared state (tags, free list) is cleared only when
every bit of ``ctl.clear`` is set, which with one function is every clear.

Admin slots that firmware gives up in a drain come back on ``release``
(valid/ready). They share the ``drop`` push of the free list, and
``release_ready`` is low only in a cycle with a ``drop``.

``free_slots`` is the number of slots on the free list or not yet handed out.
``quiet`` is high when no tag is held, the AR FIFO is empty and no output
pulse is being driven. A held tag covers the report pipeline, because the
tag returns with the last report of its read. ``idle_o`` is ``quiet`` with every
slot free, so a slot held anywhere (FTL, firmware, a CQ list) keeps the
controller from finishing a drain.

For Delete I/O SQ, a bit vector marks the slots bound to I/O entries (SQ not
0). ``mark`` copies it into a second vector, whose bits clear as the slots
come back, and ``marked_busy`` is their OR. A mark while an earlier snapshot
is still out (a delete given up in a function reset) takes every I/O slot in
use, the old ones included.

Functions
---------

``fn_held[f]`` counts the slots bound to entries of f. It rises in the cycle
after the pop and falls in the cycle after the slot is pushed back, so it is
exactly the part of f in ``SLOTS - free_slots``. The returns name their
function (``cpl_free_fn``, ``drop_fn``, ``release_fn``), so no per-slot table
is kept. Each count changes by -2 to +1 in a cycle.

``fn_active[f]`` is high while a grant of f is offered, and from its
acceptance until its tag has returned. Every beat, head report, unbound
return and event of a fetch comes no later than its tag return, so the
count covers them. With one function ``fn_held`` is ``SLOTS - free_slots``
and ``fn_active`` is ``!quiet`` or an offered grant, so the boot build keeps
no counters. Neither kind of count is cleared by ``ctl.clear``, because a
clear comes only at rest, which an assertion checks.

``del_fetch_busy`` must cover the head reports as well as data, because a
late head of the deleted SQ would land on the SQ after the next create. It
is high while a lane in use, a head report in either stage or an offered
grant belongs to the deleting SQ. It waits only for fetches of that SQ.

Not built yet
-------------

A read of a draining function behind the read of a running function in the
two-entry AR FIFO is discarded only once that read has been taken, so the
drain of its function waits for ``ar_ready`` of another function's read.

Verification
------------

``dv/unit/sqf`` drives grants, AR backpressure, beats of several IDs
interleaved, errors and slot returns, and checks every output against its
model. Its grants stay within what ``sx_arb`` can grant (8 entries, never past
the ring end or a 4 KiB page of the ring), and its host model returns the
first beat of a read 4 to 204 cycles after the AR and keeps AXI order within
an ID: only the oldest read of each ID may send, except a read answered
locally in a drain. The model counts the beats of an ID against its reads in
AR order, as the rules allow in a drain. At each AR the model checks that the
reads in flight share an ID exactly when they are of one SQ. Outside a drain
of its function every entry must be reported exactly two cycles after its
last beat, with the ring index of its fetch plus the entries of the fetch
arrived so far, and in a drain no report may come. A tag must return exactly
two cycles after the beats of its ID cover its read. Any
other tag return must fall in a drain, and the model takes it as the
discard of the oldest read not yet issued. The tag on ``sqe`` is the unit's
own, so the model checks only that it is fixed over the beats of a fetch
and held by no other open fetch. A directed case holds entries 12 to 15 of
a 16-entry ring, grants the wrapped fetch at index 0 behind it on the same
ID, and checks that no head is reported while the first read is held and
that the heads then run 13 to 16 and 1 to 3. Drain rounds start and end
drains under traffic and check that entries started in a drain are not
forwarded, that ``idle_o`` is never high with a slot, tag or beat out, that
``marked_busy`` equals the model's snapshot exactly and, outside drains,
that ``del_fetch_busy`` follows the rule above exactly. In a drain a
discard frees the SQ two cycles before the model sees its tag return, so
the exact check pauses there and only a low ``del_fetch_busy`` with a fetch
open fails. At least 1,000 reports must be checked and 100 of them must
come while an older read of another SQ is still out. A directed case holds
a fetch of SQ 2 while a fetch of SQ 1 returns, and checks that SQ 1's tags
return at once, that a delete of SQ 1 is not busy and that a delete of SQ 2
stays busy until its data is back. Half of the second returns use
``release``.

On both builds a directed case then grants an 8-entry read and a 1-entry
read of one SQ on one ID and lets one beat of the older read through. The
function starts draining, and the younger read is answered with SLVERR beats
ahead of the rest of the older read. The case checks that no head of the
draining function is reported, that only the entry bound before the drain is
forwarded, that the other seven entries and the younger read's entry come
back unbound, and that every tag and slot returns. On the client a read of
another function runs beside it, and each of its heads must be reported
exactly.

Random traffic puts SQ q in function q mod F. Every cycle the testbench
compares ``fn_held`` with its count of slots bound per function (bound when
beat 0 is forwarded, returned through ``cpl_free``, ``drop`` and ``release``
with the slot's function), and on the client ``fn_active`` with its own rule
(a grant offered, or a fetch granted whose tag has not returned). On
boot it checks that ``fn_active`` is high whenever that rule holds. The
function of every beat, head report, event and read (``ar.user``) is
checked, and the unbound returns are summed and compared with the entries
the model knows bound no slot. The last three drain rounds drain one
function while the others run. On the client two directed cases follow. In
the first, an admin read of function 1 waits unissued behind ARREADY low
with a read of function 2 behind it, function 1 starts draining, and its tag
must return with no head report before function 2's data is back, with two
slots and two mailbox entries returned. In the second, function 3's read returns error
beats, the first before its drain and the rest during it, beside a read of
function 4: only function 3's first entry is forwarded, no event is raised
in the drain and function 4's beats all go out. A last phase marks over
earlier marks that are still out.

``sx_sqf_slots`` keeps a copy of the FIFO in index order that has no loads, so
synthesis removes it. The assertions check at every pop that the window head
is valid and equals the copy's head, and the slot ownership checker in
``dv/formal``, bound into ``sx_sqf``, reads the same copy through ``u_slots``.
In the proof configuration (4 slots) the window holds the whole list, so the
proof does not reach the RAM read path.
