sx_hmb
======

``sx_hmb`` turns HMB transfer requests into host segments. It sits beside
``sx_prp``: ``sx_dma`` hands it every transfer with ``hmb`` set, and it answers
with ``sx_seg_t`` beats that ``sx_dma`` splits and moves like command data.
Descriptors are read from the host list on demand into an 8-entry cache. The
unit is built only when ``CFG.hmb_enable`` is set (client). The boot build
has no instance and answers ``hmb`` requests with a protocol error in
``sx_dma``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctl_i`` (``sx_ctl_t``)
     - in
     - ``drain[0]`` and ``clear[0]``, those of the PF
   * - ``cfg_i`` (``sx_hmb_cfg_t``)
     - in
     - HMB_CTRL[0], HMB_LIST, HMB_COUNT and HMB_PAGE from ``sx_regs``
   * - ``busy_o``
     - out
     - HMB_CTRL[1]: the last enable or disable has not taken effect
   * - ``req_*`` (``sx_hmb_req_t``)
     - in, valid/ready
     - ``xid``, descriptor ``index`` (transfer offset bits 39:32), byte
       ``offset`` (bits 31:0) and ``length``
   * - ``seg_*`` (``sx_seg_t``)
     - out, valid/ready
     - segments of one request, in address order, the last flagged, ``fn`` 0
   * - ``done_i``
     - in, pulse
     - ``sx_dma`` answered an HMB transfer that was handed here
   * - ``ar_*``, ``r_*``
     - out, in
     - descriptor reads, ID 52, one 16-byte beat, ``user`` 0 (the PF), through
       the host mux
   * - ``ev_*``
     - out, pulse
     - ``SX_EV_HMB`` with the fault in the information field
   * - ``idle_o``
     - out
     - no request queued or in translation, no descriptor read waiting for
       its beat and no event pending

Translation
-----------

The cache keeps the eight descriptor indices and their valid bits in flops,
so that all eight are compared at once. The base address (bits 51:12) and
the buffer size of each way sit in a register file (``sx_ram_1r1w`` of
16 x 75, two fakeregfile_32x46, 368 bytes). It has 16 rows so that it maps
to macros, and rows 8 to 15 are never used. Only the hit way is read, one
read per request, and a fill is the only write.

Requests wait in a two-entry queue and are translated one at a time:

- Lookup. The index is compared with the eight cached indices, and the hit
  way is read from the register file. A miss issues one read of 16 bytes at
  ``list + 16 x index`` with size 16 on ID 52, formed from the list
  registers, which cannot change while the unit is enabled or busy. The
  descriptor is taken from the lanes of that address in the cycle of its
  beat. The buffer size is BSIZE x (4 KiB << HMB_PAGE), kept in 35 bits and
  saturated, and the entry is written at a round-robin victim pointer. The
  request is then looked up again and hits, because the word written in one
  cycle is read back in the next. A failed read fills nothing.
- Check. ``offset + length`` is compared with the buffer size of the way
  read.
- Address. The host address is the descriptor address (bits 51:12, the rest
  ignored) plus ``offset``.
- Emit. One segment per cycle, each ending at a 4 KiB host page.

A hit costs five cycles before its first segment and a miss adds the read
latency. HMB traffic has no throughput target, so one request at a time is
enough, and only one descriptor read is in flight although the class has
two IDs.

The HMB read class has credits of its own, and the host mux ranks it after
SQE and list reads and ahead of data reads. HMB data then uses the same
splitter and reorder slots as command data. ``sx_dma`` takes segments from
``sx_prp`` and ``sx_hmb`` in turn when both wait, so neither source can hold
the splitter from the other.

Faults
------

A fault is answered with one segment with ``error`` set and ``last`` set, and
one event. ``sx_dma`` answers the transfer from the error kind and records no
slot error, because an HMB access names no slot.

.. list-table::
   :header-rows: 1

   * - fault
     - segment error, sc
     - transfer status
     - event information
   * - HMB disabled, or HMB_CTRL[0] cleared and the disable still waiting
     - ``SX_SERR_CODE``, 1
     - protocol error (4)
     - 1
   * - index at or past HMB_COUNT
     - ``SX_SERR_CODE``, 2
     - protocol error (4)
     - 2
   * - ``offset + length`` past the buffer size
     - ``SX_SERR_CODE``, 3
     - protocol error (4)
     - 3
   * - RRESP not OKAY on the descriptor read
     - ``SX_SERR_DATA``, 4
     - host error (1)
     - 4

Enable, disable and drain
-------------------------

An enable takes effect in the next cycle. A disable takes effect once every
HMB transfer handed to the unit has its ``done_i`` and nothing is being
translated. Whether a request may translate is decided when it is taken: the
request queue keeps a ``refused`` bit, set when ``cfg_i.enable`` is low or a
disable is pending in that cycle. A request taken before HMB_CTRL[0] was
cleared therefore translates normally even when its lookup comes after the
clear, and one taken after it fails as disabled. Both count as in flight
until ``sx_dma`` answers them. When the disable takes effect the cache is
emptied, so a list written while disabled is read again from scratch.

A clear of HMB_CTRL[0] is held in ``stopping_q`` until the disable has taken
effect. An enable that arrives in the meantime waits, and ``busy_o`` stays
high, so the cache is always empty when an enable is applied. We do not keep
a copy of the list registers here, because ``sx_regs`` takes no write to
them while HMB_CTRL[0] or ``busy_o`` is set, and their values are the ones
present when the enable was applied.

HMB traffic belongs to the PF, so the unit follows ``ctl.drain[0]`` and
``ctl.clear[0]`` only. A drain, abrupt shutdown or fatal error of the PF
raises ``drain[0]`` and ends with ``clear[0]``, which aborts and disables the
HMB as below, while drains and clears of VFs leave it running. The rest of
this section speaks of the PF's bits.

During ``ctl.drain`` a request is answered with one segment with ``aborted``
set. A descriptor read not yet issued is withdrawn, and one already issued is
waited for in ``ST_WAIT`` and then dropped. ``idle_o`` stays low in
``ST_WAIT``, so ``sx_hmb`` is the unit whose idle covers HMB descriptor reads
in flight, and a drain cannot end with ID 52 open. A read that the host mux
drops at drain start is answered there with an SLVERR beat, which ends
``ST_WAIT`` like a host beat. ``ctl.clear`` empties the cache and clears the
enable, as CC.EN clear and FLR clear HMB_CTRL.

Verification
------------

``dv/unit/hmb`` drives requests against a host descriptor list and checks
every segment, descriptor read and event against a model of its own: an
8-entry cache filled in turn, the size and bounds rule and the page split. It
runs requests while disabled, a mixed working set that gives hits, misses and
replacement, each fault (including accesses that end exactly at the buffer
end and one byte past it), a new list after a disable and an enable (eight
indices that were cached must all miss and translate through the new list),
a disable with accesses in flight (``busy_o`` must stay high until the last
answer, and a request in the meantime fails as disabled), a disable in the
cycle after the last of six requests is taken (at least two of them not yet
looked up, and all six must translate normally) and a drain with a
descriptor read outstanding. Two directed cases follow. In the first, a
drain starts while a descriptor beat is held back for 200 cycles, and
``idle_o`` must stay low and no segment may leave until the beat, after
which the same index must translate through a new list. In the second,
HMB_CTRL[0] is cleared with accesses in flight, the descriptors are
rewritten and the enable is set again before ``busy_o`` falls. ``busy_o``
must stay high until the last answer, a request in the meantime fails as
disabled, and afterwards eight indices that were cached must all miss and
translate through the rewritten descriptors. Every descriptor read must
carry ``user`` 0 and every segment ``fn`` 0. A drain and a clear of all VFs
with traffic in flight must abort nothing, and afterwards eight cached
indices must still hit and the unit must not be busy. ``dv/unit/dma`` stands in for ``sx_hmb`` with its
own segment model and checks the routing, the turn-taking, the status mapping
and the absence of slot errors.
