sx_cmd
======

``sx_cmd`` parses SQE beats as they stream in from ``sx_sqf``, checks I/O
entries, writes the command table and dispatches passing commands to the FTL.
It never holds a whole entry. Each field that arrives before the last beat of
its entry is written per fetch tag into one RAM in ``sx_cmd_field``, through
the write mask of its beat, so interleaved beats of different tags never mix.
The last beat reads the word back. On the client build only CDW0, NSID and
PRP1 are held (beat 0, 16 x 128 bits). On the boot build PRP2, CDW10 and CDW11
are held as well (16 x 256 bits). On the client build only beat 0 writes the
RAM, so its write mask is constant.

A beat is written one cycle after it arrives, from a register stage, because
on the boot build the beat number decodes into all 256 mask bits and a unit
port leaves too little of the cycle for that fan-out. When the last beat of a
tag reads the word while the beat before it is still in that stage, the
fields of that beat are taken from the stage, so every held field still
appears in the cycle after the last beat. The stage keeps its beat one-hot,
and the select of the stage for a last beat has flops of its own. A mask bit
drives the macro mask pin of every held bit of its beat (64 or 128 on the
boot build), and when the select was decoded from the same net, the boot
build missed setup by 502 ps before placement (``make sta BUILD=boot``).

Ports
-----

F is the number of functions (8 on the client, 1 on boot) and A the number
of Abort entries, ``SX_ABORT_ENTRIES`` (11 on the client, 4 on boot), which
are also the defaults of the parameters ``ABORT_ENTRIES`` and
``ABORT_INDEX_W``.

.. list-table:: ``sx_cmd`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk``, ``rst_n``, ``ctl_i``, ``fw_cfg_i``, ``sq_del_i``
     - in
     - clock, reset, controller state, firmware configuration, SQ deletion
   * - ``abort_valid_i[A]``, ``abort_sqid_i[A]``, ``abort_cid_i[A]``, ``abort_fn_i[A]``
     - in
     - pending Aborts from ``sx_adm``: global SQID, CID and function
   * - ``abort_hit_valid_o``, ``abort_hit_o``
     - out
     - pulse with the entry that ended a command
   * - ``abort_req_valid_i``, ``abort_req_ready_o``, ``abort_req_i``
     - in, out, in
     - kind-1 request of an Abort, with its function
   * - ``sqe_valid_i``, ``sqe_i``
     - in
     - entry beats from ``sx_sqf``, with ``fn``
   * - ``cq_lookup_fn_o``, ``cq_lookup_sqid_o``, ``cq_lookup_cqid_i``
     - out, out, in
     - CQ of the SQ in decode, answered by ``sx_arb`` in the same cycle
   * - ``adm_sqe_valid_o``, ``adm_sqe_o``
     - out
     - admin beats to ``sx_adm``, with ``fn``
   * - ``slot_info_valid_o``, ``slot_info_o``
     - out
     - CID, function, SQID and CQID of a parsed slot to ``sx_cpl``
   * - ``local_done_valid_o``, ``local_done_ready_i``, ``local_done_o``
     - out, in, out
     - local completions to ``sx_cpl``
   * - ``drop_valid_o``, ``drop_o``, ``drop_fn_o``
     - out
     - slot returned to ``sx_sqf`` without a CQE, with its function
   * - ``adm_drop_o``
     - out
     - pulse: an admin entry was dropped at the parser, its mailbox room
       returns (``sx_arb``)
   * - ``ftl_cmd_valid_o``, ``ftl_cmd_ready_i``, ``ftl_cmd_o``
     - out, in, out
     - FTL descriptors, with ``fn`` and ``all_fn``
   * - ``tbl_req_valid_i``, ``tbl_req_ready_o``, ``tbl_req_slot_i``
     - in, out, in
     - table reads from ``sx_prp``
   * - ``tbl_rsp_valid_o``, ``tbl_rsp_o``
     - out
     - table words, with ``fn``
   * - ``idle_o``
     - out
     - no entry, command, request or pulse in the unit

Pipeline
--------

We run three stages, and a new entry can enter every cycle. Only the entry's
check results and its table word are registered between them.

- Beat. The last beat reads the held fields, and its own fields, slot,
  function and SQID are registered. A fetch error on any beat, or a drain of
  the entry's function at any beat, marks the entry for a drop. Admin beats go to ``sx_adm`` on
  ``adm_sqe`` in the same cycle, without a register of their own, because
  ``sx_adm`` stores them. The error flag is forced during a drain so that
  ``sx_adm`` discards the same entries.
- Decode (S0). The RAM word and the registered fields make up the entry.
  Opcode, fused bits, PSDT and namespace are checked, the DPTR checks are
  made, and the 41-bit LBA end (SLBA + NLB + 1) and the transfer size in
  bytes are computed. The table word is built and written in this cycle for
  every entry that is not dropped, so no stage register holds it. The word
  of an entry that then fails a check is never read. The CQ lookup in
  ``sx_arb`` is driven from the S0 function and SQID registers.
- Range and result (S1). ``slot_info`` leaves from the S1 register. The LBA
  end is compared with NSZE, read again from ``fw_cfg`` by the namespace
  index, and the size with the transfer limit, and the first failing check
  in priority order is picked. Passing entries join the dispatch queue,
  failing ones join the local-completion queue, and dropped ones leave on
  ``drop``.

A namespace that is active but not attached to the entry's function
(``fw_cfg.fn[f].ns_attach``) fails the namespace check, with Invalid
Namespace or Format, at its place in the order. With one function every
namespace counts as attached.

The transfer limit is ``4 KiB << mdts``, capped at the build's MDTS, and the
build's MDTS when ``mdts`` is zero. The cap exists because offsets and lengths
in the transfer path are sized for the build's MDTS.

Table and dispatch
------------------

The table is a one-port RAM of ``CFG.slots`` words. Parser writes always take
the port, and the two readers (dispatch and ``sx_prp``) share the remaining
cycles in round robin. A write burst lasts at most one cycle per fetch tag, so
a reader waits at most about 16 cycles. The RAM output is registered, and
``tbl_rsp`` returns two cycles after the request is accepted.

Dispatch pops a slot, reads its word and pushes the descriptor into a
two-entry output buffer. Each queue entry holds the slot and its function.
Reads are issued only while ``ctl.run`` of the head's function is high, that
function is not draining and the FIFO has room for every read in flight, so
several commands can be in the read pipeline at once. The descriptor carries
the function of the table word.

Deletion and Abort
------------------

While ``sq_del`` is active, an entry of that SQ that reaches S1 ends locally
with Command Aborted due to SQ Deletion (SCT 0, SC 0x08, DNR clear), ahead of
every check. At dispatch the word read from the table is compared with
``sq_del`` and with the entries of the Abort table from ``sx_adm`` (function,
global SQID and CID), the lowest matching entry first. A command of the deleting SQ ends with the same status, and a
command named by a pending Abort ends with Command Abort Requested (SC 0x07,
DNR clear) and pulses ``abort_hit`` with the entry. Such commands go into a
two-entry kill FIFO instead of the output buffer, and from there into the
local-completion queue when the parser is not pushing. Dispatch reads stop
while either lacks room for the reads in flight.

With one function, commands that are already in the output buffer are
compared with the Abort table every cycle, except the head that is offered
to the FTL. With several functions the table has 11 entries and a second
bank of comparators for the buffer would cost about 600 cells, so a command
is compared once, at its table read. An Abort that arrives while its target
waits in the buffer then finds it at the FTL, and its kind-1 request follows
the target, which the ordering rules allow. A
match sets a mark bit on the entry and pulses ``abort_hit``. A marked entry is
never offered. When it reaches the head it moves into the kill FIFO and
completes like a command killed at the read. The head that is offered cannot
be marked, because a stream may not drop valid before ready, so that command
counts as taken by the FTL and is ended through the kind-1 request. One
``abort_hit`` pulse is sent per cycle. A hit in the buffer (oldest entry
first) wins over the read result, which then enters the buffer and is
compared again one cycle later, behind the marked entry.

The FTL gets three kinds of requests of our own through the output buffer:
abort-all (kind 3) for drains, one abort-SQ (kind 2) when ``sq_del`` becomes
active or changes SQ, and the kind-1 requests of ``sx_adm``
(``abort_req``), which keep their function. A kind-2 request carries the
function whose queue range (``fw_cfg.fn[f].sq_base`` and ``sq_count``) holds
the deleting SQ. Deletes are rare, so one range is compared a cycle from the
start of the delete and the request waits for the answer, at most F cycles.
Ranges change only while their function is disabled, so the compare needs
no hand-off. With one function the request names function 0 at once.

Each function whose ``ctl.drain`` bit rises gets one abort-all with ``fn``
set. Several functions can start in one cycle or while an abort-all waits,
so each keeps a pending bit, and the lowest pending function goes first. A
rise of ``ctl.all`` sends one abort-all with ``all_fn`` set instead, clears
the pending bits of single functions, and drain bits that rise while
``ctl.all`` is high add none. With one function ``ctl.all`` is ignored and
every drain sends one abort-all for function 0. Each is pushed only when the read pipeline is empty, and
dispatch holds off while one is pending, so every command read from the table
before the request reaches the FTL ahead of it and none of the named ones
after it. When several are pending, abort-all goes first, then abort-SQ, then
the kind-1 request.

A kind-1 request also waits until every slot that was in the dispatch queue
when it arrived has been read and compared with the Abort table. In its first
cycle dispatch holds off and the queue count is copied, less a drain drop of
another function in that cycle, each pop counts it down, and dispatch stops
again only when it reaches zero. Without this wait
the FTL could answer not found, and the Abort would end before its command
leaves the queue.

Hazards
-------

- The parser cannot be stalled. The dispatch and local-completion queues are
  therefore as deep as the slot count, so neither can overflow even when the
  FTL or ``sx_cpl`` stops. Both are ``sx_fifo_ram`` queues, which keep the
  entries in a RAM behind a two-entry flop head, and behave at their ports
  exactly like the flop FIFO. On the boot build both arrays are smaller than
  1,024 bits (64 x 6 and 64 x 9), so their words are widened to 16 bits and
  each becomes one ``fakeregfile_64x64`` instead of flops. The client arrays
  are macros as they are.
- A write and a dispatch read of the same slot cannot meet, because a slot is
  queued a cycle after its word is written and read one cycle later at the
  earliest. The write data runs from the field RAM output through the decode
  logic into the table RAM in one cycle.
- ``slot_info`` leaves from S1, two cycles after the last beat. Local
  completions leave the queue at S1 + 1 at the earliest. ``sx_adm`` gets the
  last admin beat in the same cycle as the parser and offers a create answer
  five cycles after that, so ``slot_info`` precedes it by three cycles. This margin
  must be kept if either pipeline changes.
- During a drain of a function, queued slots of that function at the head of
  the dispatch queue are dropped on ``drop`` with ``drop_fn``, one per cycle,
  without a table read, and a parser drop in the same cycle wins. Commands of
  running functions behind them are dispatched as usual. Unmarked
  descriptors already in the output buffer or the read pipeline still go to
  the FTL, and the function's abort-all follows them. No command of the
  function is read after its drain starts, so none follows its abort-all,
  which an assertion checks.
- An admin entry dropped at the parser (fetch error or drain) pulses
  ``adm_drop`` with its ``drop``, which is the only return of the mailbox
  room that ``sx_arb`` reserved for it. ``sx_adm`` frees its buffer without
  a return.
- The head of the dispatch queue waits while ``ctl.run`` of its function is
  low outside a drain, and the commands of other functions behind it wait
  too. ``run`` is low without a drain only while the function has no
  commands (before its enable and after a completed shutdown).
- ``idle_o`` is low in the first cycle of a drain, because the abort-all it
  starts is pending only from the next cycle. It is also low while
  ``adm_sqe`` is valid, an abort request is pending or the kill FIFO holds a
  command.

Area
----

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - flops
     - macro bytes
   * - client
     - 9,117
     - 1,465
     - 7,432
   * - boot
     - 7,662
     - 1,332
     - 3,040

The figures are from ``make synth BUILD=client TOP=sx_cmd`` and ``make synth
BUILD=boot TOP=sx_cmd``. Before functions the unit took 8,854 and 8,083
cells. Writing the table word from the decode stage removed its stage
register, which pays for most of the function fields and the wider Abort
table. The client build misses its budget of 9,000 cells by 117, of which
the range scan for the function of a deleted SQ takes about 200. Layout adds
buffers on top of these figures.

Verification
------------

``dv/unit/cmd`` drives random entries on interleaved tags against a parser
model written from the command checks. The I/O SQs are split into equal
ranges, one per function, as ``fw_cfg`` gives them, and admin entries belong
to a random function. Deletes of SQs across the range check the function of
every abort-SQ request. On the client a phase gives
each function its own attached namespaces, and the model expects Invalid
Namespace or Format for an active namespace that is not attached. Functions
1 and 2 then start draining in the same cycle while the FTL takes nothing,
and function 3 while their abort-all requests wait. The model expects one
abort-all per function, drops with the right ``drop_fn`` and no CQE for the
commands of draining functions, dispatch of the others, and no command of a
function behind its abort-all. A global drain follows, in which one drain bit
falls and rises again, and exactly one abort-all with ``all_fn`` is
expected. The static Abort table holds, on the client, entries that name the
SQ and CID of commands under another function ahead of the right entries,
and none of them may hit. Every ``adm_drop`` must come with the parser drop
of an admin entry.

Not built yet
-------------

- The local-completion queue holds ``CFG.slots`` entries. A smaller queue
  would need backpressure that the fetch path does not have.
