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

A second reading of the plan found four more cases. Each was settled in the
specification before or while the units were built.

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
     - A fetch of SQ 1 returns behind an older fetch of SQ 2, so its head
       report waits in the retire order. Delete I/O SQ 1 completes and the
       SQ is created again. The stale report then sets head 8 on the new
       queue.
     - high
     - ``sx_sqf`` counts the retire-order entries present when the delete
       starts, and the delete waits until they have retired.
     - ``dv/unit/sqf`` (directed case and an exact check in the random
       delete rounds), top-level test ``delete_sq_traffic``
   * - DR-20
     - A CC.SHN write was ignored while SHST was not 00b, and ``sx_ctl`` read
       SHN as a level. After a normal shutdown the host could not clear SHN,
       so the next enable started a shutdown at once.
     - high
     - Every CC.SHN write is stored. A shutdown starts only when SHN changes
       from 00b while the controller is ready.
     - ``dv/unit/ctl``, ``dv/unit/regs``, top-level test ``shutdown_normal``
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
     - ``dv/unit/cpl``, ``dv/unit/adm``, top-level test ``abort`` (a known
       issue, see the README)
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
