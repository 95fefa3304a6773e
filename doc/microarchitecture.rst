Microarchitecture
=================

The units are wired by name in ``rtl/sx_nvme.sv``. Every payload is a packed
struct from ``sx_pkg``. This note gives the contract of each internal
interface, so each unit can be built and tested against it alone. A pulse is
one cycle wide. A valid/ready pair follows AXI rules: the payload is held
stable while valid is high and ready is low. An interface without a ready must
be accepted in the cycle it is offered.

Controller state
----------------

``sx_ctl`` drives ``ctl`` (``sx_ctl_t``) to every unit.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``start``
     - Pulse after the enable acknowledgement. ``sx_arb`` and ``sx_cpl`` load
       queue 0 from ``admin_sq_cfg`` and ``admin_cq_cfg`` (AQA, ASQ, ACQ).
   * - ``fetch``
     - Level. Fetch grants are allowed. It falls at the start of a drain or a
       shutdown.
   * - ``run``
     - Level. Doorbells, dispatch to the FTL and CQE posting are allowed. It
       stays high in a normal shutdown until SHST becomes 10b and falls at the
       start of a drain.
   * - ``drain``
     - Level. Every unit drops work not yet issued (see Drain).
   * - ``flush``
     - Pulse at the start of a normal shutdown. ``sx_irq`` sends every vector
       with a non-zero coalescing count and disarms its timer.
   * - ``clear``
     - Pulse at the end of a drain. Queue, vector, credit and mailbox state
       return to their reset values.
   * - ``flr``
     - High with ``clear`` when the drain was an FLR. ``sx_regs`` also applies
       the FLR clear list.

Exact idle
~~~~~~~~~~

``sx_ctl`` ends a drain on the first cycle in which every ``idle_o`` is high,
with no filter, so every unit must follow this rule:

- ``idle_o`` is high only when the unit holds no command, slot, request,
  response or pending pulse and drives no valid.
- A unit that hands work on stays busy in the cycle it drives the valid or
  pulse, and the receiver is busy from the next cycle. A combinational valid
  counts as driven by the state it comes from.
- A unit that starts work on a rising ``ctl`` level (``drain``) must be busy
  from the cycle after it sees the level. ``sx_ctl`` checks idle from the
  second cycle of a drain or shutdown.
- ``sx_sqf`` is idle only with every slot on its free list and no fetch tag
  busy, which covers slots held by the FTL, firmware and the CQ lists.

For a normal shutdown ``sx_ctl`` uses ``quiet`` of ``sx_sqf`` (its idle without
the slot count), ``free_slots`` of ``sx_sqf`` and ``parked_count`` of
``sx_adm``.

Doorbells and queue set-up
--------------------------

``sx_regs`` decodes a BAR0 write to a doorbell into ``sq_db`` (to ``sx_arb``) or
``cq_db`` (to ``sx_cpl``) as a pulse with the queue number and the raw 16-bit
value. One 64-bit write can carry one SQ tail and one CQ head doorbell, which
leave in the same cycle. The receiver checks the queue and the value, and an
invalid write is dropped and reported as an event.

``sx_arb`` raises ``db_hold`` while an SQE fetch pick waits for its read
ports, which doorbells and CQ credit returns take first. ``sx_regs_bar`` then
takes no BAR0 write beat, so the pick waits at most 6 cycles.

``sx_adm`` creates and deletes I/O queues with ``sq_cfg`` (to ``sx_arb``) and
``cq_cfg`` (to ``sx_arb`` and ``sx_cpl``). The receivers read the word only
while its valid is high, and the two valids never rise together. ``size`` is
the number of entries minus one. A created SQ starts with tail, head and fetch pointer at zero. A
created CQ starts with tail zero, phase one and credit ``size``.

Fetch
-----

``grant`` (``sx_arb`` to ``sx_sqf``, valid/ready) asks for ``count`` entries
(1 to 8) of SQ ``sqid`` starting at ring index ``index``, whose first byte is at
``addr``. When the grant is offered, ``sx_arb`` has already taken ``count`` free
slots, ``count`` credits of the SQ's CQ, one fetch tag and, for SQ 0, ``count``
mailbox entries. A grant never crosses the ring end, a 4 KiB boundary or
MRRS.

``sx_arb`` takes CC.AMS from ``cc`` (``sx_regs``) when CC.EN rises and the
QPRIO of each SQ from ``sq_cfg.prio``. Weighted round robin serves SQ 0 first,
then the urgent class, then high, medium and low by the ``wrr_high``,
``wrr_medium`` and ``wrr_low`` weights of ``fw_cfg``. ``sq_del`` (from
``sx_adm``) names an SQ that is never granted while ``active`` is high.

``sx_sqf`` owns the 16 tags and the free-slot list. It issues one read of
``count`` x 64 bytes per grant. All reads of one SQ in flight share the ID
``SX_ID_SQE + lane``, where the lane is taken from the 16 free lanes when the
SQ has no read queued or in flight, so the entries of an SQ arrive in ring
order. Beats of different SQs may arrive interleaved. Each beat goes to
``sx_cmd`` as ``sqe`` in the cycle after it arrives, with the tag, the SQ,
the beat number within its entry and the slot, which is taken from the free
list at beat 0 of each entry. ``error`` is set on a beat whose RRESP was not
OKAY.

Two cycles after the last beat of each entry, ``sq_head`` reports the SQ
head just past that entry, unless the entry's function is draining. In a
drain ``sx_dma`` may answer a read it still holds with local SLVERR beats that
pass an older read of the same ID, so the beats of a draining function may be
counted against any read of their lane. ``tag_free`` is 1 two cycles after
the last beat of a read, which outside a drain is the cycle of the report of
its last entry, and two cycles after a read is discarded in a drain. At most
one tag returns in a cycle.

``slot_free`` (``sx_sqf`` to ``sx_arb``) counts the slots pushed back on the free
list in a cycle (0 to 2), from ``sx_cpl`` after a CQE and from ``sx_cmd`` for a
dropped entry.

Parse and dispatch
------------------

``sx_cmd`` keeps partial fields per fetch tag, so interleaved entries never mix.
When the last beat of an entry arrives it writes the command table word and
sends ``slot_info`` (CID, SQID, CQID) to ``sx_cpl``. The CQID comes from
``sx_arb`` through ``cq_lookup`` in the same cycle. ``slot_info`` for a slot
always leaves before any completion of that slot.

An I/O entry that fails a check goes to ``sx_cpl`` as ``local_done`` with its
status. An entry with a fetch error goes back to ``sx_sqf`` as ``drop``
without a CQE. Entries of SQ 0 go beat by beat to ``sx_adm`` (``adm_sqe``),
and their table word is written too, so PRP1 and PRP2 are available for
firmware data transfers.

The command table has one read port for ``sx_prp`` (``tbl_req``,
valid/ready, and ``tbl_rsp``, which returns the words in request order and has
no ready). ``tbl_rsp`` must come straight from a register in ``sx_cmd``,
because ``sx_prp`` computes the data length from it in its valid cycle and
keeps no copy of the word.

Admin and mailbox
-----------------

``sx_adm`` runs Create and Delete I/O CQ and SQ and Abort itself and posts
their status with ``adm_done``. Every other admin entry waits in the two-entry mailbox. The
firmware register file in ``sx_regs`` reads the head entry through
``mbx_rd_index`` and ``mbx_rd_data`` (dword 0 to 15, one cycle after the
index), pops it with
``mbx_pop``, and passes firmware's answer as ``mbx_answer`` (slot, status,
DW0), which ``sx_adm`` posts with ``adm_done``. The top level takes
``mbx_answer`` to ``sx_adm`` only while ``fw_answer_open`` of ``sx_dma`` is
low. ``sx_dma`` compares ``fw_answer_slot`` with its open transfer requests,
which are held in flops, and not with a request taken in the same cycle, so
no same-cycle path runs from the FTL transfer stream into ``sx_adm`` or
``sx_regs``. ``make elab`` checks this. ``mbx_room_free`` pulses once
for every admin entry that has left the mailbox or was handled in hardware.

PRP and SGL segments
--------------------

``seg_req`` (``sx_dma`` to ``sx_prp``) asks for the host segments of byte range
``offset`` to ``offset + length - 1`` of the slot's data. ``sx_prp`` answers
with ``seg`` beats carrying the same ``xid``, in data order for one request,
the last one flagged. Answers of different requests may interleave. A segment
never crosses a 4 KiB host page and carries 1 to 4,096 bytes.

.. list-table::
   :header-rows: 1

   * - flag
     - meaning
   * - ``error``
     - The request ends here with ``error`` and ``sc`` recorded for the slot.
       No data of the request past it is moved. ``length`` is 0.
   * - ``bucket``
     - SGL bit bucket on data to the host. ``addr`` is 0 and ``length`` bytes
       of the data SRAM side are skipped with no host write.
   * - ``aborted``
     - The slot's SQ is being deleted (``sq_del``) or a drain is in progress.
       It is always the last segment, with ``length`` 0, and the transfer is
       answered as aborted. Segments sent before it in the same request may
       still come.

``sq_del`` (``sx_adm`` to ``sx_prp``) is a level: ``active`` and ``sqid`` from
the start of a Delete I/O SQ until its CQE is handed to ``sx_cpl``. ``sx_prp``
compares it with the SQID of the table word when a request is loaded.
``slot_free`` from ``sx_cpl`` drops any walk position kept for that slot.

A segment with ``aborted`` set is the only and last segment of its request.
``sx_dma`` answers the transfer ``SX_XFER_ABORTED``, moves no data and records
Command Aborted due to SQ Deletion for the slot, so the command never ends
with success when its data was not moved. In a drain that status is
discarded with the CQE. A segment with ``bucket`` set covers bytes of data to the host
that are not written. ``sx_dma`` makes no piece for it and advances the SRAM
address by its length, so the pieces after it keep their SRAM addresses.

Host master
-----------

``sx_dma`` owns the host AXI4 master. Read sources (``sqe_ar``, ``list_ar`` and
its own data reads) set their own IDs. R beats are broadcast on ``r`` with one
valid per class, and RREADY is always high. Write sources (``data``, ``cqe``,
``msix``) offer an AW and then the W beats of that burst. The mux takes one
whole burst at a time with AWID 0. Each burst gets one B pulse back, in issue
order (``cqe_b``, ``msix_b``). With bus master enable low no new request is
issued.

During ``drain`` the write mux takes every burst it has not yet picked, from
any source and whatever the bus master enable, drops its beats and answers
its B locally with OKAY, in order behind the bursts already issued. A burst
picked before the drain goes out whole. ``sx_dma`` issues no data read during
a drain. SQE and list reads are not withheld by the mux, so ``sx_sqf`` and
``sx_prp`` must stop offering them in a drain.

W beats pass from the source to the port once the burst's AW has been taken,
so every write source drives its W channel from a register. The AR and AW
stages are registered, so bus master enable can fall between
taking a request and showing it on the bus. Such a request is not shown until
the enable returns. If a drain starts first, a write burst is dropped like one
picked in the drain, and a read is shown anyway, because its source waits for
its data. A request shown before the enable fell stays on the bus until it
is taken, as AXI requires. A request taken in the cycle before the drain
starts still appears one cycle later.

Data pieces
-----------

For data from the host, ``sx_dma`` sends ``wpiece`` to ``sx_buf`` before it
issues the read with ID ``rob``. Beat k of that read is stored at line
``rob x 512 / (DW / 8) + k`` of the reorder buffer. A read asks for no byte
outside its piece, so a piece that does not end on a beat boundary is cut
there, and its last bytes (all of them, when it never reaches a boundary)
become pieces of one narrow beat each, with reorder slots of their own. Such a beat carries its bytes on the lanes of its address, and
``sx_buf`` takes it as a one-beat piece starting at ``host_lane``. Once the last beat is in,
``sx_buf`` writes the piece to data SRAM with the bytes moved from host lane
``host_lane`` to the SRAM address lane, waits for the write response, and
answers ``wdone`` with the worst RRESP or BRESP. ``sx_dma`` frees the reorder
slot on ``wdone``. ``sx_buf`` writes each R beat into the reorder buffer in
the cycle it arrives, so ``sx_dma`` must present the data-class R beats from
a register.

For data to the host, ``sx_dma`` sends ``rpiece`` (at most min(MPS, 512) bytes,
never across 4 KiB). ``sx_buf`` reads the data SRAM, aligns to the host
address and offers one host write burst per piece on ``data_aw`` and
``data_w``, in piece order. ``sx_dma`` matches the B responses to pieces in
order. ``rpiece_ready`` depends on the length and lanes of the offered piece,
so ``sx_dma`` holds ``rpiece`` stable while it is offered, and only host
address bits 51 to 0 are kept. This holds outside a drain even when the
transfer has been aborted meanwhile by a data burst that the mux dropped
for a low bus master enable. The offered piece is still taken and dropped
in its turn, and only the pieces after it are skipped.

A data error is reported to ``sx_cpl`` as ``slot_err``, which is sticky for the
slot and wins over the FTL's status.

In a drain, ``sx_dma`` drops a piece it has not yet handed to ``sx_buf`` and a
data read it has not yet issued, and frees the reorder slot of that read
itself (the slot keeps a stale descriptor in ``sx_buf`` until reuse).
``sx_buf`` refuses new ``rpiece`` offers, issues no SRAM read for a piece it
holds (zero beats stand in for the data, and the burst is dropped by the
mux), and answers a piece whose host read completes during the drain with
``wdone`` and no SRAM write. Reads already issued still get every R beat.
Every transfer that loses a piece this way is answered ``SX_XFER_ABORTED``.

Host memory buffer
------------------

``sx_dma`` sends a transfer with ``hmb`` set to ``sx_hmb`` as ``hmb_req``
(``sx_hmb_req_t`` with ``xid``, descriptor ``index``, byte ``offset`` and
``length``) in the cycle it takes the request, and sends nothing to
``sx_prp``. ``sx_hmb`` answers on ``hmb_seg`` with ``sx_seg_t`` beats under the
same rules as ``seg``. A fault is one segment with ``error`` set. Kind
``SX_SERR_DATA`` marks a descriptor read error, which ``sx_dma`` answers as a
host error, and any other kind marks a protocol fault, answered as a protocol
error. ``sc`` holds the event information. No slot error is recorded for an
HMB transfer. ``sx_dma`` pulses ``hmb_done`` when it answers a transfer that
went to ``sx_hmb``, and ``sx_hmb`` counts them to know when a disable may take
effect.

Descriptor reads use ``hmb_ar`` into the host mux and come back on ``r`` with
``hmb_r_valid``. The mux ranks them after SQE and list reads and ahead of data
reads. ``sx_dma`` takes ``seg`` and ``hmb_seg`` in turn when both are valid.

``sx_hmb`` gets ``hmb_cfg`` (``sx_hmb_cfg_t``) from ``sx_regs`` and returns
``hmb_busy`` for HMB_CTRL[1]. Its events go to ``sx_regs`` on event source 5
(``EV_HMB`` in ``sx_nvme``) of the 6 that ``SX_EVENT_SOURCES`` in ``sx_pkg``
gives. The completion gate of ``sx_dma`` raises event 9 through the event
output of ``sx_dma``. The boot build has no ``sx_hmb``. There
``sx_nvme`` ties its outputs off and ``sx_dma`` answers ``hmb`` requests with a
protocol error.

Completion and interrupts
-------------------------

``sx_cpl`` appends slots from three sources (FTL completion, ``local_done``,
``adm_done``) to per-CQ lists, one append per cycle, except in a cycle in
which the turn of a CQE reads the slot RAM or a transfer error writes it. The CQE is built from the
per-slot state (CID, SQID, CQID, status, DW0), the SQ head from ``sx_arb``
(``head_lookup``, same cycle) and the CQ's tail and phase. Once the CQE burst
has been taken by the host mux the slot is freed (``slot_free`` to
``sx_sqf``) and ``posted`` tells ``sx_irq`` the CQ, its vector and IEN.

A valid CQ head doorbell returns the freed entries to ``sx_arb`` as ``credit``.

An admin CQ takes its base and size from ``admin_cq_cfg`` at ``start``. Its
vector is the first vector of its function (``fw_cfg.fn[f].vec_base``) and
its IEN is set when the function has vectors (``vec_count`` not zero).
``sx_cpl`` reads both from ``fw_cfg`` for each CQE, because the resource
registers cannot change while the function is enabled. The ``vector`` and
``ien`` fields of ``admin_cq_cfg`` are not used.

FTL completions of kind ``SX_CPL_ABORT`` are not appended. ``sx_cpl`` passes
each one to ``sx_adm`` a cycle after taking it, as a pulse on
``ftl_abort_valid`` with the entry on ``ftl_abort``, and ``sx_adm`` must take
one per cycle. While ``run`` is low outside a drain, ``sx_cpl`` keeps appending
but posts nothing, so completions wait on their lists. ``ev_lost`` from
``sx_cpl`` counts events that it had to drop (0 to 2 per cycle).

``sx_irq`` raises ``fire`` with a vector, at most one per cycle, either for a
CQE that is not aggregated or reaches its vector's threshold, or from its
timer sweep. ``sx_regs`` grants it, merges it into a queued message of the same
vector, or sets its PBA bit, in one stage.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``posted``
     - ``sx_cpl``, ``sx_irq``
     - pulse in the cycle after the host mux takes the CQE beat. The merge
       window below relies on this timing.
   * - ``fire``
     - ``sx_irq``, ``sx_regs``
     - pulse with a vector
   * - ``grant``
     - ``sx_regs``, ``sx_irq``
     - one bit per vector granted this cycle, releases from the PBA included.
       ``sx_irq`` disarms those vectors one cycle later.
   * - ``queued_open``
     - ``sx_regs``, ``sx_irq``
     - per vector, a granted message not yet issued on an open vector. An
       aggregated CQE on such a vector is not counted.
   * - ``msg``, ``msg_vector``
     - ``sx_regs``, ``sx_irq``
     - valid/ready, address and data read from the table after the grant
   * - ``issued``
     - ``sx_irq``, ``sx_regs``
     - pulse with the vector, three cycles after the mux takes the message
       AW, the same delay as from ``posted`` to ``fire``. ``sx_irq`` disarms
       the vector with it too.

A message counts as queued from the cycle after its grant up to and including
the cycle of ``issued``, and no longer in the cycle after it. ``sx_irq`` takes
the cover decision from ``queued_open`` two cycles after ``posted``, and
``sx_regs`` takes the merge decision from the same queued bit one cycle later,
with the fire. For a message AW taken by the mux in cycle m and a CQE beat in
cycle c, the CQE is covered by the decision and merged by ``sx_regs`` exactly
when c < m. The mux takes no message in the cycle of a CQE beat, so a CQE
that finds its message queued is always followed by that message, and every
CQE written after the message fires on its own. No CQE is left without a
message, and no message leaves without a new CQE or an unmask behind it.

``sx_irq`` writes the message through the host mux. During a shutdown
``ctl.flush`` makes it fire every armed vector on consecutive free cycles and
stop aggregating. ``ctl.drain`` disarms the vectors of its function and stops
their fires, and
``sx_regs`` releases no PBA bit while ``ctl.run`` is low.

The MSI-X table sits in two RAMs of ``sx_regs``, one for the message address
(64 bits) and one for the message data (32 bits), so a table write drives
write enables and no mask reaches every macro. A valid bit per vector in flops
makes an entry read zero until its first write after reset, FLR or joining a
range, and that first write stores zeros in the dwords it does not carry.
``sx_regs`` translates a BAR0 beat to its global vector in the cycle W takes
it, from the burst registers of ``sx_regs_bar``, so the decode stage and the
mask bits start from a flop.

On the client build the table write reaches the RAMs one cycle after the
decode stage, from registers that drive nothing else, because the data RAM is
folded in two and its lane select would otherwise load the mask decode. While
that write is pending, no message read is issued, and ``sx_regs_bar`` issues no
BAR0 read beat in the decode cycle of a table write. A read therefore never
finds the valid bit of a first write without its words, and the orders seen at
the ports are those of a write in the decode stage. The boot build writes the
RAMs in the decode stage.

Parked admin commands
---------------------

A firmware write to MBX_PARK reaches ``sx_adm`` as ``park``. For a slot that
firmware holds, ``sx_adm`` pulses ``park_return`` and ``sx_arb`` adds one to
the admin CQ credit. The later answer of that slot waits in a four-entry side
queue in ``sx_adm`` and asks ``sx_arb`` for the entry back (``park_take``),
which is granted in the counter-update stage when the admin CQ credit is not
zero.

Deletion and Abort
------------------

``sq_del`` (``sx_sq_del_t``, from ``sx_adm``) is active with the SQID from
the cycle a Delete I/O SQ passes its check until its completion leaves the
delete logic. ``sx_arb`` keeps granting the SQ up to the tail it had and
ignores its later doorbells, and ``del_unfetched`` (to ``sx_adm``) is high
while the SQ has entries left to fetch and its function may fetch.
``sx_cmd`` completes the SQ's entries and undispatched commands locally and
sends one abort-SQ request, and ``sx_prp`` answers the slot's segment requests
as aborted. ``sx_adm`` waits four cycles, which covers the grants and
doorbells already inside ``sx_arb``, and then until neither
``del_unfetched`` nor ``del_fetch_busy`` (from ``sx_sqf``) is high. ``mark``
(to ``sx_sqf``) then snapshots the I/O slots in use, and ``marked_busy``
stays high until every one of them is back on the free list.

The Abort table (``abort_valid``, ``abort_sqid``, ``abort_cid``, four entries)
goes from ``sx_adm`` to ``sx_cmd``, which pulses ``abort_hit`` with the entry
when a command meets it at dispatch. ``abort_req`` (valid/ready,
``sx_ftl_cmd_t`` of kind 1) carries the Abort's request to ``sx_cmd``, which
queues it to the FTL. The FTL's kind-1 answers come from ``sx_cpl`` as
``ftl_abort`` (a pulse, one per cycle at most).

Drain
-----

When ``drain`` rises, ``sx_cmd`` releases the slots waiting for dispatch on
``drop``, lets the descriptors already in its output queue go to the FTL and
then sends one abort-all descriptor. ``sx_sqf`` discards its SQE reads not
yet issued, binds no slot to an entry whose first beat arrives during the
drain and forwards none of its beats.
``sx_cpl`` frees popped slots without writing their CQEs, and ``sx_irq``
raises no fire. FW_CTRL[1] (``fw_drain_ack``) makes ``sx_adm`` return every
slot firmware holds to ``sx_sqf`` on ``release``, with no CQE. ``sx_nvme``
also passes each taken ``release`` to ``sx_dma``, which clears the slot in
its ownership table in that cycle, so no slot of the drained function stays
owned there. The drain ends when every unit is idle.

Functions
---------

The client build has eight PCIe functions (``functions`` in the
configuration, the PF is function 0) and the boot build one. With one
function every field below is a constant zero and every per-function vector
is one bit wide, so the boot build keeps the logic it had.

Naming
~~~~~~

Inside the block an I/O queue is named by its global number (1 to 64) and an
admin queue by its function, so every structure that carries a queue number
(``sx_qcfg_t``, ``sx_doorbell_t``, ``sx_grant_t``, ``sx_sqe_beat_t``,
``sx_sq_head_t``, ``sx_slot_info_t``, ``sx_credit_t``, ``sx_cqe_posted_t``,
``sx_event_t``) also carries ``fn``, and (``fn``, 0) is one admin queue.
Vectors are global numbers (0 to 71). Local numbers exist only at BAR0 and in
queue entries. ``sx_regs`` translates doorbells, ``sx_adm`` translates the QID,
CQID and IV of Create and Delete and the SQID of an Abort, and ``sx_cpl``
writes the local SQID into the CQE (global − ``sq_base`` + 1, or 0 for an
admin queue). Resource ranges, arbitration, coalescing and namespace
attachment of each function come from ``fw_cfg.fn[f]`` (``sx_fn_cfg_t``).
Ranges change only while their function is disabled, so a unit may read
them without a hand-off. The exception is state that a unit clears after
``ctl.clear`` of f, because CSTS.RDY of f falls in that cycle and a range
write can land in the next. ``sx_adm`` keeps the queue range of f from the
clear cycle for the walk that clears the created bits of f, and no command
reads its queue maps while a walk waits or runs.

Every command slot carries its function from the SQE fetch on: in the
entry beats, the command table word (``sx_cmd_entry_t.fn``), the completion
state and the FTL descriptor. Every host request carries its function in
``user`` of ``sx_host_ax_t``: the command's for data and list reads and
data writes (``sx_seg_t.fn``, ``sx_rpiece_t.fn``), the SQ's for SQE reads,
the CQ's for CQEs, the vector's for MSI-X writes (``sx_msix_msg_t.fn``) and
the PF's for HMB descriptor reads.

Controller state
~~~~~~~~~~~~~~~~

Every field of ``ctl`` has one bit per function and means for that function
what it means in release 1.0 for the controller. At most one ``start`` bit is
set in a cycle, and ``admin_sq_cfg`` and ``admin_cq_cfg`` hold that
function's admin queues in that cycle. ``ctl.all`` is high through a global
drain (a PF FLR), which sets every ``drain`` bit and ends, as in release 1.0,
when every ``idle_o`` is high. A VF that has finished an FLR of its own before
the global drain starts keeps its ``drain`` bit low and stays in its FLR-done
state until the global ``clear``, even if its ``flr_req`` falls meanwhile. A drain of one function ends when it holds no
slot and nothing of it is active:

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning for function f
   * - ``fn_held[f]``
     - ``sx_sqf``
     - slots bound to an entry of f and not yet back on the free list
   * - ``fn_parked[f]``
     - ``sx_adm``
     - admin slots of f that firmware has parked
   * - ``fn_active[f]``
     - OR of ``sx_sqf``, ``sx_dma``, ``sx_irq``, ``sx_regs`` and ``sx_cmd``
     - a fetch of f granted whose tag has not returned, a host request of f not yet
       issued or issued without its last response, an HMB access (f = 0), a
       message or coalescing count of a vector of f, an abort-all of f (or
       of every function) that the FTL has not taken

``fn_active`` follows the exact-idle rule above. A normal shutdown of f ends
on its flush acknowledgement with ``fn_held[f] == fn_parked[f]`` and
``fn_active[f]`` low. With one function ``sx_ctl`` keeps the release 1.0
checks, which give the same result.

Per-function signals
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``cc[F]``, ``csts[F]``
     - ``sx_regs``, ``sx_ctl``
     - CC of each function, CSTS of each function
   * - ``fw_enable_ack[F]``, ``fw_flush_ack[F]``, ``fw_drain_ack[F]``
     - ``sx_regs``
     - pulses of FN_CTRL[0], [2] and [1] of each function (FW_CTRL for the PF)
   * - ``fw_flush_request[F]``
     - ``sx_ctl``, ``sx_regs``
     - a normal shutdown of f waits for its acknowledgement
   * - ``cfs[F]``
     - ``sx_regs``, ``sx_ctl``
     - CSTS.CFS of f: a host error on an SQE read, CQE write or MSI-X write
       of f (events 3 to 5), event 10 of f or FN_CTRL[3] of f. It stops
       nothing by itself, as in release 1.0.
   * - ``fatal[F]``
     - ``sx_regs``, ``sx_ctl``
     - a fatal error of f: event 10 of f (bus master enable) or FN_CTRL[3]
       of f. ``sx_ctl`` stops the grants and dispatch of f and raises
       ``drain[f]``, which ends as a drain does but keeps RDY and SHST until
       CC.EN of f clears. A CC.EN of 0 seen at any cycle of the drain ends
       the hold, even if CC.EN is set again before the drain is done. While
       the enable of f waits for its acknowledgement the drain starts with
       RDY at 0. With CC.EN at 0 (disabled, or a shutdown of the disabled
       controller in progress) ``sx_ctl`` ignores it and ``sx_regs_fn`` drops
       ``cfs`` and ``fatal`` of f itself, so no other unit sees a clear and a
       shutdown in progress goes on.
   * - ``vector_fn[V]``
     - ``sx_regs``, ``sx_irq``
     - owner function of each vector
   * - ``vector_reset[V]``
     - ``sx_regs``, ``sx_irq``
     - pulse: the vector joined a function's range. ``sx_irq`` clears its
       count and timer.
   * - ``mbx_fn``
     - ``sx_adm``, ``sx_regs``
     - function of the head mailbox entry (MBX_HEAD)
   * - ``abort_fn[A]``
     - ``sx_adm``, ``sx_cmd``
     - function of each Abort entry (4 + functions − 1 entries). An entry
       matches a command with its function, global SQID and CID.
   * - ``park_fn``
     - ``sx_adm``, ``sx_arb``
     - function of ``park_return`` and ``park_take``. With several
       functions ``park_take`` is a request, not a valid/ready pair: an offer
       that is not taken may move to another function in the next cycle, so
       ``sx_arb`` grants it from the registered admin CQ credit of
       ``park_fn`` in the same cycle and keeps no state of an offer it did
       not take. No take is offered while ``park_return`` of another
       function is shown.
   * - ``release_fn``, ``drop_fn``, ``cpl_free_fn``
     - ``sx_adm``, ``sx_cmd``, ``sx_cpl`` to ``sx_sqf``
     - function of each slot that goes back to the free list
   * - ``adm_drop``
     - ``sx_cmd``, ``sx_arb``
     - pulse: an admin entry was dropped at the parser, its mailbox room
       returns
   * - ``held_set_fn``
     - ``sx_adm``, ``sx_dma``
     - function of the admin slot in ``held_set`` (``sx_dma`` takes the
       function of an FTL command slot from the descriptor)
   * - ``head_lookup_fn``, ``cq_lookup_fn``
     - ``sx_cpl``, ``sx_cmd`` to ``sx_arb``
     - function beside the global SQID of a lookup
   * - ``unbound_slots``, ``unbound_room``
     - ``sx_sqf``, ``sx_arb``
     - counts (0 to 9, 4 bits each) of the slot and, for admin SQs, mailbox
       reservations returned in a cycle for granted entries that bind no
       slot: every entry of a read discarded before issue and each entry
       whose first beat arrives in a drain of its function

A reservation made at a grant is returned by the unit that drops the work,
whichever function it belongs to: a fetch tag and slot count by ``sx_sqf``
(a fetch discarded before issue returns its tag and moves no SQ head),
mailbox room by ``sx_adm`` (entries collected from the mailbox), ``sx_cmd``
(entries dropped at the parser) or ``sx_sqf`` (entries that never reach the
parser, on ``unbound_room``), CQ credit by ``sx_cpl``. No shared counter is
cleared while another function runs.

The FTL gets one abort-all (kind 3) for each function drain, with ``fn`` set,
and one with ``all_fn`` set for a global drain.

``sx_sqf`` clears its shared state (tags, free list) only in a
cycle in which every ``clear`` bit is set, so the end of a global drain must
raise them all together.


Port enable
-----------

``sx_nvme`` holds every input valid and every output ready at the ports low
until the cycle after ``rst_n`` is released, so no handshake happens while
the logic behind a port is in reset.

Events
------

``ev`` pulses from ``sx_arb``, ``sx_sqf``, ``sx_cpl``, ``sx_dma``, ``sx_irq``
and ``sx_hmb`` are queued in ``sx_regs`` for firmware.
