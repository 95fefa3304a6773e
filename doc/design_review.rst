Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row gives a case they showed to fail, the
change made, and the test or run that now covers it. A row whose test does not
exist yet says so, and the case is in the known-issues list of the README.

The drain, Delete I/O SQ and CQ, Abort, SGL, HMB, weighted arbitration and
coalescing designs were reviewed the same way later, from the requirements,
the interface specification and the microarchitecture and unit notes, with no
RTL. Rows DR-17 to DR-30 are that round. Where the RTL turned out to handle a
case already, the row says so and names the test that now shows it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - Two grants in back-to-back cycles read the same CQ credit, free-slot
       count and fetch pointer. Two SQs sharing a CQ with credit 8 both get a
       batch of 8, so CQEs 9 to 16 overwrite entries the host has not read,
       and one SQ can fetch entries 0 to 7 twice.
     - high
     - ``sx_arb`` owns the free-slot, fetch-tag, CQ-credit and mailbox-room
       counters and updates them in the stage that checks them, with the
       fetch pointer. Other units return increments.
     - ``dv/unit/arb`` (model of the counters, shared small CQs), counter
       assertions in ``sx_arb``, top-level test ``dr01_shared_cq``
   * - DR-02
     - ``sx_cpl`` pops slot A and picks the same CQ again before the link
       read returns, so A's CQE is written twice. Or B is appended to a list
       whose only entry A is being popped, and B is lost with its slot.
     - high
     - A CQ leaves the pick while its link read is in flight. An append to a
       single-entry list being popped writes the head. A link read never
       meets an append to the same slot, because the append writes the
       tail's link and a link is read only for a head that is not the tail,
       so the RAM needs no forward.
     - Murphi model ``dv/model/sx_cpl_pipe.m`` (``make model``),
       ``dv/unit/cpl``, top-level test ``dr02_cq_burst``, ``make formal``
       (``cpl_once:prove``, assertion ``link_apart``)
   * - DR-03
     - An SQ fetch at index 60 with a batch of 8 reads 512 bytes across a
       4 KiB boundary, and with MRRS of 128 bytes a 512-byte read is illegal.
     - high
     - The batch is also limited by the entries to the next 4 KiB boundary
       and by MRRS / 64.
     - ``dv/unit/arb``, top-level test ``dr03_sq_page`` with the host-memory
       burst checks
   * - DR-04
     - The admin tail moves by 4 with a two-entry mailbox, so admin entries 3
       and 4 are lost or stall RREADY.
     - medium
     - Mailbox room is a counter in ``sx_arb``, taken at grant and returned
       when firmware takes an entry.
     - top-level test ``dr04_admin_burst``
   * - DR-05
     - A CQE fires vector v while the host clears its mask. ``sx_irq`` acts
       on a stale mask and either sets the PBA bit without a message or sends
       on a masked vector.
     - medium
     - ``sx_regs`` keeps the masks, function mask and PBA in flops and grants
       or pends in one stage. Address and data are read after the grant.
     - ``dv/unit/regs``, top-level test ``dr05_mask``
   * - DR-06
     - CC.EN is cleared while the FTL and firmware hold slots. All slots are
       freed at once, so a late FTL transfer for old slot 17 writes host
       memory under a new command in slot 17.
     - high
     - Ordered drain: grants and dispatch stop, returning SQE fetches are
       dropped, the FTL gets an abort-all and returns every slot, firmware
       releases admin slots, and CSTS.RDY falls when every slot is free and
       the bus is idle.
     - top-level tests ``dr06_ftl_held`` (every slot held by the FTL and
       firmware, abort-all answered 500 cycles late, CC.EN set again while
       RDY is still 1), ``drain_enable`` and ``model_drain_waits_for_slots``,
       with the host-memory model failing any request after RDY reads 0
   * - DR-07
     - The transfer answer leaves at the last W beat. An SLVERR in the B
       response arrives after the CQE was built with success, so the error
       is lost or lands on the next command in the slot.
     - high
     - A transfer to the host answers only after every B response and
       carries the worst one.
     - top-level test ``dr07_late_slverr``
   * - DR-08
     - Bus master enable is dropped and then FLR is requested. Held writes,
       CQEs and MSI-X messages hang the drain or go out after the reset.
     - high
     - During a drain, unissued host requests are discarded and their
       transfers answered as aborted. Idle counts only issued requests.
     - top-level tests ``dr08_bme_flr`` (requests staged behind bus master
       enable low, then FLR) and ``bme_drain`` (the same with CC.EN clear)
   * - DR-09
     - A normal shutdown with an Asynchronous Event Request held by firmware
       never completes, and a coalescing timer fires after SHST = 10b.
     - medium
     - The flush acknowledgement names the parked slots. Shutdown fires
       pending coalesced vectors and disarms the timers, and waits for
       ``sx_irq`` to be idle.
     - top-level test ``dr09_shutdown_aer`` (AER parked, coalescing armed
       with a 3,000-cycle time, no message after SHST reads 10b, the parked
       slot collected by the next CC.EN clear)
   * - DR-10
     - PRP list line reads take bytes before PRP2's offset and past the last
       entry, and a prefetch crosses a list-page end into an unrelated page.
     - medium
     - Every list read is clipped to the entries needed and the list-page
       end, never prefetches across a page end and follows only the chain
       pointer.
     - ``dv/unit/prp`` (list-read bounds check), host-memory bounds check in
       the top-level tests
   * - DR-11
     - A doorbell adding 8 entries needs 8 slot pops and a deep minimum tree
       before the read, 16 to 18 cycles against the 12 allowed.
     - high
     - Only a slot count is taken at grant, slot numbers are bound as entries
       arrive, and the SQ-local batch terms are kept precomputed in flops.
     - top-level test ``lat_idle`` (doorbell to SQE read request)
   * - DR-12
     - An 8 KiB reorder buffer on the boot build carries 12 B per cycle at
       1.7 us of read latency, below its 16 B per cycle datapath.
     - medium
     - The boot build keeps the 16 KiB reorder buffer.
     - boot-build write throughput in ``perf_4k``

Second review
-------------

A second reading of the plan found four more cases (DR-13 to DR-16). Each
was settled in the specification before or while the units were built. Rows
DR-17 to DR-30 of the same table come from the later review of the drain,
delete, Abort, SGL, HMB, arbitration and coalescing designs described above.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-13
     - Identify goes to firmware through the mailbox, but data moves only on
       FTL transfer requests and the command table holds no length for admin
       commands, so Identify and Get Log Page could never return data.
     - high
     - The command table keeps PRP1 and PRP2 of admin commands. Firmware sends
       transfer requests for its admin slots on the FTL transfer stream, with
       the command's data length in ``total``, and answers after every
       transfer-done.
     - top-level test ``identify_data``
   * - DR-14
     - Two SQE fetches return interleaved beats (A0, B0, A1, B1). A parser
       with one partial entry joins B's first half to A's second half, so B's
       data lands on A's blocks.
     - high
     - ``sx_cmd`` and ``sx_adm`` keep partial fields per fetch tag until the
       entry's last beat. The host-memory model interleaves beats of
       different read IDs in every test.
     - ``dv/unit/cmd`` (interleaved tags), every top-level test
   * - DR-15
     - A CC.EN clear wipes the MSI-X masks, so after re-enable without
       reprogramming the table, vector 1 stays masked and I/O times out.
     - medium
     - A controller reset keeps the MSI-X table, masks and PBA, AQA, ASQ and
       ACQ. Only ``rst_n`` and FLR reset them.
     - top-level test ``msix_keep``
   * - DR-16
     - With a two-entry admin CQ, an Asynchronous Event Request that firmware
       holds takes the only CQ credit, so no later admin command is ever
       fetched.
     - high
     - Firmware parks such a command through MBX_PARK, which gives its admin
       CQ entry back. Its answer later waits in a side queue until an entry is
       free, so it never blocks other answers.
     - ``dv/unit/adm``, ``dv/unit/arb``, top-level test ``park_aer``
   * - DR-17
     - A drain starts while an HMB descriptor read (ID 52) is outstanding. If
       ``sx_hmb`` reported idle, RDY could fall with the read open and its
       late R beat would answer a miss after the next enable.
     - high
     - None needed in the RTL. ``sx_hmb`` stays in its wait state until the
       R beat, also in a drain, and its idle needs the idle state. The unit
       notes now say which unit's idle covers each read class in flight.
     - ``dv/unit/hmb`` (drain with the descriptor beat held for 200 cycles)
   * - DR-18
     - A read taken into the host AR register just before bus master enable
       falls is shown on the bus once a drain starts, with the enable still
       low. An endpoint that drops it never answers, so the drain hangs.
     - high
     - ``sx_dma_mux`` never shows a read while the enable is low. A read held
       at drain start is dropped there and answered locally with len + 1
       SLVERR beats on its ID, which every read class treats as a dropped
       read.
     - ``dv/unit/dma`` (held SQE and HMB reads at drain start), top-level
       tests ``bme_drain`` and ``dr08_bme_flr``
   * - DR-19
     - A head report of SQ 1 is still on its way when Delete I/O SQ 1
       completes and the SQ is created again. The stale report then sets
       head 8 on the new queue.
     - high
     - The delete waits while a read of the SQ is queued or in flight or a
       head report of the SQ is in the report stages (``del_fetch_busy`` of
       ``sx_sqf``).
     - ``dv/unit/sqf`` (directed case and an exact check in the random
       delete rounds), top-level test ``delete_sq_traffic``
   * - DR-20
     - A CC.SHN write was ignored while SHST was not 00b, and ``sx_ctl`` read
       SHN as a level. After a normal shutdown the host could not clear SHN,
       so the next enable started a shutdown at once.
     - high
     - Every CC.SHN write is stored. A shutdown starts only when SHN changes
       from 00b while no drain or shutdown is in progress. A request written
       with CC.EN, or while the enable waits for firmware, is held until
       CSTS.RDY rises, and one written while disabled shuts down the disabled
       controller (Shutdown requests in ``doc/interface.rst``).
     - ``dv/unit/ctl``, ``dv/unit/regs``, top-level tests ``shutdown_normal``,
       ``shn_with_enable``, ``shn_disabled``
   * - DR-21
     - A message taken by the mux one cycle before a CQE of its vector might
       be treated as covering that CQE, which would then get no message.
     - high
     - None needed. Worked cycle by cycle, the cover decision sees the
       message as queued only for CQEs written before it. The sampling cycle
       is now stated in the ``sx_irq`` note.
     - ``dv/unit/irq`` (message and CQE at offsets of -3 to +3 cycles)
   * - DR-22
     - Firmware sets HMB_CTRL[0] again while a disable is pending. The enable
       cancelled the disable, so the cache kept descriptors of the old list.
     - high
     - An enable waits until a pending disable has emptied the cache, with
       HMB_CTRL[1] high meanwhile. List register writes while HMB_CTRL[0] or
       [1] is set are ignored.
     - ``dv/unit/hmb`` (re-enable with accesses in flight)
   * - DR-23
     - A normal shutdown with one parked Asynchronous Event Request would never
       complete if ``sx_adm`` counted the parked slot as busy.
     - high
     - None needed. ``sx_adm`` idle ignores slots held or parked by firmware,
       and the shutdown ends when free and parked slots make up every slot.
       The rule is now in the ``sx_adm`` note.
     - ``dv/unit/adm`` (``parked_idle``), top-level test
       ``dr09_shutdown_aer``
   * - DR-24
     - The FTL's abort answers were not connected to ``sx_adm``, so every Abort
       would hang.
     - high
     - ``sx_cpl`` passes kind-1 answers to ``sx_adm`` in the top level.
     - ``dv/unit/cpl``, ``dv/unit/adm``, top-level test ``abort``
   * - DR-25
     - A kind-1 request already queued for the FTL when a drain starts is
       answered after the drain, and the late answer matches a new Abort in
       the same slot.
     - medium
     - An Abort entry whose request the FTL has taken waits for its answer in
       a drain, and ``sx_adm`` stays busy meanwhile.
     - ``dv/unit/adm`` (``abort_drain``)
   * - DR-26
     - An Abort entry matched by SQID and CID until the FTL answered, so a new
       command reusing the CID was killed too.
     - medium
     - An entry matches at most one command. A command that reuses the CID
       after the target completed, before the Abort was checked, can still be
       aborted (known issue).
     - ``dv/unit/adm``
   * - DR-27
     - An FLR from the disabled state could raise CSTS.RDY during its drain.
     - medium
     - None needed in the RTL (RDY keeps its value through a drain). The
       state table of the ``sx_ctl`` note was corrected.
     - ``dv/unit/ctl``
   * - DR-28
     - A drain after a completed shutdown could step SHST back from 10b.
     - medium
     - None needed in the RTL. The interface specification now gives SHST at
       the start and end of every kind of drain.
     - ``dv/unit/ctl``
   * - DR-29
     - The interface specification said both that an abrupt shutdown drops
       RDY and that RDY stays 1.
     - medium
     - The specification now says RDY stays 1 and no host request leaves once
       SHST reads 10b.
     - top-level test ``shutdown_abrupt``
   * - DR-30
     - CC.EN cleared and set again during an abrupt-shutdown drain could be
       lost.
     - low
     - None needed in the RTL. The drain latches the clear and ends disabled,
       then acts on the stored EN.
     - ``dv/unit/ctl``

Area redesign review
--------------------

The rework that moved state from flops into RAM was planned unit by unit and
each plan was reviewed before its RTL changed, by a reviewer who had no part
in it and read the requirements, the interface specification, the unit notes
and the plan, with no RTL. Units that missed their budgets were planned and
reviewed a second time. The fold of narrow tables in ``sx_ram_1r1w`` was
reviewed after it was written (DR-65 and DR-66). Rows DR-31 to DR-66 are
that round.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-31
     - The area plan for ``sx_cpl`` misses its own budget on both builds: about
       11,500 boot cells against 11,000 and 36,000 (29,000 with the per-CQ RAM
       step) client cells against 28,000, with no unit named to give the
       difference.
     - high
     - The per-CQ step became part of the plan in the form that could be
       built safely: the posted tail is derived from the turn queue and the
       I/O CQ heads moved into a RAM. The boot build ends at 8,681 cells.
       The client build ends at 34,883 cells, still over its budget, and is
       a known issue in the README. The rest needs the CID and SQID read
       from the command table of ``sx_cmd``, a change between units that is
       left open.
     - ``make synth TOP=sx_cpl`` on both builds
   * - DR-32
     - The client build is over its macro limit, and padding the 32-entry
       B queue of ``sx_cpl`` to 32 bits adds a 184-byte
       ``fakeregfile_32x46`` to it.
     - high
     - The B ring is padded to a macro only on the boot build. On the client
       it stays 32 x 19 bits in flops behind the same RAM wrapper. The client
       macro bytes of ``sx_cpl`` remain above its share because its five
       256-entry tables each take two 128 x 64 macros. This is left open.
       Later the admin CQ fields of the function build shrank to one
       ``fakeregfile_32x46``, and the client B ring took the 184 bytes freed,
       so the client macro total did not change.
     - ``make synth BUILD=client TOP=sx_cpl`` (the client macro total)
   * - DR-33
     - With the allocation moved a stage after the pop, a four-entry CQE
       queue fills while a CQE is still between the pop and the queue, and
       the next push is lost with its CQE when the host holds AW low.
     - medium
     - The allocation stays in the pop stage, so nothing sits between the
       pop and the queue. The pick counts the pop stage and the queue, and
       an assertion checks that no push finds the queue full.
     - ``dv/unit/cpl`` (AW and W backpressure, bursts on one CQ), assertion
       ``a_out_room``
   * - DR-34
     - A create and an allocation write of the per-CQ tail RAM meet on its
       one write port, because the create's holding register blocks the pick
       two cycles too late.
     - medium
     - The allocation tail stays in flops, so the case cannot arise. The RAM
       that was added (the host head) has one writer: a create sets a
       head-is-zero flop instead of writing it.
     - ``dv/unit/cpl`` (CQ delete and re-creation with doorbells),
       assertion ``a_head_found``
   * - DR-35
     - Moving the CQ size into the allocation RAM leaves the head doorbell
       check without it, so a wrapped head value is judged wrongly.
     - medium
     - The size stays in flops for the allocation and the doorbell check.
     - ``dv/unit/cpl`` (doorbells on wrapped CQs), top-level test ``wrap``
   * - DR-36
     - The CQE is built from RAM read data without a register between the
       RAM and the host write port and the SQ head lookup.
     - medium
     - Not a fault: the read data of the RAM wrapper is a registered output,
       which the architecture allows to be used directly. ``make sta`` gives
       ``sx_cpl`` positive setup slack on both builds (figures in the
       README).
     - ``make sta TOP=sx_cpl`` on both builds
   * - DR-37
     - A tick down-counter loaded with CFG_TICK - 1 changes the meaning of
       CFG_TICK = 0 from one tick per clock to 65,536 clocks.
     - low
     - Dropped. The tick counter of ``sx_irq`` is unchanged.
     - ``dv/unit/irq``, top-level test ``coal_time``
   * - DR-38
     - A to-host piece is pending from the cycle ``sx_buf`` takes it. If the
       owner of its burst were queued only when the mux picks the burst, an
       SGL read of 100 blocks of 16 bytes with late B responses could hold
       32 bursts on the bus and 64 more in staging, and a 6-bit pending
       count would wrap, so the transfer would answer before its data is
       written.
     - medium
     - No change to the bound. The owner is queued when ``sx_buf`` takes the
       ``rpiece``, and an ``rpiece`` is offered only with room in the
       32-entry owner queue, so staged pieces are counted there. From the
       host, a ``wpiece`` needs one of 32 reorder slots. The plan now states
       this, and assertion ``a_pending_bound`` checks that no context takes
       a piece with 32 already open.
     - ``dv/unit/dma`` (400 transfers with B responses 300 to 600 cycles
       late; the test requires the owner queue to fill), ``a_pending_bound``
       in every unit and top-level run
   * - DR-39
     - The answer reads tag and slot from the shared context RAM. If
       ``done`` were driven from the RAM output, a segment read while the
       FTL holds ``done_ready`` low would change the answered tag, and a
       context freed before the read returns could be taken by a new
       transfer whose tag is then answered.
     - medium
     - Not a fault of the design as built. ``done`` is a register loaded
       from the RAM output in the cycle the answer's read returns, and the
       context stays busy until the answer is taken, so no intake can
       write it in between. The plan now gives both cycles.
     - ``a_done_stable`` and ``a_answer_for_busy`` in ``sx_dma``, ``dv/unit/dma``
       (FTL answer back-pressure on every build)
   * - DR-40
     - Without the AW and W registers, a source's RAM output or address adder
       drives the host port through the write mux, against the rule that
       RAM outputs are registered before use.
     - medium
     - The AW register stays, because a source may build its address with
       an adder. Only the W register goes. Every W source drives W from a
       register (the ``sx_buf`` staging RAM's output register, ``sx_cpl`` and
       ``sx_irq`` flops), and the microarchitecture notes now require it.
       ``make sta`` on ``sx_dma`` times the W path from the source port to
       the host port with both port delays.
     - ``make sta BUILD=boot TOP=sx_dma`` and ``BUILD=client``, unit and
       top-level runs with the port's ``a_w_stable`` assertion
   * - DR-41
     - The ``sx_prp`` redesign keeps the per-context state (DPTR copy, list
       page, SGL cursor, positions) in flops, so the boot build stays about
       6,500 cells over its 12,000-cell budget, and the boot build as a
       whole has no other unit to take the difference.
     - high
     - Fixed in a second round. The walker has two contexts on the boot
       build and three on the client instead of four, which leaves the walk,
       the list-read clipping and the SGL checks as they were. ``make synth
       TOP=sx_prp`` gives 11,174 boot cells (was 17,882) and 21,655 client
       cells (was 26,936), with the macros unchanged at 880 and 920 bytes.
       The list buffer depth is kept at a power-of-two count of contexts,
       because its row address is context, line and entry. The review of
       this change found no fault.
     - ``make synth BUILD=boot TOP=sx_prp`` and ``BUILD=client``;
       ``perf_small`` and ``perf_4k`` on both builds; ``dv/unit/prp`` on both
       builds
   * - DR-42
     - With reuse decided by slot alone, a transfer for a slot the FTL no
       longer owns (nothing checks ownership on the transfer stream) loads
       the completed command's table word into a context. The next command
       bound to that slot then walks the old list page with the old lines
       and moves its data to the old command's buffers.
     - medium
     - Reuse also needs the DPTR to equal the context's kept copy, and CID,
       SQID, PRP or SGL, data direction and list entry count to equal the
       context's last command. ``slot_free`` and ``ctl.clear`` still drop
       the position. A command with the same DPTR, CID, SQID, direction and
       entry count as the completed one would still reuse its lines, but the
       case no longer arises, because ``sx_dma`` passes on only requests for
       slots that the FTL or firmware owns (DR-70) and ``slot_free`` drops
       the position before the slot is bound again.
     - ``dv/unit/prp`` (directed case: return the slot, send a transfer for
       it, bind a command with the same CID and a new list page, request
       the same offset; it fails with the compares removed)
   * - DR-43
     - The area plan for ``sx_regs`` and ``sx_sqf`` misses its budgets: about
       12,500 boot and 15,900 client cells against 8,000 and 11,000 for
       ``sx_regs``, about 7,500 and 14,000 against 7,000 and 10,000 for
       ``sx_sqf``, with no unit named to give the difference. The client
       MSI-X table of 65 entries doubles into a 128-deep macro pair (2,048 B)
       while the client build is over its 40,960 B.
     - high
     - Vectors 0 to 63 of the client table are in a 64-deep RAM
       (2 x ``fakeregfile_64x64``, 1,024 B) and vector 64 is in flops with
       the same registered read. The freed bytes pay for the ``sx_sqf``
       order queue and per-tag ring index in one ``fakeregfile_32x46`` each
       on the client too, so the two units hold 2,416 B on the client
       instead of 3,072 B. ``sx_sqf`` now meets its budgets (6,611
       boot and 9,954 client cells). ``sx_regs``
       stays over on both builds (12,696 boot, 17,639 client). Its rest is
       the firmware register file with its six-source event queue, the BAR
       slave and the controller registers, and closing it is a budget
       question left open.
     - ``make synth`` and ``make sta`` with ``TOP=sx_regs`` and
       ``TOP=sx_sqf`` on both builds, ``dv/unit/regs`` (every vector,
       vector 64 included, on the client)
   * - DR-44
     - The drain keeps a line in the RAM output of a bank while the aligner
       takes an older line, waits for SRAM W, or an incoming beat writes the
       bank. The one-port macro loads the old word of the written line in a
       write cycle and garbage when disabled, so the drain would write another
       slot's bytes to data SRAM.
     - high
     - No change to the plan. ``sx_ram_1p`` and ``sx_ram_1r1w`` register the
       macro output in the cycle after a read and show that register until the
       next read, so ``rdata_o`` holds through write and idle cycles. These
       flops sit inside ``sx_buf`` and are counted in its cells. A testbench
       now runs both wrappers on their macro branch against macro models that
       behave as described.
     - ``dv/unit/ram`` (the bank, descriptor and staging shapes of both
       builds), ``dv/unit/buf`` same-bank phase (lines through the skid
       register)
   * - DR-45
     - The area plan for ``sx_cmd`` and ``sx_adm`` gave no boot figure for
       ``sx_cmd`` against 8,000 cells, and left ``sx_adm`` at about 15,800
       client and 11,400 boot cells against 9,000 and 6,000.
     - high
     - Figures are given per step. ``sx_cmd`` meets its cell budget on both
       builds after the pipeline trim and the boot queue macros (7,879 client,
       7,032 boot), but its client macros still exceed 6,500 bytes. ``sx_adm``
       (14,741 client, 11,777 boot) cannot meet its budget while the admin entry
       data stays in flops, and a RAM there needs one more cycle of mailbox
       read latency in ``sx_regs``. That change and the remaining gap are
       open, and the README lists them.
     - ``make synth TOP=sx_cmd`` and ``TOP=sx_adm``, both builds
   * - DR-46
     - Delete I/O CQ found the SQs on the CQ by reading a per-SQ map one word
       per cycle, a loop that searches a RAM and holds the admin queue for up
       to 64 cycles.
     - medium
     - The CQ of each SQ and the count of created SQs on each CQ are two
       RAMs indexed by QID. A command reads both once, one cycle before its
       check, so Delete I/O CQ reads one count. Create I/O CQ zeroes the
       count, so values from before a clear are never read.
     - ``dv/unit/adm`` (Delete I/O CQ of a CQ in use, both builds),
       top-level ``delete_cq`` and ``queue_create_delete``
   * - DR-47
     - Removing the registered table response in ``sx_cmd`` while
       ``sx_prp`` drops its own copy of it would feed the table macro output
       straight into ``sx_prp`` arithmetic.
     - medium
     - ``sx_cmd`` keeps its registered response, two cycles after the
       request and valid only in its response cycle, and ``sx_prp`` uses it
       without a copy of its own.
     - ``dv/unit/cmd`` (table reader), top-level ``rw_multi`` and
       ``sgl_psdt``
   * - DR-48
     - A dispatch pick whose group pointer moves only after a pick stops
       when the pointed group is empty, and one that moves every cycle sends
       commands of one group at one per 16 cycles.
     - medium
     - The plan moves the pointer to the next group that has a pending slot.
       The pending-vector dispatch is not built in this round, and dispatch
       still pops a FIFO.
     - none yet, the design it applies to is not built
   * - DR-49
     - The I/O CQ credits move into a RAM with no reset. After a reset or a
       drain, Create I/O CQ 1 and an SQ on it read a credit word that was
       never written (or still holds the credit from before the drain), so
       the SQ is never fetched or is fetched past the CQ's free entries.
     - high
     - A CQ create writes size - 1 through the table's one write stage,
       waiting in a one-entry register while a credit return holds the port.
       A per-CQ zero flag, set by delete and by ``clear`` and cleared by the
       next write, makes an unwritten word read as 0. A new SQ starts with its
       credit flag set, and its first batch check reads the exact credit and
       broadcasts it, so no separate read at SQ set-up is needed.
     - ``dv/unit/arb`` from random initial state (CQs created after reset and
       again after ``clear``, two SQs on an eight-entry CQ), credit
       assertions in ``sx_arb_credit``, top-level ``queue_create_delete``,
       ``delete_sq_traffic``, ``cq_full_isolation`` and ``dr01_shared_cq``
   * - DR-50
     - With the fetch pointer update in the batch stage, one stage takes two
       RAM outputs through a forward mux, the five-way batch minimum, the
       credit check and subtract and then an add, a compare and a wrap for
       the new pointer, against one add or compare per stage.
     - medium
     - The new fetch pointer is computed and written in stage 2 and the exact
       count in stage 3. Both pointer writes (doorbell tail and grant fetch)
       leave from stage 2, and stage 1 forwards from the stage 2 write and
       from the write of the cycle before.
     - ``dv/unit/arb`` hazard sweep (a second doorbell at every offset around
       a grant) and back-to-back grants, ``sq_wrap_fetch``, ``dr03_sq_page``,
       ``make sta TOP=sx_arb`` on both builds
   * - DR-51
     - The boot build of ``sx_arb`` stays above its 6,000-cell budget, and no
       other boot unit has room to absorb the difference.
     - medium
     - Not fixed. After the RAM moves the boot build is 10,815 cells
       (from 11,458), given in the unit note and listed as a known issue in
       the README. The 8-deep tables stay
       flops inside the RAM wrapper, so moving them saves only read muxes.
     - ``make synth BUILD=boot TOP=sx_arb``
   * - DR-52
     - The plan took at most two events a cycle. With the queue empty,
       ``sx_sqf``, ``sx_cpl`` and ``sx_irq`` report host errors (events 3, 4
       and 5) in one cycle and event 5 is dropped with seven entries free.
       A beat that rings SQ 128 and CQ 128 in the cycle of an ``sx_arb``
       doorbell event loses the CQ head event. The plan also changed a
       passing test's model to fit.
     - high
     - The two-lane queue was withdrawn. The event queue keeps one write
       lane per source, so an event that finds room is never dropped, and
       the test keeps its model.
     - ``dv/unit/regs`` ``test_events`` and ``test_event_clear`` (both
       builds), model unchanged
   * - DR-53
     - The plan's own estimates leave ``sx_regs`` at about 10,800 boot and
       15,700 client cells against 8,000 and 11,000, with no donor unit, and
       about 3,000 client-only cells unexplained.
     - high
     - Not fixed. The client breakdown was measured (``sx_regs_fw`` 7,547,
       ``sx_regs_msix`` 5,567, ``sx_regs_bar`` 2,620, top 2,225). The
       client-only cells are the per-vector state of 65 vectors with vector
       64 in flops, and the CFG_IV_CD and HMB registers. The configuration
       registers are read every cycle by ``sx_cmd``, ``sx_prp``, ``sx_arb``
       and ``sx_irq`` and stay in flops. The gap is left to a budget
       decision.
     - ``make synth TOP=sx_regs`` on both builds
   * - DR-54
     - A second event lane written at the write pointer plus one without a
       room check overwrites the oldest entry when one entry is free.
     - low
     - Not applicable once the two-lane queue was withdrawn. The queue
       writes a source only when its rank is below the room counted for
       that cycle.
     - ``dv/unit/regs`` ``test_events`` (fills past eight entries)
   * - DR-55
     - After the second area round the client ``sx_cpl`` is still over its
       budget: about 34,600 cells against 28,000 and 7,168 bytes of macros
       against its share, with no budget move recorded.
     - high
     - Not closed. The result and parsed words land (34,250 cells, 7,168
       bytes of macros on the client). The rest of the gap is left open, with
       two routes inside the unit (DR-57, DR-58) and one
       between units (CID and SQID read from the command table of
       ``sx_cmd``). The client figures are a known issue in the README.
     - ``make synth BUILD=client TOP=sx_cpl``
   * - DR-56
     - An append can wait more than one cycle. Two transfer errors in a row
       and then a turn read hold an FTL completion for three cycles.
     - low
     - The bound is one cycle for each error write and one for each turn
       read. The assertion ``a_append_port_free`` states the rule. The unit
       test bounds the stalls of a burst by its CQE writes and fails unless
       an append is held by an error write and then by a turn read. An idle
       controller has neither, so these stalls add nothing to the idle
       latency (9 cycles, one of them in the input stage of the completion
       gate, DR-73).
     - ``dv/unit/cpl`` (burst bound, appends held by an error write and
       then a turn read), top-level test ``lat_idle``
   * - DR-57
     - The per-slot fields fit in 96 bits a slot (3,072 bytes) with the bit
       write mask, so the unit could reach 4,096 bytes of macros on its own,
       while the plan's layout needs 7,168 bytes.
     - high
     - Not built in this round. The layout needs a holding register for a
       third writer of the result word with a CQID forward, a holding
       register for the link write beside ``slot_info`` on a half-row word,
       and a pick held in turn-read cycles, which changes the pipeline model.
       It is left open with the client macro figure.
     - none yet (client macro bytes are a known issue)
   * - DR-58
     - The per-CQ allocation tail, phase, list head and list tail (about
       1,856 flop bits) fit in the spare bits of the head RAM, and they are
       most of the client cell gap.
     - high
     - Not built in this round. The move needs a pipelined pop, three writers
       of one word (pop, append, head commit), the DR-02 bypass and a forward
       into the doorbell check. It is left open with the client cell figure.
     - none yet (client cells are a known issue)
   * - DR-59
     - Padding the client B ring to a ``fakeregfile_32x46`` undoes the DR-32
       fix and adds 184 bytes to a client build already over its macro
       limit.
     - medium
     - The step was dropped at the time. The B ring took a macro on the
       client only once the admin CQ fields had freed one (DR-32).
     - ``make synth BUILD=client TOP=sx_cpl`` (the client macro total)
   * - DR-60
     - The plan split the client entry data into a 4 x 230 RAM and 104 flops.
       The wrappers place macros only from 1,024 bits, so the 920 bits would
       stay in flops with a registered read word, about 500 flops more than
       ``data_q``.
     - high
     - The entry RAM is 4 x 256 on the client build (6
       ``fakeregfile_32x46``, 1,104 bytes) and 8 x 128 on boot (3
       ``fakeregfile_32x46``, 552 bytes), with no flop slice.
     - ``make synth TOP=sx_adm``, both builds (client 1,551 flops, boot 1,222,
       against 2,300 and 1,972 before)
   * - DR-61
     - The plan counted the entry RAM against the 1,024 bytes of ``sx_adm``
       on the client build, which the SQ-to-CQ map and the per-CQ count
       already fill with 2 ``fakeregfile_64x64``.
     - high
     - Not fixed. ``sx_adm`` holds 2,128 bytes of macros on the client build
       (``make synth TOP=sx_adm``), 1,104 over its share. The two map RAMs
       are read at different addresses in one cycle, so they cannot share a
       word as they are. A budget move or a merged map is left open, and the
       README lists the excess.
     - ``make synth BUILD=client TOP=sx_adm``
   * - DR-62
     - With 272 capture flops for the create fields, ``sx_adm`` still misses
       both cell budgets (estimated 7,300 to 9,900 boot and 10,400 to 13,000
       client cells against 6,000 and 9,000).
     - high
     - Partly fixed. ``make synth TOP=sx_adm`` gives 7,213 boot cells (from
       11,777) and 10,641 client cells (from 14,741). The capture flops
       remain. Loading the ``sx_adm_queue`` field register through the RAM
       read port would remove them but needs a mailbox-read signal from
       ``sx_regs``, and it is not built. The README lists the miss.
     - ``make synth TOP=sx_adm``, both builds
   * - DR-63
     - With a flop slice beside the client RAM, dwords 7 and 15 mix two
       entries when a pop meets the read.
     - medium
     - Gone with DR-60, as there is no flop slice. Every bit of a dword comes
       from the registered RAM word of the cycle before.
     - dv/unit/adm (both builds, pops in every read cycle), park_aer,
       identify_data
   * - DR-64
     - The plan named MBX_HEAD as the pop register, claimed a changed pop
       outcome, and did not list the two documents whose
       ``mbx_rd_data`` contract changes.
     - low
     - The pop register is MBX_POP and every pop timing gives the same
       dword as before. ``doc/microarchitecture.rst``, ``doc/units/sx_adm.rst``
       and ``doc/units/sx_regs.rst`` give the one-cycle latency.
     - dv/unit/regs (its mailbox stand-in answers one cycle after the index;
       a copy of ``sx_regs_fw`` that answers at once fails it), dv/unit/adm
       (the index is scrambled after every clock; a copy of ``sx_adm`` that
       selects the dword by the current index fails it)
   * - DR-65
     - A 64 x 14 table (896 bits) stays below the 1,024-bit macro threshold,
       so the plan's claim that it folds into one ``fakeregfile_32x46`` was
       wrong, and the RAM testbench's fold check passed on the flop path.
     - medium
     - The claim is dropped. The testbench now folds 512 x 8 (by 8) and
       256 x 30 (by 2) on the macro path and fails unless both use a macro
       and a fold.
     - ``dv/unit/ram``
   * - DR-66
     - The pick minimized footprint while the SRAM limit counts capacity: a
       256 x 8 queue took one ``fakeregfile_64x64`` (512 bytes) where two
       ``fakeregfile_32x46`` hold it in 368.
     - low
     - The 1R1W pick ranks by macro bits first and footprint second.
     - ``make synth BUILD=client`` (macro list), ``dv/unit/ram``

Later changes
-------------

Rows DR-67 to DR-87 cover changes made after the area rework: the BAR0
write hold of ``sx_arb``, the slot ownership check of transfer requests and
the completion gate in ``sx_dma``, the event of that gate, the firmware
answer hold, the FTL same-cycle check of ``make elab``, the Abort SQID
limit and the MSI-X release outside operation. Some
of them are faults in the notes or the testbench rather than in the design
(DR-72, DR-73, DR-77). A row of severity none gives the worked cases that
showed no fault, with the tests that now cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-67
     - Under the BAR0 write hold a Create I/O CQ waits in the credit table of
       ``sx_arb`` for as long as a fetch pick is held off. Two Create I/O CQ
       commands fetched in one batch reach it two cycles apart, the second
       overwrites the first, and the first CQ keeps a credit of zero, so its
       SQs are never fetched. Two CQ head doorbells in a row lost the create
       the same way before the hold.
     - high
     - ``sx_arb`` gives ``sx_adm`` a ready for CQ set-ups, low while a create
       waits, and ``sx_adm_queue`` holds Create and Delete I/O CQ until it
       rises. No set-up can arrive while a create waits.
     - ``dv/unit/arb`` (two creates two cycles apart under the hold and under
       back-to-back head returns, failing on the earlier RTL),
       ``dv/unit/adm`` (ready held low after each create), assertions
       ``a_create_not_waiting`` and ``a_config_spacing``, top-level test
       ``queue_create_delete``
   * - DR-68
     - While WREADY is held, a BAR0 read whose AR follows a write's AW can
       return the value from before that write (for example a vector control
       unmask read back at once). The order of a read and an earlier write
       was not specified.
     - medium
     - The BAR0 section states the AXI rule: a read returns the effect of a
       write only once that write's B has been received, so the endpoint
       keeps PCIe ordering by waiting for B.
     - No test, because the rule binds the host. The harness BAR0 master
       issues a read only once every earlier write has its B.
   * - DR-69
     - The WREADY hold was described as raised only by doorbell traffic,
       and the drain rule for transfer requests read as if every request
       answered during a drain gets status 3, while a request taken just
       before the drain and found not owned gets 4.
     - low
     - Both sentences are corrected. The transfer outcome is fixed in the
       cycle the request is taken.
     - ``dv/unit/dma`` (requests taken in the cycles around a drain start),
       top-level test ``xfer_unowned``
   * - DR-70
     - Worked cases that showed no fault: a pick held off at most 6 cycles
       in a row and loaded in the 7th, also when a new hold follows a load;
       no deadlock, since a held pick needs no BAR0 beat and a drain drops
       it; AW, W and B order and the B count unchanged; no doorbell queued,
       dropped or reordered; every same-cycle case of the ownership table
       one cycle either side; a drain rising in the check stages; HMB
       requests; no unowned request reaching ``sx_prp``, a list line or
       either master; list reads of a deleted SQ counted to their last beat.
     - none
     - None needed.
     - Assertions ``a_pick_wait_bound`` and the ownership assertions of
       ``sx_dma``, ``dv/unit/arb`` (doorbell storm), ``dv/unit/dma``,
       top-level tests ``doorbell_storm``, ``xfer_unowned`` and
       ``delete_sq_walk``
   * - DR-71
     - The first completion of slot S is held and waits for request X. A
       second kind-0 completion of S is taken in cycle T while X is open, and
       the answer of X is taken in T+1, the cycle in which the second reaches
       the hold check. Under the FTL transfer stream rules X still counts as
       open there, so the second must be dropped with event 9 and bit 15 set.
       ``sx_dma_hold`` takes X out of the wait set in that cycle instead, so
       both completions reach ``sx_cpl`` and the command gets two CQEs. Only
       an FTL that sends two completions for one slot gets here. The held-slot
       row of the same-cycle table and the paragraph after it also disagree
       for an answer taken in cycle T itself (drop against both).
     - low
     - Fixed. The duplicate test of the gate keeps an answer taken in the
       check cycle, and the table row now names a request whose answer is
       not taken in the cycle the second completion is taken, as the
       paragraph after it does.
     - ``dv/unit/dma_hold`` (failed on both builds before the fix)
   * - DR-72
     - ``sx_dma`` lost the ``own_cpl_valid_i`` and ``own_cpl_slot_i`` ports,
       because it now sees the FTL completion handshake itself, and
       ``dv/unit/dma/tb_dma.sv`` still connects them. The unit testbench does
       not build (PINNOTFOUND), so ``make test`` fails ``dma`` and
       ``dma.boot`` on every seed, and the unit checks named in DR-69 and
       DR-70 and mutants m17 and m18 cannot run. ``doc/units/sx_dma.rst``
       describes a ``dv/unit/dma`` that drives the completion port and
       models the gate, which the tree does not contain.
     - high
     - Fixed. The testbench drives ``cpl_valid_i``, ``cpl_i`` and
       ``cpl_ready_i`` and checks the gate output, as the unit notes
       describe.
     - ``dv/unit/dma``, seeds 1 to 4 on both builds
   * - DR-73
     - The README says that ``cpl_open_xfer``, ``cpl_open_reuse`` and
       ``cpl_open_wait`` fail and are listed in ``dv/known_issues.txt``, and
       ``doc/verification.rst`` says the same. The file lists none of them,
       and with the completion gate all three pass on both builds. The
       README also gives 8 cycles from FTL completion to CQE write request,
       where ``lat_idle`` now measures 9, because the input stage of the gate
       adds a cycle.
     - low
     - Fixed in both documents.
     - top-level tests ``cpl_open_xfer``, ``cpl_open_reuse`` and
       ``cpl_open_wait`` (both builds, seed 1), ``lat_idle`` (client, seed 1)
   * - DR-74
     - Worked cases of the completion gate that showed no fault: a request
       of the slot taken in the completion cycle (not held, 1 cycle to
       ``sx_cpl``), 1 or 2 cycles before (held, 3 cycles from the answer),
       an answer in the completion cycle (held, 4 cycles), two held slots
       answered in consecutive cycles (released 3 cycles apart, passing
       completions between them in order), a release meeting a passing
       completion that is already offered, a second completion answered 3
       cycles late (dropped with bit 15), and reset in mid-hold. By reading
       only: a drain, an FLR and a Delete I/O SQ with a held completion (every
       context is answered and none is cleared without an answer, the gate
       is part of the idle of ``sx_dma``, and the slot is freed only after
       its CQE), a full park table (every waiting entry owns a context of its
       own, so a new held completion either finds an entry or is a second
       completion), and the answer event taking the event output.
     - none
     - None needed.
     - ``dv/unit/dma_hold`` (every case but DR-71), top-level tests
       ``cpl_open_xfer``, ``cpl_open_reuse``, ``cpl_open_wait``,
       ``xfer_unowned``, ``delete_sq_walk``, ``drain_enable``,
       ``flr_traffic``, ``delete_sq_traffic``, ``dr06_ftl_held`` and
       ``lat_idle`` (client, seed 1, and the three ``cpl_open`` tests on
       boot as well), assertion ``a_no_cqe_over_open_transfer``. No test holds a completion across a
       drain, an FLR or a Delete I/O SQ.
   * - DR-75
     - Worked cases of the Create I/O CQ bound that showed no fault. A create
       whose set-up is taken in cycle s waits at most from s+1 to s+7. BAR0
       is held from s+2, the returns of beats taken up to s+1 reach the
       credit port by s+6, and a pick held off by the last of them goes first
       in s+7. The create goes in by s+8. A pick is held off at most 6 cycles as before, because a
       create takes the port only when no pick was held off in the cycle
       before. The BAR0 hold lasts at most 8 cycles (the returns in flight, a
       held-off pick, the create and a new pick that the create holds off).
       Also worked: a create meeting a return and a held-off pick in one
       cycle, back-to-back creates (the next set-up waits for
       ``cq_cfg_ready_o``), a create during a drain (no fetch, and doorbells
       are ignored, so it goes in once the returns already in flight have
       passed, and a clear drops it with the table), and returns, which
       keep their place in the one return register and are neither dropped
       nor reordered. The 2- and 5-cycle doorbell
       delays were taken from the specification and not traced through
       ``sx_regs`` and ``sx_cpl``.
     - none
     - None needed.
     - Assertions ``a_create_wait_bound``, ``a_hold_run_bound`` and
       ``a_pick_wait_bound``, ``dv/unit/arb`` (client, seeds 1 and 2, longest
       create wait 8 cycles), top-level tests ``create_cq_head_storm``
       (client seeds 1 and 2, boot seed 1), ``doorbell_storm`` and
       ``queue_create_delete`` (client, seed 1)
   * - DR-76
     - The FTL same-cycle check of ``make elab`` deletes flops, latches and
       the ``fakeram*`` macros, but not the ``fakeregfile_*`` macros that
       ``sx_ram_1r1w`` places from 1,024 bits. Their read is clocked by
       ``rclk``, yet the output cone runs from their write port to
       ``rdata_out`` as if it were a same-cycle path. A design whose only
       link from ``ftl_xfer_i`` to ``ftl_done_o`` is one
       ``fakeregfile_32x46`` written from the request and read onto the
       answer fails the check, and passes once the macro is deleted with the
       others. The Makefile comment also says that every RAM macro is
       removed. Both shipped builds pass today, because no FTL input reaches
       the write port of a 1R1W macro whose read data reaches an FTL output
       without a flop.
     - low
     - Fixed. ``t:fakeregfile*`` joins the delete of ``FTL_PATH_SCRIPT``,
       because both macro kinds are read on a clock edge, and the comment
       names both.
     - ``make elab`` (both builds pass), and the one-macro design above run
       through the same commands (fails as it is, passes with the macro
       deleted)
   * - DR-77
     - The unit and microarchitecture notes were not brought along with the
       seventh event source. ``doc/units/sx_dma.rst`` still says that event 9
       leaves from a one-entry register which event 6 passes, that the input
       stage waits while that register is full and an event 6 leaves, and
       that the stage waits only for ``sx_cpl`` or the event register.
       ``doc/microarchitecture.rst`` gives ``EventSources`` = 6 and names six
       units as event sources. For a held completion that meets an event 6
       while the event of the previous held completion still waits, the
       notes predict a stage that waits a cycle and a completion port held
       low, while ``sx_dma_hold`` parks it at once and never waits for an
       event.
     - low
     - Fixed. ``doc/units/sx_dma.rst`` and ``doc/microarchitecture.rst``
       describe the gate's event and the firmware answer compare as built
       (after DR-81, event 9 again shares the event output of ``sx_dma``).
     - None, a document fault. Read against ``rtl/sx_dma_hold.sv``,
       ``rtl/sx_dma.sv`` and ``rtl/sx_nvme.sv``.
   * - DR-78
     - Worked cases of the seventh event source that showed no fault. The
       queue of ``sx_regs_fw`` takes nine inputs (seven units and the two
       BAR dwords). A source is written only while its rank is below the room
       of the cycle, so at most 8 are pushed, the 4-bit count and rank never
       wrap, events keep source order within a cycle, and each event past
       the room sets FW_EVENT_LOST. An event 6 and an event 9 of one cycle
       still go in that order (source 3 before source 6), as they did
       through the shared output. The gate event is a register set in the
       cycle after each park or drop, at most one a cycle because the stage
       takes one completion a cycle, and it is part of the gate's idle.
       Events of a clear cycle are kept. The timing sentences hold. A held
       completion leaves the stage in the cycle after it is taken unless all
       16 park entries are in use. At most 15 of them can wait for answers,
       because the request that holds the new completion has answered or is
       waited for by no entry (or the completion would be dropped), so the
       others are ready and leave through ``sx_cpl``, and the check is later
       only while released completions go first. The
       port waits only for the stage, and the same-cycle path from
       ``ftl_done_ready_i`` to ``ftl_cpl_ready_o`` is gone. The release
       path, and with it the CQE 2 or 3 cycles after the last answer, is
       unchanged.
     - none
     - None needed. ``dv/unit/regs`` drives six sources, not the seven of
       the build.
     - ``dv/unit/dma_hold`` and ``dv/unit/dma`` (seeds 1 to 4 on both
       builds), ``dv/unit/regs`` run from a copy of its testbench with seven
       sources (seeds 1 and 2), ``make elab`` on both builds, top-level
       tests ``cpl_open_xfer``, ``cpl_open_reuse``, ``cpl_open_wait``,
       ``event_lost`` and ``xfer_unowned`` (seed 1, both builds),
       ``dr06_ftl_held`` and ``lat_idle`` (client, seed 1, 9 cycles from FTL
       completion to CQE write request)
   * - DR-79
     - Worked cases of the firmware answer hold that showed no fault, under
       the rule that firmware stops holding an admin slot in the cycle its
       answer is taken. A request of the slot taken in that cycle is not yet
       open, so it does not hold the answer, and it is not owned (status 4,
       event 6), because ``sx_dma_owner`` applies the clear that ``sx_adm``
       reports a cycle later to the request in its first check stage. A
       request taken 1 or 2 cycles before is open from the cycle after it is
       taken. When the last open request answers in cycle T, the answer is
       held in T and can be taken in T+1. An answer of another slot behind a
       held one waits, as the compare sees only the head, and a third
       MBX_ANSWER write is held for room. A request with a protocol error,
       one taken in a drain and an HMB request are not open, and a status-4
       request of the slot is open until its answer is taken, as the rule
       for requests of slots that are not owned says. In a drain, an FLR or
       a CC.EN clear the open requests are answered aborted or finish and
       the answer moves on. After FW_CTRL[1] its held bit is clear and
       ``sx_adm`` drops it, and the clear at the end empties the queue. The
       drain waits for ``sx_dma`` idle, not for the queue. Delete I/O SQ and
       Abort results enter the completion FIFO of ``sx_adm`` ahead of
       firmware answers and do not pass the gate. A park of the held
       answer's slot is taken, because the answer is not taken in that
       cycle, and once released the answer goes to the parked queue. The
       valid from ``sx_regs`` stays high until taken, as its ready is gated
       by the same compare. The valid seen by ``sx_adm`` can fall without a
       handshake in the cycle after a request of the slot is taken while
       ``sx_adm`` is not ready. ``sx_adm`` uses that valid only in the
       handshake itself, keeps no state from it and has no ready that
       depends on it, so the fall has no effect. The head entry does not
       change while it waits.
     - none
     - None needed. Before ``admin_answer_open`` and
       ``admin_answer_cycles`` were added, no top-level test sent a firmware
       answer before the answers of its data requests were taken, because
       the firmware model answered only after every piece had answered, so
       the gate between ``sx_regs`` and ``sx_adm`` in ``sx_nvme`` ran in no
       test with its compare set. The unit testbench of ``sx_dma`` checks
       the compare output alone. The assertion
       ``a_no_answer_over_open_transfer`` at the end of ``sx_dma`` checks
       the rule from the shadow ownership table, independently of the
       compare. ``sx_dma`` does not see the answer handshake, so the check
       runs in the next cycle, when ``sx_adm`` reports that firmware stops
       holding the slot. No owned request of the slot that was open in the
       answer's cycle may still be open then, and none may have had its
       transfer answer taken in the answer's cycle. A request taken in the
       answer's cycle is left out, and the shadow takes its ownership back
       in the same cycle. An answer that ``sx_adm`` drops because firmware
       no longer holds its slot, and one taken in the cycle of the clear at
       the end of a drain, are not reported and so not checked. Neither
       builds a CQE, and ``sx_dma`` is idle at the clear. Requests of a slot
       that was not owned (status 4) hold the answer as well, but the shadow
       does not count them as open, so the assertion does not check that
       part of the rule. The unit testbench of ``sx_dma`` releases a slot at
       random, and only after a cycle in which no request of it was open, as
       behind the gate. The same-cycle cases are DR-82.
     - ``dv/unit/dma`` (firmware answer model), ``dv/unit/dma_hold``
       ``case_firmware_answer``, ``make elab`` (DR-83), top-level tests
       ``admin_answer_take``, ``admin_answer_open`` and
       ``admin_answer_cycles``, and ``identify_data``, ``park_aer``,
       ``drain_enable``, ``flr_traffic``, ``dr09_shutdown_aer``, ``abort``,
       ``delete_sq_traffic``, ``dr04_admin_burst`` and ``shutdown_normal``,
       each with ``a_no_answer_over_open_transfer`` on
   * - DR-80
     - Worked cases of the FTL same-cycle check that showed no miss. Every
       flop kind in the elaborated builds is deleted (``$aldff`` only with
       constant load values, no ``$ff``), and latches fail the step before.
       Arrays below the macro threshold remain as ``$memwr_v2``, clocked in
       both builds and without outputs, so the cone stops there, and as
       ``$memrd_v2``, all asynchronous, whose address to data path is a true
       same-cycle path. ``fakeram*`` macros are read on a clock edge and are
       deleted. The design is flattened, so unit boundaries do not stop the
       cone, and the cone follows wire connections and the port directions
       of black boxes. Multi-bit wires can only widen it. A one-module
       design run through the same commands fails on a direct feedthrough,
       on a gate, on an array read addressed by an FTL input and on a ready
       taken from another stream's ready, and passes with no path and with
       an array written from an FTL input and read without a flop.
     - none
     - None needed, apart from the false path of DR-76.
     - ``make elab`` on both builds, and the one-module design above
   * - DR-81
     - The seventh event source of DR-78 is taken back. It was added to
       remove a same-cycle path from ``ftl_done_ready_i`` to
       ``ftl_cpl_ready_o``, but that path never existed: the stage waits
       for an event 6 that leaves from a flop of ``sx_dma_answer``, so the
       wait is a registered condition, as OpenSTA on the ``make synth``
       netlists of both builds before the change shows (no timed path from
       any FTL input to ``ftl_cpl_ready_o``, ``ftl_cmd_valid_o`` or
       ``ftl_done_valid_o``, and only ``ftl_xfer_i`` to
       ``ftl_xfer_ready_o`` on the client). The source cost about 240 cells
       on boot and 400 on the client in ``sx_regs``, and the boot build was
       58 cells under its limit before the firmware answer compare.
     - low
     - Event 9 shares the event output of ``sx_dma`` again, and a held or
       dropped completion waits in the stage for the cycle an event 6
       leaves, as the FTL transfer stream rule says. ``SX_EVENT_SOURCES``
       stays in ``sx_pkg`` (6), so ``sx_regs`` laid out alone has the
       build's sources.
     - ``make elab`` (FTL same-cycle check) on both builds, top-level
       ``ftl_same_cycle`` and ``cpl_events_unread``, ``dv/unit/dma`` and
       ``dv/unit/dma_hold`` seeds 1 to 4 on both builds
   * - DR-82
     - Worked cases of the firmware answer rule that showed no fault.
       Answer taken in T: a request of the slot taken in T is not open in T,
       so the answer passes, and stage 1 of ``sx_dma_owner`` sees the clear
       that ``sx_adm`` reports in T+1, so the request is not owned (status 4,
       event 6). One taken in T+1 reads the cleared table. One taken in T-1
       is open in T and holds the answer. A request taken in T while
       ``sx_adm`` is not ready is open in T+1, owned, and holds the answer.
       A request taken in the cycle the last open request answers is open
       from the next cycle, so the answer waits for it. The late clear never
       meets a set of the same slot, because the slot is freed only after
       its CQE, and a clear in the cycle of ``ctl.clear`` is not reported
       while the table is cleared. The gate reads only ``open_q`` and
       ``slot_q`` of ``sx_dma_hold`` and the head slot of the answer queue.
     - none
     - None needed.
     - ``admin_answer_take`` and ``admin_answer_cycles`` (client and boot,
       seed 1). On a copy of the tree with ``sx_dma``, ``sx_dma_hold``,
       ``sx_dma_owner`` and ``sx_nvme`` of the earlier rule, both fail on
       the client: the request of the take cycle is answered 0 with no event
       6 and moves data, and the CQE comes 99 cycles after the take instead
       of 9. ``dv/unit/dma_hold`` and ``dv/unit/dma`` (seeds 1 and 2)
   * - DR-83
     - Worked case of the new ``make elab`` check. A copy of the tree with
       the same-cycle compare of a request being taken put back into
       ``answer_open_o`` of ``sx_dma_hold`` fails the last select, and the
       cone it prints runs from the FTL inputs to
       ``u_regs.mbx_answer_ready_i``. The kept wires of ``sx_adm`` and
       ``sx_regs`` are matched, since both ``-assert-min`` selects pass.
     - none
     - None needed.
     - ``make elab-client`` (passes on the tree, fails on the copy above).
       The boot build was not run.
   * - DR-84
     - Worked cases of the Abort SQID limit that showed no fault. The limit
       is checked before the SQID, so a fifth Abort past the count gets
       Abort Command Limit Exceeded. Past the count, ``check_ok`` stays low,
       so no entry is inserted and no kind-1 request is loaded, and the
       immediate result carries success and DW0 = 1. The compare uses all
       16 bits of CDW10, so 129, 257 and 32,769 never name SQ 1, and an
       SQID from 0 to the count goes on. Like every Abort, the check waits
       while the kind-1 request of the Abort before has not reached
       ``sx_cmd``. A copy of the tree with a test that sends an Abort of SQ
       65 behind an Abort of SQ 2, while the FTL command port is stalled
       with a descriptor offered and a command waiting, saw it complete
       before the port was released (client, seeds 1 and 2). The case in
       which that earlier request waits for the FTL port itself is DR-87.
     - none
     - None needed.
     - ``abort_sqid_past`` (client and boot, seed 1), ``abort_offered`` and
       ``delete_sq_states`` (client, seed 2), ``abort`` (client, seed 1)
   * - DR-85
     - Worked cases of the MSI-X release that showed no fault. ``ctl.run``
       is low exactly while disabled or waiting for the enable, in a drain
       and once SHST is 10b. It rises with CSTS.RDY and falls with SHST 10b
       at the end of a normal shutdown. An unmask in the last cycle before
       a drain is granted and its message is dropped by the drain, and one
       in the first drain cycle clears the PBA bit with no grant. An unmask
       in the cycle before RDY rises is dropped, and one a cycle later is
       sent. A fire while run is low sets no PBA bit and grants nothing. An
       unmask in the cycle the normal shutdown would complete pulls
       ``idle_o`` low in that cycle, so SHST stays 01b until the message
       has gone.
     - none
     - None needed.
     - ``dv/unit/regs`` (seeds 1 and 2), ``msix_drain_unmask`` (client
       seeds 1 and 2, boot seed 1), ``msix_shutdown_function_mask`` (client
       and boot, seed 1)
   * - DR-86
     - The function mask is cleared with PBA bits 1 and 2 set and both
       vectors unmasked, and CC.EN is cleared so that the drain starts one
       cycle later. Vector 1 leaves in the first cycle. Vector 2, which is
       still waiting for its turn, loses its PBA bit in the first drain
       cycle and reads 0 after the drain, although it opened before the
       drain. The specification keeps the PBA across a CC.EN clear and
       drops only vectors that open in the drain, so this case is not
       stated.
     - low
     - The drain rule of the interface specification (Resets and drain)
       now states it: a vector whose message has not been granted when the
       drain starts loses its PBA bit, and the message is dropped, as the
       RTL does.
     - ``dv/unit/regs`` case ``release_before_drain``: three vectors open
       0, 1 or 2 cycles before the drain starts, and only those granted
       before it send a message.
   * - DR-87
     - The FTL holds its command ready low with commands of SQ 1 waiting in
       the block. An Abort of SQ 1 is checked, and its kind-1 request waits
       behind them. An Abort of SQ 129 (17 on boot) follows. It needs no
       FTL answer, but hardware admin commands are checked one at a time,
       so it completes only after the first Abort's request is taken, 11 to
       16 cycles after it in the test. The interface specification said it
       completes without waiting for the FTL.
     - low
     - None in the RTL. The interface specification now states the wait and
       bounds it at 200 cycles after the earlier kind-1 request is taken.
     - ``abort_past_behind_full``, which stalls the port for 3,000 cycles

SQE read IDs
------------

A command of a later SQE read, or of an early entry of a read whose last
beats were late, could complete with an SQ head behind its own entry, and a
parked command ahead of it left the host with no later CQE to correct it
(DR-88). The fix gives the reads of one SQ one read ID and moves the SQ head
per entry. That change was reviewed before it landed, from the
requirements, the architecture, the interface specification and the new
rules, with no RTL. Rows DR-89 to DR-92 are that review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-88
     - A 3-entry admin SQ. The host rings an AER at entry 0, whose SQE read
       the endpoint holds for 3,000 cycles, and a Get Features at entry 1,
       whose read returns at once. Firmware answers the Get Features, and its
       CQE carries SQHD 0 because the older read of the SQ is out. The AER
       is parked and no CQE follows, so the host holds tail 2 and head 0 on
       a full queue. A command of an early entry that ends before the last
       beat of its own read gets the same stale head.
     - high
     - The SQE reads of one SQ share a read ID, so AXI returns the entries
       of an SQ in order, and the SQ head moves past each entry two cycles
       after its last beat. Every CQE therefore reports a head past its own
       entry.
     - ``head_admin_held_read``, ``head_admin_held_beats``,
       ``head_io_held_read`` and ``model_sq_head_in_order`` (both builds),
       the own-entry check of the reference model on every CQE, the
       own-entry check of ``sx_queue.m``
   * - DR-89
     - A read of SQ A is held by the endpoint, and a younger read of A, with
       the same ID, waits in the host AR register when A's function starts a
       drain. ``sx_dma_mux`` drops the younger read and answers it at once
       with SLVERR beats on that ID, ahead of the older read's data, so the
       beats are counted against the older read.
     - high
     - During a drain of a function its beats may close any read of their
       ID, because the ID's beats still close the ID's reads in total, and
       no SQ head of that function moves. The check of RLAST against the
       read's last beat holds outside drains only.
     - ``dv/unit/sqf`` (``local_answer_drain``: local answer beats ahead of
       an older read in a drain). No top-level test is known to reach the
       case.
   * - DR-90
     - An ID counted as free from the last beat of its SQ's reads in flight
       can be taken by SQ B while a younger read of SQ A, already granted
       with that ID, still waits to be shown. Both SQs then have reads in
       flight on one ID.
     - medium
     - An ID belongs to an SQ from the grant of a read made while the SQ has
       no read queued or in flight until the last beat or discard of its
       last such read. IDs in use never outnumber held tags, so a grant with
       a free tag always finds a free ID.
     - assertions of ``sx_sqf``, ``dv/unit/sqf``, the read-ID check of the
       reference model on every SQE read
   * - DR-91
     - An SQ whose first read the endpoint holds keeps being granted, and
       every later read of it keeps its fetch tag until its data, which
       comes after the held read. Such an SQ can hold every fetch tag, so
       SQs of other functions wait for a tag until the held read returns.
     - medium
     - None. The same coupling existed when heads retired per fetch, and a
       cap on the reads per SQ would change ``sx_arb``. It is listed in the
       known issues of the README.
     - none
   * - DR-92
     - Passages of the interface specification still described per-fetch
       retirement: the SQ tail doorbell check, the Delete I/O SQ wait, drain
       step 2 and the rule for an SQE read error.
     - low
     - The passages now follow the new rules.
     - none (documents)

SR-IOV
------

The virtual functions of the client build were reviewed before their design
work by a reviewer who had no part in the plan and read the requirements, the
whole architecture and the release 1.0 interface specification. Rows DR-V1 to
DR-V6 are that round, and the plan was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-V1
     - A VF's SQE read waits in the AR mux with ARREADY low when the VF's
       CC.EN clears or its bus master enable falls. The read is discarded
       before issue and never returns. In the plan heads retired in grant
       order, so no later fetch of any function retired, the PF's heads froze
       and every grant stopped after 32 fetches. With bus master enable low
       the VF's grants went on, each adding another stuck fetch.
     - high
     - A fatal error stops the function's grants and dispatch first. A fetch
       discarded before issue moves no SQ head and gives back its tag and
       slot count at once (``unbound_slots`` from ``sx_sqf`` to ``sx_arb``).
       Bus master enable low is fatal only when the function has a request
       to show.
     - top-level test ``sriov_fetch_drop`` (the read held by ARREADY low at
       the VF's CC.EN clear and at its bus master enable drop, PF heads
       checked, every slot, tag and mailbox entry free at the end),
       ``dv/unit/sqf`` (a discarded read returning its tag ahead of a later
       read of another function), Murphi model ``sx_fn_drain.m`` (``make model``),
       assertion ``a_idle_all_free`` in ``sx_nvme``
   * - DR-V2
     - VF3's admin SQE is granted, taking one of the two mailbox entries,
       and VF3 is reset while the read is out. The entry is dropped at the
       parser, firmware never takes it, and the room never returns. After
       two such resets no admin SQ of any function is granted again.
     - high
     - Every reservation made at a grant is returned by the unit that drops
       the work: ``adm_drop`` and ``unbound_room`` for entries dropped at
       the parser or never bound, ``sx_adm`` for entries collected from the
       mailbox. Shared counters are never cleared while other functions run.
     - top-level test ``sriov_admin_reset_room``, ``dv/unit/arb`` (room
       returned by every path), Murphi model ``sx_fn_drain.m``, assertion
       ``a_idle_all_free``
   * - DR-V3
     - Eight enabled controllers each keep one Asynchronous Event Request
       outstanding. Firmware can park only four, so a fifth function's AER
       holds its admin CQ entry, and a normal shutdown of that function
       cannot be acknowledged truthfully.
     - high
     - The park limit is per function, 4 for the PF and 1 for each VF, in
       11 entries, and firmware reports AERL to match (the Abort limit is
       split the same way).
     - top-level test ``sriov_aer_shutdown``, ``dv/unit/adm`` (per-function
       Abort and park limits)
   * - DR-V4
     - The HMB is on, VFs run reads whose FTL work uses it, and the PF's
       CC.EN clears. If HMB traffic counts as the PF's, the PF's RDY never
       falls while the VFs keep it busy; if not, HMB accesses under the PF's
       requester ID go on after its RDY fell.
     - high
     - HMB traffic counts as the PF's, and a drain, abrupt shutdown or fatal
       error of the PF answers HMB requests as aborted and disables the HMB
       as in release 1.0.
     - top-level test ``sriov_pf_hmb_drain``, ``dv/unit/hmb`` (VF drains
       leave the HMB alone)
   * - DR-V5
     - PF SQ 3 is granted in cycle t and VF2's SQ 40 tail lands in t. A
       function pick on registered eligibility picks the PF in t + 1, finds
       nothing and grants SQ 40 in t + 2, so the storm bound, already exactly
       12, becomes 13. The local-to-global doorbell translation was not
       budgeted on the BAR0-to-``sx_arb`` path either.
     - medium
     - The pick falls back to a search over every eligible queue in the same
       stage when the chosen function has nothing left. The translation is
       folded into the existing decode stage, with base and count in flops.
     - top-level test ``sriov_latency`` (idle doorbell-to-read and
       completion-to-CQE latency of every function, and both storm tests
       with doorbells spread over the eight functions), ``dv/unit/arb``
       (the fallback case granted exactly 4 cycles after its doorbell)
   * - DR-V6
     - One VF floods invalid doorbells and fills the shared firmware event
       queue, so another function's events, a fatal error among them, are
       lost.
     - medium
     - The client queue holds at most one waiting event of each code per
       function. Later ones are merged into it and counted in
       FW_EVENT_COUNT.
     - top-level test ``sriov_event_flood``, ``dv/unit/regs`` (merge by
       function and code, an event in the cycle its match is popped)

A lesser finding was accepted: a Delete I/O SQ waiting for its outstanding
commands holds the single hardware admin engine, so it delays other
functions' Create, Delete and Abort commands until the FTL has answered the
aborts. Another function's command now passes a waiting Delete while it is
the one held in the engine's field register, but a second Delete, or a
command of the deleting function, still waits behind it. It is listed in the
known issues of the README.

SR-IOV RTL
~~~~~~~~~~

Rows DR-V7 to DR-V12 come from a reading of the SR-IOV RTL against the
interface specification, which covered ``sx_ctl``, ``sx_regs_fn``,
``sx_regs_event`` and ``sx_regs_admin`` in full, and parts of the rest: the
Abort table, checks and delete of ``sx_adm_queue``, the mailbox, park and
buffer logic of ``sx_adm``, the tags, unbound returns and per-function counts
of ``sx_sqf`` and ``sx_sqf_slots``, the abort-all and drain drops of
``sx_cmd_table``, the doorbell decode of ``sx_regs``, the clears of
``sx_regs_fw``, the coalescing decision and sweep of ``sx_irq`` and the local
queue numbers in ``sx_arb`` and ``sx_cpl``. Each fault was then fixed, and its
test passes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-V7
     - Firmware writes FN_CTRL[3] of VF 1 while the VF is disabled, or while
       its enable waits for the acknowledgement. A fatal error of a function
       with CC.EN = 0 must be cleared at once, and one of an enabling function
       must start a drain with its reset notice that ends, with CSTS.CFS
       cleared, at the CC.EN clear. ``sx_ctl`` acts on ``fatal_i`` only in
       the ready, shutdown, halted and drain states, and ``sx_regs_fn``
       clears ``cfs_q`` and ``fatal_q`` only on ``ctl.clear``. CSTS.CFS stays
       set, no reset notice is given, and ``fatal_q`` is still set at the
       next enable, so the VF drains as soon as CSTS.RDY rises. Its Create
       I/O CQ never completes, and only an FLR brings the VF back.
     - high
     - Fixed in ``sx_regs_fn`` and ``sx_ctl``. ``sx_regs_fn`` drops
       ``cfs_q`` and ``fatal_q`` of a function with CC.EN = 0 that is neither
       ready nor draining, with no clear pulse, and a shutdown of the disabled
       controller goes on. A ``fatal_i`` in the wait for the acknowledgement
       moves ``sx_ctl`` to the drain state with ``fatal_seen_q`` set, so the
       reset notice is given and the clear at the end of the drain resets both
       flags.
     - top-level tests ``review_cfs_disabled`` and ``review_cfs_enabling``,
       ``dv/unit/ctl`` (an error with CC.EN 0 with and without a shutdown of
       the disabled controller, an error while enabling), assertion
       ``a_clear_ends_drain``
   * - DR-V8
     - VF 1 has a fatal error while firmware holds one of its admin commands,
       so its drain waits for the reset release. The host clears CC.EN and
       sets it again, then firmware writes the release. The CC.EN clear ends
       the hold, so CSTS.RDY must fall, CSTS.CFS clear and the CC.EN of 1 be
       taken as a new enable request. ``fatal_hold`` of ``sx_ctl`` reads
       CC.EN only when the drain is otherwise done, and nothing in the drain
       state remembers a CC.EN of 0. The drain holds until the host clears
       CC.EN a second time, with CSTS.RDY and CSTS.CFS at 1 and no enable
       request.
     - medium
     - Fixed. ``en_cleared_q`` of ``sx_ctl`` records a CC.EN of 0 in the
       drain state, and in the cycle the drain starts, as ``abrupt_q`` does
       for an abrupt shutdown. It ends the fatal hold, so the drain ends in
       the disabled state and the CC.EN of 1 is acted on from there.
     - top-level test ``review_fatal_reenable``, ``dv/unit/ctl`` (CC.EN
       cleared and set again with slots held), assertion
       ``a_no_hold_after_en_clear``
   * - DR-V9
     - Firmware leaves invalid-doorbell events of the PF and of VF 1 in the
       event queue, and the PF has an FLR. The queue must be cleared at the
       end of the drain of every function. ``sx_regs_fw`` clears it, and
       flushes the answer queue, on ``global_clear``, which on the client
       build needs ``ctl.all`` and a ``ctl.clear`` bit in one cycle. ``sx_ctl``
       drops ``global_q`` (``ctl.all``) in the cycle it raises every
       ``clear_q``, so the two never meet. Both events are read from
       FW_EVENT after ``flr_done_o[0]``, and a stale event of a VF that went
       away with the PF is taken for one of the next VF. The answer queue
       keeps its entries through the clear in the same way, which no test
       shows.
     - medium
     - The global clear in ``sx_regs_fw`` is also taken from every
       ``ctl.clear`` bit set at once, as in ``sx_buf`` and ``sx_dma``.
     - top-level test ``review_pf_flr_events``
   * - DR-V10
     - The PF (queues 1 to 56) and VF 2 (57 to 64, two queue pairs created)
       clear CC.EN, and firmware releases both at once. As soon as VF 2 has
       CSTS.RDY = 0, firmware writes an empty FN_QUEUES for it, then gives
       queues 57 to 64 to VF 3. The queue state of VF 2 must be cleared when
       its CSTS.RDY falls. ``sx_adm_queue`` clears the created bits of a
       function by a walk that starts only when earlier walks are done (the
       PF's takes 56 cycles) and reads the function's range at its start, so
       the walk of VF 2 covers the new empty range. Global queues 57 and 58
       stay created, and Create I/O CQ 1 of VF 3 ends with Invalid Queue
       Identifier. A Create I/O SQ naming such a stale CQ could pass its
       check, which no test shows.
     - medium
     - Fixed. ``sx_adm_queue`` keeps the first queue and count of each
       function from the cycle of its ``ctl.clear`` and walks that copy. A
       second clear before the walk starts keeps the first copy. No command
       reads the queue maps while any walk is pending or running, so a
       Create of the new owner waits for the old owner's walk and is never
       walked over. The interface specification states the outcome in
       Drains beside other functions. ``make synth TOP=sx_adm BUILD=client``
       gives 12,360 cells (was 12,093) against the budget of 9,000.
     - top-level test ``review_range_after_drain``, seeds 1 to 5, and the
       moved-queue case of ``dv/unit/adm`` (client build), which also checks
       the stale CQ of the old owner and that the new owner's creates stay
       (fails on the RTL before the fix)
   * - DR-V11
     - VF 1 has finished an FLR and keeps ``flr_req`` high. A PF FLR starts
       with PF commands held at the FTL, and VF 1 lowers ``flr_req`` during
       the drain of every function. The flr-done state of ``sx_ctl`` goes to
       the disabled state, which enters the drain through
       ``global_request`` one cycle later. In that cycle ``global_armed_q``
       is set with VF 1 neither draining nor in the flr-done state, and
       ``a_global_drain`` fails, which stops every simulation with
       assertions on. The test saw no other effect.
     - low
     - Fixed. The flr-done state is left only when ``flr_req`` of the VF is
       low and ``global_q`` is clear. The global clear resets the VF at the
       end, and the state then follows ``flr_req`` as before.
     - top-level test ``review_pf_flr_vf_release``, ``dv/unit/ctl`` (the
       request lowered during a PF FLR), assertions ``a_global_drain`` and
       ``a_flr_done_through_global``
   * - DR-V12
     - VF 1 holds the drain of a fatal error. The host writes CC.SHN = 01b
       with CC.EN = 1, then clears CC.EN with CC.SHN left at 01b. The table
       of Shutdown requests holds a request only while enabling or draining
       for a CC.EN clear, and its last row does not name a fatal drain, so
       the interface specification leaves this case open. ``sx_ctl`` holds
       the request in its drain state and, after CSTS.RDY falls, starts a
       shutdown of the disabled controller, so firmware gets FN_STATUS[5]
       and SHST ends at 10b. The test takes the request as ignored, which
       leaves SHST at 00b.
     - low
     - Fixed. The table of Shutdown requests now ignores a request while a
       fatal error holds the drain, because a controller with CSTS.CFS set
       is reset by the host and not shut down, and a fatal error drops a
       request held for an enable. After the CC.EN clear the drain counts as
       one for a CC.EN clear, so a request in the clearing write is held.
       ``sx_ctl`` clears ``held_q`` while ``fatal_hold`` is set. The rule
       agrees with the expectation of the test, which is unchanged.
     - top-level test ``review_fatal_shn``, ``dv/unit/ctl`` (the request
       before and in the CC.EN clear write, and held for an enable),
       assertion ``a_nothing_held_in_fatal_hold``

The round also added tests that pass:

- ``review_fatal_running``, a fatal error through FN_CTRL[3] of a VF with 48
  commands open beside two running functions;
- ``review_range_edges``, resource writes at the ends of both pools and one
  entry over a neighbour, then I/O on global queue 64 and vector 71;
- ``review_coal_per_function``, a different FN_COAL on each of three
  functions;
- ``review_coal_shutdown_vf``, a normal shutdown of a VF that sends its own
  aggregated vector and leaves those of the other functions;
- ``review_vf_flr_pf_shutdown``, an FLR of a VF with commands held at the FTL
  during a normal shutdown of the PF, with a third function running.

Abort finishing cycle
---------------------

An Abort's CQE reported its target not found although the block had ended
the target (DR-93). After the fix, the Abort table and its compare in
``sx_cmd_table`` were read again against the interface specification, for
every way an entry finishes and both sources of a hit. Rows DR-94 and DR-95
are that reading.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-93
     - The target's SQE read returns after the Abort's, the kind-1 request
       leaves and the FTL answers not found. The target reaches the dispatch
       compare in the cycle the Abort's entry finishes and is ended in the
       block with Command Abort Requested, while the Abort completes with
       DW0 bit 0 set.
     - high
     - A hit of the finishing entry in its finishing cycle counts in the
       Abort's DW0, whether the entry finishes on its answer or in a drain
       before its request left.
     - top-level test ``abort_finish_race`` (both builds), the DW0 check of
       the Abort monitor, ``dv/unit/adm`` (a hit in the finishing cycle of
       the entry itself, of another entry and of a VF entry)
   * - DR-94
     - The specification said a waiting target is never sent after the
       kind-1 request. A target whose SQE arrives four or more cycles after
       the Abort's reaches the dispatch queue after the request has counted
       the commands ahead of it, and once the answer has ended the entry it
       is sent to the FTL after the request.
     - medium
     - Specification. A target counts as waiting when its SQE arrived before
       the Abort's, which the request's wait covers with three cycles to
       spare on both builds. A later target is ended in the block or sent
       after the kind-1 answer with DW0 bit 0 set.
     - ``abort_finish_race`` (no descriptor between the request and its
       answer, DW0 by outcome). No test sends a target whose SQE arrives
       just before the Abort's.
   * - DR-95
     - A Delete I/O SQ of the target's SQ runs while the Abort's entry
       lives. The deletion compare wins at dispatch, so the target ends with
       Command Aborted due to SQ Deletion, no hit is reported and the Abort
       completes not found. The outcome table did not list the case.
     - low
     - Specification. The table gives the row with DW0 bit 0 set.
     - none. The Abort monitor leaves this row unchecked, and no test runs
       an Abort beside a Delete of its target's SQ.
