sx_prp
======

``sx_prp`` turns a byte range of a command into host segments with several
walker contexts, so a context waiting for a list line never holds up the
others. The client build has three contexts and the boot build two
(``walker_contexts`` of the configuration). It is
split into five modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``sx_prp``
     - context state (phase, request position and bytes left, load error,
       abort), the round-robin walk issue, the pipeline control, the segment
       mux, the segment FIFO and, on the client build, the page cut of SGL
       data runs
   * - ``sx_prp_load``
     - request intake: context choice, command table read, data length and
       request checks
   * - ``sx_prp_list``
     - the PRP walk: PRP1, PRP2 and the list page in use per context
   * - ``sx_prp_sgl``
     - the SGL walk (client build only, not instantiated on boot)
   * - ``sx_prp_lines``
     - the list prefetch buffer, its line tags and valid bits, the list read
       per context and the queue of contexts with a list read to issue

Two tables are RAMs, each an ``sx_ram_1r1w``:

.. list-table::
   :header-rows: 1

   * - table
     - shape
     - macros (client and boot)
     - access
   * - list prefetch buffer
     - client 32 x 128 (a qword pair a word, written one half at a time with
       the write mask, so an SGL descriptor comes out in one read), boot
       32 x 64 (one qword a word)
     - client 3 x fakeregfile_32x46, boot 1 x fakeregfile_64x64
     - one write a cycle from the list beats, one read a cycle in S2
   * - segment FIFO
     - 32 x 89 runs (client) or 32 x 82 segments (boot)
     - 2 x fakeregfile_32x46 on each build
     - one push a cycle from S4, one pop a cycle, behind the two-entry flop
       head of ``sx_fifo_ram``

The rest of the per-context state (the DPTR copy, the list page in use, the
SGL cursor, position and bytes left) is kept in flops. With three or two
contexts each of these arrays is well under the 1,024 bits at which the RAM
wrappers use a macro.

A buffer row is addressed by context, line and entry, so the depth is that of
a power-of-two count of contexts. On the client the rows of context 3 are
never written or read, and its 32-row macros would hold them anyway.

The number of contexts is a choice of this unit. With no list waits a
context turns a 4 KiB request round in about 12 cycles, far more than the
rate targets need. What the count sets is how many requests can wait for list
lines or SGL segments at once, which only commands with PRP lists or many SGL
descriptors notice. The table below gives the unit figures of each build.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctl_i`` (``sx_ctl_t``)
     - in
     - ``drain`` per function, ``clear`` of any function drops the kept
       positions
   * - ``fw_cfg_i`` (``sx_fw_cfg_t``)
     - in
     - namespace LBA sizes, CFG_SGL status codes
   * - ``sq_del_i`` (``sx_sq_del_t``)
     - in
     - SQ being deleted
   * - ``seg_req_*`` (``sx_seg_req_t``)
     - in, valid/ready
     - byte range of a slot's data, with ``xid``
   * - ``slot_free_valid_i``, ``slot_free_i``
     - in, pulse
     - slot returned by ``sx_cpl``
   * - ``seg_*`` (``sx_seg_t``)
     - out, valid/ready
     - host segments, ``fn`` the command's function
   * - ``tbl_req_*``, ``tbl_rsp_*`` (``sx_cmd_entry_t``)
     - out, in
     - command table read by slot, answer in request order with no ready
   * - ``ar_*``, ``r_valid_i``, ``r_i``
     - out, in
     - list reads, ``user`` the function of the command the read serves
   * - ``del_busy_o``
     - out
     - a list read of the SQ in ``sq_del_i`` is out
   * - ``idle_o``
     - out
     - no request, operation, segment or list read in the unit

Pipeline
--------

A request goes to a free context that last served the same slot, and
otherwise to the next free one in turn. Until the table answer arrives, the
request's offset and length wait in the context's position and bytes-left
registers. The table answer is a register in ``sx_cmd``, so it is used in
its valid cycle. In that cycle the context's DPTR copy is compared with the
new DPTR and overwritten, and T2 registers the data length (``(NLB + 1) <<
(LBADS + 9)``, ``(NR + 1) x 16`` for dataset management, ``total`` for
admin) with the compare result, PSDT, opclass, SQID, CID and PRP1 offset. T3
computes the list entry count ``(PRP1 offset + length - 1) >> 12``, the
start position, the range check, the SQ deletion check and the reuse
decision, and writes them straight into the context registers.

The walk position and the lines of a context are reused only when all of
these hold, and otherwise dropped, with a list read in flight marked to be
discarded:

- the context last served the same slot, and neither ``slot_free`` for that
  slot nor ``ctl_i.clear`` has come since;
- the DPTR equals the context's copy from its last command;
- CID, SQID, SGL or PRP, data direction and list entry count are equal.

``slot_free`` covers every rebinding of a slot outside a drain. ``sx_dma``
passes on only requests for slots that the FTL or firmware owns, and the
compares stay as a second guard: a request that loaded the word of a
completed command into a context would leave the next command bound to that
slot differing in its DPTR or CID, so it would not walk the old list. ``dv/unit/prp`` has a directed case of this: the slot is returned, a
request for it is sent, and a command with the same CID and a new list page
is bound to it and asked for the same offset.

An SGL command (PSDT 01b on the client build, not admin) starts at position ``offset``, a PRP command at ``PRP1 offset + offset``.

One walk operation per context is in flight, and a round-robin pick issues
one per cycle:

- S1 picks the operation from the context state: abort, load error, or a walk
  operation of ``sx_prp_list`` or ``sx_prp_sgl``.
- S2 looks the entry or descriptor up by line address and valid bits and
  reads the buffer.
- S3 registers the buffer output and adds up the host address of an SGL run.
- S4 checks the entry or descriptor, pushes the segment and updates the
  context.

A context issues its next operation once the previous one has left S4, so it
runs one operation every five cycles, and the contexts together up to three
(client) or two (boot) in five. An SGL data operation covers the request and
its descriptor as far as both go, in one run of up to the request length. On
the client build the segment FIFO holds runs, and a stage behind it cuts each
run at 4 KiB host pages (a bit bucket at 4,096 bytes) and sends one segment
per cycle. PRP operations always push one page.

With back-to-back requests and no backpressure, ``dv/unit/prp`` (``make
test``) measures:

.. list-table::
   :header-rows: 1

   * - requests
     - client, three contexts
     - boot, two contexts
     - needed for 6.5 GB/s
   * - 4 KiB of 8 KiB reads, PRP1 and PRP2
     - 3.9 cycles per request
     - 5.8 cycles per request
     - 227 cycles per request
   * - 4 KiB of 8 KiB reads, SGL1 data block
     - 3.9 cycles per request
     -
     - 227 cycles per request
   * - 64 KiB on one SGL1 data block
     - 400 requests, 6,400 segments in 6,415 cycles
     -
     - 3,630 cycles per request

A miss reads from the needed entry to the line end, the list-page end or the
command's last entry (PRP), or to the line end or the segment end (SGL). A hit
prefetches the next line while the list page or segment goes on. Reads use ID
``SX_ID_LIST + context``, size 8 and INCR, so they carry exactly the entries
they name. One read per context is in flight, its line reserved first. A
prefetch never crosses a PRP list-page end. An SGL segment may run into the
next 4 KiB page, and its next line is then read with a burst that starts at
the page boundary.

The list read queue holds only context numbers. The AR is formed at its head
from that context's line tag and first and last entry. These cannot change
while the read waits, because a context has one list read in flight, the next
one needs the beats of the last, and a new command only marks the read to be
discarded.

PRP walk
--------

The page index of a position is ``position >> 12``. Index 0 is PRP1, index 1
is PRP2 when the command spans at most two pages, and otherwise the entries
come from the list. The context keeps the list page in use (page address,
first slot, first and last entry held, last slot needed), and the walk goes
back to PRP2 only for a request that starts before that page. The last slot
of a list page is a chain pointer when more entries remain.

SGL walk
--------

Each context keeps a cursor:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - type, address
     - the current descriptor
   * - start, end
     - data offsets the current descriptor covers (end saturates past any
       request; a segment pointer covers nothing)
   * - next address, count
     - the next descriptor of the segment and the descriptors left in it
   * - last segment
     - the current segment was pointed to by a last segment descriptor

The S1 operation for position ``p`` is:

- restart, when the cursor is not valid or ``p`` is below the start. SGL1 is
  checked and becomes the current descriptor at offset 0. When it is a data
  block or bit bucket that covers ``p``, the operation also sends the run of
  a data operation.
- data, when the current descriptor is a data block or bit bucket and ``p`` is
  below its end. The run starts at ``address + p - start`` and ends at the
  request end or the descriptor end, whichever is first. A bit bucket run has
  ``bucket`` set and address 0, and its segments carry at most 4,096 bytes
  counted from ``p``.
- fetch, when the current descriptor is a pointer or its data is used up and
  the segment has descriptors left. The next descriptor is looked up in the
  buffer, checked in S4 and made current. A pointer loads the next address and
  count from its own address and length.
- short, when the data is used up and the segment has no descriptor left. The
  request ends with Data SGL Length Invalid.

Requests in increasing offset therefore walk every descriptor once. A request
below the kept position restarts from SGL1 and walks every descriptor before
its offset again, at one pipeline pass (five cycles) per descriptor, plus one
list read round trip for every 64-byte line (four descriptors) of those
segments that is no longer in the buffer. The two lines of a context hold the
last eight descriptors read.

A segment whose last descriptor is a data block or bit bucket ends the SGL
there, whether or not it was pointed to by a last segment descriptor.

Errors
------

An entry or descriptor is checked when a segment needs it. The error segment
ends the request, with ``last`` set, address and length 0. A descriptor is
checked in this order, and the first fault gives the status:

.. list-table::
   :header-rows: 1

   * - fault
     - ``error``, ``sc``
   * - PSDT not PRP, on boot or for an admin slot
     - ``SX_SERR_CODE``, 0x11
   * - range outside the command data
     - ``SX_SERR_DATA``, 0x04
   * - list or descriptor beat with an RRESP error
     - ``SX_SERR_DATA``, 0x04
   * - PRP entry or chain pointer with an address bit above 51
     - ``SX_SERR_CODE``, 0x02
   * - PRP2, entry or chain pointer with a page offset, or a list pointer that
       is not qword aligned
     - ``SX_SERR_PRP_OFFSET``, 0x13
   * - descriptor type above 3h or subtype not 0h
     - ``SX_SERR_CODE``, 0x11
   * - segment or last segment descriptor that is not the last of its segment,
       inside a last segment, with a length of zero or not a multiple of 16, or
       with an address that is not 16-byte aligned
     - ``SX_SERR_CODE``, 0x0D
   * - segment or last segment descriptor longer than 4,096 bytes
     - ``SX_SERR_CODE``, 0x0E
   * - segment, last segment or data block descriptor with an address bit
       above 51
     - ``SX_SERR_CODE``, 0x02
   * - bit bucket in a write or dataset management command
     - ``SX_SERR_CODE``, ``fw_cfg.sgl_bucket_sc``
   * - data block of length zero with ``fw_cfg.sgl_zero_sc`` not zero
     - ``SX_SERR_CODE``, ``fw_cfg.sgl_zero_sc``
   * - SGL ends before the request
     - ``SX_SERR_CODE``, 0x0F

A faulty descriptor never becomes current, so a later request of the command
meets the same fault. Nothing past a faulty pointer is read.

Functions
---------

The function of a command comes with its table word (``tbl_rsp_i.fn``) and is
kept per context from T3. Every segment carries it in ``seg_o.fn``, and a list
read carries in ``ar_o.user`` the function of the command that queued it. A
context keeps that function with its read, because a new command in the
context only marks a read in flight to be discarded and the read still goes
out under the function that asked for it. The walk position is reused only
for a command of the same function. On the boot build the field is a
constant zero.

Aborted requests
----------------

A request for a slot whose table SQID equals an active ``sq_del_i.sqid`` at T3
is answered with one segment with ``aborted`` and ``last`` set. While
``ctl_i.drain`` is high for the function of a context's command, every walk
operation of that context does the same, also for a request that has already
sent segments, and the context queues no list read. Contexts of other
functions go on walking.

A list read waiting in the read queue whose function drains is dropped when it
reaches the head of the queue, one a cycle, without being offered, and its
context stops waiting for it then. It is never offered once its function's
drain has been seen, even in the first cycle of the drain, and a flag per
context keeps it from being offered if the drain ends before the read reaches
the head. Until the drop the context keeps the read busy, so it cannot queue a
second one. Reads of other functions ahead of it or behind it go out as
usual. Reads already taken by the host master complete and are written to the
buffer as usual. A ``ctl_i.clear`` of any function drops every kept position,
which costs at most a list re-read for the other functions.

With one function this is the drain of release 1.0, except that queued list
reads leave the queue one a cycle instead of all in the first drain cycle, so
``idle_o`` can rise up to two cycles later.

A list read can still be out when the last segment of its request has
left, for example a prefetch of the next line. Each context keeps the SQID
of its read from the cycle it is queued until its last beat, and
``del_busy_o`` is high while a read of the SQ in ``sq_del_i`` is out. The
Delete I/O SQ waits for it as well as for its marked slots.

Hazards and gaps
----------------

- An entry is valid only after its write, so a lookup never reads a refill.
- The SGL address alignment and address-width checks, and the order of the
  checks within one descriptor, are choices of this unit. The interface
  specification does not state them.
- One operation per context is in flight, so a request over many small SGL
  data blocks gets one segment every ten cycles (a fetch and a data operation
  per descriptor), and a PRP list one page every five cycles. Only SGL data
  blocks that span pages, or all contexts together, come near one
  segment per cycle.
- With three contexts on the client, at most three requests wait for SGL
  segments or list lines at once. Eight 512-byte data blocks in one segment
  go at 3.38 GB/s of reads and 3.35 GB/s of writes in ``perf_sgl``, against
  4.36 and 4.33 GB/s with four contexts. No target applies to them.
- ``fw_cfg`` is read when a descriptor is checked. A CFG_SGL write while an
  SGL command is in flight applies to descriptors checked later.
- ``dv/unit/prp`` reuses a list page or an SGL segment page only after many
  others, so a page rewritten right after its command ends is not tested.
- No test reaches a list read at the head of the read queue in the first
  cycle of its function's drain. A copy of the unit that checks only the
  registered drop flag there (a deliberate test bug) passed ``dv/unit/prp``,
  so that cycle is covered only by the assertion ``a_no_read_in_drain``.

Verification
------------

``dv/unit/prp`` gives every command a random function on the client build and
checks ``seg_o.fn`` on every segment and ``ar_o.user`` on every list read
against the function of the command that owns the list page. Its random
drains take one function at a time, so requests of the draining function are
answered aborted while the other functions' requests walk and move on, and a
list read offered under a draining function fails the test. The run requires
segments of other functions during a drain.
