sx_cpl
======

``sx_cpl`` keeps the completion state of every slot and a pending list per CQ,
builds each CQE and writes it through the host mux. ``sx_cpl_list`` owns the
lists and the pick. ``sx_cpl_cq`` owns CQ configuration, tails, phases and the
head doorbell check. ``sx_cpl_out`` owns the queue of popped slots, the AW and
W offer, the B ring, the slot and post returns and the event port.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctl_i`` (``sx_ctl_t``)
     - in
     - ``start``, ``run``, ``drain`` and ``clear`` per function
   * - ``fw_cfg_i`` (``sx_fw_cfg_t``)
     - in
     - ``fn[f].sq_base`` for the local SQID of CQEs and doorbell events
   * - ``admin_cq_cfg_i`` (``sx_qcfg_t``)
     - in
     - admin CQ of the function whose ``start`` bit is set
   * - ``cq_cfg_valid_i``, ``cq_cfg_i``
     - in, pulse
     - create or delete of an I/O CQ, with its function
   * - ``cq_db_valid_i``, ``cq_db_i``
     - in, pulse
     - CQ head doorbell, function and global CQID (0 is the function's admin CQ)
   * - ``slot_info_valid_i``, ``slot_info_i``
     - in, pulse
     - CID, function, global SQID and CQID of a parsed slot
   * - ``ftl_cpl_*``, ``local_done_*``, ``adm_done_*``
     - in, valid/ready
     - the three completion sources
   * - ``slot_err_valid_i``, ``slot_err_i``
     - in, pulse
     - sticky transfer fault of a slot
   * - ``head_lookup_sqid_o``, ``head_lookup_fn_o``, ``head_lookup_head_i``
     - out, in
     - SQ head of the CQE's SQ from ``sx_arb``, same cycle
   * - ``aw_*``, ``w_*``, ``b_valid_i``, ``b_resp_i``
     - out, in
     - CQE writes, ``user`` the function of the CQ
   * - ``credit_valid_o``, ``credit_o``
     - out, pulse
     - entries freed by a head doorbell, with function and CQID
   * - ``slot_free_valid_o``, ``slot_free_o``, ``slot_free_fn_o``
     - out, pulse
     - slot returned, with its function
   * - ``posted_valid_o``, ``posted_o``
     - out, pulse
     - CQE taken by the host mux: function, CQID, vector and IEN
   * - ``ftl_abort_valid_o``, ``ftl_abort_o``
     - out, pulse
     - FTL answers to abort requests, for ``sx_adm``
   * - ``ev_valid_o``, ``ev_o``, ``ev_lost_o``
     - out
     - CQE write errors and invalid head doorbells
   * - ``idle_o``
     - out
     - nothing in flight and every list empty

Tables
------

Per-slot state lives in ``sx_ram_1r1w`` RAMs. Fields of different tables
share one word where their readers and writers can be scheduled on the RAM's
single read and write port, so that a 256-entry table of the client takes two
``fakeregfile_128x64`` once instead of once per field.

==================  =============================  ===========================  =====================
per-slot word       written at                     read at                      width (client / boot)
==================  =============================  ===========================  =====================
parsed              ``slot_info``                  append (CQ), turn (rest)     30 / 24
result              append (status, DW0),          turn                         57 / 57
                    first ``slot_err`` (error)
link                append to a list               pop                          8 / 6, padded to 16 on boot
error flag          first ``slot_err``             turn                         flops, cleared at ``slot_info``
==================  =============================  ===========================  =====================

The parsed word holds CID, global SQID and the CQ index (see Functions). The
result word holds status, DW0
and the error kind and code. An error of kind ``SX_SERR_CODE`` carries a
generic status code (an SGL fault, or Command Aborted due to SQ Deletion for a
transfer answered as aborted), and ``sx_generic_dnr`` in ``sx_pkg`` gives its
DNR bit. The append writes status and DW0 with the error
bits masked. An error write sets the error bits and clears status and DW0,
which is safe because an error always comes before the completion of its
slot (assertion ``a_error_before_append``). Only the error bits are masked
because a mask net on every bit would drive about a hundred macro pins, which
synthesis leaves unbuffered.
Each word has one reader or one writer that cannot wait (the turn read has
priority over the append, and ``slot_err`` has no ready), so the append waits
for a cycle in which the turn reads the parsed word or an error writes the
result word. An append waits one cycle for each of these, which leaves the
idle latency unchanged. An assertion checks that an append never meets
either.

On the boot build the link table is padded to 16 bits, so that it reaches the
1,024 bits at which the RAM wrapper uses a macro instead of flops. The
padding costs macro bytes, which the boot build has to spare, and saves
several thousand cells.

Per CQ, the base, vector and IEN of the I/O queues sit in a RAM written at
create and read at the CQE's turn, as deep as the I/O queues (64 on the
client). On the boot build the RAM is instantiated 22 deep to reach the macro
threshold. The admin CQs of the functions have a RAM of their own that keeps
only the base, loaded by the ``start`` of each function (8 words, grown to 32
on the client so it takes one ``fakeregfile_32x46``, one word in flops on
boot). The start of one function and the create of another can therefore
meet in one cycle. The host heads of the I/O CQs are another RAM,
read by the doorbell check and written by its commit, with the client word
padded to 16 bits for the same reason, and the admin heads a small one beside
it (8 by 12 bits in flops on the client). A create marks the head zero in a
flop instead of writing it, so each head RAM has a single writer. Allocation
tail, phase, the valid bit and the function of each I/O CQ stay in flops,
since the pop and the pick read them in the cycle they act. The allocation
tail restarts the same way, through a zero flag per CQ that the create sets
and the first advance clears, so the tail bits load only on an advance and
carry no clear term. A create or delete restarts tail, phase and head even
when it meets a clear of its function, because the CQ is then not valid and
its next create restarts them again. The pop and the doorbell read the tails
through a one-hot CQ select and an AND-OR, and the lists of ``sx_cpl_list``
are read the same way, which takes far fewer cells than a mux tree.

The size of an I/O CQ is read once per pop and once per head doorbell. On the
client it is therefore kept in two RAMs written at create, one for each
reader, each 64 words padded to 16 bits so it takes one ``fakeregfile_32x46``.
This replaces 768 flops and their read muxes for 368 macro bytes. The I/O CQ
index modulo 64 is the address, which needs no subtraction. A create is
written into both RAMs a cycle later from flops, so that the decode of the
create drives no macro pin. The admin CQ sizes stay in flops, and on boot
every size does. The pop's size read returns a cycle after the pop, so on the
client the tail and phase advance of a pop is applied in the next cycle (see
Hazards).

The posted tail is not stored. It is the entry of the oldest CQE of that CQ
still in the turn queue, or the allocation tail when the queue holds none of
its CQEs. This holds because CQEs are written in the order their entries were
allocated, and a drain always ends in a clear.

Pipeline
--------

An FTL completion on an idle unit reaches AW valid in 7 cycles (unit test).

- Accept: the three sources are served round robin, one per cycle, except in a cycle with a turn read or an error write. Status and DW0 are written and the CQID is read.
- CQID: the RAM word is registered.
- Link: the slot becomes the head of an empty list or the link of the old tail.
- Pick: round robin over CQs with a non-empty list and no pop in flight.
- Pop: the head comes from flops, the link is read, and the entry index and phase are allocated from the CQ's flops. Slot, CQ, entry and phase enter a four-entry turn queue. The tail moves on in this cycle on boot and in the next on the client, once the size RAM has answered.
- Turn read: the oldest queued slot reads its parsed and result words, and its CQ reads base, vector and IEN.
- Capture: the SQ head from ``sx_arb`` (looked up with the SQID of the RAM word and the function of the CQ), the status after the error override, the CID and the local SQID are registered. The next append read replaces the parsed word, so the CQE takes CID and SQID from the capture.
- Write: AW and W are built from the RAM outputs, the queue head and the capture registers, which all hold until the CQE leaves, so no built CQE is stored. AWADDR is the entry address itself (CQ base + tail x 16), and the strobes select its 16 lanes of the beat. Once both are taken, ``slot_free`` and ``posted`` follow a cycle later. Up to 32 writes wait for B.

A CQE takes three cycles of the CQE port at least (read, capture, offer). A
command writes one CQE, against 100 cycles per command in the small-command
use case.

The pick runs only while the pop stage and the turn queue hold fewer than four
entries, so no stage between them stalls.

FTL completions of kind ``SX_CPL_ABORT`` are answers to abort requests, not
completions. They are accepted like any other entry, appended nowhere, and
leave a cycle later on ``ftl_abort_valid_o`` / ``ftl_abort_o`` for ``sx_adm``,
which takes one per cycle.

B responses
-----------

Each written CQE leaves its CQ and entry in a 32-entry RAM ring. A B response
reads the oldest word, and an error B becomes an event one cycle later. The
ring is padded to 32 bits on both builds so it becomes one
``fakeregfile_32x46``, and the proof configuration keeps it in flops.

Hazards
-------

- A CQ leaves the pick from the cycle it is picked until its new head is written.
- A list whose head equals its tail holds one entry. Its pop clears the non-empty bit at once, and an append in that cycle writes the head.
- The link written by an append is the tail's, and a link is read only for a head that is not the tail. A link read and a link write therefore never meet on one slot, and the link RAM has no forward. An assertion checks it, and the pipeline model raises an error if it happens.
- An error written in the turn-read cycle of its slot misses the result word read, so it is forwarded to the capture. An error that arrives after the turn read is too late for that CQE. The FTL completes a slot only after its transfer-done answers, and ``slot_err`` comes with the answer, so this does not happen in a correct system.
- Entry indices are allocated at pop, in pop order, so two CQEs of one CQ in flight never share an entry.
- On the client the tail advance of a pop lands a cycle late. A CQ is popped at most every other cycle (it leaves the pick until its new head is written), so its next pop always sees the new tail, which an assertion checks. A head doorbell in the cycle of the advance takes the advanced tail, and a pop that meets a create or clear of its CQ does not advance it.
- A head doorbell is judged on the state of its own cycle, so a CQE posted in that cycle does not count. A head committed by the previous doorbell is forwarded, because the head RAM read of that cycle misses it. A doorbell that meets a create or delete of its CQ is invalid.
- On the client a head doorbell in the cycle after the create of its CQ reads the size RAM while the create is being written, so it takes the size from the write flops. The testbench rings such a doorbell after a CQ is created again. A pop cannot meet that write, because a new CQ has no completions yet, which an assertion checks.

Functions
---------

Each function has its own admin CQ, and I/O CQs belong to the function that
created them. Inside the unit every CQ has an index: the admin CQ of function f
is index f, and I/O CQ q (global number) is index q + functions − 1, so the
boot build keeps the numbering of release 1.0. Lists, tails, phases and the
pick run over all 72 indices on the client and 9 on boot. The CQ index of a
slot is formed at ``slot_info`` from its function and CQID, so the parsed word
needs no function field: a slot belongs to the function of its CQ, and an
assertion checks it against ``slot_info_i.fn``. A popped slot carries the
function of its CQ in the turn queue, which gives the AW ``user``,
``posted_o.fn``, ``slot_free_fn_o`` and ``head_lookup_fn_o``.

The CQE holds the SQID local to the function: 0 for an admin SQ and global −
``fw_cfg.fn[f].sq_base`` + 1 for an I/O SQ, formed in the capture stage
beside the other capture work, so the completion still reaches AW valid in 7
cycles on an idle unit. Head doorbell events carry the local doorbell number
in the same way, and CQE write errors the global CQID (0 with the function for
an admin CQ).

The pick takes a CQ only while its function has ``run`` or ``drain`` set, so
completions of a function whose posting has stopped wait on their lists while
other functions post. The turn queue offers its head only while that
function runs, which holds because ``run`` of a function falls only with its
drain or once it holds no completion (after SHST 10b). A drain of f pops f's
lists, drops each of its popped CQEs that has not been offered, and returns
its slot on ``slot_free_o`` with ``slot_free_fn_o`` = f, in list order, while
CQEs of other functions go out between them. A ``clear`` of one function
deletes its CQs (valid bits only) and leaves everything else running. A clear
of every function at once also empties the pipeline, lists and turn queue, as
in release 1.0. With one function a function field is taken as zero.

Special cases
-------------

- While ``run`` of a function is low and its ``drain`` is not set (after its normal shutdown has completed), the pick skips its CQs, so its completions wait on their lists, and none of its CQE writes starts. Appends go on, and an offer already made is finished.
- During ``drain`` of a function the pick runs for its CQs, and a CQE of it not yet offered is not written and its slot is freed.
- ``clear`` of a function deletes its CQs. It is expected only once the function holds nothing in the unit. A clear of every function also empties lists, pipeline and queue, and is expected only while the unit is idle.
- A CQ set-up with ``create`` = 0 deletes the CQ. Its tail, phase and head go back to zero, one and zero, and its base, vector and IEN word is written with zeros. Its credit is cleared in ``sx_arb``.
- Head doorbell events carry ``detail`` 0 for a missing queue and 1 for a bad value.

Not built
---------

- Deleting a CQ with completions still on its list is not handled. Such a
  completion would be popped for a CQ that no longer exists (an assertion
  flags it) and written with the zeroed base. ``sx_adm`` runs Delete I/O CQ
  only when no SQ uses the CQ, which leaves only completions that reached the
  unit but were not yet posted.

Events
------

CQE write errors wait in a four-entry FIFO, and a head doorbell event waits in
one register. When both wait they take the event port in turn. An event that
finds its place taken is dropped and counted on ``ev_lost_o`` (0 to 2 per
cycle), which is meant for the lost-event count of ``sx_regs``. Doorbell events
come at most one per cycle and B responses at most one per cycle, so a loss
needs both at full rate for several cycles.

``idle_o`` is low while any stage, the turn queue, the B ring, an event, an
abort answer or a ``slot_free``, ``posted`` or ``credit`` pulse is in flight,
and while any list holds a completion.

Verification
------------

``dv/unit/cpl`` runs three sources into the unit against a model of slots and
CQs: bursts on one CQ, random completions with transfer errors, head
doorbells and backpressure, abort answers mixed into the FTL stream (each must
leave on ``ftl_abort_o`` in order and never as a CQE), CQE write errors on
every B response while invalid doorbells arrive (every event must be reported
and none lost), ``run`` held low with completions waiting (nothing may be
written or freed, all are posted after), deletion and re-creation of a CQ, a
drain and a clear.

On the client build the testbench gives each function eight I/O queues and
starts the admin CQs of all eight functions one cycle apart. Slots complete on
every CQ with an SQID of the CQ's function, so each CQE checks the local SQID,
the SQ head looked up with the function, and the AW ``user``. Posts, credits,
slot returns and events are checked with their functions. Two phases are only
run with several functions:

- One VF's posting is stopped without a drain once it holds no completion,
  and then it gets completions again. None of its CQEs or slots may leave
  while the other functions keep posting, and all go out after ``run``
  returns.
- One VF drains while the others post. Its completions are dropped in list
  order with ``slot_free_fn_o`` set, only a CQE already on offer at the drain
  start may still be written, and the other functions must post meanwhile.
  The VF is then cleared alone (its admin and I/O CQ doorbells must report a
  missing queue), set up again and run.

The run fails unless every admin CQ and the I/O CQs of the VFs have had
CQEs. ``dv/unit/cpl_once`` runs the same testbench with the exactly-once
checker of ``dv/formal`` bound in. On the client the checker reads the I/O CQ
sizes from both size RAMs, which must agree, with a pending create write
applied, and compares tail (zero while its zero flag is set) and phase with a
pending advance applied. The formal configuration keeps its sizes in flops.
