Interface specification
=======================

Sanxenxo-NVMe is an NVMe controller that sits between the AXI4 ports of a
PCIe endpoint and the flash side of an SSD controller. The host reaches it
through BAR0, and it reaches host memory through an AXI4 master. Commands go
to the flash translation layer (FTL) as descriptors, the FTL asks the block to
move data between host memory and the data SRAM, and it reports each command
back with one completion. Firmware sees admin commands and events through an
AXI4-Lite mailbox.

Registers, queue entries, PRP formats and status codes follow the NVMe base
specification (revision 1.4). This note gives what the block adds to it or
chooses within it. Every field width below is the client build's; the boot
build differs only where the configuration table says so.

The client build presents eight PCIe functions: the physical function (PF,
function 0) and seven virtual functions (VFs 1 to 7). Each function is an
NVMe controller of its own to the host, with its own BAR0 registers, admin
queue pair, I/O queues, vectors, enable, shutdown and FLR. Every rule of this
note holds for each function on its own, with that function's registers and
queues, unless it says otherwise. Section Functions gives what the functions
share and how they are kept apart. The boot build has one function, and
nothing in it changes from release 1.0 except the bus master enable rule
(see Host memory master), which replaces the hold of release 1.0 on both
builds.

Configuration
-------------

Both builds come from ``sx_pkg::sx_cfg_t``. The build is chosen by the file
list (``rtl/sx_nvme_client.f`` or ``rtl/sx_nvme_boot.f``, which defines
``SX_BOOT``).

.. list-table::
   :header-rows: 1

   * - field
     - client
     - boot
   * - AXI data width (host and data SRAM), DW
     - 256
     - 128
   * - I/O queue pairs (the admin pair is extra)
     - 64
     - 8
   * - command slots
     - 256
     - 64
   * - reorder-buffer reads of 512 B
     - 32
     - 32
   * - SQE fetch tags
     - 16
     - 16
   * - SGL, HMB
     - yes
     - no
   * - PCIe functions (PF and VFs)
     - 8
     - 1
   * - MSI-X vectors
     - 72
     - 9
   * - queue entries at most (CAP.MQES + 1)
     - 4096
     - 4096
   * - namespaces
     - 4
     - 4
   * - largest transfer
     - 256 KiB
     - 256 KiB
   * - host address bits kept
     - 52
     - 52

Ports
-----

Every bus is a packed struct from ``sx_pkg``. AXI channel fields follow the
AXI4 specification.

.. list-table::
   :header-rows: 1

   * - port
     - type
     - direction
     - description
   * - ``clk``
     - logic
     - in
     - the only clock, 360 MHz
   * - ``rst_n``
     - logic
     - in
     - asynchronous reset, active low, released synchronously to ``clk``
   * - ``bar_req_i``, ``bar_rsp_o``
     - ``sx_bar_req_t``, ``sx_bar_rsp_t``
     - slave
     - BAR0, AXI4, 16-bit address, 64-bit data, 8-bit ID. AWUSER and ARUSER
       (``user``) give the function of the access.
   * - ``host_req_o``, ``host_rsp_i``
     - ``sx_host_req_t``, ``sx_host_rsp_t``
     - master
     - host memory, AXI4, 64-bit address, DW data, 6-bit ID. AWUSER and
       ARUSER (``user``) give the function whose requester ID the endpoint
       uses.
   * - ``pcie_i``
     - ``sx_pcie_t``
     - in
     - one bit per function (bit f for function f): bus master enable,
       MSI-X enable, MSI-X function mask, FLR request. MPS and MRRS (PCIe
       encoding, 128 << code bytes) are the PF's.
   * - ``flr_done_o``
     - logic [functions-1:0]
     - out
     - bit f: FLR of function f complete, high from the end of its FLR drain
       until ``flr_req[f]`` falls
   * - ``ftl_cmd_*``
     - ``sx_ftl_cmd_t``
     - stream out
     - command descriptors and abort requests
   * - ``ftl_xfer_*``
     - ``sx_ftl_xfer_t``
     - stream in
     - transfer requests
   * - ``ftl_done_*``
     - ``sx_ftl_done_t``
     - stream out
     - one answer per transfer request
   * - ``ftl_cpl_*``
     - ``sx_ftl_cpl_t``
     - stream in
     - one completion per command slot
   * - ``sram_req_o``, ``sram_rsp_i``
     - ``sx_sram_req_t``, ``sx_sram_rsp_t``
     - master
     - data SRAM, AXI4, 32-bit address, DW data, 4-bit ID
   * - ``fw_req_i``, ``fw_rsp_o``
     - ``sx_fw_req_t``, ``sx_fw_rsp_t``
     - slave
     - firmware, AXI4-Lite, 16-bit address, 32-bit data
   * - ``fw_irq_o``
     - logic
     - out
     - firmware interrupt, level

Streams use valid and ready with AXI rules: the payload is held while valid is
high and ready is low, and a transfer happens in a cycle with both high.

On the four FTL streams, no output depends in the same cycle on an FTL input
other than the valid and payload of its own stream. An FTL may therefore
compute the valid and ready of one stream from the outputs of the other
streams without a register in between.

The ``user`` fields are 3 bits wide on the client build, so every value names
a function. On the boot build they are 1 bit wide, the BAR0 ``user`` is
ignored and the host ``user`` is always 0. MPS and MRRS apply to every
function, because a VF has them reserved in its Device Control register.

Functions
---------

The I/O queue pairs and MSI-X vectors of the client build are pools.
Firmware gives each function one contiguous range of each in FN_QUEUES and
FN_VECTORS (see Function registers), whose reset values give the PF every
I/O queue and leave the VFs nothing. Everything else is shared: command
slots, fetch tags, read credits, the reorder buffer, the mailbox and answer
queue, the hardware admin engine and the firmware event queue.

Inside the block and on the FTL command stream, I/O queues and vectors have
global numbers. The host uses local numbers. For function f with FN_QUEUES
first QB and count QC, and FN_VECTORS first VB and count VC:

- local I/O queue q, for 1 <= q <= QC, is global queue QB + q - 1;
- local queue 0 is the admin queue of f, named (f, 0), with no global number;
- local vector v, for 0 <= v < VC, is global vector VB + v.

.. list-table::
   :header-rows: 1

   * - where
     - numbers
   * - SQ tail and CQ head doorbells
     - local queue
   * - QID and CQID of Create I/O SQ, QID and IV of Create I/O CQ, QID of
       Delete I/O SQ and CQ
     - local, checked against QC and VC of the function
   * - SQID of Abort
     - local
   * - SQID in a CQE (DW2 bits 31:16)
     - local
   * - MSI-X table entries and PBA bits in BAR0
     - local vector
   * - MBX_SQE
     - local, as the host wrote the entry
   * - ``sqid`` of the FTL descriptor
     - global, with ``fn``. ``sqid`` 0 names the admin SQ of ``fn``.
   * - FW_EVENT[22:16]
     - local for doorbell events, global otherwise (see Firmware registers)
   * - CFG_IV_CD
     - global vector

Each command slot takes the function of the SQ its entry was fetched from.
A CQ and an SQ belong to the function that created them, a vector to the
function whose FN_VECTORS range holds it, and the HMB to the PF.

Some limits are per function, so no function can take another's share:

.. list-table::
   :header-rows: 1

   * - limit
     - PF
     - each VF
   * - Aborts outstanding (see Queue deletion and Abort)
     - 4
     - 1
   * - admin commands parked by firmware, such as Asynchronous Event
       Requests (see MBX_PARK)
     - 4
     - 1

Every enabled controller keeps at least one Asynchronous Event Request
outstanding, so each function needs park room of its own.

Beyond these limits, no state, stall or error of one function stops the
commands of another:

- A full CQ stalls only its own SQs.
- The functions take SQE fetch grants in turn (see Arbitration).
- A function whose bus master enable is low is stopped with a fatal error
  before any of its requests can wait at the head of a shared queue (see Host
  memory master).
- The firmware event queue keeps at most one waiting event of each code per
  function (see Firmware registers).
- A drain, shutdown or fatal error of one function leaves the commands,
  queues, vectors and host requests of every other function alone (see
  Resets and drain).

One shared resource still couples the functions in time. Create, Delete and
Abort of every function run one at a time on one hardware admin engine, so a
Delete I/O SQ that waits for its entries to be fetched and its commands to end
delays the Create, Delete and Abort commands of other functions until then.
Those fetches wait for CQ credit, so a host that leaves the CQ of the deleted
SQ full holds the hardware admin commands of the other functions back for as
long as it does so. The SQE reads of one SQ share a read ID and those of
different SQs do not (see Queue protocol rules), so a slow SQE read delays
the later reads and the head of its own SQ only. The reads queued behind it
keep their fetch tags until their data arrives, however, and the 16 fetch
tags are shared by every SQ of every function. An SQ whose first read is slow
can therefore hold many tags, and SQs of other functions then wait for a
free one.

BAR0
----

Each function has its own BAR0 of 32 KiB. The endpoint puts the function of
every access in AxUSER and the offset inside that function's BAR0 in AxADDR,
so a burst belongs to one function. CAP and VS read the same in every
function. Every other register below, the doorbells, the MSI-X table and the
PBA are the function's own.

Reads and writes may be single beats or INCR bursts (WRAP is
treated as INCR), 32 or 64 bits wide. A write that covers only part of a
dword is ignored and reported as event 7. A 64-bit register may be accessed as two 32-bit halves. Reads of
unmapped addresses return zero and writes to them are ignored. Every access
gets an OKAY response.

WREADY is held low while an SQE fetch or a Create I/O CQ waits for a cycle
without doorbell writes (see Arbitration). A hold lasts up to 8 cycles in a
row and lifts for at least one cycle before the next one. WREADY is also low
while four write responses wait for BREADY, and the 8-cycle bound counts the
hold alone. No write beat is dropped or reordered.

A read returns the effect of an earlier write only once the B response of
that write has been received. A read accepted after the AW of a write whose
data beats are held back can return the value from before that write, so the
endpoint must wait for B before it sends a read that the PCIe ordering rules
place after the write.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - value or rule
   * - 0x0000
     - CAP
     - RO
     - MQES = 4095, CQR = 1, AMS = 01b (weighted round robin with urgent
       class), TO and DSTRD from firmware
       (CFG_CAP), NSSRS = 0, CSS bit 37 = 1, BPS = 0, MPSMIN = MPSMAX = 0
   * - 0x0008
     - VS
     - RO
     - 0x0001_0400 (1.4.0)
   * - 0x000C, 0x0010
     - INTMS, INTMC
     - RW1S, RW1C
     - read back as a mask. They have no effect, because only MSI-X is
       supported.
   * - 0x0014
     - CC
     - RW
     - EN, CSS, MPS, AMS, SHN, IOSQES, IOCQES. Only MPS = 0 (4 KiB) is
       supported.
   * - 0x001C
     - CSTS
     - RO
     - RDY, CFS, SHST (see Resets and drain)
   * - 0x0024
     - AQA
     - RW
     - writable while CC.EN = 0 and CSTS.RDY = 0
   * - 0x0028, 0x0030
     - ASQ, ACQ
     - RW
     - as AQA, bits 11:0 read zero
   * - 0x1000 + (2q + d) x (4 << DSTRD)
     - SQ q tail (d = 0), CQ q head (d = 1), q the local queue
     - WO
     - bits 15:0 are the new value. Reads return zero.
   * - 0x4000 + 16v
     - MSI-X table entry v, v the local vector
     - RW
     - message address low, high, data, vector control (bit 0 mask).
       Entries at or past the function's vector count read zero and ignore
       writes.
   * - 0x6000
     - MSI-X PBA
     - RO
     - bit v for local vector v. Bits at or past the function's vector count
       read zero.

A 64-bit write with both halves strobed that covers an SQ tail and a CQ head
doorbell (DSTRD = 0) updates both in the same cycle.

Doorbells take effect only while CSTS.RDY of their function is 1. A doorbell
written while CSTS.RDY is 0 is dropped with no event. An invalid
doorbell write (see Invalid doorbells) is ignored and reported to firmware as
an event.

The MSI-X mask bits reset to one. Table address and data have no reset value
and must be written before a vector is unmasked. A vector that joins a
function's range is reset as given under Resource ranges.

Firmware registers
------------------

Firmware registers are 32 bits wide. Unmapped reads return zero, and writes to
read-only or unmapped addresses are ignored. Bits outside the fields read zero
and ignore writes. Every access gets OKAY.

On the client build, FW_STATUS[2], [3] and [6], FW_CTRL, FW_CC, CFG_ARB and
CFG_COAL are those of the PF, and the other functions are reached through
Function registers. The boot build keeps
the map of release 1.0 exactly: the registers and bits marked client read
zero there, and writes to them are ignored.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x000
     - FW_STATUS
     - RO
     - [0] event pending, [1] mailbox not empty, [2] enable request (CC.EN = 1,
       CSTS.RDY = 0 and no acknowledgement since CC.EN rose), [3] shutdown
       request (a normal shutdown is in progress and FW_CTRL[2] has not been
       written since it started, see Resets and drain), [5:4] mailbox
       entries, [6] drain request (a drain has started and firmware has not
       acknowledged it), [7] client: a VF has FN_STATUS[4], [5] or [6] set
   * - 0x004
     - FW_IRQ_EN
     - RW, reset 0
     - enables for FW_STATUS[3:0], in bit 6 for FW_STATUS[6] and, client
       only, in bit 7 for FW_STATUS[7]. ``fw_irq_o`` is the OR of the enabled
       bits, from a flop, so it follows a change of FW_STATUS or FW_IRQ_EN
       one cycle later.
   * - 0x008
     - FW_CTRL
     - WO
     - [0] write 1 to acknowledge an enable request. [1] write 1 to
       acknowledge a drain request: firmware gives up every admin command
       it holds (in the mailbox, waiting for its answer, or parked), and
       those commands get no CQE. [2] write 1 to acknowledge a normal
       shutdown: firmware has answered or parked every admin command it
       holds. A write of [2] while FW_STATUS[3] is 0 has no effect. [3]
       client: write 1 to set CSTS.CFS. On the client build FW_CTRL is
       FN_CTRL of the PF.
   * - 0x00C
     - FW_CC
     - RO
     - the CC register
   * - 0x010
     - FW_EVENT
     - RO, a read pops
     - [31] valid, [30:28] function, [27:24] code, [22:16] queue, [15:0]
       information. Zero when empty. The queue holds 8 events on the boot
       build and 16 on the client build.
   * - 0x014
     - FW_EVENT_LOST
     - RO, cleared by a read
     - [0] an event found the queue full and was dropped
   * - 0x018
     - FW_FN_PENDING
     - RO, client
     - bit f is FN_STATUS[4] | FN_STATUS[5] | FN_STATUS[6] of function f
   * - 0x01C
     - FW_EVENT_COUNT
     - RO, client, reset 0
     - [3:0] the number of later events merged into the event that the last
       FW_EVENT read popped, saturating at 15. A read of an empty FW_EVENT
       sets it to 0.
   * - 0x020
     - MBX_HEAD
     - RO
     - [31] head entry valid, [26:24] client: function of the head entry,
       [23:16] its slot, [1:0] entries waiting. Bits 26:16 are defined only
       while bit 31 is set.
   * - 0x024
     - MBX_POP
     - WO
     - any write releases the head entry
   * - 0x028
     - MBX_DW0
     - RW, reset 0
     - DW0 of the next answer
   * - 0x02C
     - MBX_ANSWER
     - WO
     - [23:16] slot, [14:0] status (DNR, M, CRD, SCT, SC as CQE bits 31:17).
       The write completes the admin command in that slot with MBX_DW0. The
       write response is held while the answer queue (2 entries) is full.
       An answer written to an empty queue is taken 2 cycles after the W
       handshake, unless the admin completion path is full. The answer at
       the head of the queue waits while a transfer request of its slot is
       open (see FTL transfer stream).
   * - 0x030
     - MBX_PARK
     - WO
     - [23:16] slot. Firmware parks the admin command in that slot (for
       example an Asynchronous Event Request) and the admin CQ entry it held
       is given back to fetching. Each function has a park limit (see
       Functions). A slot counts as parked from the park until its
       completion is passed on for posting. A slot is held by firmware from
       the time its entry enters the mailbox until its answer is taken from
       the answer queue. A park is ignored when its slot is not held by
       firmware, is already parked, or would go past the park limit of its
       function. A park that arrives in the cycle the
       answer of the same slot is taken is also ignored, and that answer
       completes with the admin CQ entry the command still holds. The answer
       of a parked command is taken as soon as it is at the head of the
       answer queue and no transfer request of its slot is open, and then
       waits, in answer order with other parked answers of its function,
       until an entry of that function's admin CQ is free. Answers of other
       admin commands, and parked answers of other functions, never wait
       behind it.
   * - 0x040 to 0x07C
     - MBX_SQE
     - RO
     - dwords 0 to 15 of the entry that MBX_HEAD shows in the cycle of the
       read, zero while the mailbox is empty
   * - 0x100
     - CFG_CAP
     - RW, reset 0x14
     - [7:0] CAP.TO, [9:8] CAP.DSTRD
   * - 0x104
     - CFG_MDTS
     - RW, reset 0
     - [3:0] largest transfer is 4 KiB << value. Zero means 256 KiB.
   * - 0x108
     - CFG_ARB
     - RW, reset 0x7
     - [2:0] arbitration burst (2^value commands, 7 means no limit), [15:8]
       low, [23:16] medium, [31:24] high weight, each zero based (HPW, MPW,
       LPW). On the client build this is FN_ARB of the PF.
   * - 0x10C
     - CFG_COAL
     - RW, reset 0
     - [0] coalescing enable, [15:8] aggregation threshold (zero based),
       [23:16] aggregation time in 100 us units. On the client build this is
       FN_COAL of the PF.
   * - 0x110
     - CFG_TICK
     - RW, reset 36000
     - [15:0] clocks per 100 us
   * - 0x114
     - CFG_SGL
     - RW, reset 0x0000_1100
     - [7:0] generic status code for an SGL data block descriptor of length
       zero, where 0 means the descriptor is accepted and moves nothing.
       [15:8] generic status code for a bit bucket descriptor in a command
       that moves data from the host.
   * - 0x120 + 4k
     - CFG_IV_CD k
     - RW, reset 0
     - coalescing disable for global vectors 32k to 32k + 31, one bit each
       (the CD bit of the Interrupt Vector Configuration feature). A range
       write leaves these bits alone.
   * - 0x180
     - HMB_CTRL
     - RW, reset 0
     - [0] enable. Writing 0 disables the HMB once the accesses in flight
       have their answers. [1] RO, busy: the last enable or disable has not
       taken effect yet. Client build only, the boot build reads zero.
   * - 0x184, 0x188
     - HMB_LIST_LO, HMB_LIST_HI
     - RW, reset 0
     - descriptor list host address, bits 31:4 and 63:32. Written while
       disabled.
   * - 0x18C
     - HMB_COUNT
     - RW, reset 0
     - [15:0] number of descriptors in the list
   * - 0x190
     - HMB_PAGE
     - RW, reset 0
     - [3:0] buffer size unit is 4 KiB << value (the BSIZE unit)
   * - 0x200 + 16n
     - NS_SIZE_LO n
     - RW, reset 0
     - namespace n + 1 size in LBAs, bits 31:0
   * - 0x204 + 16n
     - NS_SIZE_HI n
     - RW, reset 0
     - bits 39:32
   * - 0x208 + 16n
     - NS_FORMAT n
     - RW, reset 0
     - [0] active, [7:4] LBA data size as log2 - 9 (0 is 512 B, 3 is 4 KiB)

Every read returns the values of one cycle, the cycle of the read, which is
the cycle before its RVALID rises. For most registers that is the cycle after
the AR handshake. A read of MBX_SQE takes one more cycle, because the entry
is held in a RAM, and any read is later while the data of the previous read
still waits on the R channel. A read of MBX_SQE whose cycle is the first
cycle of a new head entry, after a pop or after an entry arrives in an empty
mailbox, returns a dword of the new entry.

Event codes: 1 invalid SQ tail doorbell (information: the value), 2 invalid CQ
head doorbell (information: the value), 3 host error on an SQE read, 4 host
error on a CQE write, 5 host error on an MSI-X write, 6 FTL protocol error
(information: the request's tag in bits 15:8 and its slot in bits 7:0), 7
unsupported BAR0 access, 8 HMB access fault (information: 1 HMB disabled, 2
index past the count, 3 access past the end of the buffer, 4 host error on a
descriptor read), 9 FTL completion taken while a transfer request of its slot
was open (information: the slot in bits 7:0, and bit 15 set when the
completion was dropped as a second completion of the slot), 10 host request
of a function whose bus master enable is low (information: bit 0 is 0 for a
read and 1 for a write). FW_EVENT[23] tells the two doorbell kinds apart (see
Invalid doorbells). Codes 3 to 5 also set CSTS.CFS of the event's function,
and code 10 is a fatal error of it (see Resets and drain). No event is ever
dropped without being counted in FW_EVENT_LOST.

FW_EVENT[30:28] is the function the event concerns: the function of the
BAR0 access for events 1, 2 and 7, of the SQ for 3, of the CQ for 4, of the
vector for 5 and of the request for 10. Events 6, 8 and 9 come from the FTL
or the HMB and carry function 0. FW_EVENT[22:16] is the local doorbell
number written for events 1 and 2, the global SQ for event 3 and the global
CQ for event 4, where 0 names the admin queue of the event's function. The
other events carry 0 there.

On the client build an event whose function and code equal those of an event
waiting in the queue is merged into it. The waiting event keeps its queue,
detail and information, and its merge count goes up by one. A merged event
is not lost and does not set FW_EVENT_LOST. An event that arrives in the
cycle its matching event is popped is either counted in the FW_EVENT_COUNT of
that pop or queued as a new event. The order is free, and the event is never
lost. The boot build queues every event, as in release 1.0.

Function registers
~~~~~~~~~~~~~~~~~~

On the client build each function f, 0 to 7, has a block of firmware
registers at 0x400 + 0x20 x f. The boot build has none.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - +0x00
     - FN_STATUS
     - RO
     - [0] CSTS.RDY, [1] CSTS.CFS, [3:2] CSTS.SHST, [4] enable request, [5]
       shutdown request, [6] reset notice, [7] the last resource write was
       refused, [8] CC.EN. Bits 4 to 6 mean for f what FW_STATUS[2], [3] and
       [6] mean for the controller, and for the PF they are those bits.
   * - +0x04
     - FN_CTRL
     - WO
     - [0] enable acknowledgement, [1] reset release, [2] shutdown
       acknowledgement, each as the same bit of FW_CTRL for f alone. [3]
       write 1 to set CSTS.CFS of f, a fatal error of f.
   * - +0x08
     - FN_QUEUES
     - RW, reset PF 0x0040_0001, VF 0
     - [6:0] first global I/O queue, [22:16] count
   * - +0x0C
     - FN_VECTORS
     - RW, reset PF 0x0041_0000, VF 0
     - [6:0] first global vector, [22:16] count
   * - +0x10
     - FN_ARB
     - RW, reset 0x7
     - the fields of CFG_ARB, for f
   * - +0x14
     - FN_COAL
     - RW, reset 0
     - the fields of CFG_COAL, for f
   * - +0x18
     - FN_NS
     - RW, reset PF 0xF, VF 0
     - [3:0] bit n attaches namespace n + 1 to f (see Command checks)
   * - +0x1C
     - FN_CC
     - RO
     - the CC register of f

FN_STATUS[4] to [6] of every function are ORed into FW_FN_PENDING, and those
of the VFs into FW_STATUS[7], so one interrupt tells firmware that some
function waits for it. A write of FN_ARB or FN_COAL takes effect for the
grants and CQEs that follow it, and one of FN_NS for the entries parsed after
its B response. Entries being parsed while the write lands may see either
value.

Resource ranges
~~~~~~~~~~~~~~~

A write of FN_QUEUES or FN_VECTORS of f is refused, keeps the old value and
sets FN_STATUS[7] of f when one of these holds:

- f has CC.EN = 1 or CSTS.RDY = 1;
- the new range has a count above 0 and overlaps the range of another
  function with a count above 0;
- the new range runs past the pool. Queues need first >= 1 and
  first + count - 1 <= 64, and vectors need first + count <= 72.

A write with a count of 0 gives an empty range whatever the first number, and
only the first check applies to it. An accepted write clears FN_STATUS[7].
The ranges of the other functions are compared one function per cycle, and
the B response is sent once the check is done, so a range is never half
written and firmware sees FN_STATUS[7] of the write after its B response.

A vector that joins the range of f, that is, one in the new range and not in
f's old range, is reset: masked, message address and data zero, PBA bit
clear, coalescing count and timer clear. MSI-X table entries outlive a
controller reset, and this keeps a message of an earlier owner from being
sent for f. The B response of the FN_VECTORS write is sent after that reset
is complete. A vector that leaves a range keeps its state until it joins
another.

Enable
------

After CC.EN of a function is written to one, its enable request (FN_STATUS[4],
FW_STATUS[2] for the PF) is set. Firmware programs its registers and writes
the enable acknowledgement (FN_CTRL[0], FW_CTRL[0] for the PF). CSTS.RDY of
the function then rises, and from that cycle its admin queues are loaded from
its AQA, ASQ and ACQ and its doorbells are accepted. Firmware sets the
function's resource ranges before it acknowledges, because they are fixed
from then until the function is disabled. A
shutdown requested in the write that sets CC.EN, or before CSTS.RDY rises,
waits for this and starts in the next cycle (see Shutdown requests).

Host memory master
------------------

All host reads carry their class in the ID, and each class has its own credits
so SQE and list reads never wait behind data reads. RREADY is always high.

.. list-table::
   :header-rows: 1

   * - ID
     - class
     - at most in flight
   * - 0 to 31
     - data read, one ID per reorder-buffer slot
     - 32
   * - 32 to 47
     - SQE fetch, one ID per SQ with reads in flight
     - 16
   * - 48 to 51
     - PRP list line
     - 4
   * - 52, 53
     - HMB descriptor (client build)
     - 2

Every request carries in AxUSER the function whose requester ID the endpoint
uses:

.. list-table::
   :header-rows: 1

   * - request
     - AxUSER
   * - data read or write, PRP list or SGL segment read
     - function of the command's slot, for admin slots too
   * - SQE read
     - function of the SQ
   * - CQE write
     - function of the CQ
   * - MSI-X write
     - function of the vector
   * - HMB descriptor read, HMB data read or write
     - the PF (0)

The read credits and the write ID are shared by every function.

Every host write uses ID 0. The endpoint must keep same-ID writes in order,
so a CQE reaches memory after the data of its command and an MSI-X message
after the CQEs it signals. Every burst is INCR with size DW/8 bytes, except
MSI-X writes, which are one 4-byte beat, PRP list reads, which use 8-byte
beats so a read covers exactly the entries it names, HMB descriptor reads,
which are one 16-byte beat, and the narrow data reads below. No burst crosses
a 4 KiB boundary.
Read bursts are at most min(MRRS, 512) bytes and data write bursts at most
min(MPS, 512) bytes. An SQE read is at most 8 entries and never crosses the
ring end.

AWVALID or ARVALID never rises in a cycle in which the bus master enable of
the request's function is low. A request already shown (valid high) stays
until it is taken, as AXI requires, and the W beats of a taken AW follow it.
When a request of function f is ready to be shown while f's bus master
enable is low, outside a drain of f, it is a fatal error of f: CSTS.CFS of f
sets, firmware gets event 10, and f is drained as given under Resets and
drain, so every request of f not yet shown is discarded. Only the first such
request raises the event. During a drain of f its requests not yet shown are
discarded anyway, and a low enable there is no error. A bus master enable that
is low while f has nothing to show is no error either, because hosts clear it
after a completed shutdown with CC.EN still set. This rule holds on both
builds and replaces the hold of release 1.0, which kept such a request
waiting.

An AXI read asks for every byte from ARADDR to the end of its last beat, and
a data read asks for the bytes of its piece and no others. A data read is one
of these:

- a burst of full-width beats whose ARADDR is the first byte of the piece and
  whose last beat ends on a beat boundary. An unaligned ARADDR is allowed, and
  the first beat then carries fewer bytes.
- one narrow beat (ARLEN 0) of 2^ARSIZE bytes, with ARADDR aligned to that
  size.

The bytes of a piece after its last beat boundary, and a piece that starts and
ends inside one beat, are read by single narrow beats, each the largest
aligned size that fits, in increasing address order. Narrow read data sits on
the byte lanes of its address. PRP data is dword aligned, so its narrow reads
are at least 4 bytes, and SGL data blocks can give every size from 1 byte to
half the bus width. Every other rule of this section holds for each read. For
example, a client piece from 0x1E00 to 0x1ED7 is read as 192 bytes at 0x1E00
(ARLEN 5), 16 bytes at 0x1EC0 and 8 bytes at 0x1ED0, and a boot piece from
0x874 to 0x9FF is one burst at 0x874 with ARLEN 24.

The AWADDR of every host write is the address of its first strobed byte, so
the first beat of a write to an unaligned buffer starts inside the bus width.
A CQE is one 16-byte write with AWADDR at CQ base + tail x 16, AWLEN 0, AWSIZE
log2(DW/8) and strobes on those 16 bytes. On the client build the AWADDR of an
odd entry is therefore 16 bytes past a bus-width boundary.

Beats of different read IDs may arrive interleaved. Read data with RRESP not
OKAY on a data read or a PRP list read ends the command with Data Transfer
Error. On an SQE read it sets CSTS.CFS and firmware gets event 3. Only the
entries with such a beat are dropped without a CQE, and the entries of the
same read before them go on as usual.

FTL command stream
------------------

Each command the block accepts is sent once as ``sx_ftl_cmd_t`` with kind 0.
From then the FTL owns the slot until it sends the completion.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``kind``
     - 0 command, 1 abort one command, 2 abort an SQ, 3 abort all
   * - ``fn``
     - function of the command, of the Abort (kind 1) or of the SQ being
       deleted (kind 2). Kind 3: the function being drained.
   * - ``all_fn``
     - kind 3 only: 1 for a drain of every function (an FLR of the PF), and
       ``fn`` is then not used. Zero for every other kind.
   * - ``slot``
     - command slot. Kind 1: the slot of the Abort command itself.
   * - ``sqid``, ``cid``
     - global submission queue and command identifier, where ``sqid`` 0 is
       the admin SQ of ``fn``. Kind 1: the command to abort. Kind 2: the SQ
       being deleted.
   * - ``opcode``
     - NVM opcode: 0x00 flush, 0x01 write, 0x02 read, 0x08 write zeroes,
       0x09 dataset management
   * - ``ns``
     - NSID - 1
   * - ``slba``
     - first LBA (range already checked)
   * - ``nlb``
     - number of LBAs, zero based. Dataset management: number of ranges, zero
       based.
   * - ``attr``
     - read and write: {0, FUA, LR}. Write zeroes: {DEAC, FUA, LR}. Dataset
       management: {AD, IDW, IDR}.

FTL transfer stream
-------------------

The FTL asks for data movement with ``sx_ftl_xfer_t``. A command's data may be
moved by any number of requests, of any size and in any order.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``tag``
     - returned in the answer
   * - ``slot``
     - command slot that owns the data
   * - ``to_host``
     - 1 moves data SRAM to host memory (NVMe read), 0 host memory to data
       SRAM (NVMe write, dataset management ranges)
   * - ``hmb``
     - host memory buffer access (client build). ``offset`` bits 39:32 are
       the descriptor index and bits 31:0 the byte offset in that
       descriptor's buffer, and ``slot`` is not used. The boot build answers
       it with a protocol error.
   * - ``sram_addr``
     - data SRAM byte address of the first byte
   * - ``offset``
     - byte offset of the first byte within the command's data
   * - ``length``
     - bytes, 1 to the largest transfer
   * - ``total``
     - admin slots only: the command's data length in bytes, which decides
       whether PRP2 is a page or a list pointer

Each request gets exactly one ``sx_ftl_done_t`` answer with its tag and slot.
The answer is sent only after the last write of the transfer has its response
(B from the host for data to the host, B from the data SRAM for data from the
host), and carries the worst outcome: 0 OK, 1 host error (Data Transfer Error
is recorded in the slot), 2 PRP or SGL error (the pointer status is recorded
in the slot, no data past the faulty entry is moved), 3 aborted, 4 protocol
error. Answers may leave in any order.

Firmware may move admin command data (for example Identify) by sending
transfer requests for its admin slots on this stream, through the same path
as the FTL.

A request must name a slot that its sender owns. A command slot is owned by
the FTL from the cycle its kind-0 descriptor is taken on the FTL command
stream until the cycle its kind-0 completion is taken on the FTL completion
stream. An admin slot is owned by firmware while firmware holds it (see
MBX_PARK). Firmware holds it from the cycle after the entry's last beat
arrives, which is no later than the first cycle MBX_HEAD can show the entry,
and stops holding it in the cycle its answer is taken from the answer queue.
HMB requests name no slot and are not checked.

A request for a slot that is not owned in the cycle the request is taken is
answered with status 4. Its slot's PRP or SGL is not walked, no list line is
looked up or read, and neither host memory nor the data SRAM is accessed.
Firmware gets event 6 with the request's tag and slot. The other protocol
errors of this stream (length 0, a length or an offset past the largest
transfer, ``hmb`` set on the boot build) are answered and reported the same
way. A handshake of the slot in the cycle the request is taken counts before
the request:

.. list-table::
   :header-rows: 1

   * - in the cycle the request is taken
     - outcome
   * - the slot's descriptor is taken, or firmware starts to hold it
     - owned, the request is served
   * - the slot's completion is taken, or firmware stops holding it (its
       answer is taken)
     - not owned, status 4
   * - no handshake of the slot (one in a later cycle does not count)
     - the ownership before that cycle

The function of a request is the function of its slot while the slot is
owned, and the PF for an HMB request. A request taken during a drain of its
function is answered as aborted (3) whether or not its slot is owned, unless
it has one of the protocol errors above, which are answered 4 with event 6 as
usual. A request for a slot that is not owned has no function. On the boot
build it is answered 3 during a drain, and on the client build, while any
function drains, it is answered either 3, or 4 with event 6. Either way
nothing is accessed. Ownership is decided in the cycle a request
is taken and is known 2 cycles later. A request taken in the 2 cycles before
a drain starts is therefore answered 4 with event 6 during the drain if its
slot was not owned when it was taken, and 3 if it was. An owned request taken
earlier that has not yet been offered to the PRP and SGL walker when the
drain starts is answered 3 as well. The end of a drain leaves every slot of
its function not owned. Requests of other functions are served as usual
during a drain.

A request is open from the cycle after it is taken until the cycle its
answer is taken, if it passed the checks above and was not taken during a
drain. HMB requests are never open. A request whose slot was not owned is
open as well, until its status-4 answer is taken. A kind-0 completion taken
while a request of its slot is open is taken as usual, but it is held and
reported with event 9. Its CQE is built only after every request of the slot
that was open in the cycle the completion was taken has its answer taken,
and the slot is freed only after that CQE. The CQE then follows as it would
for a completion taken 2 cycles after the last of these answers is taken (3
cycles when that answer is taken in the same cycle as the completion). It
is later only while other held completions go first, one every 3 cycles, or
while other completions wait for the CQs. Completions that are not held
reach the CQs in the order they are taken. The transfer status of a held
command, including a host error or an aborted answer of an open request,
goes into its CQE as for any other command.

Holding delays only the CQE of that slot. The FTL completion stream and the
transfer answers keep moving: a completion waits at the port only while the
completion unit is not taking FTL completions, while a released completion
goes first, or for the cycle in which an event 6 leaves, and never for a
transfer answer. An FTL may therefore hold back its next completion, or the
answers it takes, until an answer or a completion of its own has been taken.

.. list-table::
   :header-rows: 1

   * - in the cycle the completion is taken
     - outcome
   * - a request of the slot is taken
     - the request is not owned (status 4, event 6) and not open, so it does
       not hold the completion
   * - a request of the slot taken 1 or 2 cycles before is still in its
       ownership check
     - the request is open, and the completion is held
   * - the answer of an open request of the slot is taken
     - the request still counts as open, and the completion is held
   * - the slot has a held completion that waits for a request whose answer
       is not taken in this cycle
     - the new completion is dropped and reported with event 9, information
       bit 15 set

A second completion of a slot whose first completion is held is dropped, so
the command still gets one CQE. When every request the first one waits for
has been answered before the second completion reaches the hold check (1
cycle after it is taken, later only while the check waits for room in the
event queue), the second is held as well and both reach the CQ. An answer
taken in the cycle of the check itself still counts as open there.

In a drain, open requests are answered aborted or finish as described under
Resets and drain, and a held completion then goes on to the CQ, where it is
discarded with the other completions of the drain. Delete I/O SQ waits for
a held command as for any outstanding one, because its slot is freed only
after its CQE.

Firmware answers of admin slots are held too, at the head of the answer
queue (MBX_ANSWER) rather than after they are taken. While a request of its
slot is open, the answer at the head of the queue is not taken, and the
answers behind it wait as well. It is taken in the cycle after the answer of
the last such request is taken at the earliest, and its CQE then follows as
for an answer taken in that cycle. No event is raised. Firmware sees the
wait only as a later CQE and, once the queue is full, as a held MBX_ANSWER
write response. Taking the transfer answers of the slot must therefore not
depend on that write response.

Firmware still holds the slot while its answer waits, so a request of the
slot taken in that time is owned and served, unless the answer is taken in
that same cycle. Only requests taken in earlier cycles hold an answer, so
such a request holds it from the next cycle on.

.. list-table::
   :header-rows: 1

   * - in a cycle in which the answer is at the head of the queue
     - outcome
   * - a request of the slot is taken, and the answer is taken
     - the request does not hold the answer, and it is not owned (status
       4, event 6)
   * - a request of the slot is taken, and the answer is not taken (for
       example while the admin completion path is full)
     - the request is owned and served. It is open from the next cycle and
       holds the answer from then on
   * - a request of the slot taken 1 or 2 cycles before is still in its
       ownership check
     - the request is open, and the answer is not taken
   * - the answer is taken, and a request of the slot is taken in the next
       cycle
     - firmware has stopped holding the slot, so the request is not owned
       (status 4, event 6)
   * - the answer of the last open request of the slot is taken
     - the request still counts as open, and the answer is not taken
   * - a request of the slot is taken with a protocol error or during a
       drain
     - the request is not open and does not hold the answer

In a drain the open requests of the slot are answered aborted or finish, so
a held answer then goes on and never stops a drain or an FLR from ending.
A Delete I/O SQ result does not pass through the answer queue and never
waits behind a held answer.

FTL completion stream
---------------------

The FTL sends one ``sx_ftl_cpl_t`` with kind 0 per command slot, and only
after every transfer-done answer for that slot. ``status`` goes into the CQE,
unless the slot has recorded a transfer error, which wins. A completion sent
while a request of the slot is open is held, as given under FTL transfer
stream.

Kind 1 answers an abort request of kind 1: ``slot`` is the slot of the Abort
command and ``found`` is 1 when the FTL held the command and will end it with
Command Abort Requested. Either way the aborted command still gets its own
kind-0 completion, so every slot gets exactly one. Kind-2 and kind-3 requests
get no answer of their own.

After an abort of an SQ (kind 2), the FTL completes every command of that SQ
that it holds, with Command Aborted due to SQ Deletion (SCT 0, SC 0x08) for
those it drops, and sends no new transfer request for them. After an abort
of all (kind 3), sent once at the start of a drain, the FTL completes every
slot it holds of function ``fn``, or of every function when ``all_fn`` is set.
Those statuses are discarded, and transfer requests of that function that
still arrive are answered as aborted (3) without any host or SRAM access. The
FTL keeps serving the slots of other functions. An FTL for one function can
treat both forms of kind 3 alike.

Data SRAM master
----------------

Writes carry one piece of at most 512 bytes with strobes on exactly its bytes.
Reads fetch the beats covering one piece. A piece never crosses a 4 KiB
boundary of SRAM addresses. The block expects every SRAM response to be OKAY
on reads; a write response error is reported as a host error on that transfer.

Command checks
--------------

I/O commands are checked in the order below. The first failing check
completes the command without involving the FTL. Every such status has DNR
set.

.. list-table::
   :header-rows: 1

   * - check
     - status (SCT, SC)
   * - opcode not flush, write, read, write zeroes or dataset management
     - Invalid Command Opcode (0, 0x01)
   * - fused operation
     - Invalid Field in Command (0, 0x02)
   * - PSDT 10b or 11b, or PSDT 01b on a build without SGL
     - Invalid Field in Command (0, 0x02)
   * - NSID not 1 to 4, namespace not active, or namespace not attached to
       the command's function (FN_NS, client build)
     - Invalid Namespace or Format (0, 0x0B)
   * - SLBA + NLB past the namespace size (read, write, write zeroes)
     - LBA Out of Range (0, 0x80)
   * - transfer above the largest transfer (read, write)
     - Invalid Field in Command (0, 0x02)
   * - PRP1 bits 1:0 not zero (read, write, dataset management)
     - PRP Offset Invalid (0, 0x13)
   * - PRP1 or PRP2 with an address bit above 51 set (read, write and
       dataset management, PRP2 included when the transfer does not use it)
     - Invalid Field in Command (0, 0x02)

Create I/O Completion Queue and Create I/O Submission Queue are run in
hardware, with these checks in order.

.. list-table::
   :header-rows: 1

   * - check
     - status (SCT, SC)
   * - QID 0, above the function's I/O queue count, or already created
     - Invalid Queue Identifier (1, 0x01)
   * - SQ only: CQID 0, above the function's I/O queue count, or not created
     - Completion Queue Invalid (1, 0x00)
   * - QSIZE 0 or above MQES
     - Invalid Queue Size (1, 0x02)
   * - PC = 0, base not 4 KiB aligned or above 52 bits
     - Invalid Field in Command (0, 0x02)
   * - CQ only: interrupt vector not below the function's vector count
     - Invalid Interrupt Vector (1, 0x08)

QID, CQID and IV are local numbers of the function that sent the command
(see Functions).

Every other admin command goes to firmware through the mailbox, and its CQE
carries firmware's DW0 and status.

During a transfer, a PRP entry after the first with a non-zero offset ends the
command with PRP Offset Invalid (0, 0x13), and a host read or write error with
Data Transfer Error (0, 0x04).

Data Transfer Error, Abort Command Limit Exceeded, and Command Aborted due to
SQ Deletion and Command Abort Requested when the block ends a command, have
DNR clear. PRP Offset Invalid, the SGL faults and the errors of Create and
Delete have DNR set, except that an SGL fault whose CFG_SGL status code is
0x04, 0x07 or 0x08 has DNR clear.

Interrupts
----------

Each CQ is created with a vector and IEN. The admin CQ of a function uses its
local vector 0, and its CQEs send no message while the function owns no
vector. Every CQE posted to a CQ with IEN set fires its vector once, after the
CQE write has been issued. A fire that finds a message of the same vector
granted but not yet issued merges into it, because that message is still
written after the CQE. So every such CQE is followed on the write ID by at
least one message of its vector, and back-to-back CQEs can share one message.
A fire on a vector that is masked, or while MSI-X of the vector's function is
disabled or that function is masked, sets its PBA bit and sends nothing.
Clearing the mask of a vector whose PBA bit is set sends one message and
clears the bit. Several fires while masked still give one message. Address and
data are read from the table when the message is sent, so a table write before
the unmask is used.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - SQ tail doorbell and a fetch grant of the same SQ in one cycle
     - The grant uses the old tail. The new entries are fetched by a later
       grant.
   * - SQ tail that wraps while a fetch for the old tail is outstanding
     - A second fetch starts at index 0. It carries the ID of the first, so
       its entries arrive after those of the first fetch, and the SQ head
       moves past each entry as it arrives.
   * - CQ head doorbell and a CQE post to the same CQ in one cycle
     - The head is checked against the entries posted before that cycle, so a
       head that names the entry being posted is invalid.
   * - mask write and a fire of the same vector in one cycle
     - A mask write takes effect in the cycle after its W handshake and is
       ordered before a fire in that cycle. A fire on a vector being masked
       pends, and a fire on a vector being unmasked sends one message.
   * - several pending vectors released at once (a function mask cleared or
       MSI-X of a function enabled)
     - one message per cycle, lowest global vector first
   * - MSI-X table write and the read of that entry for a message in one
       cycle
     - the message uses the old address and data
   * - two CQEs for one CQ
     - posted in the order the completions reached the block
   * - completions for different CQs, of one function or of several
     - order free
   * - data, CQE and MSI-X of one command
     - data writes, then the CQE, then the MSI-X message, on the single write
       ID
   * - SQs of different functions with entries to fetch
     - granted in turn by function (see Arbitration)
   * - enable acknowledgements of several functions in one cycle
     - CSTS.RDY rises for one function per cycle, lowest function first.
   * - BAR0 accesses of different functions
     - handled in the order the port takes them, as for one function

Drains, resets and resource writes that meet other functions are given under
Drains beside other functions.

Queue protocol rules
--------------------

The queue protocol is model-checked in Murphi (``make model``, see Protocol
models). The rules below come from the model, which has one read ID per SQ
and moves the SQ head per entry. The model leaves out the 3-cycle lag of the
head, so the testbench also checks at the ports that the SQHD of every CQE
covers the command's own entry.

- Every SQE read uses an ID from 32 to 47. All SQE reads of one SQ (function
  and queue) that are in flight at the same time carry the same ARID, and SQE
  reads of different SQs in flight at the same time carry different ARIDs.
  An ID belongs to an SQ from the grant of a read made while the SQ has no
  other read granted and not finished (waiting to be shown, or shown and
  waiting for data), until the last beat or the discard of its last such
  read. IDs in use never outnumber held fetch tags, so a free ID exists
  whenever a tag is free. AXI returns the reads of one ID in order, so the
  entries of an SQ arrive in SQ order, fetch after fetch.
- The SQ head moves past an entry as soon as every beat of that entry has
  arrived (2 beats on the client build, 4 on the boot build). The SQ head in
  a CQE is the head of its SQ when the CQE is built, so it never passes an
  entry whose bytes have not arrived, and it is always past the entry of the
  command that the CQE completes.
- The head that a CQE build reads includes every entry whose last beat
  arrived at least 3 cycles before the build. At the ports, the SQHD of a CQE
  whose AW handshake is in cycle A covers every entry whose last R beat was
  in a cycle at or before min(C, A) - 3, where C is the cycle the command
  completed at the FTL or firmware port (or the last beat of its entry, for a
  command the block ends itself). It covers the command's own entry in every
  case, and it passes no entry whose last R beat came after cycle A.
- An entry with a beat whose RRESP is not OKAY is consumed like any other, so
  the head moves past it. It is dropped without a CQE and sets CSTS.CFS, and
  the entries of the same read before it go on as usual.
- An SQE read that a drain of its function discards before it is shown moves
  no SQ head and gives its fetch tag back. A read held in the host AR
  register when the drain starts is answered locally with SLVERR beats on its
  ID, and these can arrive ahead of an older read of the same ID. The beats
  of a draining function are dropped and may be counted against any read of
  their ID, so no head of the function's SQs moves during its drain. Every
  read still ends after its own number of beats, because the beats of an ID
  close the reads of that ID in total. The function's queues are cleared at
  the end of the drain.
- A CQ head doorbell is valid when it lies between the last valid head and the
  CQ tail, both included. It returns the entries between the old and the new
  head as credit.
- ``sx_irq`` learns of a CQE when the host write mux accepts the CQE write.
- ``sx_cpl`` appends one completion per cycle.

For example, take a 3-entry admin SQ (AQA.ASQS = 2) on either build, with
firmware that parks every Asynchronous Event Request and answers other admin
commands at once. The host writes an AER at admin entry 0 and rings the tail
to 1, and the endpoint holds that read for 3,000 cycles. The host then writes
a Get Features at entry 1 and rings the tail to 2. The read of entry 1
carries the ID of the read of entry 0, so it returns after it. The AER
arrives and is parked, the Get Features arrives, and its CQE carries SQHD 2,
so the host sees the queue empty.

SGL transfers
-------------

On the client build PSDT 01b selects an SGL for the data. PSDT 10b and 11b
complete with Invalid Field in Command, like PSDT 01b on the boot build. SGL1
is the 16-byte
descriptor in DPTR. Descriptor types (bits 7:4 of byte 15) are data block
(0h), bit bucket (1h), segment (2h) and last segment (3h), each with subtype
0h. The block walks the SGL on demand for each transfer request, in the
order the descriptors give. A walker keeps the descriptor address and data
offset it has reached, so requests in increasing offset never read a
descriptor twice. A request below the kept position starts again from SGL1,
which costs one segment read per segment before it.

A bit bucket covers its length of the command's data. On data to the host
those bytes are not written, and on data from the host the command fails with
the CFG_SGL[15:8] status. A segment read is clipped to the length its pointing
descriptor gives, never crosses a 4 KiB boundary in one burst, and uses the
list read class.

The first fault in walk order ends the command with the status below. No data
beyond the fault is moved, and no host memory outside the SGL's own
descriptors and data blocks is touched.

.. list-table::
   :header-rows: 1

   * - fault
     - status (SCT, SC)
   * - descriptor type other than the four above, or subtype not 0h
     - SGL Descriptor Type Invalid (0, 0x11)
   * - segment or last segment descriptor that is not the last descriptor of
       its segment, one inside a last segment, or with a length that is zero
       or not a multiple of 16
     - Invalid SGL Segment Descriptor (0, 0x0D)
   * - segment longer than 4,096 bytes (256 descriptors)
     - Invalid Number of SGL Descriptors (0, 0x0E)
   * - data block of length zero, when CFG_SGL[7:0] is not zero
     - CFG_SGL[7:0]
   * - SGL shorter than the transfer
     - Data SGL Length Invalid (0, 0x0F)
   * - bit bucket in a command that moves data from the host
     - CFG_SGL[15:8]
   * - host error on a segment read
     - Data Transfer Error (0, 0x04)

A fault in a descriptor after the last one that a transfer request needs may
or may not be reported.

Host memory buffer
------------------

Firmware enables the HMB (client build) after Set Features by writing
HMB_LIST_LO, HMB_LIST_HI, HMB_COUNT and HMB_PAGE and then HMB_CTRL[0]. Each
descriptor is 16 bytes in host memory: buffer address (bits 63:0, 4 KiB
aligned) and BSIZE (bits 95:64, in units of 4 KiB << HMB_PAGE). The block
reads descriptors on demand into an 8-entry cache with HMB reads (ID 52 and
53), which have credits of their own.

An FTL transfer request with ``hmb`` set moves ``length`` bytes between the
data SRAM and the buffer of descriptor ``offset[39:32]`` from byte
``offset[31:0]``, split like any transfer. It is answered with a protocol
error (4) and event 8 when the HMB is disabled, the index is at or past
HMB_COUNT or the access runs past the end of the buffer, and with a host
error (1) and event 8 when the descriptor read fails. A drain of the PF
answers HMB requests like any other (aborted) and clears HMB_CTRL, and a
drain of a VF does not touch them. HMB accesses and
command data share the data read credits in turn, so neither can starve the
other.

Enable and disable follow these rules:

- A clear of HMB_CTRL[0] takes effect once every HMB access handed to the
  block has its answer and no descriptor read is in flight. The cache is then
  emptied. Until then HMB_CTRL[1] reads one and every new HMB request fails
  as disabled.
- An HMB request that the block took on the FTL transfer stream before the
  write that cleared HMB_CTRL[0] is in flight, whether or not its translation
  has started. It is translated and answered with its normal status, and
  HMB_CTRL[1] stays one until it has been answered. Only requests taken after
  the clear are answered with a protocol error (4) as disabled. The clear
  counts from the second cycle after the later of its AW and W handshakes,
  later while the B response of the previous firmware write waits.
- An HMB_CTRL[0] set while a disable is still pending (HMB_CTRL[1] = 1) does
  not cancel it. It is applied only after the disable has taken effect and
  the cache is empty, and HMB_CTRL[1] stays one until then.
- Writes to HMB_LIST_LO, HMB_LIST_HI, HMB_COUNT and HMB_PAGE are ignored
  while HMB_CTRL[0] or HMB_CTRL[1] is set. The list in use is therefore the
  one these registers held when the last enable was applied, and a new list
  must be written after HMB_CTRL[1] has fallen following a disable.

Arbitration
-----------

Grants are made in two levels. The first picks a function, round robin among
the functions that have an SQ that can be granted, one turn per grant. The
second picks an SQ of that function by the function's own CC.AMS, weights and
burst (FN_ARB), by the rules below. While k functions each have an SQ that
can be granted in every cycle, they take the grants in turn, so each gets one
grant in every k, however many SQs each has. The function level uses the
state of the cycle before, and when the function it picks has no SQ left that
can be granted, the grant goes to an SQ of another function that has one.
The two levels add no cycle to the bounds at the end of this section.

CC.AMS selects round robin (000b) or weighted round robin with an urgent
class (001b), and CAP.AMS reports weighted round robin as supported. A CC
write with another AMS value keeps the old AMS. The value in force is the one
written when CC.EN rose. Each I/O SQ takes its class from the QPRIO field of
its Create I/O SQ (0 urgent, 1 high, 2 medium, 3 low), and the class is used
only under weighted round robin. Below, CC.AMS and CFG_ARB mean the CC and
the FN_ARB of the SQ's function (CFG_ARB is the PF's FN_ARB).

The admin SQ is served first, then the urgent class, then high, medium and
low, which share the grants in the ratio (HPW + 1) : (MPW + 1) : (LPW + 1) of
CFG_ARB. Within a class the SQs take turns. A turn is one SQE read of at most
min(8, 2^AB) entries (AB from CFG_ARB, 7 means no limit of its own), fewer
when the SQ's entries, its CQ credit, the free slots or the ring end run out.
A class or SQ that cannot be granted in a cycle (no entries, no CQ credit) is
passed over, so a lower class is served while a higher one has entries but no
credit. Firmware sets FN_ARB of each function from that function's
Arbitration feature. Under round robin every SQ, the admin SQ included,
takes turns with the same burst limit.

Doorbell writes do not hold SQE fetches back. Take an SQE read request made
while ARREADY is high. If from that request on some I/O SQ, of a function with
CSTS.RDY = 1, bus master enable set and neither a drain nor a shutdown in
progress, has entries that are not fetched or being fetched, its CQ has an
entry that is neither posted nor reserved for a fetched command, a command
slot is free and at most 14 fetch tags (16 less 2) are held, the next SQE
read request follows within 12 cycles. This holds whatever the SQ tail and CQ
head doorbell writes on BAR0 are, up to a write beat in every cycle, and it
is what the WREADY hold of BAR0 provides.

A fetch tag is held from its grant until it returns, 2 cycles after the
last beat of its read or after its read is discarded in a drain.

A Create I/O CQ shares the CQ credit table with CQ head doorbells and SQE
fetches. It takes the table at most 8 cycles after ``sx_adm`` hands it on,
whatever the doorbell writes, so the admin commands and CQ set-ups behind it
are held back no longer than that. A fetch that is already waiting goes
first, and the create adds nothing to the 12-cycle bound above. Both bounds
rest on the fixed delays from a BAR0 write beat to the arbitration, which
are 2 cycles for an SQ tail doorbell and 5 for a CQ head doorbell.

Interrupt coalescing
--------------------

Coalescing is set for each function in its FN_COAL (CFG_COAL for the PF and
on the boot build), which applies to the vectors the function owns. Below,
CFG_COAL means the register of the vector's function.

While CFG_COAL[0] is set, a vector of an I/O CQ whose CFG_IV_CD bit is clear
aggregates its CQEs. It sends a message when its count of CQEs written after
its last message reaches the threshold + 1, or when the aggregation time has
passed since the first of them was written, whichever comes first. A CQE
written while a message of its vector is queued is covered by that message
and does not count. The time is counted in ticks of CFG_TICK clocks and is
checked for each vector in turn, so a message leaves between one tick before
and one tick plus 2 x (vectors) cycles after its time. A time of
zero leaves only the threshold. The local vector 0 of each function (the
admin CQ's) and vectors with their CD bit set are
never aggregated: each CQE fires at once. The count and the timer restart when
a message is sent or pends in the PBA. A normal shutdown of a function sends
every vector of that function with a non-zero count at once, and a drain
clears the count and timer of every vector of its function.
A fire merges into a queued message as given under Interrupts, and a message
never leaves before the CQE it signals.

Invalid doorbells
-----------------

A doorbell write that is ignored is reported as event 1 (SQ tail) or 2 (CQ
head), with the local doorbell number and the value written. A local queue
number above the function's I/O queue count names a queue that is not
created.

.. list-table::
   :header-rows: 1

   * - case
     - FW_EVENT[23]
   * - doorbell of a queue that is not created
     - 0
   * - SQ tail at or past the queue size
     - 1
   * - SQ tail that would pass the SQ head, that is, one that moves the tail
       backwards over submitted entries or fills the queue completely. Valid
       is (new - head) mod size >= (old - head) mod size and new != head
       after a move, with head the SQ head of the block (past every entry
       that has arrived, and the head the next CQE reports)
     - 1
   * - CQ head at or past the queue size, or outside the posted entries
     - 1
   * - SQ tail doorbell of an SQ under deletion (see Queue deletion and
       Abort)
     - 0

The queue keeps running as if the write had not been made. Raising the
asynchronous event towards the host is firmware's job.

Queue deletion and Abort
------------------------

Delete I/O SQ, Delete I/O CQ and Abort run in hardware, one admin command at
a time, with the checks below in order.

.. list-table::
   :header-rows: 1

   * - command and check
     - status (SCT, SC)
   * - Delete I/O SQ or CQ: QID 0, past the function's I/O queue count, or
       not created
     - Invalid Queue Identifier (1, 0x01)
   * - Delete I/O CQ: an SQ that is still created uses the CQ
     - Invalid Queue Deletion (1, 0x0C)
   * - Abort: the function's limit of Aborts already outstanding (see
       Functions)
     - Abort Command Limit Exceeded (1, 0x03)
   * - Abort: SQID above the function's I/O queue count
     - Successful Completion (0, 0x00), DW0 bit 0 set

Every command submitted to the SQ before the Delete (its tail doorbell written
before the Delete's SQE was submitted) completes exactly once on its CQ,
before the Delete's own CQE, with Command Aborted due to SQ Deletion or with
the FTL's status. The block goes on fetching the SQ up to the tail it had when
the Delete passed its checks, because the CID of an entry is known only once
the entry has been read. These fetches hold slots and CQ credit like any
other, so a host that does not free entries of the SQ's CQ delays the Delete.
Entries fetched after the Delete started and commands not yet sent to the FTL
complete in the block with Command Aborted due to SQ Deletion and never reach
the FTL. Commands the FTL holds get one abort-SQ request (kind 2) and complete
with the status the FTL returns, which is Command Aborted due to SQ Deletion
for a command it drops. Completions already waiting to be posted keep their
status. Transfer requests for a slot of the SQ are answered as aborted with no
host access. The Delete's own CQE is posted only after the SQ has been fetched
up to that tail and every I/O command that was outstanding when the SQ's last
fetch returned has completed, on any queue of any function, and after every
PRP list or SGL segment read issued for a command of the SQ has its last beat.
A transfer of the SQ that was being walked when the delete began finishes
normally, and its answer, and so its command's completion, waits for the write
responses of its data. Admin commands are not waited for, because a parked
Asynchronous Event Request may never complete. Other SQs keep running. A
command ended by a drain of its function counts as completed once its slot is
free.

A tail doorbell of the SQ that the block takes after the Delete has passed its
checks is ignored and reported as event 1 with FW_EVENT[23] = 0, as for a
queue that is not created (see Invalid doorbells). Its entries are not fetched
and get no CQE, so a host cannot extend a Delete. A doorbell written after the
Delete's SQE was submitted may also be taken before that point, and its
entries then complete before the Delete's CQE as above. Which of the two
happens is free.

A normal shutdown of the function stops fetching (see Resets and drain). A
Delete still waiting for entries to be fetched then goes on without them, and
they get no CQE, like the unfetched entries of every other SQ of the function.

A command of the SQ that waits to be sent when the Delete arrives, for example
behind a descriptor that the FTL has not taken, may still be sent to the FTL
until the abort-SQ request (kind 2) is sent, and never after it. The order is
free, and either outcome is allowed:

- The command is sent ahead of the abort-SQ request and ends at the FTL like
  every other command the FTL holds.
- The command is not sent and ends in the block with Command Aborted due to SQ
  Deletion.

A descriptor that is already offered (valid high) is sent ahead of the
abort-SQ request. Either way the command completes exactly once, and with an
FTL that drops what it holds on the abort-SQ request the status is Command
Aborted due to SQ Deletion in both cases.

Delete I/O CQ clears the CQ's tail, phase, credit and vector.

Abort (CDW10: SQID in bits 15:0, CID in bits 31:16) is held in a table with
room for the limits of every function (see Functions), and the FTL is asked
about the command of that SQ and CID with an abort request of kind 1. The
Abort completes when the FTL has answered, with DW0 bit 0 cleared if the
command was aborted by the block or by the FTL and set if it was not found. A
command whose entry is fetched after the Abort has completed is not aborted.

A target already sent to the FTL is left to the FTL, and a descriptor that is
offered on the command stream (valid high) counts as sent. For a target
that still waits to be sent, for example behind a descriptor that the FTL has
not taken, the order between the Abort and its dispatch is free. The block
either ends it or sends it ahead of the kind-1 request, never after that
request. Every target whose SQE arrived (the last R beat of its read) before
the Abort's SQE counts as waiting. A target whose SQE arrives later is either
ended in the block or sent to the FTL after the kind-1 answer, like any other
command. Either way the target completes exactly once:

.. list-table::
   :header-rows: 1

   * - target
     - target status
     - Abort DW0 bit 0
   * - ended in the block, never sent to the FTL
     - Command Abort Requested (0, 0x07)
     - 0
   * - sent ahead of the kind-1 request, answered with ``found`` set
     - Command Abort Requested, from the FTL
     - 0
   * - sent ahead of the kind-1 request, answered with ``found`` clear
     - the FTL's status
     - 1
   * - SQE arrived after the Abort's, sent after the kind-1 answer
     - the FTL's status
     - 1
   * - ended in the block by a Delete I/O SQ of its SQ
     - Command Aborted due to SQ Deletion (0, 0x08)
     - 1

An Abort whose SQID, taken as all 16 bits, is above the I/O queue count of its
function takes no table entry. It sends no request to the FTL, matches no
command and completes with success and DW0 bit 0 set at its check, with no FTL
answer. Hardware admin commands are checked one at a time, so that check can
wait until the kind-1 request of an earlier Abort has been taken on the FTL
command stream, and it then follows within 200 cycles. The limit is checked
first, so while the function has its limit of Aborts outstanding such an Abort
completes with Abort Command Limit Exceeded. An SQID from 0 up to the
function's I/O queue count is matched as above, whether that SQ exists or not.

An entry kills at most one command. It stops matching after its first hit or
after a kind-1 answer with ``found`` set, so a command that reuses the CID is
not killed by an Abort that already found its target. Matching is by
function, SQID and CID only, so an Abort never touches a command of another
function, and when the target completed before the Abort was checked, one
later command with that CID on that SQ can still complete with Command Abort
Requested.

In a drain of its function, an Abort whose kind-1 request has not gone to
``sx_cmd`` ends at once. One whose request has gone waits for the FTL's
answer, and the drain does not end before it arrives. Aborts of other
functions are not touched.

A Delete I/O SQ waits until no SQE read of the SQ is granted and not yet
shown or shown and still waiting for data, and until the head of its last
arrived entry has landed, so no head of the deleted SQ reaches the SQ after
it is created again. Reads of other SQs do not hold it.

Virtualization in firmware
--------------------------

The block runs the queues, vectors and resets of every function. The
management of secondary controllers that the NVM Express Base Specification
describes (sections Virtualization Enhancements and Virtualization Management
command) is left to firmware, which the mailbox and the function registers
give all it needs:

- Virtualization Management reaches firmware through the mailbox like every
  admin command not run in hardware. Firmware assigns resources by writing
  FN_QUEUES and FN_VECTORS of the VF, which the block takes only while the VF
  is disabled (see Resource ranges).
- Identify with the Primary Controller Capabilities and the Secondary
  Controller List is answered by firmware from the ranges it gave.
- The online and offline states are kept by firmware, and the block has no
  such state. Firmware keeps an offline VF from running by leaving its
  enable unacknowledged or by a fatal error through FN_CTRL[3]. Whether the
  VFs go offline when the PF's CC.EN clears is also firmware's decision.
- Firmware reports the per-function limits of Functions in Identify
  Controller: ACL is 3 for the PF and 0 for a VF, and AERL is 3 for the PF
  and 0 for a VF (both zero based).
- Set Features of each function lands in that function's registers:
  Arbitration in FN_ARB, Interrupt Coalescing in FN_COAL, and Interrupt
  Vector Configuration in CFG_IV_CD at the global vector. Namespace
  attachment is FN_NS.

Resets and drain
----------------

Every reset below except ``rst_n`` and an FLR of the PF acts on one function,
f, and we call it a drain of f. The other functions keep running through it.
An FLR of the PF drains every function at once, because the VFs go away with
the PF's VF Enable. On the boot build each drain is a drain of the only
function, as in release 1.0.

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - ``rst_n`` low
     - Every flop returns to its reset value. RAM contents are kept but
       unused. Every ready and valid output is low while reset is asserted.
       ``rst_n`` is the reset of every AXI interface and stream of the
       block, so the endpoint, the FTL, the firmware bus and the data SRAM
       are reset with it.
   * - CC.EN 1 to 0 of f
     - the drain of f below. Then the queue, credit, coalescing and mailbox
       state of f is cleared and CSTS.RDY of f falls. The MSI-X table, masks
       and PBA of f's vectors, the AQA, ASQ and ACQ of f and the firmware
       registers (HMB_CTRL[0] apart, see Host memory buffer) are kept.
   * - abrupt shutdown of a ready f
     - the drain of f and the same clear, but CSTS.RDY of f stays 1 (see
       below)
   * - fatal error of f (event 10, or FN_CTRL[3] on the client build)
     - CSTS.CFS of f sets, and the drain of f starts unless one is running.
       CSTS.RDY of f keeps its value and the drain holds until CC.EN of f is
       cleared, which ends it as a CC.EN clear does.
   * - FLR of a VF f
     - the drain of f, the same clear and then the FLR reset of f.
       ``flr_done_o[f]`` rises.
   * - FLR of the PF
     - the drain of every function, then the clear of every function, so
       every CSTS.RDY falls, and the FLR reset of every function.
       ``flr_done_o[0]`` rises, and so does the bit of every VF whose
       ``flr_req`` is high at the end.
   * - FLR reset of f
     - every mask bit of f's vectors is set, their PBA bits and table entries
       are cleared, and the AQA, ASQ, ACQ and CC of f return to zero. The
       function registers of f are kept.
   * - normal shutdown of a ready f, shutdown of a disabled f
     - see below

``flr_done_o[f]`` stays high until ``pcie_i.flr_req[f]`` falls. An FLR of f
requested during another drain of f turns it into an FLR drain, which ends
with the FLR reset and, after a fatal error, without waiting for CC.EN. On
the client build the FLR drain of the PF is the drain of every function. Its
abort-all with ``all_fn`` set follows the PF's own, and ``flr_done_o[0]``
waits for the end of the drain of every function, even if the PF's own drain
had nothing left to wait for when the FLR came. Events 3 to 5 set CSTS.CFS of
their function and stop nothing. CSTS.CFS of f is cleared with the state of f
at the end of a drain of f. After a fatal error it reads 1 until CSTS.RDY of
f falls and 0 from the first cycle in which RDY reads 0, so a BAR0 read never
returns RDY 0 with CFS 1 after such a drain. An error of a function with
CC.EN = 0 that is neither ready nor draining is dropped at once, with no
clear of its state, and its CSTS.CFS does not read 1. Firmware must not
acknowledge the enable of a function whose CSTS.CFS is set.

A drain of f runs in this order:

1. Fetching from the SQs of f, dispatch of f's commands to the FTL and CQE
   posting on f's CQs stop, and the reset notice of f (FN_STATUS[6],
   FW_STATUS[6] for the PF) is set. Doorbells of f are ignored from here on.
   The FTL gets one abort-all request for f. No SQE read, CQE or MSI-X
   message of f is shown later than 8 cycles after the W handshake of the
   write that starts the drain, or after the rise of ``flr_req[f]``.
2. SQE reads of f already shown on the host master return and their entries
   are dropped, and no head of f's SQs moves. An SQE read of f granted but
   not yet shown is discarded. It gives its fetch tag back without waiting
   for other reads, and it moves no SQ head. Every read and write of f already shown gets its
   last R beat or its B. Host and SRAM requests of f not yet shown are
   discarded, even while bus master enable is low: data pieces, list and
   segment reads, CQEs of f's CQs and messages of f's vectors. Coalescing
   counts of f's vectors are dropped, and no PBA bit of them is set. A vector
   whose mask was cleared before the drain but whose message has not been
   granted when it starts loses its PBA bit, and its message is dropped, as
   for a vector that opens during the drain.
3. Transfer requests of f are answered as aborted without any access (see
   FTL transfer stream). This starts with the drain, so an answer can be
   aborted before the abort-all reaches the FTL.
4. Slots of f return as their owners give them up: the FTL through its
   completions, firmware through the reset release of f (FN_CTRL[1],
   FW_CTRL[1] for the PF). The release gives up f's entries in the mailbox,
   with the mailbox room they held, and every admin command of f that
   firmware holds or has parked. Entries of other functions stay in the
   mailbox in their order, so MBX_HEAD can show another entry after a
   release, and firmware reads it again before its next pop. A Create or
   Delete of f in the hardware admin engine ends with no CQE, and an Abort
   of f as given under Queue deletion and Abort.
5. When f holds no slot, the FTL has taken the abort-all of f and every
   request of f shown on the host master has its response, the drain ends.
   For CC.EN 1 to 0 and FLR, CSTS.RDY of f falls (and for FLR,
   ``flr_done_o[f]`` rises). No host request of f leaves the block after
   that.

The drain of every function runs these steps for all of them, with one
abort-all that has ``all_fn`` set, and ends when every slot is free, the FTL
has taken that abort-all and every request has its response. The firmware
event queue is cleared at the end of a drain of every function, and on the
boot build at the end of every drain. A drain of one function on the client
build leaves the event queue alone.

HMB accesses are requests of the PF. A drain of the PF, whatever its cause,
answers HMB requests as aborted and clears HMB_CTRL[0] as given under Host
memory buffer, and its step 5 waits for the HMB reads in flight. A drain of
a VF leaves the HMB alone. After a drain of the PF the HMB requests made for
VF commands fail as disabled until firmware enables the HMB again. A normal
shutdown of the PF does not disable the HMB, so HMB requests made for VF
commands are still served after it completes. Firmware clears HMB_CTRL[0]
before it acknowledges that shutdown when no HMB access may follow it.

Shutdowns act on one function, with its CC and CSTS, its shutdown request
(FN_STATUS[5], FW_STATUS[3] for the PF) and its shutdown acknowledgement
(FN_CTRL[2], FW_CTRL[2] for the PF). FW_STATUS[3] and FW_CTRL[2] below, and
under Shutdown requests, stand for those of the function, and slots, vectors
and host requests for its own.

A normal shutdown sets CSTS.SHST to 01b. Fetching stops, commands already
fetched run to completion and post their CQEs and messages, aggregated
vectors are sent at once, and FW_STATUS[3] asks firmware to answer or park its
admin commands. Once firmware has acknowledged through FW_CTRL[2], every slot
except the parked ones is free, no message is pending and every host request
has its response, CSTS.SHST becomes 10b. From then on doorbells are ignored
and nothing is posted, parked answers included, until CC.EN is cleared, which
drains the parked slots. A vector that opens in that time, because its mask
or the function mask is cleared or MSI-X is enabled, loses its PBA bit as
usual, but its message is dropped, so no message of the old enable is sent
after the next one. The same holds for a vector that opens during a drain or
while CSTS.RDY is 0. A tail doorbell
written once a drain or a normal shutdown has begun never leads to a fetch.
An abrupt shutdown sets SHST to 01b, drains, and then
sets SHST to 10b with CSTS.RDY still 1. After an abrupt shutdown no host
request leaves the block once SHST reads 10b.

CSTS.RDY and CSTS.SHST keep their values during a drain, except that an
abrupt shutdown sets SHST to 01b as it starts. An FLR in a disabled
controller, or while the enable waits for firmware, therefore drains with
RDY at 0. SHST at the start and end of each drain:

.. list-table::
   :header-rows: 1

   * - drain
     - SHST at the start
     - SHST at the end
   * - CC.EN 1 to 0 in operation
     - 00b
     - 00b
   * - CC.EN 1 to 0 during a normal shutdown
     - 01b
     - 01b
   * - CC.EN 1 to 0 after a completed shutdown
     - 10b
     - 10b
   * - abrupt shutdown
     - 01b
     - 10b, or 01b when CC.EN was cleared during the drain
   * - FLR of f, or of the PF for every function
     - kept from before the FLR
     - 00b
   * - fatal error
     - kept
     - kept

SHST is kept after a drain that ends with RDY low, and returns to 00b when
CC.EN is next set or at the end of an FLR.

Every write to CC is stored (AMS as given under Arbitration), during a drain
or a shutdown as well. A CC.EN clear during a normal shutdown turns it into a
drain. A CC.EN clear seen during an abrupt shutdown drain is kept, and the
drain then ends with CSTS.RDY low even if CC.EN was set again. A CC.EN of 1
written during a drain is acted on only once CSTS.RDY has fallen.

Drains beside other functions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every reservation that work of f holds in a shared pool (slots, fetch tags,
read credits, mailbox room) returns to the pool when that work is dropped, so
no shared count is cleared while another function runs. An idle block has
every slot, fetch tag and mailbox entry free. Where a drain of f meets
another function g:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - doorbells, SQE fetches and commands of g
     - They go on. Reads of g carry IDs of their own and the heads of g
       move per entry, so no entry or head of g waits for a read of f. A
       fetch of g can still wait for a fetch tag that a read of f holds.
   * - transfer requests and completions of g on the FTL streams
     - served as usual. The abort-all of f ends only slots of f.
   * - mailbox entries and answers of g
     - keep their order. Entries of f leave the mailbox only at the reset
       release of f.
   * - CQEs and messages of g
     - posted and sent as usual. Only those of f's CQs and vectors are
       dropped.
   * - a Create, Delete or Abort of g in the hardware admin engine
     - runs on. One of f waiting for the engine ends as in step 4.
   * - a Create, Delete or Abort of g on a global queue that f held when
       CSTS.RDY of f fell, given to g by FN_QUEUES at any time after that
     - The queue is not created, whatever f had done with it. A queue that
       g creates there stays created until g deletes it or g is cleared.
   * - a drain of g as well
     - Each drain ends on its own slots and requests, in either order. Each
       sends its own abort-all, and two that start in one cycle send them in
       either order.
   * - an FLR of the PF during a drain of a VF f
     - The drain of f becomes part of the drain of every function. An
       abort-all for f already sent stays, and the abort-all with ``all_fn``
       follows. f ends with every function.
   * - a drain of a VF f during a normal shutdown of the PF
     - independent. The shutdown waits only for the PF's own slots, vectors
       and requests, so SHST of the PF can become 10b before or after the
       drain of f ends.
   * - bus master enable of g falls
     - a fatal error of g if g has a request to show, and no effect on f
   * - events of f and g with the same code
     - never merged

Where a firmware write meets the host for the same function f:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - FN_QUEUES or FN_VECTORS write of f, and a CC write that sets CC.EN of
       f in the same cycle or before the B response of the range write
     - The order is free. The write is either taken, with FN_STATUS[7] clear,
       or refused, with FN_STATUS[7] set and the old range kept. Firmware
       reads FN_STATUS[7] after the B response and acknowledges the enable
       only when its ranges are in place.
   * - FN_VECTORS write of f, and a BAR0 access to f's MSI-X table or PBA
       between the W handshake and the B response of that write
     - The order is free. The access uses the old range or the new one, and a
       table write to a vector that is being reset can be lost to the reset.
   * - drain start of f, and a firmware answer or park of a slot of f in the
       same cycle
     - The answer or park is taken or the release collects the command.
       Either way the command gets no CQE and its slot is freed once.

Shutdown requests
~~~~~~~~~~~~~~~~~

A shutdown request is a CC write that changes CC.SHN from 00b to 01b (normal)
or to 1xb (abrupt). A CC.SHN that is already non-zero makes no request, for
example one left through a CC.EN clear, so the host writes 00b before it asks
again. A write of 00b never ends a shutdown. What a request does depends on
the controller when the write reaches CC:

.. list-table::
   :header-rows: 1

   * - controller
     - request
   * - ready (CSTS.RDY 1, SHST 00b, no drain)
     - a normal or abrupt shutdown of a ready controller starts at once
   * - disabled (CC.EN 0, CSTS.RDY 0, SHST 00b, no drain)
     - a shutdown of a disabled controller starts at once
   * - enabling (CC.EN 1, CSTS.RDY 0, no drain), including the write that
       sets CC.EN
     - held
   * - draining for a CC.EN clear with SHST 00b, including the write that
       clears CC.EN, and draining for a fatal error with SHST 00b once CC.EN
       has been cleared
     - held
   * - anything else: SHST 01b or 10b, an abrupt shutdown drain, an FLR
       drain, a fatal error drain before CC.EN is cleared
     - ignored

A held request is taken as soon as the controller is ready or disabled, and
then acts as a request for that state. After an enable, the shutdown
therefore starts in the cycle after CSTS.RDY rises, and SHST is 00b while RDY
rises. After a CC.EN clear drain, it starts in the cycle after CSTS.RDY falls,
or after the next enable if CC.EN was set again during the drain. A held
request takes the CC.SHN value of the cycle in which it is taken and is
dropped if that value is 00b. An FLR drops it, and so does a fatal error of
an enabling controller.

A disabled controller has no queues and no commands, so only firmware takes
part in its shutdown and CSTS.RDY stays 0. A normal request sets SHST to 01b
and FW_STATUS[3], and SHST becomes 10b in the cycle after BVALID of the
FW_CTRL[2] write rises. An abrupt request sets SHST to 10b at once. A CC.EN set while this shutdown is
in progress ends it, and like every enable it returns SHST to 00b, so the
write that sets CC.EN and clears CC.SHN after a completed shutdown starts the
controller again.

FW_STATUS[3] is 1 exactly while a normal shutdown, of a ready or a disabled
controller, waits for FW_CTRL[2]. It rises in the cycle SHST becomes 01b and
falls in the cycle BVALID of the FW_CTRL[2] write rises, or when the shutdown
ends without it (a CC.EN clear, a CC.EN set or an FLR). An abrupt shutdown
never sets it.

We take these rules from the NVM Express Base Specification, Revision 2.1.
Its definition of CC.SHN (Figure 41) lets the write that requests a shutdown
change CC.EN as well, and a write that also clears CC.EN gives both a
Controller Reset and a controller shutdown. Section 3.6.1 (Memory-based
Controller Shutdown) lets the host notify a controller whose CC.EN is 0, and
SHST 10b reports the end of shutdown processing whatever CC.EN is. The
CSTS.RDY definition of Revision 2.2 (Figure 42) stops a shutdown and returns
SHST to 00b before RDY may rise. The specification does not say in which
order an enable and a shutdown written together take effect. We enable first
and then shut down, because a host that sets CC.EN waits for CSTS.RDY and
takes a controller that never raises it as failed, and the host then sees
both requests carried out. A normal shutdown of a disabled controller still
waits for FW_CTRL[2], so that firmware hears of every normal shutdown
notification before SHST reports 10b.

A controller that reports CSTS.CFS has stopped processing commands, and the
base specification expects the host to reset it with a CC.EN clear. We
therefore ignore a request written while a fatal error holds the drain, and
SHST keeps its value, as it does for the other drains that no host request
ends. Once CC.EN has been cleared the drain ends like any CC.EN clear, so a
request in the clearing write, or later in the drain, is held as for that
drain and runs as a shutdown of the disabled controller.

No input handshake is accepted while ``rst_n`` is low.
