sx_sqf
======

``sx_sqf`` turns each grant into one host read, binds a slot to every entry as
its first beat arrives, and retires SQ heads per SQ in fetch order. Every fetch
carries the function of its SQ, and we keep per-function counts of the slots
held and the fetches not yet retired, so one function can drain while the
others run.

The unit is built from two modules. ``sx_sqf`` keeps the fetch tags, the read
requests, beat decode, head retirement and the fetch-error event.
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
     - count of fetch tags returned (0 to 16), with the head report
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
     - a fetch of the function is offered or granted and not retired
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
lowest free tag. The read (ID ``SX_ID_SQE + tag``,
length ``count x 64 / (DW / 8) - 1``, INCR) leaves one cycle later. The
grant address is an entry address, so its low six bits are zero (checked by
assertion) and are not stored in the AR FIFO. Per tag we
keep in flops the SQ, the next beat, the entry count less one (the last beat
is that count followed by ones), the slot of the entry in progress, an error
flag and the mask of older fetches of its SQ (below). The head that the fetch
retires to is kept in a RAM.

Beats
-----

Every R beat is accepted. The tag comes from the read ID and its counter
gives the beat within the entry. Beat 0 pops a slot, which the tag keeps for
the other beats. The beat leaves on ``sqe`` one cycle later, with ``error``
set when RRESP is not OKAY and with the function the tag keeps. The first
error beat of a fetch raises ``SX_EV_SQE_FETCH`` (info is the ring index,
``fn`` the function) unless the function is draining. The last beat marks
the read returned, and the tag stays held until the fetch retires.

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
  there, so a slot returned one cycle can be handed out the next, as before.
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

Head retirement
---------------

Heads retire per SQ in fetch order. A tag is held from its grant until its
fetch retires. Beside the busy bit of its read it keeps ``tag_older``, a
16-bit mask of the held tags of older fetches of the same SQ. At a grant we
compare the grant's function and SQ with every held tag, and the matches,
less any tag retiring in that cycle, become the new tag's mask. A retirement
clears the retired tags from every mask.

A fetch is done when its read has returned, that is, its last beat or its
discard arrives in this cycle or did earlier. A tag is ready when it is held
and done and every tag in its mask is done. Every ready tag retires in the
cycle it becomes ready, so no ready tag is ever left over. Only one fetch
returns in a cycle (a discard waits a cycle behind a last beat) and nothing
else can hold a retirement back, so the ready tags are always one chain:
the returning fetch, the returned fetches of its SQ that waited for it, and
nothing of other SQs. The youngest of them is the ready tag in no other
ready tag's mask. Its head word is read from the head RAM, and one cycle
later ``sq_head_valid`` rises with ``sq_head`` the registered RAM word and
``tag_free`` the number of tags retired. ``sx_arb`` turns a head equal to the
ring size into 0.

A head therefore never passes an older fetch of its SQ and never lags the
returns. A tail that wraps behind an outstanding fetch just adds a second
fetch at index 0, and a slow read holds back only the younger fetches of
its own SQ, which retire with it in the cycle of its last beat.
``a_no_ready_left`` checks that a held fetch whose read came back in an
earlier cycle always waits for an older read still out, and
``a_fetch_order`` that the masks order the held tags of each SQ fully.

The retire logic is one 16-bit reduction per tag for readiness, one for the
youngest and a count of the retired tags, behind the beat decode. Unit
synthesis of ``sx_sqf`` on the client leaves 869 ps of setup slack at
360 MHz on the path from ``r_i`` to ``tag_free_o`` (``make sta TOP=sx_sqf
BUILD=client`` after ``make synth``).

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
   * - head per tag (function, SQ, index + count)
     - 16 x 22, 16 x 17 (grown to 32 x 32)
     - grant, at the free tag
     - retire
     - fakeregfile_32x46 (184 B) on both
   * - ring index per tag
     - 16 x 12 (grown to 32 x 32)
     - grant, at the free tag
     - first error beat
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
     - 12,409
     - 4,959
     - 1,947
     - 736
   * - boot
     - 7,499
     - 2,076
     - 1,170
     - 552

The figures are from ``make synth BUILD=client TOP=sx_sqf`` and ``make synth
BUILD=boot TOP=sx_sqf``, where ``sx_sqf_slots`` stays a module of its own. In a
whole build it is flattened into ``sx_sqf``, so a whole build can count the
unit differently.

The client build misses its budget of 10,000 cells by 2,409 and the boot
build misses 7,000 by 499. Before functions the client took 9,640. The
per-function slot counts add about 520 cells to ``sx_sqf_slots`` and the
function per tag, the fetch counts per function and the unbound returns
about 790 to ``sx_sqf``. A clear on the per-function counts cost about 630
more and was removed, because a clear comes only at rest.

Per-SQ retirement replaced the 32-entry grant order queue and its macro.
Retiring a whole chain in one step costs about 950 cells on the client and
710 on boot over one retirement a cycle with per-tag successor links and a
round-robin pick. Most of it is the 240 flops of the older-fetch masks and
their update, and the two reductions above. The separate ring index RAM
keeps the first error beat off the head RAM read port for 62 cells and a
184-byte macro. The Delete I/O SQ vectors (2 x 256 flops) remain the
largest block. Moving the per-tag slot into a RAM is the next saving we see,
and it is not built.

Hazards
-------

- The head and ring index RAMs are written for the free tag and read for a
  held one, so the write never meets a read. A tag is busy for at least two
  cycles after its grant, so neither reader reaches it before its word is
  written.
- The registered head word is ``sq_head_o`` in the cycle ``sq_head_valid_o`` is
  high, and the registered ring index is the event's info in the cycle
  ``ev_valid_o`` is high. The event's SQ is the SQ of ``sqe_o``, which holds
  the error beat in that cycle.
- A tag retired this cycle is still held in its flop, so it is not reused,
  and the grant of that cycle does not wait for it.

Drain, release and slot accounting
----------------------------------

Drains are per function. A read at the head of the AR FIFO whose function is
draining is not offered and is discarded, one per cycle, even while bus
master enable holds it back. Reads of other functions ahead of it are issued
as usual, so it waits for them. A discarded read counts as returned, so its
fetch retires as an empty return in the order of its SQ, which frees its tag
and lets later fetches of that SQ retire. A discard waits a cycle when a
last beat arrives, so that only one fetch returns in a cycle.

An entry whose first beat arrives while its function drains gets no slot and
none of its beats is forwarded, so ``sx_cmd`` never sees it. An entry that
already holds a slot is forwarded to its end, and ``sx_cmd`` drops it. The
fetch still retires after its last beat, so no fetch is left open. Error beats of
a draining function raise no event, because ``sx_dma`` answers an SQE read
that it drops before issue with local SLVERR beats.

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
pulse is being driven. ``idle_o`` is ``quiet`` with every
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
acceptance until its head report has left. Every beat, tag return,
unbound return and event of a fetch comes before its head report, so the
count covers them. With one function ``fn_held`` is ``SLOTS - free_slots``
and ``fn_active`` is ``!quiet`` or an offered grant, so the boot build keeps
no counters. Neither kind of count is cleared by ``ctl.clear``, because a
clear comes only at rest, which an assertion checks.

``del_fetch_busy`` must cover head retirement as well as data, because a late
head of the deleted SQ would land on the SQ after the next create. It is
high while a held tag or the head report in flight belongs to the deleting
SQ, or an offered grant does. It waits only for fetches of that SQ.

Not built yet
-------------

A read of a draining function behind the read of a running function in the
two-entry AR FIFO is discarded only once that read has been taken, so the
drain of its function waits for ``ar_ready`` of another function's read.

Verification
------------

``dv/unit/sqf`` drives grants, AR backpressure, beats interleaved out of order
over 16 tags, errors and slot returns, and checks every output against its
model. Its grants stay within what ``sx_arb`` can grant (8 entries, never past
the ring end or a 4 KiB page of the ring), and its host model returns the
first beat of a read 4 to 204 cycles after the AR. A directed case holds
entries 12 to 15 of a 16-entry ring while the wrapped fetch at index 0
completes. Drain rounds start and end drains under traffic and check that
entries started in a drain are not forwarded, that ``idle_o`` is never high
with a slot, tag or beat out, that ``marked_busy`` equals the model's snapshot
exactly and that ``del_fetch_busy`` follows the rule above exactly. Each head
report must retire the ``tag_free`` oldest unreported fetches of its SQ, all
with their data back, and carry the index + count of the youngest of them.
The report must come one cycle after the last beat that completes the
fetch and every older fetch of its SQ, and at least 100 reports of a run
must retire more than one fetch. A directed case holds a fetch of SQ 2 while a younger fetch of SQ 1
returns, and checks that SQ 1's head is reported at once, that a delete of
SQ 1 is not busy and that a delete of SQ 2 stays busy until its data is
back. Both directed cases wait until every beat of the younger fetch has
been sent, for at most 1,000 cycles, before they check the order. Half of the second returns use
``release``.

Random traffic puts SQ q in function q mod F. Every cycle the testbench
compares ``fn_held`` with its count of slots bound per function (bound when
beat 0 is forwarded, returned through ``cpl_free``, ``drop`` and ``release``
with the slot's function), and on the client ``fn_active`` with its own rule
(a grant offered, or a fetch granted whose head has not been reported). On
boot it checks that ``fn_active`` is high whenever that rule holds. The
function of every beat, head report, event and read (``ar.user``) is
checked, and the unbound returns are summed and compared with the entries
the model knows bound no slot. The last three drain rounds drain one
function while the others run. On the client two directed cases follow. In
the first, an admin read of function 1 waits unissued behind ARREADY low
with a read of function 2 behind it, function 1 starts draining, and its head
must be reported first, before function 2's data is back, with two slots and
two mailbox entries returned. In the second, function 3's read returns error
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
