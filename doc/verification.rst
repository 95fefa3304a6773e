Verification plan
=================

We verify the block at two levels. The units with the most state have
SystemVerilog testbenches of their own in ``dv/unit``, and the whole controller
runs in the C++ harness of ``dv/tb`` against the transaction-level reference
model, on the client and the boot build. ``make test`` runs both. Slot
ownership, exactly-once completion and the end of a function drain are also
proved by ``make formal`` at two functions (see Formal proofs), and the queue
protocol is model-checked by ``make model``
(see Protocol models). The top-level tests and their stimulus are listed in
``dv/tb/README.rst``, and runs that fail as known issues in ``KNOWN`` of
``dv/tb/Makefile`` and in ``dv/known_issues.txt``.

Test runs
---------

``make test`` builds every unit testbench in ``dv/unit`` for the client
build, and for the boot build as well when it reads the package, and runs
each on seeds 1 to 4 (or the seeds of its ``seeds`` file). It then runs the
top-level lists of ``dv/tb/Makefile``: 207 runs on the client build and 146
on boot, each a test name and a seed. Every run starts from random register
state (``+verilator+rand+reset+2``) with assertions on. A unit run fails past
600 s of wall time and a top-level run past 900 s. A run listed as a known
failure prints ``XFAIL`` and does not fail the target. No run is listed.

``lat_idle``, ``perf_small``, ``doorbell_storm``, and on the client build
``perf_4k`` and ``perf_sgl``, fail when a figure misses its target.
``perf_4k`` and ``perf_sgl`` run 2,000 commands per direction in
``make test``. ``make perf`` runs ``perf_4k`` on both builds and ``perf_sgl``
on the client with the use case's 20,000 commands per direction, the three
side by side, in a build without coverage. It fails when a client figure
misses its target or a run prints no figure.

Coverage flow
-------------

``make test`` builds every testbench with Verilator's line and user coverage
(``--coverage-line --coverage-user``). Each run writes its own data file to
``build/coverage``, and a run that leaves none fails. ``COVERAGE=0 make test``
builds without instrumentation.

``make coverage`` simulates nothing. It takes the data of the last ``make
test`` that ran to its end with no failure outside the known issues, merges it with ``verilator_coverage``, drops the records of the
files listed in ``dv/coverage_exclude.txt``, and prints:

- the line and branch figures of the RTL as a whole, then per unit, as
  ``verilator_coverage`` reports them;
- every cover point of ``dv/tb/tb_top.sv``, hit or missed, with its count.

The target fails when the line or the branch figure is below 90%, when a
cover point is missed, when there is no data from such a ``make test`` or
the testbench and RTL sources are newer than it, or when a figure cannot be
read from the tool's summary. The merged data and the report stay in
``build/coverage/report``.

We count the tool's own points. Verilator keeps one set of points per
parameter set of a module, so a FIFO depth that is never filled in one
configuration counts against the total even when another configuration fills
its own. Client, boot and unit runs are merged into one figure.

Exclusions
----------

``dv/coverage_exclude.txt`` holds every exclusion, one pattern on the source
file name a line with its reason. Only testbench code is left out: the unit
testbenches and the harness top, whose cover points are reported by name, and
the simulator's own ``std`` package. No RTL line is excluded, so unreachable
configuration branches and code that only feeds assertions count against the
figures.

Cover points
------------

The cover points are ``cover property`` statements at the end of
``dv/tb/tb_top.sv``. They look only at the ports of ``sx_nvme``. A few small
monitors beside them rebuild what the points need from the ports: the BAR0
and firmware writes, the admin SQEs as they return on the host read channel
(Create and Delete of queues take effect when their CQE reports success), the
CQEs on the host write channel, the list reads and the FTL streams.

.. list-table::
   :header-rows: 1

   * - cover point
     - seen at the ports
     - meant to be hit by
   * - ``cover_prp_chain_prp1_last_dword``
     - an SQE whose PRP1 offset is 0xFFC, a list read of its PRP2 page that
       returns the entry at offset 0xFF8, and a later list read of the page
       that entry names
     - ``dr10_prp_list``, ``prp_chain_corner``
   * - ``cover_sgl_bit_bucket_in_last_segment``
     - a bit bucket descriptor returned by a list read from a segment that a
       last segment descriptor points to
     - ``sgl_bucket_last``, ``sgl_shapes``
   * - ``cover_cq_filled_masked_then_unmasked``
     - a CQ with IEN holding size - 1 entries while its vector is masked, then
       an unmask write of that vector followed by an MSI-X write
     - ``masked_fill``, ``coal_masked_fill``
   * - ``cover_sq_doorbell_past_size``
     - an SQ tail doorbell at or past the size of a created SQ
     - ``bad_doorbell``, ``doorbell_events``
   * - ``cover_sq_wrap_with_fetch_outstanding``
     - an SQE read at index 0 of an SQ while another SQE read of that SQ has
       not returned its last beat
     - ``sq_wrap_fetch``
   * - ``cover_cq_phase_wrap``
     - a CQE written with phase tag 0
     - ``wrap``
   * - ``cover_32_data_reads_in_flight``
     - 32 data reads (ID 0 to 31) issued and not yet ended
     - ``perf_4k``
   * - ``cover_full_cq_other_sq_fetched``
     - an SQE read of an SQ on another CQ while a CQ holds size - 1 entries
     - ``cq_full_isolation``
   * - ``cover_drain_with_slots_held``
     - CC.EN written to 0 while the FTL holds all but at most four slots
     - ``dr06_ftl_held``
   * - ``cover_delete_sq_with_commands_at_ftl``
     - Delete I/O SQ fetched while the FTL holds a command of that SQ
     - ``delete_sq_traffic``
   * - ``cover_abort_sq_request_with_commands_held``
     - an abort-SQ request to the FTL while it holds a command of that SQ
     - ``delete_sq_traffic``
   * - ``cover_normal_shutdown_complete``
     - CSTS.SHST read as 10b after CC.SHN was written from 00b to 01b
     - ``shutdown_normal``
   * - ``cover_reset_in_mid_traffic``
     - ``rst_n`` falling with data reads in flight
     - ``reset_mid``
   * - ``cover_access_first_cycle_after_reset``
     - a BAR0, firmware, FTL transfer or FTL completion valid in the first
       cycle with ``rst_n`` high
     - ``reset_mid``, ``reset_first_cycle``
   * - ``cover_access_first_cycle_after_ready_falls``
     - the same in the cycle after a CSTS read returns RDY 0 following RDY 1
     - ``drain_first_cycle``
   * - ``cover_access_first_cycle_after_flr``
     - the same in the first two cycles of ``flr_done_o``
     - ``drain_first_cycle``
   * - ``cover_flr_in_mid_traffic``
     - FLR requested with data reads in flight
     - ``flr_traffic``
   * - ``cover_bus_master_off_in_mid_traffic``
     - bus master enable falling with data reads in flight
     - ``bme_toggle``, ``bme_drain``
   * - ``cover_doorbell_missing_queue``
     - a doorbell of a queue that is not created
     - ``bad_doorbell``
   * - ``cover_cq_head_doorbell_outside_posted``
     - a CQ head doorbell at or past the size or outside the posted entries
     - ``bad_doorbell``, ``doorbell_events``
   * - ``cover_doorbell_pair_in_one_beat``
     - a 64-bit BAR0 beat strobing two doorbells with DSTRD 0
     - ``doorbell_pair``
   * - ``cover_cq_head_doorbell_with_cqe_of_that_cq``
     - a CQ head doorbell beat and the AW of a CQE of that CQ in one cycle
     - ``dr01_shared_cq``
   * - ``cover_bar_partial_dword_write``
     - a BAR0 beat strobing part of a dword
     - ``bar_access``
   * - ``cover_function_mask_release_two_messages``
     - two MSI-X writes within 64 cycles of the function mask clearing
     - ``msix_function``
   * - ``cover_data_read_error``, ``cover_sqe_read_error``,
       ``cover_list_read_error``, ``cover_write_response_error``
     - RRESP not OKAY on each read class, BRESP not OKAY
     - ``read_errors``, ``list_read_error``, ``dr07_late_slverr``
   * - ``cover_hmb_descriptor_read``
     - a read with ID 52 or 53 (client build)
     - ``hmb``
   * - ``cover_data_read_at_mrrs_128``, ``cover_data_write_at_mps_128``
     - a data read with MRRS code 0, a data write burst with MPS code 0
     - ``rw_multi``
   * - ``cover_ftl_abort_one``, ``cover_ftl_abort_sq``,
       ``cover_ftl_abort_all``
     - an FTL command of kind 1, 2 and 3
     - ``abort``, ``delete_sq_traffic``, ``drain_enable``
   * - ``cover_done_host_error``, ``cover_done_pointer_error``,
       ``cover_done_aborted``, ``cover_done_protocol_error``
     - a transfer-done answer with status 1, 2, 3 and 4
     - ``read_errors``, ``sgl_errors``, ``drain_enable``,
       ``reset_first_cycle``
   * - ``cover_transfer_backpressure``
     - an FTL transfer request held with ready low
     - ``perf_4k``
   * - ``cover_vf_sqe_read``, ``cover_vf_data_write``,
       ``cover_vf_msix_write``
     - an SQE read, a data write burst and an MSI-X write whose AxUSER
       names a VF
     - ``sriov_smoke``
   * - ``cover_ftl_abort_all_one_vf``, ``cover_ftl_abort_all_functions``
     - an abort-all naming one VF, and one with ``all_fn`` set
     - ``sriov_smoke``, ``sriov_two_drains``
   * - ``cover_vf_flr_done``
     - ``flr_done_o`` of a VF high
     - ``sriov_two_drains``
   * - ``cover_two_function_drains``
     - two functions each seen draining after the other's drain began. A
       drain begins at the B response of a CC write that clears CC.EN or
       asks for an abrupt shutdown, or at the rise of ``flr_req``, and is
       seen running by a CSTS read sent later that returns RDY 1 (and SHST
       01b for an abrupt shutdown), or while ``flr_done_o`` stays low
     - ``sriov_two_drains``
   * - ``cover_drain_beside_admin_of_other_function``
     - an SQE read of the admin SQ of one function, or an MBX_HEAD read
       showing an entry of it, while another function is seen draining
       before and after it
     - ``fn_drain_admin``
   * - ``cover_resource_write_refused``
     - an FN_STATUS read with bit 7 set, sent after the B response of an
       FN_QUEUES or FN_VECTORS write of that function
     - ``sriov_errors``
   * - ``cover_vector_joins_range``
     - an FN_VECTORS write read back with its new value, whose range holds a
       vector outside the range read before it
     - ``sriov_vector_join``, ``sriov_errors``
   * - ``cover_bus_master_fatal_error``
     - an FW_EVENT read of event 10
     - ``bme_toggle``, ``bme_drain``, ``sriov_fetch_drop``
   * - ``cover_abort_limit_pf``, ``cover_abort_limit_vf``
     - Abort Command Limit Exceeded in the admin CQE of an Abort of the PF,
       and of a VF
     - ``abort_limit``, ``sriov_vf_traffic_rules``
   * - ``cover_park_limit_pf``, ``cover_park_limit_vf``
     - an MBX_PARK write for a slot of the PF while four of its slots are
       parked, and for a slot of a VF while one is
     - ``fn_park_limit``
   * - ``cover_event_merged_count``
     - an FW_EVENT_COUNT read that is not zero
     - ``sriov_event_flood``
   * - ``cover_vf_doorbell_past_queue_count``
     - a doorbell of an enabled VF whose local queue is above its FN_QUEUES
       count
     - ``sriov_errors``
   * - ``cover_vf_create_cq_iv_past_vector_count``
     - Invalid Interrupt Vector in the admin CQE of a Create I/O CQ of a VF
       whose IV is at or past its FN_VECTORS count
     - ``sriov_errors``

Every test named for a function point runs on the client build only. The
boot build compiles those points with one function, where they cannot be
hit, except ``cover_bus_master_fatal_error`` and
``cover_abort_limit_pf``. ``make coverage`` adds the counts of a point over
every run of both builds, so it does not ask the boot build for them.

The monitors take a few shortcuts, so a hit shows that the case happened
at the ports, and a point can be hit by a test other than the one named:

- ``cover_prp_chain_prp1_last_dword`` remembers the PRP2 pages of the last
  four SQEs with PRP1 at offset 0xFFC, and the bit bucket point the last
  four last segments, without tying them to a command.
- ``cover_drain_with_slots_held`` counts the slots held by the FTL only, so
  up to four may be with firmware.
- A CQE is recognised by its address inside a CQ, and the entry by its
  strobes, since the AW may name the start of the beat.
- A drain ends for the monitor at the first CSTS read that shows RDY 0 (or
  SHST 10b after an abrupt shutdown) or at the rise of ``flr_done_o``. Only
  CSTS reads, ``flr_done_o`` and the start of the other span count as
  evidence, so two drains that overlap between two polls are not seen.
  Fatal errors are not taken as drain starts.
- The start of a drain is the next BAR0 B response after its CC write beat.
  The testbench's BAR0 master waits for each B in the function tests.
- The park count of a function comes from the MBX_PARK writes of its slots,
  with the function of a slot taken from MBX_HEAD reads. A park counts as
  taken while it is within the limit, and it is released at the MBX_ANSWER
  of its slot or the reset release of its function. The block keeps a
  parked slot until its CQE is passed on, so the monitor can only see the
  limit later than the block, never earlier.
- The resource ranges are those read back from FN_QUEUES and FN_VECTORS,
  or their reset values. A write makes them unknown until the next read.

Completions ahead of their transfers
------------------------------------

An FTL completion can be taken while a transfer request of its slot is still
open. The CQE must then wait for every answer of the slot, and the slot must
not be dispatched again before that. We check it with the tests below, on
both builds. The stimulus of the first three is in
``dv/tests/cases/cpl_open_xfer.txt``.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``cpl_open_xfer``
     - the CQE after the answers, with the FTL's status or a recorded
       transfer error, event 9 with the slot, and other CQs posting meanwhile
   * - ``cpl_open_reuse``
     - no dispatch of the slot while its request is open, and the next
       command in the slot completing with its own data
   * - ``cpl_open_wait``
     - no hang when the FTL waits on its answer stream before its next
       completion, or on its completion before taking an answer
   * - ``delete_sq_walk``, rounds 8 to 10
     - the Delete I/O SQ CQE after a list line read ahead that no request
       needs, so the wait for list reads is the only thing that orders them

The host memory model fails any run in which a host write reaches a
command's data bytes after its CQE, and reports whether an MSI-X message
came in between. This check is on in every top-level test.

Firmware answers ahead of their transfers
-----------------------------------------

Firmware can write the answer of an admin command while a transfer request
of its slot is open. The answer must then wait at the head of the answer
queue, so the CQE comes after the request's data, and a request taken in
the cycle the answer is taken is not owned. We check it on both builds with
the tests below, which control the cycle of the request handshake and of the
MBX_ANSWER write. Their stimulus is in ``dv/tests/cases/admin_answer_open.txt``
and ``dv/tests/cases/admin_answer_take.txt``. The host memory check above
covers admin commands as well, and is what reports a CQE ahead of its data.
The
assertion ``a_no_answer_over_open_transfer`` of ``sx_dma`` checks the rule
for owned requests in every run, including an answer taken in the cycle
the last request's answer is taken, which neither test notices.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``admin_answer_open``
     - Identify and Set Features answered 0, 1, 5 and 200 cycles after the
       request, the CQE after the request's answer with firmware's DW0 and
       status, and answers behind a held one
   * - ``admin_answer_cycles``
     - the rows of the answer table, from 4 cycles before to 4 cycles after
       the request, and requests of length 0 that must not hold the answer
   * - ``admin_answer_take``
     - a second request of the slot in the cycle before, the cycle of and
       the cycle after the take of the answer, in both directions, with the
       answer written alone or released by the first request's answer: its
       status, event 6 and no access when it is not owned, and the CQE after
       its data when it is served

Shutdown acknowledgement
------------------------

FW_STATUS[3] must read 1 in the cycle before BVALID of the FW_CTRL[2] write
rises and 0 from that cycle on. ``test_flush_status_cycle`` of
``dv/unit/regs`` checks this against a stand-in for ``sx_ctl``, and
``fw_ack_cycle`` checks it at the top level on both builds, over nine
shutdowns of three kinds: a ready controller acknowledged after its I/O, a
ready controller acknowledged while the FTL still holds commands, and a
disabled controller. Its own FW_STATUS reads sample every cycle from 4
before to 4 after the rise of BVALID in each kind, and the run fails if the
cycle before or the cycle of the rise was never sampled. The checks and
their limits are listed in ``dv/tb/README.rst``.

Same-cycle paths on the FTL streams
-----------------------------------

No FTL output may depend in the same cycle on an FTL input other than the
valid and payload of its own stream. ``ftl_same_cycle`` drives the FTL
inputs from the outputs of the same cycle and flips each input once more
in every cycle, with the design evaluated again at clk low, so a
combinational path shows as an output that moves (see ``dv/tb/README.rst``).
It runs over held completions and answers of status 4 with event 6. It
finds a path only in the states that its traffic reaches. ``make elab``
checks the same rule on the whole elaborated design of each build, with every
flop and RAM macro removed, so that no FTL output may stay in the
combinational cone of another stream's input.

Abort and queue deletion
------------------------

We list every rule that the interface specification gives for Abort and for
Delete I/O SQ and CQ, with the tests that check it. All of them run on both
builds. The Abort monitor of ``tests_abort_rules.cpp`` (see
``dv/tb/README.rst``) runs in every test of that file.

.. list-table::
   :header-rows: 1

   * - rule
     - tests
   * - a fifth Abort while four are outstanding ends with Abort Command
       Limit Exceeded, sends no request and kills nothing, and an Abort is
       taken again once the four are done
     - ``abort``, ``abort_limit``
   * - a command still waiting to be sent is ended with Command Abort
       Requested or sent ahead of the kind-1 request, and each outcome gets
       its status and DW0 exactly
     - ``abort``, ``abort_offered``, ``abort_hit_once``
   * - a command whose SQE arrives after the Abort's is ended in the block
       or sent after the kind-1 answer, with the status and DW0 of its row,
       also when the answer meets it at dispatch
     - ``abort_finish_race``
   * - a descriptor already offered counts as sent
     - ``abort_offered``
   * - one kind-1 request per Abort, with the target's SQID and CID and the
       Abort's own slot, and the Abort's CQE only after the answer
     - the monitor, ``abort_answer_wait``
   * - DW0 bit 0 clear when the block or the FTL aborted the command, set
       when it was not found
     - ``abort``, ``abort_answer_wait``, ``abort_sqid_past``,
       ``abort_finish_race``, and the monitor's check at every Abort CQE of
       the PF
   * - an entry stops matching after its first hit
     - ``abort_hit_once`` (boot, where the target ends in the block; the
       client sends it ahead of the kind-1 request in every seed run)
   * - an entry stops matching after a kind-1 answer with ``found`` set
     - ``abort_found_once``
   * - matching is by SQID and CID, all 16 bits of the SQID
     - ``abort_sqid_past``
   * - an SQID past the I/O queue count takes no entry, sends no request and
       completes not found, after the limit check, within 200 cycles of an
       earlier Abort's kind-1 request
     - ``abort_sqid_past``, ``abort_past_behind_full``, ``abort_limit``
   * - a command waiting to be sent is either ended in the block or sent
       ahead of the kind-1 request or the abort-SQ request, never after it
     - ``abort_offered``, ``delete_sq_states``
   * - a command whose entry is fetched after the Abort has completed is
       not aborted
     - ``abort``
   * - in a drain, an Abort whose request has gone waits for the answer and
       the drain does not end before it
     - ``abort_drain``
   * - Delete I/O SQ and CQ identifier checks, and Invalid Queue Deletion
       after the identifier check
     - ``delete_cq``, ``queue_create_delete``
   * - every command rung on the SQ before the Delete completes exactly once
       before the Delete's CQE, with Command Aborted due to SQ Deletion or
       the FTL's status, entries not yet fetched included, whether CQ credit
       or the slots held them back, and a tail doorbell taken after the
       Delete started is ignored with event 1 and FW_EVENT[23] clear
     - ``delete_unfetched``, ``delete_sq_traffic``, and the reference
       model's check at the Delete's CQE in every Delete
   * - a Delete I/O SQ whose entries left wait for the credit of a full CQ
       waits until the host takes the CQ and they have completed
     - ``delete_cq_full``
   * - entries fetched after the Delete started never reach the FTL
     - the FTL model check of descriptors after the abort-SQ request
   * - every command of the SQ completes once with Command Aborted due to SQ
       Deletion, whether waiting to be sent or held by the FTL
     - ``delete_sq_traffic``, ``model_delete_sq_order``,
       ``delete_sq_states``
   * - completions already waiting to be posted keep their status
     - ``delete_sq_states``
   * - transfer requests of the SQ are answered aborted with no host access
     - ``model_delete_sq_aborted_transfer``
   * - the Delete's CQE follows every I/O command outstanding when the SQ's
       last fetch returned, on any queue, and other SQs keep running
     - ``delete_sq_wait_all``, and the reference model's check of the SQ's
       own commands in every Delete
   * - the Delete's CQE follows the list and segment reads of the SQ, and a
       transfer being walked finishes normally
     - ``delete_sq_walk``
   * - admin commands are not waited for
     - ``delete_sq_admin``
   * - no head of the deleted SQ reaches the SQ created again
     - ``delete_sq_traffic``, ``queue_create_delete``
   * - Delete I/O CQ clears the tail, phase, credit and vector
     - ``delete_cq``, ``delete_cq_clear``

``abort_offered`` and ``delete_sq_states`` accept both orders that the
specification allows between an Abort or a Delete I/O SQ and a command
waiting to be sent, and so does ``abort_hit_once``. In the seeds run so far
each round showed one order only. On boot a command aborted first always
ended in the block. On the client, whose output buffer is not compared with
the Abort table again, it was sent and found.

SQ heads and SQE read IDs
-------------------------

The reference model moves its SQ head per entry, in the cycle the last beat of
that entry is seen on the host read channel, and checks the SQHD of every CQE
in every test against the rules of the interface specification (Queue
protocol rules). The read ID of every SQE read is checked against the reads
in flight on all functions. ``dv/tb/README.rst`` gives the bounds as the
model applies them.

.. list-table::
   :header-rows: 1

   * - rule
     - tests
   * - SQE reads of one SQ in flight carry one ID, reads of different SQs in
       flight carry different IDs
     - every SQE read, ``head_admin_held_read``, ``head_io_held_read``,
       ``model_sq_head_in_order``, ``sq_wrap_fetch``
   * - the SQHD of a CQE is past the command's own entry
     - every CQE, ``head_admin_held_read``, ``head_admin_held_beats``,
       ``head_io_held_read``, ``model_sq_head_in_order``
   * - the SQHD passes no entry whose last beat came after the CQE's AW
     - every CQE, ``head_admin_held_beats``
   * - the SQHD covers every entry whose last beat was in a cycle up to
       min(C, A) - 3
     - every CQE outside a drain
   * - the head moves past an entry as soon as its beats are in, within one
       read
     - ``head_admin_held_beats``
   * - a slow SQE read delays only the head reports of its own SQ
     - ``head_retire_two_sq``
   * - the last CQE of an SQ with nothing outstanding reports the tail
     - every CQE, ``head_io_held_read``, ``head_admin_held_read``
   * - a fetch tag is held until 2 cycles after the last beat of its read
     - the 12-cycle fetch checks of ``doorbell_storm``,
       ``doorbell_storm_tails`` and ``sriov_latency``

Functions
---------

The client build's functions are checked at the top level by the tests of
``tests_functions.cpp``, ``tests_sriov.cpp`` and ``tests_fn_limits.cpp``, on
top of the per-function host driver, reference model, FTL and firmware
models (see ``dv/tb/README.rst``). In every test the host memory model fails any access
whose AxUSER names a function other than that of the command, queue or vector
it serves, and any access of a function whose drain has ended or whose bus
master enable is low. The assertion ``a_idle_all_free`` of ``sx_nvme`` checks
in every run that an idle block has every slot, fetch tag and mailbox entry
back.

.. list-table::
   :header-rows: 1

   * - rule or case
     - tests
   * - every CQE and data byte of the PF and the seven VFs, local SQIDs
     - ``sriov_smoke``
   * - throughput and share of the PF and three VFs, 512-byte rate over four
       functions, latency and both storms over eight functions (DR-V5)
     - ``sriov_perf_4k``, ``sriov_perf_small``, ``sriov_latency``
   * - a VF FLR, CC.EN clear and abrupt shutdown with 64 commands in flight
       while the others run
     - ``sriov_vf_flr``, ``sriov_vf_disable``, ``sriov_vf_abrupt``
   * - doorbell past the count, IV past the vector count, resource write
       while enabled, overlapping range
     - ``sriov_errors``
   * - a read discarded before issue at a VF's CC.EN clear and bus master
       enable drop (DR-V1), admin SQE reads caught by FLRs (DR-V2)
     - ``sriov_fetch_drop``, ``sriov_admin_reset_room``
   * - one AER per function and a normal shutdown of each (DR-V3), PF CC.EN
       clear with the HMB on (DR-V4), event flood of one VF (DR-V6)
     - ``sriov_aer_shutdown``, ``sriov_pf_hmb_drain``, ``sriov_event_flood``
   * - a vector that joins a range, the release 1.0 traffic cases on a VF,
       two drains at once and a PF FLR during a VF drain
     - ``sriov_vector_join``, ``sriov_vf_traffic_rules``,
       ``sriov_two_drains``
   * - the park limit of the PF and of a VF: a park within it gives the
       admin CQ entry back, and one past it is ignored
     - ``fn_park_limit``
   * - admin commands of the PF and a VF, through the mailbox and the
       hardware engine, while another VF drains by CC.EN clear, FLR and
       abrupt shutdown
     - ``fn_drain_admin``
   * - the mailbox room of an admin entry returns once after an SQE read
       error, a drain that meets the entry between its first beat and its
       parse, and a CC.EN clear with admin commands held by firmware and a
       new enable within 40 cycles
     - ``adm_room_sqe_error``, ``admin_room_drain_parse``,
       ``admin_room_quick_enable``

Each changed unit has unit tests of its function logic in ``dv/unit``, listed
in its note under ``doc/units``. The Murphi model ``sx_fn_drain.m`` checks the
shared reservations against function drains (see ``doc/models.rst``).

Interrupts outside operation
----------------------------

A vector that opens while the controller is not running loses its PBA bit,
and its message is dropped. So does one whose message has not been granted
when a drain starts.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``msix_drain_unmask``
     - a pending vector unmasked, or released by the function mask, during
       a CC.EN clear drain sends no message then or after the next enable,
       and its PBA bit reads 0
   * - ``msix_shutdown_function_mask``
     - the same for the function mask cleared once SHST reads 10b
   * - ``shutdown_unmask``
     - the same for a vector unmasked once SHST reads 10b
   * - ``dv/unit/regs`` (``release_before_drain``)
     - three vectors opened 0, 1 or 2 cycles before a drain starts: only
       those granted before it send a message

Results
-------

The totals of the last ``make coverage`` are in the measured results of the
README, and the cover-point counts of a run are in
``build/coverage/report/cover.txt``.

The per-unit figures below are from the ``.ci/run`` of the release tree,
whose totals are 95.7% of lines (3,279 of 3,427) and 95.6% of branches (5,299
of 5,542), with 39 of 39 cover points hit. Each row merges all files of the
unit, both builds and its unit testbench.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - shared helpers (``rtl/common``)
     - 91.4%
     - 91.3%
   * - ``sx_adm``
     - 98.3%
     - 96.3%
   * - ``sx_arb``
     - 100.0%
     - 98.9%
   * - ``sx_buf``
     - 100.0%
     - 100.0%
   * - ``sx_cmd``
     - 85.5%
     - 92.0%
   * - ``sx_cpl``
     - 95.3%
     - 99.2%
   * - ``sx_ctl``
     - 91.1%
     - 98.1%
   * - ``sx_dma``
     - 98.6%
     - 98.8%
   * - ``sx_hmb``
     - 92.2%
     - 98.7%
   * - ``sx_irq``
     - 100.0%
     - 100.0%
   * - ``sx_nvme``
     - 100.0%
     - 100.0%
   * - ``sx_prp``
     - 99.7%
     - 97.8%
   * - ``sx_regs``
     - 98.8%
     - 96.7%
   * - ``sx_sqf``
     - 100.0%
     - 98.9%

The lowest unit is ``sx_cmd`` (85.5% of lines). The per-file
counts are in the report that ``make coverage`` writes to
``build/coverage/report``, and the annotated sources in
``build/coverage/report/annotate`` show which blocks are missed. Which blocks
these are has not been looked into.

Cost
----

These figures are from an older tree with 157 top-level runs, measured on a
shared eight-core machine under a load of 14 to 19, so wall times vary by a
third from run to run. Processor time is the steadier figure.

.. list-table::
   :header-rows: 1

   * - step
     - processor time with coverage
     - without
   * - top-level harness, client then boot, 2 compile threads
     - 3 min 32 s (2 min 58 s wall)
     - 2 min 34 s (2 min 41 s wall)
   * - largest unit testbench (``tb_arb``)
     - 159 s
     - 163 s
   * - the 157 top-level runs of both builds
     - 493 s
     - 355 s
   * - one ``tb_arb`` run
     - 7.8 s
     - 7.2 s
   * - ``make coverage``
     - 4.3 s
     -

So instrumentation costs about 40% on the harness build and runs and little
on the unit testbenches. A complete ``make test`` with coverage and
``JOBS=2`` took 34 minutes of wall time here. About 7 of them were pauses
while other binaries were built, and 7 of the 32 unit testbenches were
already built, so a clean run is closer to 40 minutes at this load. The unit
testbench builds, one at a time with two compile threads each, take most of
it. The top-level runs, two at a time, took 8.7 minutes. With every
testbench already built, ``make test`` took 7.2 minutes of wall time.

The unit testbench models are compiled at ``-O0``. Verilator turns each
testbench's ``initial`` block, with its tasks inlined, into C++ coroutines of
tens of thousands of lines, and ``-O1`` spends most of the build on them. We
measured eight builds both ways at a load of about 30, in processor seconds
with coverage, and the four seeds of each on the same binaries:

.. list-table::
   :header-rows: 1

   * - testbench
     - build at ``-O1``
     - build at ``-O0``
     - four seeds at ``-O1``
     - four seeds at ``-O0``
   * - ``tb_adm``, client and boot
     - 306, 142
     - 121, 72
     - 2.7, 2.7
     - 13.0, 13.0
   * - ``tb_arb``, client and boot
     - 503, 514
     - 173, 156
     - 51.9, 4.4
     - 420.8, 29.6
   * - ``tb_buf``, client and boot
     - 75, 73
     - 34, 28
     - 1.9, 1.5
     - 9.7, 8.4
   * - ``tb_cmd``, client
     - 115
     - 54
     - 0.7
     - 4.3
   * - ``tb_cpl``, client
     - 71
     - 28
     - 1.7
     - 10.4

In the ``.ci/run`` of the same tree, every unit build at ``-O0`` cost less
than its ``-O1`` build, seeds included, except the client builds of
``tb_arb``, ``tb_cpl_once`` and ``tb_sqf_slots``. For the builds not in the
table, the ``-O1`` cost is an estimate: 2.7 times the ``-O0`` build, the
ratio of the table, and an eighth of the ``-O0`` seeds. The seeds of those
three took 105 s, 127 s and 116 s each at ``-O0`` (421 s, 510 s and 463 s
for four), and the four ``tb_cpl_once`` seeds ran past the 600 s wall-clock
limit of a unit run on that loaded machine and failed. Each of the three
therefore names its client build in its ``optimize`` file, and
``scripts/run_tests.sh`` compiles the builds named there at ``-O1``.

Storm and exact-cycle checks
----------------------------

A few checks aim at rules that fail only under a BAR0 write in every cycle
or in one exact cycle:

- ``create_cq_head_storm`` (top level, both builds) rings two Create I/O CQ
  commands during a CQ head doorbell in every cycle and requires each to
  complete within its idle latency plus 12 cycles for the SQE read and 8
  cycles for itself and each Create ahead of it at the CQ credit table, then
  fills every CQ to exactly its credit.
- ``doorbell_storm_tails`` (top level, both builds) writes an SQ tail
  doorbell in every cycle while slots, fetch tags and CQ credit stay free,
  and checks the 12-cycle bound of the arbitration rule. A copy of the
  design with the BAR0 write hold tied low fails it on both builds.
- ``test_flush_status_cycle`` of ``dv/unit/regs`` reads FW_STATUS so that
  the read samples each cycle from 5 before to 10 after the rise of BVALID
  of an FW_CTRL[2] write. FW_STATUS[3] must read 1 before that cycle and 0
  from it on. The testbench stands in for ``sx_ctl`` and drops the request
  in the cycle after the acknowledge pulse, so the exact cycle is checked
  for ``sx_regs`` alone and not at the top level.

Gate-level simulation
---------------------

``make gls`` runs ``rw_multi`` and a reset check from X on the synthesized
netlist of each build. Its method and limits are given in the sign-off note.
It is not part of CI, because it builds a Verilator model of each netlist.

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone. It installs the system packages it
needs, ccache among them, and fails when Verilator, slang, Yosys, SymbiYosys
or eqy is missing. It sets ``JOBS`` to the number of cores and runs
``make lint elab``, then ``make test formal mutants``, and then
``make coverage`` on the data of that ``make test``. The three middle targets
run side by side, and their builds, simulations and proofs take turns in one
pool of ``JOBS`` slots, the jobserver of that ``make -j``
(``scripts/slot``). When ccache is installed, ``make`` puts it in front of
the compiler of every Verilator build. The wall and processor time of every
build, run and proof goes to ``build/times.txt``.

``make perf``, ``make gls``, ``make model``, ``make synth``, ``make sta`` and
``make pnr`` are not run by CI.

One ``.ci/run`` on a clean clone of the release tree took 534 s on 8 cores,
with a layout run of three threads beside it for its first 5 minutes. It ran
lint, elaboration, 397 test runs (264 of them top-level runs), 6 proofs, 32
mutant rows and coverage.
