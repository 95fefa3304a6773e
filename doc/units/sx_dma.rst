sx_dma
======

``sx_dma`` runs 16 transfer contexts, one per segment ``xid``, and owns the
host AXI4 master (``sx_dma_mux``). A transfer request takes a free context,
asks ``sx_prp`` for its segments, splits them into pieces and answers once
when the last piece has its write response. The contexts, the intake and the
answers live in ``sx_dma.sv``. The splitter, the piece stage, the reorder-slot
free list, the held data read and the owners of data write bursts are in
``sx_dma_piece.sv``, which reports every piece made, dropped or finished back
to the contexts by ``xid``.

Transfer flow
-------------

- Intake. Length 0, length over MDTS, an offset past MDTS (for command
  data) or ``hmb`` set on a build without HMB is answered
  ``SX_XFER_PROTOCOL`` with an ``SX_EV_FTL_PROTOCOL`` event. An HMB access
  goes to ``sx_hmb`` as ``hmb_req`` in the cycle it is taken, so the intake
  waits for ``hmb_req_ready``. Others queue for one ``seg_req`` each.
- Segments. ``seg`` from ``sx_prp`` and ``hmb_seg`` from ``sx_hmb`` take turns
  into the splitter when both are valid.
- Splitter. One segment at a time, one piece per cycle. A piece ends at the
  host page, at the ``min(MPS, 512)`` block (to host) or ``min(MRRS, 512)``
  block (from host) and at the 4 KiB block of the SRAM address. The SRAM
  address is a per-context cursor that starts at ``sram_addr``. A segment
  with ``error`` or ``aborted`` set never enters the splitter. A bit bucket
  segment is cut like a data segment, one piece per cycle, but no piece is
  loaded, so only the cursor moves.
- Piece stage. To the host, ``rpiece`` goes to ``sx_buf`` and the context is
  queued for the B of that burst. From the host, a reorder slot comes off a
  32-entry free list, ``wpiece`` goes to ``sx_buf`` and the AR (ID = slot,
  address aligned down to the bus, full-width beats) waits in a one-entry
  hold register for the read mux. ``wdone`` frees the slot.
- Answer. A context answers when its last segment is split and no piece is
  pending. The status is aborted, else pointer error, else host error, else
  OK. A fault segment of kind ``SX_SERR_DATA`` gives a host error. On an HMB
  transfer any other fault gives a protocol error. ``slot_err`` leaves in the
  same cycle as the answer, never with an aborted answer and never for an
  HMB transfer. ``hmb_done`` pulses after the answer of a transfer that went
  to ``sx_hmb``.

Host master
-----------

SQE reads win over list reads, then HMB descriptor reads, then data reads,
through one registered AR stage, so an SQE read on an idle bus reaches the port one cycle
after it is offered. Read data is registered once and flagged by ID class.
Writes take one whole burst at a time, round robin over data, CQE and MSI-X,
all on ID 0. W beats follow the accepted AW. The owner of each burst is queued
(32 deep), and B responses are handed back in that order. Bus master enable
low stops new AR and AW, including one already in the registered stage but
not yet shown on the bus. A request is never shown on the bus while the
enable is low, in a drain or not.

Drain
-----

New and queued transfers are answered aborted without host access. Segments
already requested are consumed without pieces. An unoffered piece is dropped,
and an offered ``rpiece`` is withdrawn because ``sx_buf`` stops taking them.
An offered ``wpiece`` is still handed over, so the handshake stays legal. The
held data read is dropped and its reorder slot freed here, and every write
burst not yet picked is taken and dropped with a local OKAY response, so CQE
and MSI-X sources also see their bursts finish. Both happen whatever the bus
master enable. A piece that finishes during the drain (``wdone`` or B) marks
its transfer aborted.

A read held in the AR stage and not yet shown when a drain starts with bus
master enable low is dropped there. The mux answers it with ``len + 1``
local beats on its ID, each with SLVERR and the last flagged, in cycles
without a host beat, and holds the AR stage until the last of them. Every
class then sees its read end as it would after a host error in a drain:

- ``sx_sqf`` counts the beats against its fetch tag and frees the tag on the
  last one. Entries that had not started get no slot in a drain.
- ``sx_prp`` counts the beats against the walker context and ends its list
  read on the last one.
- ``sx_hmb`` leaves ``ST_WAIT`` on the beat and answers its request aborted.
- A data read reaches ``sx_buf`` as SLVERR beats, handled like a host read
  error, and the ``wdone`` in the drain marks the transfer aborted.

Reads in flight are covered by these idle signals:

- SQE reads by ``sx_sqf`` (a fetch tag stays busy until its last beat).
- HMB descriptor reads by ``sx_hmb`` (``ST_WAIT``).
- Data reads by ``sx_dma`` (a reorder slot returns to the free list only
  with its ``wdone``).
- Any read held in the AR stage or owed local beats by ``sx_dma`` through
  the mux.

For list reads the idle of ``sx_prp_lines`` counts only reads not yet handed
to the mux. We have not checked whether an issued list read keeps ``sx_prp``
busy through its other stages until the last beat.

Hazards and gaps
----------------

- A piece counts as pending from the cycle it is made, so no answer can pass
  a piece still in the piece stage.
- The splitter holds one segment. A write transfer short of reorder slots
  stalls read segments behind it until a slot is freed.
- SQE and list reads are not withheld by the mux in a drain. Their sources
  must stop offering them, or an offered read is issued.
- A local beat may fall between two host beats of a burst on another ID, as
  AXI read interleaving allows. Every read class counts beats per ID.
- ``dv/unit/dma`` checks every piece and answer against a split model, with
  host read and write errors, pointer errors, protocol faults, aborted and
  bit bucket segments and CQE bursts in the write mux. It then runs two
  drains, one with bus mastering on and one with it turned off while a data
  read waits for the mux, and checks that no data read or write burst
  reaches the bus after the drain (or bus master enable low) except one
  already taken, that reads issued before it finish, that transfers taken
  in the drain get no segment request and answer aborted, that every
  transfer that lost a piece answers aborted, and that ``idle_o`` rises. HMB
  transfers go to a segment model that stands in for ``sx_hmb``, and the
  testbench checks that the two segment sources take turns when both wait,
  that HMB faults map to protocol and host errors with no slot error, and
  that every HMB transfer handed out gets one ``hmb_done``. No request may
  first appear on the bus while bus master enable is low, in a drain
  included, and a data read dropped by the mux must be answered locally with
  SLVERR. Two directed cases then take an SQE read (four beats) and an HMB
  descriptor read into the AR stage, lower the enable in the next cycle and
  start a drain. The read must never be shown, ``idle_o`` must stay low, and
  exactly ``len + 1`` SLVERR beats must return on its ID. It does not run
  MSI-X bursts or HMB descriptor reads through the mux, and it does not
  measure the throughput targets.
