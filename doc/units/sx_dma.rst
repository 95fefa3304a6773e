sx_dma
======

``sx_dma`` runs 16 transfer contexts, one per segment ``xid``, and owns the
host AXI4 master (``sx_dma_mux``). A transfer request takes a free context,
is checked against the ownership of its slot, asks ``sx_prp`` for its
segments, splits them into pieces and answers once when the last piece has
its write response. FTL completions pass through ``sx_dma`` on their way to
``sx_cpl``, and one whose slot still has an open request waits there for its
answers. Every host request carries the PCIe function it serves in ``user``,
and ``sx_dma`` keeps per function what the drain of that function waits for.
It is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``sx_dma``
     - the context RAM and its port choice, the turn between ``sx_prp`` and
       ``sx_hmb`` segments, the fault write, the wiring of the parts
   * - ``sx_dma_intake``
     - request checks, the HMB hand-off, the segment queue and the segment
       request register
   * - ``sx_dma_owner``
     - the slot ownership table, the slot function tables and the two-stage
       check
   * - ``sx_dma_flags``
     - per-context flags, function and open piece counts, the free context
       pick
   * - ``sx_dma_answer``
     - answer pick, status, slot error, ``hmb_done`` and the FTL protocol
       event
   * - ``sx_dma_hold``
     - the completion gate: open requests per context, the input stage, the
       park table and the release of held completions, and event 9
   * - ``sx_dma_piece``
     - the splitter, the reorder-slot free mask, the held data read and the
       owners of data write bursts, reporting every piece taken, skipped or
       finished by ``xid``
   * - ``sx_dma_mux``
     - the host AXI4 master, the request counts per function and the bus
       master enable events

Ports
-----

Bundles are the ``sx_pkg`` types. ``F`` is ``functions`` of the
configuration (8 client, 1 boot). Every valid and ready pair follows the AXI
rules.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, asynchronous reset
   * - ``ctl_i``
     - in
     - ``sx_ctl_t``
     - ``run``, ``drain``, ``clear`` and ``all`` are used, one bit per function
   * - ``pcie_i``
     - in
     - ``sx_pcie_t``
     - ``bus_master_en[F]``, MPS and MRRS
   * - ``xfer_valid_i``, ``xfer_ready_o``, ``xfer_i``
     - in
     - ``sx_ftl_xfer_t``
     - FTL transfer requests
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - ``sx_ftl_done_t``
     - one answer per request
   * - ``cpl_valid_i``, ``cpl_ready_o``, ``cpl_i``
     - in
     - ``sx_ftl_cpl_t``
     - FTL completions into the completion gate
   * - ``cpl_valid_o``, ``cpl_ready_i``, ``cpl_o``
     - out
     - ``sx_ftl_cpl_t``
     - completions to ``sx_cpl``
   * - ``own_cmd_valid_i``, ``own_cmd_slot_i``, ``own_cmd_fn_i``
     - in
     - logic
     - kind-0 descriptor taken by the FTL, with ``ftl_cmd_o.fn``
   * - ``own_mbx_enter_valid_i``, ``own_mbx_enter_slot_i``, ``held_set_fn_i``
     - in
     - logic
     - firmware starts holding an admin slot (``held_set`` of ``sx_adm``)
   * - ``own_mbx_answer_valid_i``, ``own_mbx_answer_slot_i``
     - in
     - logic
     - firmware answer taken a cycle before (``held_clear`` of ``sx_adm``)
   * - ``own_mbx_release_valid_i``, ``own_mbx_release_slot_i``
     - in
     - logic
     - ``release`` handshake of ``sx_adm`` in this cycle, the slot firmware
       gives up at the reset release of its function
   * - ``fw_answer_slot_i``, ``fw_answer_open_o``
     - in, out
     - logic
     - slot of the answer at the head of the mailbox answer queue, and a
       request of that slot is open
   * - ``seg_req_valid_o``, ``seg_req_ready_i``, ``seg_req_o``
     - out
     - ``sx_seg_req_t``
     - segment requests to ``sx_prp``
   * - ``seg_valid_i``, ``seg_ready_o``, ``seg_i``
     - in
     - ``sx_seg_t``
     - segments from ``sx_prp``, ``fn`` the command's function
   * - ``slot_err_valid_o``, ``slot_err_o``
     - out
     - ``sx_slot_err_t``
     - sticky transfer fault of a slot
   * - ``hmb_req_valid_o``, ``hmb_req_ready_i``, ``hmb_req_o``
     - out
     - ``sx_hmb_req_t``
     - HMB accesses to ``sx_hmb``
   * - ``hmb_seg_valid_i``, ``hmb_seg_ready_o``, ``hmb_seg_i``
     - in
     - ``sx_seg_t``
     - HMB segments, ``fn`` not used (the PF)
   * - ``hmb_done_o``
     - out
     - logic
     - pulse after the answer of a transfer handed to ``sx_hmb``
   * - ``hmb_ar_valid_i``, ``hmb_ar_ready_o``, ``hmb_ar_i``, ``hmb_r_valid_o``
     - in, out
     - ``sx_host_ax_t``
     - HMB descriptor reads, ``user`` 0, and their beats on ``r_o``
   * - ``sqe_ar_valid_i``, ``sqe_ar_ready_o``, ``sqe_ar_i``, ``sqe_r_valid_o``
     - in, out
     - ``sx_host_ax_t``
     - SQE reads with ``user`` set by ``sx_sqf``, and their beats
   * - ``list_ar_valid_i``, ``list_ar_ready_o``, ``list_ar_i``,
       ``list_r_valid_o``
     - in, out
     - ``sx_host_ax_t``
     - PRP and SGL list reads with ``user`` set by ``sx_prp``, and their
       beats
   * - ``r_o``, ``data_r_valid_o``
     - out
     - ``sx_host_r_t``
     - registered read beat, flagged by class
   * - ``wpiece_valid_o``, ``wpiece_ready_i``, ``wpiece_o``
     - out
     - ``sx_wpiece_t``
     - pieces from the host to ``sx_buf``, ``fn`` the transfer's function
   * - ``wdone_valid_i``, ``wdone_i``
     - in
     - ``sx_wpiece_done_t``
     - piece written to data SRAM
   * - ``rpiece_valid_o``, ``rpiece_ready_i``, ``rpiece_o``
     - out
     - ``sx_rpiece_t``
     - pieces to the host, ``fn`` the transfer's function
   * - ``data_aw_*``, ``data_w_*``
     - in, out
     - ``sx_host_ax_t``, ``sx_host_w_t``
     - data write bursts of ``sx_buf``
   * - ``cqe_aw_*``, ``cqe_w_*``, ``cqe_b_valid_o``, ``cqe_b_resp_o``
     - in, out
     - ``sx_host_ax_t``, ``sx_host_w_t``
     - CQE writes of ``sx_cpl`` with ``user`` set, and their responses
   * - ``msix_aw_*``, ``msix_w_*``, ``msix_b_valid_o``, ``msix_b_resp_o``
     - in, out
     - ``sx_host_ax_t``, ``sx_host_w_t``
     - MSI-X writes of ``sx_irq`` with ``user`` set, and their responses
   * - ``host_req_o``, ``host_rsp_i``
     - out, in
     - ``host_req_t``, ``host_rsp_t``
     - host AXI4 master
   * - ``ev_valid_o``, ``ev_o``
     - out
     - ``sx_event_t``
     - events 6, 9 and 10
   * - ``fn_active_o``
     - out
     - logic [F]
     - a host request or transfer of the function is not finished (see
       Functions)
   * - ``idle_o``
     - out
     - logic
     - nothing in flight

Transfer flow
-------------

- Intake. Length 0, length over MDTS, an offset past MDTS (for command data),
  ``hmb`` set on a build without HMB, or a command transfer while no function
  is running or draining (no slot can be owned then) is answered
  ``SX_XFER_PROTOCOL``. An HMB access goes to ``sx_hmb`` as
  ``hmb_req`` in the cycle it is taken, so the intake waits for
  ``hmb_req_ready``. The intake writes the whole context word and waits in a
  cycle in which the splitter writes the context RAM.
- Ownership. Every other command request goes to ``sx_dma_owner`` with its
  slot and ``xid``, unless every function drains, and the result comes two
  cycles later with the slot's function. A request whose function drains at
  that point is answered aborted without a walk. An owned request of a
  function that does not drain queues its ``xid`` for one ``seg_req``. An unowned one is marked
  direct, with its pointer error flag set, and answered
  ``SX_XFER_PROTOCOL`` without a segment request. Every direct protocol
  answer (an intake fault or an unowned slot) raises ``SX_EV_FTL_PROTOCOL``
  with its tag and slot in the cycle the answer is first offered.
- Segment request. The queue head reads its context word, and the request
  fields (slot, offset, length, total) are held in a register while
  ``seg_req`` waits, because other readers move the RAM output.
- Segments. ``seg`` from ``sx_prp`` and ``hmb_seg`` from ``sx_hmb`` take turns
  into the splitter when both are valid.
- Splitter. One segment at a time, one piece per cycle. A piece ends at the
  host page, at the ``min(MPS, 512)`` block (to host) or ``min(MRRS, 512)``
  block (from host) and at the 4 KiB block of the SRAM address. Taking a
  segment reads the context's direction and SRAM cursor, which arrive in the
  next cycle and are kept in the splitter from then on. After a segment that
  is not the transfer's last, the cursor is written back in the next cycle,
  and no segment is taken in that cycle. A segment with ``error`` set never
  enters the splitter, and its kind and code are written to the context word
  in the next cycle. A bit bucket segment is cut like a data segment, one
  piece per cycle, but no piece is offered, so only the cursor moves.
- Exact reads. A piece from the host is cut once more so that its read asks
  for no byte outside it. A piece that reaches a beat boundary ends at its
  last one and is read as full-width beats. What is left, or a piece that
  never reaches a boundary, goes out as pieces of one narrow beat, each the
  largest power of two that fits and is aligned at its address. Each narrow
  piece has its own reorder slot, and ``sx_buf`` sees it as a one-beat piece
  whose bytes start at its lane. A transfer whose pieces start and end on
  beat boundaries gets no narrow pieces.
- Pieces. The splitter offers its current piece directly. To the host,
  ``rpiece`` goes to ``sx_buf`` and the context is queued for the B of that
  burst in the data write owner queue (below). From the host, the lowest free
  reorder slot is taken from a 32-bit free mask, ``wpiece`` goes to ``sx_buf``
  and the AR (ID = slot, address the first byte of the piece) waits in a
  one-entry hold register for the read mux. A new ``wpiece`` is
  offered unless its function drains, whatever the bus master enable, so a
  read that waits for its enable waits in the hold register where the read
  mux sees it. The slot offered with a ``wpiece`` is kept while it waits. ``wdone`` frees the slot.
  A piece counts as pending from the cycle ``sx_buf`` takes it.
- Answer. A context answers when its last segment is split and no piece is
  pending. The picked context reads its word, and the answer leaves the cycle
  after that read from a register, so ``done`` stays stable while the FTL
  holds it. The context is freed when the answer is taken. A direct answer (no
  segment request) is a protocol error when intake found a fault or the slot
  was not owned, and aborted otherwise. Other answers are aborted, else
  pointer error, else host error, else OK. A fault segment of kind
  ``SX_SERR_DATA`` gives a host error. On an HMB transfer any other fault
  gives a protocol error, with no event from ``sx_dma``. ``slot_err`` leaves
  in the same cycle as the answer, never with a direct answer and never for an
  HMB transfer. An aborted answer after a segment request records Command
  Aborted due to SQ Deletion in the slot. ``hmb_done`` pulses after the answer
  of a transfer that went to ``sx_hmb``.

Functions
---------

The client build serves eight PCIe functions and the boot build one. With
one function every function field is zero, and the unit behaves as in release
1.0 apart from the bus master enable rule below.

- Function of a slot. ``sx_dma_owner`` keeps the function of the last set of
  each slot: a descriptor writes ``own_cmd_fn_i``, a mailbox entry
  ``held_set_fn_i``. Both can come in one cycle for two slots, so each
  writes a RAM of its own (256 x 4 bits, folded into one
  ``fakeregfile_32x46`` each), and a flop per slot records which of them set
  the slot last. The check reads both RAMs with the ownership bit, and a set
  in the request cycle is forwarded. The boot build has none of this.
- Function of a transfer. A command request learns the function of its slot
  with the ownership result, two cycles after it is taken, and an HMB request
  is the PF's (function 0) at the same point. Direct answers of the intake
  (protocol faults, and every request while every function drains) get no
  function. ``sx_dma_flags`` keeps the function of each context in flops.
- ``user``. Data reads and writes carry the function of the segment
  (``sx_seg_t.fn`` from ``sx_prp``), through the splitter, the hold register
  and ``rpiece_o.fn`` to the AW of ``sx_buf``. HMB segments are forced to
  the PF whatever their ``fn``. SQE, list, HMB descriptor, CQE and MSI-X
  requests arrive with ``user`` set and keep it.
- Request counts. ``sx_dma_mux`` keeps one 7-bit count per function. A read
  counts from the cycle a source hands it over until its last beat, from the
  host or local. The function of a host beat is read from a 64-entry table
  by read ID (64 x 16 bits, one ``fakeregfile_32x46``), written when the AR is
  taken, and the count falls two cycles after the last beat. A write burst
  counts from its pick until its B, which returns in issue order with its
  function from the write response owner queue. A transfer context counts
  from the cycle after it learns its function until its answer is taken.
  Reads, bursts and contexts of one function reach 105 at most.
- ``fn_active_o[f]`` is high while the count of f is not zero, while any
  source offers a request of f, in the cycle in which a request of f learns
  its function, and for every function in the cycle after any request is
  taken (its function is not known yet). It therefore covers every host
  request of f not issued or without its last response, every transfer of f
  in progress and, for f = 0, every HMB access.

Drain of one function
~~~~~~~~~~~~~~~~~~~~~

``ctl_i.drain[f]`` does for the requests of f what the release 1.0 drain did
for all of them, and the other functions go on:

- A command request whose function drains when its check ends, and an HMB
  request while the PF drains, is answered aborted without host access or
  walk, whether its slot is owned or not. Queued requests and the request
  register of f are answered aborted before they are offered to ``sx_prp``.
- The splitter consumes the segments of f without pieces, an offered
  ``rpiece`` of f is withdrawn (``sx_buf`` takes none of a draining
  function), and a data read of f in the hold register is dropped with its
  reorder slot. Each marks its transfer aborted.
- A read of f at the SQE, list or HMB source is taken and answered with
  ``len + 1`` local SLVERR beats in cycles without a host beat, from a drop
  register beside the AR stage, so the AR stage serves other functions
  meanwhile. A second such read waits at its source until the drop register
  is free.
- A write burst of f is picked and dropped, its W beats are taken and its B
  is answered locally with OKAY in issue order. A dropped data burst marks its
  transfer aborted.
- Requests that the mux took before the drain began are shown in the next
  cycle as usual and finish, and so do pieces taken before it. A B in the
  drain of one function keeps the outcome of its data. A ``wdone`` of a
  piece of f marks its transfer aborted, because ``sx_buf`` skips the SRAM
  write of every piece of f whose SRAM AW has not risen. A drain of every
  function marks every piece that ends in it aborted, as in release 1.0.
- ``ctl_i.clear[f]`` clears nothing here. The ownership table is cleared
  when every function clears at once (or ``clear`` with ``ctl_i.all``),
  because the table keeps no function per slot in flops. The drain of one
  function ends only when f holds no slot, so by then every slot of f has
  left the table through its owner's handshake: a kind-0 completion, a
  firmware answer, or the drain release of an admin slot (see Ownership
  table).

Bus master enable
~~~~~~~~~~~~~~~~~

No request is shown on the host port while ``pcie_i.bus_master_en`` of its
function is low, on both builds:

- The read mux takes a source's read only while its function has the enable
  or drains, and the write mux picks a burst on the same condition. A
  request of a function with the enable low and no drain stays at its
  source, and the other sources are served past it.
- A request that the mux took in the cycle before its enable fell is never
  shown. A read moves to the drop register at once and gets its local SLVERR
  beats, and a write burst is dropped with a local OKAY. This is the only
  case in which a request is discarded outside a drain. A dropped data
  burst marks its transfer aborted, and the splitter skips the pieces of
  that transfer that are not yet offered. A piece already offered stays
  offered until ``sx_buf`` takes it, or until the drain that follows
  withdraws an ``rpiece``.
- A request of a function with the enable low and no drain, at a source or
  caught in a stage, raises ``SX_EV_BUS_MASTER`` with ``fn`` and information
  bit 0 set for a write. ``sx_regs`` sets CSTS.CFS from it and ``sx_ctl``
  then raises ``drain[f]``, which discards the waiting requests with no
  further event. The event is raised once per function until its drain. One
  event waits at a time, the lowest function first, and a read wins when
  both wait in one cycle. Events 6 and 9 go first on ``ev_o``.
- A function with the enable low and nothing to issue raises nothing.

Until the drain begins, other functions' requests behind the waiting one in
the same source queue wait as well: the hold register of data reads, the
staging order of ``sx_buf`` and the queues of ``sx_sqf``, ``sx_prp``,
``sx_cpl`` and ``sx_irq``. The AR stage and the write mux never hold such a
request.

Context table
-------------

The 16 contexts keep their fixed fields in one ``sx_ram_1r1w`` of 16 words
(3 ``fakeregfile_32x46``, 552 bytes on both builds). Flags that several
events change in one cycle stay in flops: busy, split done, direct answer,
aborted, host error, pointer error, the 6-bit count of open pieces and the
context's function with a known bit. A
direct context takes no segment, so its pointer error flag marks a request
whose slot was not owned. No context has more than 32 pieces open, because
an ``rpiece`` needs room in the 32-entry data write owner queue and a
``wpiece`` a free reorder slot.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - written
     - read
   * - tag, slot, direction, HMB, protocol fault
     - 8, 6 or 8, 1, 1, 1
     - intake
     - answer (tag, slot, HMB, protocol), splitter (direction)
   * - offset, length, total
     - 18, 19, 19
     - intake
     - segment request
   * - fault kind and code
     - 2, 8
     - cycle after a fault segment
     - answer
   * - SRAM cursor
     - 32
     - intake, write-back after a segment
     - splitter

The write port serves the cursor write-back, then the fault write, then the
intake. The read port serves the splitter, then the answer, then the segment
request. A reader that loses asks again in the next cycle. The splitter never
waits, so the segment request and the answer can be delayed only by segment
takes, at most one in two cycles.

Data write owner queue
----------------------

``sx_dma_piece`` queues the context of every ``rpiece`` that ``sx_buf``
takes and hands each host B back to the context at the head. The queue has
32 entries and is an ``sx_fifo_ram``. Its 4-bit word is widened by
``sx_ram_width`` to 32 bits, so the 32 x 32 RAM reaches the 1,024 bits from
which the wrapper places a macro (one ``fakeregfile_32x46``, 184 bytes).
The two-entry flop head of ``sx_fifo_ram`` hides the RAM read latency, so a
B is matched to its owner in the cycle it arrives. This is the only write
owner queue of the unit in a RAM. The write response owner queue of
``sx_dma_mux`` stays in flops (see Host master).

Ownership table
---------------

``sx_dma_owner`` keeps one bit per command slot in flops, 256 on the client
and 64 on boot, below the 1,024 bits from which a table goes into RAM. Five
handshakes update the table in their own cycle. A kind-0 descriptor taken on
the FTL command stream and the ``held_set_valid_o`` report of ``sx_adm``,
both passed in by ``sx_nvme``, set the slot's bit. A kind-0 completion taken
at the FTL completion input of ``sx_dma`` and ``held_clear_valid_o`` clear
it. The two ``sx_adm`` reports come from flops, one cycle after the entry's
last beat and one cycle after the answer is taken. The first marks the cycle
in which firmware starts holding the slot. Firmware stops holding it in the
cycle its answer is taken, a cycle before the second report, so the check
applies that report to the request of the cycle before as well. A set and a
clear of one slot in one cycle leave it set, which the FTL and firmware cannot
cause. A ``ctl_i.clear`` pulse of every function at once clears the table,
and handshakes in that cycle are dropped with it. The slot function tables
are written whatever the clear.

The fifth handshake is the drain release. When firmware writes the reset
release of a draining function (FN_CTRL[1], FW_CTRL[1] for the PF),
``sx_adm`` gives every admin slot that firmware holds or has parked for it
back to ``sx_sqf`` on ``release``, one slot a cycle, with no answer and so
no ``held_clear``. ``sx_nvme`` passes ``release_valid && release_ready``
and ``release_slot`` to ``sx_dma``, and the slot's bit is cleared in that
cycle. ``release_slot`` is the same slot index as the table's. We clear on
the release rather than on ``ctl_i.clear[f]`` because the table keeps no
function per slot in flops, and keeping one would cost about 8,000 cells on
the client.

A release wins over a set of the same slot in its cycle, because the slot
goes back to the free list. The two never meet: ``sx_adm`` releases a held
slot only for a function whose drain was acknowledged, and an entry of a
draining function never enters the mailbox, so its held bit and the set
report are older than the release. ``a_release_not_set`` in
``sx_dma_owner`` checks this. A request of a released slot taken during the
drain is still answered aborted, because the slot function tables
still name the draining function.

For a request taken in cycle T the check runs in two stages:

- T+1 picks the slot's bit in each group of 64 slots, with one 64-to-1 pick
  per group. The table then holds every handshake up to and including T, so
  a set in T makes the slot owned and a clear in T makes it not owned. The
  registered slot is also compared with the ``held_clear_valid_o`` report of
  T+1, which belongs to an answer taken in T, and a match makes the slot not
  owned. No other later handshake counts. Firmware answers only a slot it
  holds, so this report never meets a set of the same slot in T.
- T+2 picks the group (the client has four) and gives the result.

The handshake inputs come from ports of the block (``ftl_cmd_ready_i``,
``ftl_cpl_valid_i``, ``ftl_cpl_i``) through one slot decode into the table
flops, with no register in between, because registering them would need the
same compare against the request again.

An owned request enters the segment queue in T+2, so the check adds two
cycles to every transfer, against hundreds of cycles of host latency. SVAs
in ``sx_dma`` (``a_walk_owned``, ``a_piece_owned``, ``a_unowned_only``)
rebuild ownership from the five handshakes without the pipeline and check
that no request judged unowned by it reaches ``seg_req`` or takes a piece,
and that no request it judges owned is refused.

Area and timing
---------------

``make synth TOP=sx_dma`` and ``make sta TOP=sx_dma`` give these figures.
Cells exclude the macros, and slack is the worst setup slack at the slow
corner. The worst paths are port paths with the input and output delays of
``syn/constraint.sdc``: on the client the AR valid of the host port, which
depends on the bus master enable of the request's function, and on boot
``fw_answer_slot_i`` to ``fw_answer_open_o``. Inside the unit the worst
endpoint has 989.3 ps (client, the segment queue count) and 1,092.5 ps
(boot). The client row includes the drain release input, which adds 349
cells (20,379 without it). The boot row was measured before that input and
has not been run again.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - flops
     - macro bytes
     - slack (ps)
   * - client
     - 20,728
     - 2,536
     - 1,656
     - 339.6
   * - boot
     - 13,804
     - 1,854
     - 920
     - 764.7

The functions cost the client build 3,288 cells, 392 flops and four
``fakeregfile_32x46`` (736 bytes): the two slot function tables, the read ID
table and the write response owner queue, which moved from flops into a
macro. The client build is over the unit's budget of 17,000 cells, and the
boot build is over its 11,000 as in release 1.0.

Completion gate
---------------

We keep the gate in ``sx_dma`` rather than in ``sx_cpl``, because only
``sx_dma`` knows which requests are open. The FTL completion port of the
block enters ``sx_dma_hold``, and ``sx_cpl`` takes its FTL completions from
the gate. ``sx_dma`` takes the ownership clear of a kind-0 completion from
the handshake at its own input.

- Open requests. Each context keeps a flag and a copy of its slot in flops.
  The flag is set when a request that passed the intake checks outside a
  drain of every function is taken, and cleared when its answer is taken.
  HMB requests never set it. A request found not owned stays open until its
  answer, which costs nothing because it never touches the host, and so does
  a request answered aborted for the drain of its own function.
- Input stage. In the cycle a completion is taken, its slot is compared with
  the 16 open contexts, and the completion enters a one-entry stage with the
  set of matching contexts. The stage drops contexts from that set as their
  answers are taken. A kind-0 completion with a non-empty set is held, any
  other completion passes to ``sx_cpl`` from the stage in the next cycle.
  The stage adds one cycle on the way from the FTL to the CQE.
- Park table. A held completion takes the lowest free of 16 entries and
  writes its slot and status into an ``sx_ram_1r1w`` (grown to 32 words of
  32 bits, one ``fakeregfile_32x46``). Every context still in its set is
  marked as waited for, with the entry number. When the answer of a waited
  context is taken and no other waited context has the same entry, the
  entry becomes ready. A round-robin pick reads one ready entry at a time,
  and the completion goes to ``sx_cpl`` from a register two cycles later. A
  released completion goes ahead of the stage, except over a completion the
  stage already offers, which keeps the output until ``sx_cpl`` takes it.
- Second completions. A completion whose set meets a context that is
  already waited for is dropped with event 9 and bit 15 set, because a
  context records one entry only. This happens only when the FTL sends a
  second completion for a slot.
- Event 9. A held or dropped completion leaves its event in a one-entry
  register, which the answer event 6 passes. The stage waits while that
  register is full and event 6 leaves, so no event is lost and the stream
  waits at most one cycle per event 6 (one every 4 cycles at most). The
  wait comes from registers only (event 6 leaves from a flop of
  ``sx_dma_answer``), so it adds no same-cycle path from ``ftl_done_ready_i``
  to ``ftl_cpl_ready_o``.
- Firmware answers. The slot of the answer at the head of the mailbox
  answer queue is compared with the 16 open contexts. ``sx_nvme`` keeps the
  answer from ``sx_adm`` while any of them matches, so its CQE never passes
  the writes of that request. A request taken in the same cycle is not
  compared, so ``fw_answer_open_o`` comes from flops and no FTL input
  reaches ``sx_adm`` or ``sx_regs`` in the same cycle. That request is open
  from the next cycle and holds the answer from then on. When the answer is
  taken in the request's cycle instead, the ownership check sees the clear
  report in T+1 and the request is answered 4 with event 6.

Sixteen entries always suffice without waiting for an answer. A completion
that needs an entry has a context in its set that is not waited for, so at
most 15 entries wait for answers, and the others are ready and leave
through ``sx_cpl`` without the FTL. The stage therefore waits only for
``sx_cpl`` or the event register, and never for a transfer answer.

The transfer answer writes the slot error (``slot_err``) into ``sx_cpl`` in
the cycle the answer is first offered, and a held completion reaches
``sx_cpl`` at least 3 cycles after the answer is taken, so a host error or
an aborted answer is in the slot before the CQE is built. ``sx_cpl`` frees
the slot after the CQE, so the slot cannot be dispatched again while a request
of it is open. Delete I/O SQ waits on the freed slots and so on the held
completions. In a drain the open requests are answered aborted or finish,
and the held completions are then passed on and discarded by ``sx_cpl``.
The gate is part of ``idle_o``, so a drain cannot end with a completion in
it.

The SVA ``a_no_cqe_over_open_transfer`` at the end of ``sx_dma`` rebuilds
the owned open requests from its shadow ownership table, independently of
the gate, and checks that no kind-0 completion enters ``sx_cpl`` while one
of them has its slot. ``sx_cpl`` builds a CQE only from a completion it has
taken, so this covers every CQE and the MSI-X message after it.

``a_no_answer_over_open_transfer`` does the same for firmware answers of owned
requests. ``sx_dma`` does not see the answer handshake, so the check runs in
the next cycle, when ``own_mbx_answer_valid_i`` clears the slot. No owned
request of the slot may then be open, and none may have had its transfer
answer taken in the cycle before. A request taken in the answer's cycle is
left out, because the answer takes the slot back and the ownership check
answers that request with a protocol error. The property holds only behind the
gate in ``sx_nvme``, and the unit testbench therefore releases a slot at
random only after a cycle in which no request of it was open.

Host master
-----------

SQE reads win over list reads, then HMB descriptor reads, then data reads,
through one registered AR stage, so an SQE read on an idle bus reaches the
port one cycle after it is offered. The pick skips a source whose function
has the enable low and does not drain, and a source whose function drains
goes to the drop register instead of the stage. Read data is registered once
and flagged by ID class. Writes take one whole burst at a time, round robin
over data, CQE and MSI-X, all on ID 0, again skipping a source whose
function has the enable low and does not drain. The AW goes through a
registered stage. W beats pass from the locked source to the port once the
AW has been taken, with the port's ``w_ready`` as the source's ready, so each
source must drive W from a register. The source, the function of each burst
and whether it was dropped are queued in the write response owner queue, and
B responses are handed back in that order. The queue holds 32 entries, in an
``sx_fifo_ram`` padded to one ``fakeregfile_32x46`` on the client and in an
``sx_fifo`` of flops on boot. A burst is picked only while that queue has
room.

Drain
-----

The drain of every function at once works as in release 1.0, and the drain
of one function as given under Functions. New and queued transfers of a
draining function are answered aborted without host access, and so is a
held segment request that was not yet offered. Segments already requested
are consumed without pieces. An unoffered piece is dropped, and an offered
``rpiece`` is withdrawn because ``sx_buf`` stops taking them. An offered
``wpiece`` is still handed over, so the handshake stays legal. The held data
read is dropped and its reorder slot freed here, and every write burst not
yet picked is taken and dropped with a local OKAY response, so CQE and MSI-X
sources also see their bursts finish. Both happen whatever the bus master
enable. A ``wdone`` in a drain of the piece's function marks its transfer
aborted, and in a drain of every function so does a B.

A read of a draining function at a source, and a read caught in the AR stage
by its enable falling, moves to the drop register. The mux answers it with
``len + 1`` local beats on its ID, each with SLVERR and the last flagged, in
cycles without a host beat. The AR stage is free meanwhile. Every class then
sees its read end as it would after a host error:

- ``sx_sqf`` counts the beats against the oldest read of their ID, and each
  read closes and returns its tag after its own number of beats. Entries that
  had not started get no slot in a drain.
- ``sx_prp`` counts the beats against the walker context and ends its list
  read on the last one.
- ``sx_hmb`` leaves ``ST_WAIT`` on the beat and answers its request aborted.
- A data read reaches ``sx_buf`` as SLVERR beats, handled like a host read
  error.

Reads in flight are covered by these idle signals:

- SQE reads by ``sx_sqf`` (a fetch tag stays held until after its read's
  last beat).
- HMB descriptor reads by ``sx_hmb`` (``ST_WAIT``).
- Data reads by ``sx_dma`` (a reorder slot returns to the free list only
  with its ``wdone``).
- Any read held in the AR stage or owed local beats by ``sx_dma`` through
  the mux.

For list reads the idle of ``sx_prp_lines`` counts only reads not yet handed
to the mux, but ``sx_prp`` is not idle while any context has a list read out,
until its last beat. ``fn_active_o`` counts every read of a function until its
last beat, host or local.

Hazards and gaps
----------------

- A piece counts as pending, and split done is set by its last piece, in the
  cycle ``sx_buf`` takes it, so no answer can pass an offered piece.
- The splitter holds one segment. A write transfer short of reorder slots
  stalls read segments behind it until a slot is freed.
- Each segment that is not its transfer's last costs one cycle of cursor
  write-back, and a segment request and an answer each wait one cycle for
  their context read.
- Ownership is checked once, at intake. A completion that the FTL sends
  while a request of the slot is open does not stop that request, but its
  CQE waits in the completion gate until the request has answered.
- A local beat may fall between two host beats of a burst on another ID, as
  AXI read interleaving allows. Every read class counts beats per ID.
- A read or burst that the mux took before a drain of its function began is
  shown in the first cycle of the drain and finishes.
- A data read caught in the AR stage by its enable falling is answered with
  SLVERR, so its transfer answers a host error, or aborted only in a drain of
  every function. In the drain of one function, pieces read from the host
  before it are still written to data SRAM, because only the drain of every
  function stops SRAM writes. The transfer answer waits for that write.
- A request of a function with the enable low waits at its source until the
  drain of the function. Requests of other functions behind it in the same
  source (the data hold register, ``sx_buf`` staging, ``sx_sqf``,
  ``sx_prp``, ``sx_cpl`` and ``sx_irq``) wait as long, which is the few
  cycles from event 10 to ``drain[f]`` in the block.
- The drop register holds one read. A read of a draining function waits at
  its source while another is owed local beats, which take only cycles
  without a host beat.
- The ownership table is cleared only when every function ends its drain at
  once. Admin slots that firmware gives up with FN_CTRL[1] get no
  ``held_clear`` report, so after the drain of one function they stay marked
  owned here until they are set again. A firmware transfer request naming
  such a slot is then served instead of refused.
- A request whose slot was never set reads a function from the RAM that was
  never written. Such a request is not owned and is answered without host
  access, but it counts for that function in ``fn_active_o`` until its answer
  is taken, and the RAM content is unknown in gate-level simulation.
- A request taken within two cycles before the drain of its function begins
  is answered aborted without a walk even if its slot was not owned, and
  without event 6. A request taken in a drain of its own function (and not of
  every function) is open for the completion gate until its aborted answer
  is taken.
- Events 6 and 9 carry function 0.

Verification
------------

``dv/unit/dma`` checks every piece and answer against a split model, with
host read and write errors, pointer errors, protocol faults, aborted and bit
bucket segments and CQE bursts in the write mux. Pointer errors are PRP
offset faults and code faults as an SGL walker gives them, whose status
code is drawn at random with 0x04, 0x07 and 0x08 made frequent. The slot
error of each answer is checked against the answer (kind and code of the
fault, Data Transfer Error, or Command Aborted due to SQ Deletion after a
segment request) and never inferred from its code, and a run fails unless
code faults of each of these three codes and of another code were answered. For 400 transfers the
write responses come 300 to 600 cycles late, and the test requires that the
32-entry data write owner queue fills. HMB transfers go to a segment model
that stands in for ``sx_hmb``, and the testbench checks that the two segment
sources take turns when both wait, that HMB faults map to protocol and host
errors with no slot error, and that every HMB transfer handed out gets one
``hmb_done``.

The same testbench drives random ownership handshakes, some of them for the
slot of the request on offer or of the one just taken, and predicts
ownership from them. A request for an unowned slot must get no segment
request and no piece, answer with a protocol error and raise its event.
Directed cases at the start cover a slot never owned, a slot completed three
cycles before and asked for the same range again, each of the four
handshakes in the request cycle and the release in the cycle after, and a
firmware answer at the head of its queue in the request cycle, taken then or
left waiting.

A directed drain release case follows. The last function holds an admin
slot and a descriptor slot, and on the client the PF holds an admin slot.
In the drain of that function a request of its admin slot must answer
aborted, the FTL completes the descriptor and the admin slot is released on
``own_mbx_release_valid_i``. After ``ctl_i.clear`` of the function, requests
of both of its slots must answer with a protocol error, raise event 6 and
get no segment request, and a request of the PF slot must be walked and
answer with success. The random handshakes include no drain release.

The ownership clears are sent as completions on the FTL completion port,
with a serial number in the status field, and the gate output is taken with
a random ready. The model holds a kind-0 completion when a request of the
slot was taken in an earlier cycle, passed the intake checks and has not
been answered. It checks that held completions raise event 9 in order, that
passed completions keep their order, that a held one reaches ``sx_cpl`` only
after every such request has answered, and that no completion reaches
``sx_cpl`` while an owned request of its slot is open. Second completions
for a held slot and kind-1 answers are mixed in. Directed cases take a
completion 1, 2, 5 and 200 cycles after its request (512 bytes and 16 KiB)
with the FTL withholding its answers, and check 3 cycles from the answer to
``sx_cpl``. Further cases take a request and a completion of one slot in one
cycle (not held, 1 cycle to ``sx_cpl``), an answer and a completion in one
cycle (held, 4 cycles), two held slots, a completion that passes while
another is held and the FTL takes no answer, and a drain with a held
completion.

After the random run the testbench runs two drains of every function, one
with bus mastering on (begun with host reads outstanding and a data burst
queued behind another) and one with every enable turned off 200 cycles
before, while a data read waits for the mux. It checks that no request
reaches the bus after the drain (or its enable falls) except one already
shown or taken in the cycle before, that reads issued before it finish, that
transfers taken in the drain get no segment request and answer aborted, that
every transfer that lost a piece answers aborted, and that ``idle_o`` rises.
With the enables off, every function that has a data or SQE read waiting must
have raised exactly one event 10.

On the client build, descriptors and mailbox entries name random functions
from the start, segments carry the function of their slot, and HMB segments a
random one. The model gives each transfer the function of the last set of its
slot (the PF for HMB) and checks ``user`` on every data read and write, SQE
read and CQE on the bus and ``fn`` on every ``rpiece``. Every cycle, a
function with a counted transfer open, an SQE read not ended or a CQE without
its B must be active, and a function with nothing of its own in the model for
four cycles, while no request is in its first cycles and none is unowned,
must not be (both builds). SQE reads get their beats from the host model.
Three phases with traffic of every function follow:

- a drain of a random VF and then of the PF while the others run, each
  started and ended with the intake quiet for three cycles. Data reads of
  the function get no beats from before the drain until 20 cycles into it,
  and the drain waits until one of them is on the bus (at most 20,000
  cycles), so pieces of the function end in the drain. The transfers of the
  function must answer aborted where their data stopped, every transfer with
  a ``wdone`` in the drain of its function must answer aborted, its SQE read
  must be answered locally, its HMB requests (PF) never reach the HMB model,
  at least one transfer of another function must complete with success in the
  drain, and ``fn_active_o`` of the function must fall while the others run.
  The run must see at least one ``wdone`` in such a drain and one ``wpiece``
  of another function taken during it, and every ``wpiece`` must carry the
  function of its transfer;
- a random VF whose enable falls with its SQE read forced on offer. It must
  raise exactly one event 10, for a read, before its drain is started 20
  cycles later, none in the drain, and no request of it may reach the bus;
- a quiet case in which a CQE of one function waits with its enable low
  while an MSI-X write and an SQE read of another function go out and a third
  function with its enable low and nothing to issue stays silent. It must
  raise one event 10 for a write, and the drain of the function drops the CQE
  with a local OKAY and no event.

Directed cases at the end take an SQE read of a random function into the AR
stage and lower that function's enable in the next cycle, and do the same
with an HMB descriptor read of the PF. The read must never be shown, exactly
``len + 1`` SLVERR beats must return on its ID at once, and one event 10 for
a read must follow. The drain of the function then raises nothing. An SQE
read of a draining function and an HMB descriptor read while the PF drains
must be taken, never shown and answered with ``len + 1`` local beats without
an event. The testbench runs no list read and no MSI-X burst in its random
phases, and it does not measure the throughput targets.

``dv/unit/dma_hold`` drives ``sx_dma_hold`` alone through directed
same-cycle cases: a completion with no open request, a request taken in
the completion cycle or 1 or 2 cycles before it, an answer in the
completion cycle, second completions against the cycle of the hold check,
two held slots answered in consecutive cycles, a passing completion that
keeps the output, firmware answers against requests of their cycle, a new
request taken in the cycle the last open one answers, and a reset with a
completion held.
