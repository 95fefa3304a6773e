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

Pipeline
--------

We run three stages, and a new entry can enter every cycle. Only the entry's
check results and its table word are registered between them.

- Beat. The last beat reads the held fields, and its own fields, slot and
  SQID are registered. A fetch error on any beat, or ``ctl.drain`` at any
  beat, marks the entry for a drop. Admin beats go to ``sx_adm`` on
  ``adm_sqe`` in the same cycle, without a register of their own, because
  ``sx_adm`` stores them. The error flag is forced during a drain so that
  ``sx_adm`` discards the same entries.
- Decode (S0). The RAM word and the registered fields make up the entry.
  Opcode, fused bits, PSDT and namespace are checked, the table word is
  built, the DPTR checks are made, and the 41-bit LBA end (SLBA + NLB + 1)
  and the transfer size in bytes are computed. The CQ lookup in ``sx_arb`` is
  driven from the S0 SQID register.
- Range and result (S1). ``slot_info`` leaves from the S1 register. The LBA
  end is compared with NSZE and the size with the transfer limit, and the
  first failing check in priority order is picked. In the same cycle passing
  and admin entries write the table, passing entries join the dispatch
  queue, failing ones join the local-completion queue, and dropped ones leave
  on ``drop``.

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
two-entry output buffer. Reads are issued only while ``ctl.run`` is high and
the FIFO has room for every read in flight, so several commands can be in
the read pipeline at once.

Deletion and Abort
------------------

While ``sq_del`` is active, an entry of that SQ that reaches S1 ends locally
with Command Aborted due to SQ Deletion (SCT 0, SC 0x08, DNR clear), ahead of
every check. At dispatch the word read from the table is compared with
``sq_del`` and with the four entries of the Abort table from ``sx_adm``
(SQID and CID). A command of the deleting SQ ends with the same status, and a
command named by a pending Abort ends with Command Abort Requested (SC 0x07,
DNR clear) and pulses ``abort_hit`` with the entry. Such commands go into a
two-entry kill FIFO instead of the output buffer, and from there into the
local-completion queue when the parser is not pushing. Dispatch reads stop
while either lacks room for the reads in flight.

Commands that are already in the output buffer are compared with
the Abort table every cycle, except the head that is offered to the FTL. A
match sets a mark bit on the entry and pulses ``abort_hit``. A marked entry is
never offered. When it reaches the head it moves into the kill FIFO and
completes like a command killed at the read. The head that is offered cannot
be marked, because a stream may not drop valid before ready, so that command
counts as taken by the FTL and is ended through the kind-1 request. One
``abort_hit`` pulse is sent per cycle. A hit in the buffer (oldest entry
first) wins over the read result, which then enters the buffer and is
compared again one cycle later, behind the marked entry.

The FTL gets three kinds of requests of our own through the output buffer: one
abort-all (kind 3) when a drain starts, one abort-SQ (kind 2) when ``sq_del``
becomes active or changes SQ, and the kind-1 requests of ``sx_adm``
(``abort_req``). Each is pushed only when the read pipeline is empty, and
dispatch holds off while one is pending, so every command read from the table
before the request reaches the FTL ahead of it and none of the named ones
after it. When several are pending, abort-all goes first, then abort-SQ, then
the kind-1 request.

A kind-1 request also waits until every slot that was in the dispatch queue
when it arrived has been read and compared with the Abort table. In its first
cycle dispatch holds off and the queue count is copied, each pop counts it
down, and dispatch stops again only when it reaches zero. Without this wait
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
  queued in the cycle its word is written and read one cycle later at the
  earliest.
- ``slot_info`` leaves from S1, two cycles after the last beat. Local
  completions leave the queue at S1 + 1 at the earliest. ``sx_adm`` gets the
  last admin beat in the same cycle as the parser and offers a create answer
  five cycles after that, so ``slot_info`` precedes it by three cycles. This margin
  must be kept if either pipeline changes.
- During a drain, queued slots are dropped one per cycle, and a parser drop in
  the same cycle wins. Unmarked descriptors already in the output buffer
  still go to the FTL. One ``SX_FTL_ABORT_ALL`` follows them when the drain starts.
- ``idle_o`` is low in the first cycle of a drain, because the abort-all it
  starts is pending only from the next cycle. It is also low while
  ``adm_sqe`` is valid, an abort request is pending or the kill FIFO holds a
  command.

Not built yet
-------------

- The local-completion queue holds ``CFG.slots`` entries. A smaller queue
  would need backpressure that the fetch path does not have.
