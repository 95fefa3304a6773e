sx_regs
=======

``sx_regs`` holds BAR0 and the firmware register file. It decodes BAR0
accesses per function, turns doorbell writes into global queue numbers for
``sx_arb`` and ``sx_cpl``, keeps the MSI-X table, masks and pending bits with
the grant-or-pend decision, and queues events for firmware.

On the client build BAR0 belongs to eight functions, selected by AxUSER. Each
function has its own CC, CSTS, AQA, ASQ, ACQ, doorbells, MSI-X table window
and PBA window, and CAP and VS are shared. With one function (boot build)
every per-function structure reduces to the logic of release 1.0 and the
firmware register map is the release 1.0 map.

The unit is split in seven files:

==================  =========================================================
module              contents
==================  =========================================================
``sx_regs``         CC and INTMS per function, BAR decode, doorbell
                    translation, MSI-X windows, read select
``sx_regs_bar``     AXI4 slave, one beat per cycle, the function of each beat
``sx_regs_admin``   AQA, ASQ and ACQ of every function and the copy loaded for
                    ``ctl.start``
``sx_regs_msix``    table RAM, mask, pending, granted and queued bits, the
                    owner of each vector, the message queue
``sx_regs_fw``      AXI4-Lite file, global registers, mailbox, HMB registers
``sx_regs_fn``      per-function block, handshakes, resource registers,
                    vector owner table, fatal flags
``sx_regs_event``   event queue, with the merge rule on the client
==================  =========================================================

Pipeline
--------

- Stage 0: W handshake with the address and function from the burst
  register. No beat is taken while ``db_hold`` from ``sx_arb`` is set. A read
  beat is issued when the R queue has room for every beat in flight.
- Stage 1: decode, register and table writes, doorbell translation, mask
  update and grant or pend. B is queued on the last beat. A read of the MSI-X
  table or of AQA, ASQ or ACQ (client) reads its RAM.
- Stage 2: doorbells and BAR events leave registered. Read data is selected
  from registered values and the RAMs' registered words, and queued on R.

AW of the next burst is taken with the last W beat of the current one.

The R queue keeps 73-bit beats (ID, data, last) in an ``sx_ram_1r1w`` of 16
entries, which the RAM wrappers place in 2 x ``fakeregfile_32x46``. Only four
entries are ever used, because a beat is issued only while queued beats and
beats in flight number fewer than four. The RAM is grown to 16 so that it
reaches the 1,024 bits from which a macro is placed.

A one-entry head register drives R and keeps RDATA stable under
backpressure. The RAM read word serves as the second stage. A beat goes
straight into the head when the head is free or leaves in that cycle and
nothing older waits. Otherwise the beat is written to the RAM and read when
the word stage empties. A beat which arrives while the head is held and the
RAM is empty reaches R two cycles after the head frees, so one cycle of
backpressure can leave one idle R cycle behind it.

A firmware read takes its values in the cycle after its AR handshake, and
RVALID rises in the cycle after that. A read of MBX_SQE (0x040 to 0x07C) takes
its values a cycle later. ``mbx_rd_index`` is driven from the held read
address, and ``sx_adm`` returns the dword from its entry RAM one cycle after
the index.

MBX_POP and MBX_PARK writes leave ``sx_regs_fw`` as one-cycle pulses in the
cycle after the write, a pop only while the mailbox holds an entry. The park
pulse carries the slot from bits 23:16. ``sx_regs`` does not check the slot,
because ``sx_adm`` knows which slots firmware holds.

Functions at BAR0
-----------------

``sx_regs_bar`` registers ``aw.user`` and ``ar.user`` with the burst, so every
beat carries the function of its burst through the pipeline.

- CC is kept in flops for every function, because ``sx_ctl`` and ``sx_arb``
  read ``cc_o[f]`` every cycle. Every field that CC stores is kept, because
  FN_CC and the host read it back.
- CSTS is ``csts_i[f]``.
- INTMS and INTMC exist for the PF only. A VF has MSI-X alone, for which the
  base specification leaves these registers undefined, so they read zero on a
  VF and its writes are dropped.
- CAP and VS are the same for every function.

With several functions AQA, ASQ and ACQ sit in ``sx_regs_admin`` in a RAM of
one 128-bit word per function (ACQ[63:12], ASQ[63:12], ACQS, ASQS), which
the wrappers place in 3 x ``fakeregfile_32x46``. A valid bit per function in
flops stands for the zero word after reset and FLR, and the first write after
that stores the whole word with zeros outside the dword written. Host reads
use the read port in stage 1. A read that meets a write of the same word and
function in stage 1 gets the old word from the RAM, so the dwords written are
forwarded to stage 2.

``admin_sq_cfg_o`` and ``admin_cq_cfg_o`` must hold the admin queues of the
function whose ``ctl.start`` bit is set in that cycle. The word is read when
firmware writes the enable acknowledgement (FN_CTRL[0] or FW_CTRL[0]), in the
write cycle, and copied into a start register in the next cycle, with its
function. ``sx_ctl`` raises ``start`` one cycle after the acknowledgement
pulse, which is one cycle after the write, so the copy is in place. The copy
holds until the next enable acknowledgement of any function. To keep that
read within one cycle of the write, the BAR read issue is held for one cycle
while an acknowledgement waits (``rd_hold`` of ``sx_regs_bar``), and the
acknowledgement waits one cycle when a host read has the port. The admin CQ
takes the function's ``vec_base`` as its vector, and IEN is 0 when the
function has no vector. With one function the registers stay in flops and
drive the configuration as in release 1.0.

Doorbells
---------

Dword d of the doorbell region is doorbell n = d >> DSTRD, queue q = n >> 1
and CQ head when n is odd. Dwords between strided doorbells are ignored. q is
local to the function of the write:

.. list-table::
   :header-rows: 1

   * - local q
     - result
   * - 0
     - queue 0 of the function (its admin queue)
   * - 1 to ``sq_count``
     - global queue ``sq_base`` + q - 1
   * - ``sq_count`` + 1 to 127
     - no doorbell, event 1 or 2 with FW_EVENT[23] = 0 and the queue field q,
       only while ``ctl.run`` of the function is set
   * - 128 and up
     - no doorbell, event 1 or 2 with FW_EVENT[23] = 0 and every queue bit
       set, as in release 1.0

The base add and the count compare take ``sq_base`` and ``sq_count`` from the
flops of the resource registers and sit in stage 1 beside the decode, so the
doorbell leaves on ``sq_db`` and ``cq_db`` in the same cycle as in release
1.0 and the BAR0-to-``sx_arb`` delay does not change. ``sq_db.fn`` and
``cq_db.fn`` carry the function. A write whose function has ``ctl.run`` low is
dropped. With one function the queue number is passed on unchanged and
``sx_arb`` checks it against the queues, as in release 1.0.

MSI-X
-----

Entry v of a function's table window (0x4000 + 16v) and bit v of its PBA
window (0x6000) are global vector ``vec_base`` + v for v below ``vec_count``.
Entries past the count read zero and ignore writes. The PBA of a function is
the global PBA shifted down by ``vec_base`` and cut at ``vec_count``.

The table is an ``sx_ram_1r1w`` of 96 bits per vector (address low, address
high, data), 72 deep on the client (9 x ``fakeregfile_32x46``) and grown to
32 on the boot build (3 x ``fakeregfile_32x46``). The mask bits, the PBA bits
and the granted, queued and valid bits stay in flops, because the
grant-or-pend decision and the read pick need every vector in one cycle. An
entry that is not valid reads as zero, for the host and for messages, and its
first write stores all 96 bits, so a clear of the valid bits clears the
entry.

``sx_regs_fn`` keeps the owner of each vector (``vector_fn_o``) and an owned
bit. Each vector takes the MSI-X enable, function mask, ``run``, ``clear``
and FLR of its owner, and a vector of no function is closed: a fire on it is
dropped and it is never granted. ``msg_o.fn`` is the owner of the vector
read. ``fn_active_o[f]`` is high while a vector of f is granted and not yet
read, is pending and open with ``run`` set, is being read, or has its message
in the message register.

A fire on a vector that is open (mask clear after this cycle's write, owner's
MSI-X enabled and function mask clear) is granted, otherwise its PBA bit is
set. An open pending vector is released by an unmask write, by a fire, or by
a lowest-first pick that releases one vector per cycle. A grant sets the
vector's granted bit, and a round-robin pick reads one granted vector from
the table into the one-entry message register. The pick takes the lowest
granted vector above the one read last, or the lowest granted vector when
there is none above it. The unit keeps the number of the vector read last
(reset to the highest vector) and decodes the mask from it. A read is
issued only when the register is empty and no read is in flight, so
messages leave at most one every three cycles.

A grant also sets the vector's queued bit, which stays set until ``sx_irq``
reports the message issued. A fire on an open vector with its queued bit set
merges into the queued message. ``sx_irq`` reports the issue three cycles
after the message's AW is taken, which matches the cycles from a reported CQE
to its fire, so a message counted as queued is always written after the CQE
of the fire it absorbs.

Resource registers
------------------

FN_QUEUES and FN_VECTORS of function f are taken only while f has CC.EN = 0
and CSTS.RDY = 0. A write is refused when f is enabled, when its range (count
above 0) overlaps the range of another function, or when it runs past the pool
(queues: first of 1 or more and first + count - 1 up to 64; vectors: first +
count up to 72). The strobes are merged before the check. A refused write keeps
the old value and sets FN_STATUS[7], and a taken write clears it. A count of 0
is an empty range whatever the first number.

The check walks the functions, one per cycle (8 cycles on the client),
starting with f, whose old register is merged with the strobes of the write.
Each later step compares the new range with the same register of one other
function, and the last step decides, updates the register and FN_STATUS[7],
and starts the sweep below for a taken FN_VECTORS write. The B response of
either register waits for the walk. Only this path writes a range and the
next firmware write waits for B, so the outcome is that of a check on the
state of the last step, and CC.EN and CSTS.RDY of f are taken in that step.
One overlap compare and one pick by function replace the seven compares of a
check in the write cycle.

A taken FN_VECTORS write starts a sweep over every vector, one per cycle (72
cycles on the client). In its cycle a vector inside the new range takes f as
owner, and one of f outside it loses its owner. A vector that joins f's
range, that is one inside the new range that f did not own, pulses its bit of
``vector_reset_o``, and ``sx_regs_msix`` sets its mask and clears its PBA,
granted, queued and table valid bits in the same cycle. ``sx_irq`` clears its
coalescing count and timer on the pulse. The B response of the write is held
until the sweep has ended, so firmware sees B after every reset. We chose the
sweep over a parallel update, which would need a range compare per vector,
because a resource write is rare and only B waits for it.

Firmware registers
------------------

On the client the per-function block at 0x400 + 0x20 f holds FN_STATUS,
FN_CTRL, FN_QUEUES, FN_VECTORS, FN_ARB, FN_COAL, FN_NS and FN_CC. FW_CTRL,
FW_CC, CFG_ARB and CFG_COAL are the PF's FN_CTRL, FN_CC, FN_ARB and FN_COAL
(the same flops). FW_STATUS[2], [3] and [6] are the PF's, FW_STATUS[7] is set
while a VF has FN_STATUS[4], [5] or [6] set and FW_IRQ_EN[7] enables it.
FW_FN_PENDING (0x018) has bit f for FN_STATUS[4] | [5] | [6] of f, and
MBX_HEAD[26:24] is ``mbx_fn_i``. ``fw_cfg_o.fn[f]`` carries the ranges, the
arbitration and coalescing settings and the namespace attachment of f. On
the boot build ``fw_cfg_o.fn[0]`` has CFG_ARB and CFG_COAL, ``sq_base`` 1,
``sq_count`` 8, ``vec_base`` 0, ``vec_count`` 9 and every namespace attached.

.. list-table::
   :header-rows: 1

   * - write
     - pulse
     - status
   * - FN_CTRL[0] of f
     - ``fw_enable_ack_o[f]``
     - FN_STATUS[4] clears until CC.EN of f falls
   * - FN_CTRL[1] of f
     - ``fw_drain_ack_o[f]``
     - FN_STATUS[6] clears until ``ctl.drain[f]`` falls
   * - FN_CTRL[2] of f
     - ``fw_flush_ack_o[f]``
     - FN_STATUS[5] is ``fw_flush_request_i[f]``, masked in the cycle of the
       pulse
   * - FN_CTRL[3] of f
     - none
     - ``fatal_o[f]`` sets

Each pulse is one cycle, in the cycle after the write. ``sx_ctl`` sees the
flush pulse a cycle later than FN_STATUS does, so the mask keeps FN_STATUS[5]
from reading one in the cycle between. ``cfs_o[f]`` (CSTS.CFS of f) is also
set by an event of codes 3, 4, 5 or 10 whose function is f, and ``fatal_o[f]``
by code 10. Both are cleared by ``ctl.clear[f]`` and dropped while f has
CC.EN 0, RDY 0 and no drain. ``cfs_o[f]`` reads 0 in every cycle of a clear
or drop, because RDY falls with the clear pulse and the flags only a cycle
later. On the boot build FW_CTRL[3] has no effect, and codes 3, 4, 5 and 10
set ``cfs_o[0]``.

The HMB registers exist on the client build only. HMB_LIST_LO, HMB_LIST_HI,
HMB_COUNT and HMB_PAGE take writes only while HMB_CTRL[0] and ``hmb_busy_i``
are both clear, HMB_CTRL[1] reads ``hmb_busy_i``, and ``ctl.clear[0]`` clears
HMB_CTRL[0].

Event queue
-----------

Events of one cycle are taken in source order, the two BAR events last.
Room is counted before a pop in the same cycle. An event that finds no room
sets FW_EVENT_LOST. FW_EVENT[30:28] carries the function on the client.

The boot queue holds 8 events in flops and works as in release 1.0. The
client queue holds 16 and merges: an event whose function and code match an
event waiting in the queue only adds one to that entry's count, which
saturates at 15, so one function's flood keeps one entry. Events of one cycle
with the same key take one entry, the first in source order giving the
payload. The entry popped in a cycle takes no merge, because its count has
already been read, so an event of its key in that cycle takes a new entry.
A pop copies the entry's count into FW_EVENT_COUNT (0x01C), and a read of an
empty FW_EVENT clears it. The merge lookup compares the key of
each source with every valid entry in the cycle of the event.

The events taken in one cycle go to consecutive entries from the write
pointer, so the 16 entries are written through 8 banks (entry e in bank
e mod 8). Each bank takes at most one event a cycle, and its payload and
count are selected once for the bank's two entries. This halves the source
selects in front of the entries and does not change which entry an event
takes.

Controller state changes
------------------------

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - ``ctl.run[f]`` low
     - doorbells of f are dropped. A fire on a vector of f is dropped and
       sets no PBA bit. A pending vector of f that opens has its PBA bit
       cleared and its message dropped.
   * - ``ctl.clear[f]``
     - queued bits of f's vectors and ``fatal_o[f]`` cleared, and for f = 0
       HMB_CTRL[0]
   * - ``ctl.clear[f]`` with ``ctl.flr[f]``
     - also every mask bit of f's vectors set, their PBA, granted, queued and
       table valid bits cleared, a read or message of f dropped, and CC,
       AQA, ASQ and ACQ of f zero. The resource registers are kept.
   * - clear with ``ctl.all`` (PF FLR, client)
     - every function cleared as above, and the event queue and the answer
       queue emptied. Events of the clear cycle are kept.

With one function ``ctl.clear[0]`` is the global clear and empties the event
and answer queues, as in release 1.0. On the client a clear of one function
keeps both queues, because they are shared: its events stay for firmware to
read, and an answer of one of its slots still in the answer queue is passed
to ``sx_adm`` like any other.

A CC write keeps the old AMS of its function when its AMS is not 000b or
001b. Every other field is stored as written, SHN included.

Ports
-----

``F`` is ``functions`` (8 client, 1 boot) and ``V`` is ``msix_vectors`` (72
client, 9 boot).

.. list-table::
   :header-rows: 1

   * - port
     - direction, type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``bar_req_i``, ``bar_rsp_o``
     - in, out
     - BAR0 AXI4 slave, ``aw.user`` and ``ar.user`` the function
   * - ``fw_req_i``, ``fw_rsp_o``, ``fw_irq_o``
     - in, out, out
     - firmware AXI4-Lite slave and its interrupt
   * - ``pcie_i``
     - in, ``sx_pcie_t``
     - ``msix_en`` and ``msix_fmask`` of each function
   * - ``ctl_i``
     - in, ``sx_ctl_t``
     - ``start``, ``run``, ``drain``, ``clear``, ``flr`` per function and
       ``all``
   * - ``csts_i``
     - in, ``sx_csts_t [F]``
     - CSTS of each function
   * - ``cc_o``
     - out, ``sx_cc_t [F]``
     - CC of each function, from flops
   * - ``fw_cfg_o``
     - out, ``sx_fw_cfg_t``
     - firmware configuration, ``fn[f]`` per function
   * - ``fw_enable_ack_o``, ``fw_drain_ack_o``, ``fw_flush_ack_o``
     - out, ``[F]``
     - pulses of FN_CTRL[0], [1] and [2]
   * - ``fw_flush_request_i``
     - in, ``[F]``
     - a normal shutdown of f waits for its acknowledgement
   * - ``hmb_cfg_o``, ``hmb_busy_i``
     - out, in
     - HMB registers, client only
   * - ``admin_sq_cfg_o``, ``admin_cq_cfg_o``
     - out, ``sx_qcfg_t``
     - admin queues of the function started by ``ctl.start``, with ``fn``
   * - ``sq_db_valid_o``, ``sq_db_o``, ``cq_db_valid_o``, ``cq_db_o``
     - out
     - doorbell pulses with function, global queue and value
   * - ``db_hold_i``
     - in
     - no write beat is taken while set
   * - ``ev_valid_i``, ``ev_i``, ``ev_lost_i``
     - in
     - events of the other units, one source each
   * - ``mbx_count_i``, ``mbx_slot_i``, ``mbx_fn_i``
     - in
     - mailbox entries, slot and function of the head entry
   * - ``mbx_rd_index_o``, ``mbx_rd_data_i``
     - out, in
     - dword of the head entry, one cycle after the index
   * - ``mbx_pop_o``
     - out
     - pulse of an MBX_POP write with an entry waiting
   * - ``mbx_answer_valid_o``, ``mbx_answer_ready_i``, ``mbx_answer_o``
     - out, in, out
     - firmware answers
   * - ``park_valid_o``, ``park_slot_o``
     - out
     - pulse of an MBX_PARK write with its slot
   * - ``fire_valid_i``, ``fire_vector_i``
     - in
     - fire of a global vector from ``sx_irq``
   * - ``msg_valid_o``, ``msg_ready_i``, ``msg_o``, ``msg_vector_o``
     - out, in, out, out
     - granted message, ``msg_o.fn`` the vector's owner
   * - ``grant_o``, ``queued_open_o``
     - out, ``[V]``
     - vectors granted this cycle, queued messages on open vectors
   * - ``issued_valid_i``, ``issued_vector_i``
     - in
     - a message was issued, three cycles after its AW
   * - ``vector_fn_o``
     - out, ``[V]`` of ``SX_FN_W`` bits
     - owner of each vector. A vector in no range keeps its last owner.
   * - ``vector_reset_o``
     - out, ``[V]``
     - pulse: the vector joined a function's range, one vector per cycle
   * - ``fatal_o``
     - out, ``[F]``
     - CSTS.CFS of each function
   * - ``fn_active_o``
     - out, ``[F]``
     - a message of a vector of f is granted, pending to be released or
       queued in ``sx_regs``
   * - ``idle_o``
     - out
     - no vector granted, read, queued or about to be released

Hazards
-------

- When a mask write and a fire meet in one cycle, the write is applied
  first. An unmask write and a fire on a pending vector in one cycle give
  one grant.
- A vector granted again before its table read merges into one message. A
  grant in the cycle of its read keeps the granted bit, so a second message
  follows.
- Host reads own the table read port. The message read waits a cycle.
- A message read in the cycle of a host write to that entry returns the old
  words. An unmask write has always landed before its own read.
- ``idle_o`` and ``fn_active_o`` stay high while an open vector is still
  pending with ``run`` set, from the cycle of the write that opens it.
- A beat with a partial dword write is ignored in that dword and reported
  once as event 7 with the beat address. Each dword of a beat has its own
  event source, so one beat can report two doorbell events.
- An MBX_ANSWER write to a full answer queue holds B until there is room.
- A vector that leaves a range keeps its mask, PBA and table entry until it
  joins another range. It is closed meanwhile.

Not built
---------

- WRAP bursts advance like INCR. Responses are always OKAY.
- ASQ and ACQ bits 63:52 are kept and read back but do not reach the queue
  configuration.
- The client unit is well over its cell budget of 11,000. ``make synth
  BUILD=client TOP=sx_regs`` gives 36,391 cells, 4,002 flops and 2,456
  bytes of macros, of which ``sx_regs_fw`` with the event queue and
  ``sx_regs_fn`` has 17,786 cells and ``sx_regs_msix`` 10,468. ``make synth
  BUILD=boot TOP=sx_regs`` gives 11,085 cells against 8,000. Most of the client figure is the merging
  event queue (eight keys compared with sixteen entries every cycle), the
  per-function registers and vector owner table, and the per-vector selects
  of the owner's enable, mask, ``run`` and ``clear``. Moving the event
  entries or the owner state into RAM would change the cycle in which an
  event or an MSI-X enable change takes effect, so it is not done.

Verification
------------

The unit testbench is ``dv/unit/regs``, built for both configurations. It
keeps a register, doorbell, MSI-X and event model of its own, written from
the register map, and compares BAR0 reads, doorbells, grants, messages,
``fn_active_o``, ``vector_reset_o`` and firmware reads with it every cycle
or every access. Besides the release 1.0 checks (register map, doorbells,
bursts, MSI-X offsets, fire merging, clears, CC rules, firmware handshakes,
HMB registers, reset in traffic), the client build runs:

- BAR0 registers of every function, isolation between them and the admin
  queue configuration at ``ctl.start`` for each function;
- doorbells of random functions, local numbers past the count and past the
  QID field, with ``run`` random per function;
- table and PBA windows, per-function MSI-X enable and function mask, and
  the round-robin order of the table reads, checked at every read;
- resource refusals (enabled by CC.EN or CSTS.RDY, overlap, past the pool,
  first number 0, empty ranges) and random resource writes;
- the vector reset of a joining range and the B response after it;
- the event merge rule, saturation, a full queue, an event in the cycle
  its key is popped, and a new key on every source in one cycle with the
  write pointer at each of the 16 entries;
- per-function acknowledgements, FN_STATUS, FW_FN_PENDING, FW_STATUS[7] with
  its interrupt, FN_CTRL[3] and fatal events;
- a VF FLR, which must leave every other function untouched.
