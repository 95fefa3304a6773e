sx_arb
======

``sx_arb`` decides which SQ is fetched next and how many entries it gets. It
keeps the SQ pointers and configuration, a credit per CQ, and three global
counters: free slots, free tags and mailbox room (2). A grant takes from all
of them and the owners return increments. The fetchable count is the smallest
of the entries up to the tail, the ring end and the next 4 KiB boundary
(``64 - fetch[5:0]``, the ring being 4 KiB aligned), MRRS / 64 and 8.

On the client build the SQs belong to eight functions, each with its own
admin SQ and CQ, CC.AMS, weights and burst. The arbitration has two levels,
functions in turn and then the SQs of the chosen function. With one function
(boot build) the unit is the release 1.0 unit.

The unit is split in four files:

==================  =========================================================
module              contents
==================  =========================================================
``sx_arb``          start decode, arbitration mode per function, request
                    filters, batch check, global counters, grant register
``sx_arb_sq``       per-SQ pointers, configuration and function, the tail
                    doorbell check, fetchable count refresh, the fetch
                    pointer stage, head and CQ lookups, doorbell events
``sx_arb_credit``   CQ credits, the admin CQ of each function with its takes
                    of parked commands, the per-SQ credit flags
``sx_arb_pick``     function round robin, round robin and weighted round
                    robin pick
==================  =========================================================

Ports
-----

``F`` is ``functions`` of the configuration (8 client, 1 boot). A queue is
named by its global number and its function, and queue 0 is the admin queue
of that function. The function of an I/O queue is ignored where a queue
number is given, except that a doorbell must come from the owner.

.. list-table::
   :header-rows: 1

   * - port
     - direction, type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``ctl_i``
     - in, ``sx_ctl_t``
     - ``start``, ``fetch`` and ``clear`` of each function. The other fields
       are not used.
   * - ``cc_i``
     - in, ``sx_cc_t [F]``
     - CC of each function, of which EN and AMS are used
   * - ``fw_cfg_i``
     - in, ``sx_fw_cfg_t``
     - ``fn[f].arb_burst``, ``wrr_high``, ``wrr_medium``, ``wrr_low``
   * - ``pcie_i``
     - in, ``sx_pcie_t``
     - MRRS
   * - ``sq_del_i``
     - in, ``sx_sq_del_t``
     - I/O SQ under deletion
   * - ``admin_sq_cfg_i``, ``admin_cq_cfg_i``
     - in, ``sx_qcfg_t``
     - base and size of the admin SQ and CQ of the function whose ``start``
       bit is set
   * - ``sq_cfg_valid_i``, ``sq_cfg_i``
     - in, ``sx_qcfg_t``
     - Create (``fn``, ``qid``, base, size, ``cqid``, ``prio``) or Delete of
       an I/O SQ
   * - ``cq_cfg_valid_i``, ``cq_cfg_i``, ``cq_cfg_ready_o``
     - in, ``sx_qcfg_t``, out
     - Create or Delete of an I/O CQ, and no create waiting
   * - ``sq_db_valid_i``, ``sq_db_i``
     - in, ``sx_doorbell_t``
     - SQ tail doorbell: function, global SQ number, value
   * - ``db_hold_o``
     - out
     - BAR0 write beats held for a waiting pick or create
   * - ``grant_valid_o``, ``grant_ready_i``, ``grant_o``
     - out, in, ``sx_grant_t``
     - fetch grant: function, global SQ number, address, count, ring index
   * - ``tag_free_i``, ``slot_free_i[1:0]``
     - in
     - a fetch tag returned (0 or 1) and up to two slots back
   * - ``sq_head_valid_i``, ``sq_head_i``
     - in, ``sx_sq_head_t``
     - SQ head reported by ``sx_sqf``
   * - ``credit_valid_i``, ``credit_i``
     - in, ``sx_credit_t``
     - CQ entries freed by a head doorbell
   * - ``mbx_room_free_i``
     - in
     - an admin entry buffer freed in ``sx_adm`` (pop, hardware command,
       collection or clear)
   * - ``adm_drop_i``
     - in
     - an admin entry dropped at the parser, which returns its mailbox room
   * - ``unbound_slots_i[3:0]``, ``unbound_room_i[3:0]``
     - in
     - slots (0 to 9) of granted entries that bind none, and the mailbox room
       of those that are admin entries
   * - ``park_return_i``, ``park_take_valid_i``, ``park_take_ready_o``
     - in, in, out
     - an admin CQ entry returned by a park, and one taken by the answer of
       a parked command
   * - ``park_fn_i``
     - in
     - function of ``park_return_i`` and of the take in that cycle
   * - ``head_lookup_fn_i``, ``head_lookup_sqid_i``, ``head_lookup_head_o``
     - in, in, out
     - SQ head, in the same cycle
   * - ``cq_lookup_fn_i``, ``cq_lookup_sqid_i``, ``cq_lookup_cqid_o``
     - in, in, out
     - CQ of an SQ, in the same cycle (0 for an admin SQ)
   * - ``del_unfetched_o``
     - out
     - the SQ under ``sq_del`` has entries left to fetch and its function
       may fetch, registered
   * - ``ev_valid_o``, ``ev_o``
     - out, ``sx_event_t``
     - invalid SQ tail doorbell, with the function and the global SQ
       number as written
   * - ``idle_o``
     - out
     - nothing in flight

Arbitration
-----------

CC.AMS of each function is sampled when its CC.EN rises. 001b selects weighted round robin, every
other value round robin. Under round robin one lane takes turns over all SQs of
the function, its admin SQ included.

Under weighted round robin the admin SQ is picked whenever it requests. Then
comes the urgent class, and then high, medium and low. Every class has its
own lane, so the SQs of a class take turns, and the round robin lane of the
other mode is the urgent lane. Each of high, medium and low has a
weight count. A class may be chosen while its count, less one for a pick of
that class waiting in the batch stage, is above zero, and the first such class
in the order high, medium, low is chosen. When no requesting class has any
count left, all three are reloaded with weight + 1 (``wrr_high``,
``wrr_medium``, ``wrr_low``) and the first requesting class is chosen. A grant
spends one count. A pick that ends without a grant spends none, so shares
hold when picks fail on a race with the last slot or tag.

One turn vector serves all lanes, because every SQ is in one lane at most.
Bit q is set while SQ q is at or above the next SQ in turn of its own lane.
The class is chosen first, and only its lane is searched: the first
requesting SQ of the lane with its bit set, or the first requesting SQ of the
lane when none has it. The bits of the lane move past a pick when the pick is
loaded into the batch stage. A pick that leaves the batch stage without a
grant puts the bits of its lane back on its own SQ, so it keeps its turn.
While a pick is in the batch stage no new pick is loaded unless that one is
granted, because the new one was chosen as if the waiting SQ had had its
turn.

The SQ in the batch stage keeps requesting. It is picked again in the next
cycle when no other SQ of its lane requests (the admin SQ under weighted round
robin whenever it requests), so an admin or urgent SQ can be granted in
consecutive cycles while the weighted SQs wait.

A turn is one grant. The burst of ``2^arb_burst`` commands (7 for no limit)
and MRRS / 64 form one per-grant limit, applied with the other batch limits.
It is registered with the pick at its load, from the burst of the pick's
function in that cycle. Because a grant carries at most 8 entries, bursts of
8 and above behave alike.

An SQ named by an active ``sq_del`` keeps requesting like any other until it
has been fetched up to the tail it had when ``sq_del`` rose, because its
entries must be read to be completed. Its later doorbells are refused (see
Tail doorbell check), so that tail never moves. ``del_unfetched_o`` is the
OR over every SQ of its ready flag, its deletion select and the registered
``fetch`` of its function, registered once more. ``sx_adm`` waits four
cycles after ``sq_del`` rises before it reads it, which covers a doorbell
already in stage 1 and the registered copy of ``sq_del``. The SQ is cleared
by the ``sq_cfg`` with ``create`` = 0 that ends the deletion.

Functions
---------

Inside the unit every SQ has an index: 0 for the admin SQ of the PF, q for
I/O SQ q and 64 + f for the admin SQ of VF f, so the release numbering stays
and the per-SQ vectors are 72 wide on the client (9 on boot). An I/O SQ
records the function of its Create. The admin SQ and CQ of function f are
loaded from ``admin_sq_cfg_i`` and ``admin_cq_cfg_i`` when ``start[f]``
pulses, which may be in the cycle of an I/O SQ or CQ set-up of another
function. An admin SQ always uses CQ 0 of its function and has no class.

The function level picks one cycle ahead. At the end of every cycle the first
function at or after the function in turn that has a requesting SQ is
registered as the chosen function. The turn moves past a function when a
pick of it is loaded, and goes back to it when that pick leaves the batch
stage without a grant, so a turn is one grant. Two functions that can always
be granted therefore take the grants in turn, however many SQs each has.

The SQ level is the pick of the sections above, restricted to the SQs of the
chosen function and run with that function's mode, weights, weight counts
and burst. The turn vector has one bit per SQ, so each lane of each function
keeps its own rotation. The bits a load moves are registered, and a pick
dropped without a grant puts exactly those back.

The chosen function can have no requesting SQ left in the cycle it is used,
for instance when its only SQ ran out of CQ credit, its fetch stopped or no
function requested in the cycle before. The same search then runs over every
request (the plain pick): the first requesting SQ with its turn bit set, or
else the first requesting SQ. A plain pick moves no turn bit, no function
turn and spends no weight. It keeps the function level off the path from a
doorbell to its grant, which takes 4 cycles as in release 1.0, and a
function chosen on the requests of the cycle before never costs a cycle.

Per-function stops and clears:

- ``fetch[f]`` low keeps the SQs of f from requesting one cycle later, and
  the batch check tests ``fetch[f]`` itself, so no grant of f is made from
  the first cycle the bit is low.
- ``clear[f]`` clears the SQs of f, its admin CQ credit, the credit flags
  and turn bits of its SQs and its weight counts. A pick of f in the batch
  stage is dropped. Grants already made stay in the grant register, because
  their reservations come back only through ``sx_sqf``.
- Free slots, free tags, mailbox room, the return registers and the CQ
  credit pipeline are shared. They are reset only when every ``clear`` bit
  is set in one cycle, which is the release 1.0 clear on the boot build. The
  credit of an I/O CQ of f is left in its table, because only SQs of f can
  use that CQ and its next Create writes it.
- Mailbox room returns on ``mbx_room_free_i``, ``adm_drop_i`` and
  ``unbound_room_i``, and slots on ``slot_free_i`` and ``unbound_slots_i``,
  in any mix in one cycle. Each admin entry returns its room on exactly one
  of the three. The sums are registered and added in the batch
  stage.

Tables
------

Per-queue state stays in flops only where every queue is needed at once or a
lookup is answered in the cycle it is asked. The rest is in RAMs. The pointer
table holds every SQ by its index, admin SQs included, because a doorbell
or a pick reads one SQ of either kind through the same port. The base table
of the I/O SQs is 64 deep on the client and 8 deep on boot, and queue q is
kept in row q modulo the depth (the last queue takes row 0), which keeps a
subtraction off the read address. The admin bases are kept apart, because a
start can meet an I/O SQ set-up in one cycle, and so are the admin CQ
credits, which the takes of parked commands read in the cycle they ask.

.. list-table::
   :header-rows: 1

   * - table
     - where, width x depth
     - written by
     - read by
   * - tail and fetch pointer of each SQ, admin SQs included, by SQ index
     - ``sx_ram_1r1w``, 24 x 72 on the client, 24 x 9 on boot
     - stage 2, one write a cycle
     - the read port, by a doorbell or a pick load
   * - base of each I/O SQ (address bits 51:12)
     - ``sx_ram_1r1w``, 40 x 64 on the client
     - SQ set-up
     - a pick load
   * - base of each admin SQ
     - ``sx_ram_1r1w``, 40 x 32 on the client (8 rows used, grown to the
       1,024 bits of a macro), flops on boot
     - a start
     - a pick load, addressed by the low bits of the SQ index
   * - credit of each I/O CQ
     - ``sx_ram_1r1w``, 16 x 64 on the client (13 bits padded, so the table
       is one ``fakeregfile_64x64`` instead of 832 flops), 13 x 8 on boot
     - the credit write stage, one write a cycle
     - the credit read stage, by a return or a pick load
   * - valid, priority, CQ, function, fetchable count, refreshing and zero
       flags, credit flag of each SQ
     - flops
     - set-up, stage 1, stage 3
     - the pick, every SQ at once, and ``cq_lookup`` (combinational)
   * - size and head of each SQ
     - flops
     - set-up, head reports
     - ``head_lookup`` (combinational), the head normalization and stage 1
   * - admin CQ credit of each function
     - flops
     - a start, returns, parks and takes of that function, grants
     - the batch check, the take ready

On the boot build the RAMs are under 1,024 bits and the wrapper keeps them in
flops with one read mux each. The function of a pick is registered with it
at the load (for a plain pick selected by its one-hot grant), so the batch
check reads the function's fetch, clear, burst and admin CQ credit from a
register.

The per-SQ flops are read through an AND-OR over a one-hot decode of the
index, not through a mux tree on the index bits, which synthesizes to fewer
cells. Stage 1 holds either a doorbell or a pick, so one such read gives it
the valid and zero flags, the function (the owner of the SQ of a doorbell),
the fetchable count and the size of its SQ, and the count write of stage 1
uses the same decode for a grant and for a doorbell. The weight counts and
weights of a function are read by a one-hot function select in the same way.

Pipeline
--------

The pointer RAM has one read port. A doorbell always takes it, and a pick is
loaded only in a cycle without one, so stage 1 holds either a doorbell or a
pick. The credit RAM is shared the same way by a credit return, a CQ create
and a pick load, in that order, except that a create gives way to a pick
that was held off in the cycle before (below).

- Read (E0). A doorbell reads its pointers, and the head is registered as of
  this cycle. Otherwise the pick of this cycle is loaded, reads its pointers,
  its base and the credit of its CQ.
- Stage 1, doorbell. The value is checked (below). A valid tail goes to stage
  2 and the exact count ``min(to tail, to page, to ring end, MRRS / 64, 8)``
  is written. A rejected value raises the event in the next cycle.
- Stage 1, pick (the batch check). An SQ requests when it is valid, has a
  non-zero count or a refresh in flight and carries a credit flag for its CQ,
  while slots are free, a tag is free beyond the one a
  waiting pick will take, and ``fetch`` of its function is high. An admin SQ
  also needs mailbox room. The batch is the minimum of the fetchable count,
  the per-grant limit of the function, free slots, CQ credit and, for an
  admin SQ, mailbox room. If it is at least 1 and a tag
  is free, every counter and the credit are written, the count drops by the
  batch, the refreshing flag is set and the grant register takes
  ``base + index x 64``. A pick that is not granted in this one cycle is
  dropped and keeps its turn.
- Stage 2. The pointer word is written: the new tail of a doorbell, or the
  fetch pointer of a grant moved by the batch and wrapped at the ring end.
- Stage 3, after a grant. The exact count at the new fetch pointer is written
  and the refreshing flag cleared.
- Credit write stage. A return adds its count, a create writes size - 1 and a
  grant subtracts its batch. Every write and every credit the batch check
  reads is broadcast a cycle later to the credit flags of the SQs on that CQ.
  A new SQ starts with its flag set, so its first pick reads the exact
  credit. An admin SQ follows the admin CQ credit of its function directly.

Set-up and ``clear`` do not rewrite the RAMs. They set a per-queue zero flag,
and a read returns 0 while it is set. The next write clears it.

Tail doorbell check
-------------------

A tail doorbell is accepted when the SQ exists and is not under ``sq_del``,
the value is below the entry count and the tail does not pass the SQ head.
With the last accepted tail ``old``, the new tail ``new`` and the SQ head
``head``, the write is valid when
``(new - head) mod size >= (old - head) mod size``. We evaluate it without a subtraction: if ``new`` and
``old`` lie on the same side of ``head``, ``new >= old`` is needed, and
otherwise ``old`` must be at or above ``head`` and ``new`` below it. A
rejected write leaves the SQ untouched and raises ``SX_EV_SQ_DOORBELL`` with
the value as information and ``detail`` 0 for a missing queue or an SQ under
``sq_del``, or 1 for a bad value.

Hazards
-------

- A RAM read in the cycle of a write to the same word returns the old word.
  Stage 1 takes the word of the stage 2 write of the same cycle, or else the
  word written in the cycle before, from a register. The credit table has one
  such register, because its only write is in the stage that reads it.
- Back-to-back grants never see stale counts, because stage 1 reads and
  writes every counter and the credit in the same cycle (DR-01).
- Because a pick that is not granted is dropped, a grant write and a doorbell
  write each leave stage 2 from a read cycle of their own, and never meet.
- The count left by a grant is the old count less the batch. Each of its
  terms shrinks by at least the batch, so it never exceeds the true count.
  The stage 3 count is dropped when a doorbell count write, a new grant, a
  set-up or ``clear`` of the SQ comes while the grant is in stage 2 or 3,
  because each of those writes a count at least as new.
- The doorbell check uses the head of the doorbell cycle. A head reported a
  cycle later could let a tail moved back over submitted entries pass as a
  full ring.
- ``sx_sqf`` reports ``index + count`` as the head, and ``sx_arb``, which owns
  the size, stores 0 when it equals the entry count.
- The credit table has room for one waiting CQ create. While one waits,
  ``cq_cfg_ready_o`` is low and ``sx_adm`` keeps every CQ set-up back, create
  or delete, so a second create cannot overwrite the first and a delete
  cannot overtake it. The ready is registered, and ``sx_adm`` reads it one
  cycle before a set-up leaves, which holds because its CQ set-ups leave at
  least 2 cycles apart. ``a_create_not_waiting`` checks that no CQ set-up
  arrives while a create waits.

``idle_o`` is low while a pick, a grant, a pointer or credit write, a
refresh, a return or an event is in flight.

Doorbell hold
-------------

A pick that is ready to load but finds a doorbell on the pointer port, or a
credit return on the credit port, is held off. A CQ create waits in the same
way for a return, or for a pick that was held off in the cycle before. Both
doorbells and returns come from BAR0 writes at up to one a cycle, so without
help a host writing a doorbell in every cycle would hold picks and creates
off for as long as it writes. We therefore raise ``db_hold_o`` in the cycle
after a pick is held off or a create is kept waiting, and keep it up until
both have their port. ``sx_regs`` keeps WREADY low while it is up.

Write beats already taken still arrive. An SQ tail doorbell reaches
``sx_arb`` 2 cycles after its beat and a CQ head credit return 4 cycles
after it, through ``sx_cpl``, and the return is registered once more before
it reads the credit RAM. From the 6th cycle of a hold on, only picks and the
create compete for the credit port, which serves a return first, then a pick
held off in the cycle before, then a waiting create, then a new pick. The
bounds below hold whatever the doorbell, credit and pick traffic, and the
assertions named check them in simulation.

.. list-table::
   :header-rows: 1

   * - what
     - bound
     - made of
     - assertion
   * - a pick held off
     - 6 cycles in a row, loads in the 7th
     - 6 cycles of doorbells or returns whose beats were taken before the
       hold, the first of which may be a create instead
     - ``a_pick_wait_bound``
   * - a CQ create kept waiting
     - 7 cycles, goes in at most 8 cycles after its set-up, so
       ``cq_cfg_ready_o`` is low for at most 8 cycles
     - 6 cycles of returns taken before the hold, then one held-off pick
     - ``a_create_wait_bound``
   * - ``db_hold_o`` high
     - 8 cycles in a row
     - 5 cycles of returns in flight, a held-off pick, the create, and a
       new pick that the create held off
     - ``a_hold_run_bound``

A create never adds to the pick bound, because a pick that has been held off
once goes before it. A create can still take the port in the first cycle a
pick is ready, and the 6 cycles count that cycle. Once the returns taken
before the hold have drained, at most one held-off pick stands before the
create, because nothing else holds a pick off while BAR0 is held.

Doorbells are not queued, so none is dropped or reordered, and the cost is
two flops in ``sx_arb`` and a gate in ``sx_regs_bar``. A second read port or a
doorbell queue would cost more. A queue alone cannot bound the wait, because
doorbells can arrive in every cycle and the queue would have to apply the
same backpressure once full. The hold is visible at BAR0 as WREADY low for up
to 8 cycles in a row, followed by at least one cycle without the hold.

We bound the create through the hold rather than with an age counter that
takes the port from a return at its limit. That return would need a holding
register of its own, and BAR0 would have to be held while it is full. A
return delayed in it also takes a cycle from a held-off pick, which would
push the pick past its 6 cycles. The hold costs one flop and rests on the
same BAR0 delays as the pick bound, with no new path.

Under a doorbell in every cycle the read port is shared between doorbells
and picks, so BAR0 then takes a write beat only in the cycles the picks
leave. While an SQ can be granted, two grants are at most 12 cycles apart
(``make test`` measures 7 on the client and 8 on the boot build): up to two
picks that end without a grant because the refresh or credit flag of the
last grant is still in flight, then one pick held off for up to 6 cycles.

Refresh in flight
-----------------

A grant sets a per-SQ ``refreshing`` flag, which the exact count write of
its refresh clears (a doorbell count write clears it as well, because it is
exact too). An SQ requests while its count is non-zero or its flag is set,
so an SQ whose count ran out at a page end, at the ring end or after
back-to-back grants keeps its place in the pick. A pick of it with a count of
0 is not granted and leaves the batch stage with its turn kept and no weight
spent, and it is picked again until the refresh lands. No lower class is
granted while such an SQ waits. A pick of a lower class already waiting in
the batch stage when the admin SQ or an urgent SQ starts to request is still
granted, so at most one lower grant follows.

Area and timing
---------------

``make synth TOP=sx_arb`` and ``make sta TOP=sx_arb`` gave the figures below
for the unit with functions, synthesized alone. The slack is at the slow
corner before placement.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - flops
     - macro bytes
     - worst setup slack
   * - client
     - 34,729
     - 4,158
     - 1,248 (one ``fakeregfile_64x64``, four ``fakeregfile_32x46``)
     - 466 ps
   * - boot
     - 10,499
     - 1,499
     - 0
     - not run

The client build still misses its budget of 30,000 cells. Before the area
cut the same targets gave 40,987 cells and 4,185 flops on the client and
10,737 cells on boot. Most of the cut came from reading the per-SQ flops
through one-hot AND-OR selects instead of mux trees on the index. The rest
came from the single stage 1 read and count write, the per-grant limit
registered at the load instead of one per function, and one-hot function
selects for the weights and for the clear and ``fetch`` filters of each SQ.
What the client unit keeps over the release unit is the function support:
the seven further admin SQs and CQs, the function of each I/O SQ, the
function eligibility and choice, a weight count set per function, the
registered turn bits of the held pick and the per-function request and clear
filters.

The boot build misses its budget of 6,000 cells. Its 8-deep tables are
under 1,024 bits and stay flops inside the RAM wrapper, and the state that
has to be kept (bases, pointers, sizes, heads and credits of nine queues) is
about 1,100 bits on its own.

The worst paths start at ``ctl_i``, which has an input delay of a third of the
cycle, and run through the clear of a function into the batch check and the
admin CQ credits. The grant stop filter of the pick and the deletion check of
the doorbell use registered copies of ``ctl_i`` and ``sq_del_i``, and the
slot, tag and ``fetch`` conditions gate the pick load instead of every request
bit.

Not built
---------

- The plain pick has no fairness of its own. It is taken only in the cycle
  after the requests of the chosen function ran out.

- A turn is one grant. With ``arb_burst`` of 4 to 7 an SQ therefore gives up
  its turn after at most 8 commands, where the interface allows up to
  ``2^arb_burst`` in one turn.

Verification
------------

``dv/unit/arb`` checks every grant against a testbench model of rings,
credits and pools: random doorbells on seven SQs of mixed priority (two share
an eight-entry CQ), delayed returns, backpressure, four MRRS and burst
settings under round robin and weighted round robin, a second doorbell at
every offset around a grant, ``fetch`` low, ``clear`` and exact pool limits.
Invalid tail doorbells of every kind (missing queue, value past the size, a
tail moved back over submitted entries, a tail onto the head) are checked for
their event, and the model keeps fetching from the queue afterwards.

An ordering test holds every fetch tag and lets one through at a time, so each
grant is a pick among all waiting SQs. Grants carry 8 entries on the client
and 2 on the boot build (set through MRRS), so the slots held never limit a
grant on either build. With two SQs each at high, medium and
low weight 2, 1 and 0, 60 grants must split exactly 15, 15, 10, 10, 5, 5. It
then checks urgent before weighted, admin before urgent, grants of exactly one
and two commands for bursts of 1 and 2, equal turns under round robin, and
that an SQ under ``sq_del`` keeps its turns and gets no grant after its set-up
removed it. A deletion test stops the fetch, puts an SQ with 40 entries left
under ``sq_del`` and rings it once more. The doorbell must be reported with
``detail`` 0, ``del_unfetched_o`` must stay low until the fetch runs again,
and the SQ must then be fetched exactly up to its old tail with
``del_unfetched_o`` high until then and low afterwards.

A turn test lets one slot through at a time under round robin, so the pick
behind each grant finds no slot and is dropped. 36 grants must go to SQs 1 to
6 in strict rotation, 6 each. It then lets two fetch tags through in
consecutive cycles under weighted round robin while the urgent SQ holds two
entries, and both grants must go to the urgent SQ. The top-level runs
``arb_wrr`` and ``arb_burst`` check the class order and the turns of an SQ
against the SQs that can be granted in every cycle.

A create storm test frees one entry of a CQ in every cycle in which the
testbench's model of BAR0 takes a write beat, in three rounds: with
``fetch`` low, with picks of an SQ on that CQ held off by the returns, and
with one beat in every 2 to 7 left out so that picks load between returns.
In each round 16 Create I/O CQ set-ups of a second CQ arrive at random
offsets, each after a delete of the one before, and ``cq_cfg_ready_o`` must
be high again within 8 cycles. At least 4 of the 16 must find the port
busy. The testbench counts the credit of both CQs itself, and after each
round SQs on them must be granted exactly that credit, so a return or a
create that is lost or counted twice shows as grants that stop early or as
an over-committed CQ.

A storm test writes a doorbell in every cycle in which the testbench's
model of BAR0 takes a write beat, for 2,500 cycles over all I/O SQs and then
for 2,500 cycles on one SQ, while tags, slots and credits come back at their
usual random delays. The model applies ``db_hold_o`` with the delays of
``sx_regs`` and ``sx_cpl``. One doorbell in 16 is past the ring size, so a
doorbell that is lost shows as a missing event and one that overtakes
another of its SQ as a tail moved back. Every gap between grants during
which the model could grant all along must be at most 12 cycles, and at
least 50 such gaps must be seen.

Tests of several functions run on the client build:

- Admin queues of all eight functions (admin CQs of 2 to 9 entries) under
  random doorbells, parks, takes, drops at the parser and admin CQ returns,
  with the start of one function in the cycle of an I/O SQ set-up of
  another. The model checks every admin CQ credit, the mailbox room, every
  address and the head lookup of every admin SQ.
- A function with eight saturated SQs against one with a single SQ, under
  round robin and under weighted round robin inside the first: 400 grants
  each, and no function may take two grants in a row.
- Per-function mode, weights and burst, one tag at a time: function 1 under
  weighted round robin (weights 2, 1, 0, burst 2) and function 3 under
  round robin (burst 1). 120 grants must alternate between them, the SQs of
  function 1 must get exactly 15, 15, 10, 10, 5 and 5 grants of 2 entries,
  and those of function 3 20 each of 1 entry.
- The plain pick: function 1 gets a doorbell, function 4 one a cycle later,
  and in the next cycle a doorbell to a missing queue keeps the pick of
  function 1 off the read port while function 1 stops requesting (its fetch
  goes low, or its SQ is deleted by its set-up). Function 1 is the chosen
  function in the cycle the SQ of function 4 first requests, and that SQ must
  be granted 4 cycles after its doorbell, as on an idle controller (check,
  count write, pick and batch check, one cycle each).
- Grant stop and clear of one of three running functions: no grant of the
  stopped function, grants of the others going on, a clear while the
  stopped function holds fetches, slots and mailbox room, and afterwards
  exactly every tag and every slot granted again.
- The doorbell storm again, with the I/O SQs spread over the eight
  functions, each on a CQ of its own function.

A mailbox test on both builds grants two of three admin entries, returns
the room of one with ``adm_drop_i`` alone, of two with ``adm_drop_i`` and
``mbx_room_free_i`` in one cycle and of two with ``unbound_room_i``. In the
clear test the slots of the cleared function come back on
``unbound_slots_i``, up to 9 in a cycle.

The unit test measures 4 cycles from doorbell to ``grant_valid``
(``make test``).
