sx_regs
=======

``sx_regs`` is split into four modules. ``sx_regs`` keeps CAP to ACQ, decodes
doorbells and selects read data. ``sx_regs_bar`` is the AXI4 slave and turns
bursts into one beat per cycle. ``sx_regs_msix`` keeps the table RAM, the mask,
pending and granted bits in flops, and the message queue. ``sx_regs_fw`` is the
AXI4-Lite file with the 8-entry event queue, the 2-entry answer queue and the
fatal flag.

Pipeline
--------

- Stage 0: W handshake with the address from the burst register. No beat is
  taken while ``db_hold`` from ``sx_arb`` is set. A read beat is issued when
  the R queue has room for every beat in flight.
- Stage 1: decode, register and table writes, mask update and grant or pend.
  B is queued on the last beat. A read of the MSI-X table reads the table RAM.
- Stage 2: doorbells and BAR events leave registered. Read data is selected
  from registered values and the RAM's registered word, and queued on R.

AW of the next burst is taken with the last W beat of the current one.

The R queue keeps 73-bit beats (ID, data, last) in an ``sx_ram_1r1w`` of 16
entries, which the RAM wrappers place in 2 x ``fakeregfile_32x46`` (368 B).
Only four entries are ever used, because a beat is issued only while queued
beats and beats in flight number fewer than four, and that is enough for one
beat per cycle over the two-cycle read pipeline. The RAM is grown to 16 so
that it reaches the 1,024 bits from which a macro is placed.

A one-entry head register drives R and keeps RDATA stable under
backpressure. The RAM read word, which the wrapper holds until the next read,
serves as the second stage. A beat goes straight into the head when the head
is free or leaves in that cycle and nothing older waits, so R is valid in the
cycle after the push. Otherwise the beat is written to the RAM and read when
the word stage empties. Note that a beat which arrives while the head is
held and the RAM is empty reaches R two cycles after the head frees, so one
cycle of backpressure can leave one idle R cycle behind it.

A firmware read takes its values in the cycle after its AR handshake, and
RVALID rises in the cycle after that. A read of MBX_SQE (0x040 to 0x07C) takes
its values a cycle later. ``mbx_rd_index`` is driven from the held read
address, and ``sx_adm`` returns the dword from its entry RAM one cycle after
the index.

MBX_POP and MBX_PARK writes leave ``sx_regs_fw`` as one-cycle pulses in the
cycle after the write, a pop only while the mailbox holds an entry. The park
pulse (``park_valid``) carries the slot from bits 23:16 in ``park_slot``.
``sx_regs`` does not check the slot, because ``sx_adm`` knows which slots
firmware holds and ignores the others.

A fire on a vector that is open (mask clear after this cycle's write, MSI-X
enabled, function mask clear) is granted, otherwise its PBA bit is set. An
open pending vector is released by an unmask write, by a fire, or by a
lowest-first pick that releases one vector per cycle. A grant sets the
vector's granted bit, and a round-robin pick reads one granted vector from
the table into the one-entry message register, which carries the vector with
the message. A read is issued only when the register is empty and no read is
in flight, so messages leave at most one every three cycles. That is ample,
because a command produces at most one message.

A grant also sets the vector's queued bit, which stays set until ``sx_irq``
reports the message issued. A fire on an open vector with its queued bit set
merges into the queued message and changes nothing. ``sx_irq`` reports the
issue three cycles after the message's AW is taken, which matches the cycles
from a reported CQE to its fire, and the host mux takes no message in the
cycle before a CQE is reported. A message counted as queued is therefore
always written after the CQE of the fire it absorbs. ``ctl.clear`` clears the
queued bits, because a drain drops messages without issuing them.

Table RAM
---------

The table is an ``sx_ram_1r1w`` of 96 bits per vector (address low, address
high, data). The mask bits, the PBA bits and the granted, queued and valid
bits stay in flops, because the grant-or-pend decision and the read pick need
every vector in one cycle.

.. list-table::
   :header-rows: 1

   * - build
     - vectors in RAM
     - RAM shape
     - macros
     - bytes
   * - client
     - 0 to 63
     - 64 x 96
     - 2 x fakeregfile_64x64
     - 1,024
   * - boot
     - 0 to 8
     - 32 x 96 (grown from 9 entries)
     - 3 x fakeregfile_32x46
     - 552

On the client, vector 64 is kept in 96 flops beside the RAM, so the 65th
vector does not double the macro depth. Its read is registered like the RAM's,
so it has the same latency and the same old-words rule. The boot table is
grown to 32 entries because the RAM wrappers place a macro only from 1,024
bits, and the macro costs less than 864 flops with their read mux.

The read port is used by host reads of the table in BAR read stage 1 and by
message reads in any other cycle. Host reads win, and the message read waits
a cycle. The write port takes host writes in stage 1.

Table valid bits
----------------

The table RAM has no reset. A valid bit per entry in flops records whether the
entry was written since ``rst_n`` or FLR. An entry that is not valid reads as
zero, for the host and for messages, and its first write stores all 96 bits
with zeros in the dwords the write does not carry. FLR therefore clears the
table by clearing the valid bits in one cycle, with no sweep of the RAM.

Controller state changes
------------------------

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - ``ctl.run`` low
     - a fire is dropped and sets no PBA bit. A pending vector that opens
       (unmask write, function mask clear or MSI-X enable) has its PBA bit
       cleared and its message dropped. A drain drops every message, and
       after SHST 10b or while disabled nothing may be posted before the
       next enable, which must not begin with a message of the old one.
   * - ``ctl.clear``
     - queued bits, event queue, answer queue, fatal flag and HMB_CTRL[0]
       cleared. Events of the clear cycle are kept.
   * - ``ctl.clear`` with ``ctl.flr``
     - also every mask bit set, PBA, granted and queued bits, table valid bits
       and the message queue cleared, and CC, AQA, ASQ and ACQ zero

A CC write keeps the old AMS when its AMS is not 000b or 001b. Every other
field is stored as written, SHN included, and ``sx_ctl`` decides whether a
change of SHN starts a shutdown.

Firmware handshakes
-------------------

.. list-table::
   :header-rows: 1

   * - write
     - pulse
     - status
   * - FW_CTRL[0]
     - ``fw_enable_ack_o``
     - FW_STATUS[2] clears until CC.EN falls
   * - FW_CTRL[1]
     - ``fw_drain_ack_o``
     - FW_STATUS[6] clears until ``ctl.drain`` falls
   * - FW_CTRL[2]
     - ``fw_flush_ack_o``
     - FW_STATUS[3] is ``fw_flush_request_i`` from ``sx_ctl``, masked in the
       cycle of the pulse

Each pulse is one cycle, in the cycle after the write. ``sx_ctl`` sees the
flush pulse a cycle later than FW_STATUS does, so the mask keeps FW_STATUS[3]
from reading one in the cycle between. FW_IRQ_EN holds enables
for FW_STATUS[3:0] and [6].

The HMB registers exist on the client build only (``CFG.hmb_enable``). The
boot build has no flops for them, reads them as zero and drives ``hmb_cfg_o``
to zero. HMB_LIST_LO, HMB_LIST_HI, HMB_COUNT and HMB_PAGE take writes only
while HMB_CTRL[0] and ``hmb_busy_i`` are both clear. HMB_CTRL[1] reads
``hmb_busy_i``. CFG_SGL and CFG_IV_CD go out in ``fw_cfg``.

Hazards
-------

- When a mask write and a fire meet in one cycle, the write is applied
  first. An unmask write and a fire on a pending vector in one cycle give
  one grant.
- A vector granted again before its table read merges into one message. A
  grant in the cycle of its read keeps the granted bit, so a second message
  follows.
- Host reads own the table read port. The message read waits a cycle.
- The RAM's output changes with every read, so a message word is copied into
  the message register in the cycle after its read, and a host read word is
  used in stage 2, the cycle after its read.
- A message read in the cycle of a host write to that entry returns the old
  words. An unmask write has always landed before its own read.
- ``idle_o`` stays low while an open vector is still pending and
  ``ctl.run`` is high, from the cycle of the write that opens it.
- Doorbells are dropped while ``ctl.run`` is low. A beat with a partial dword
  write is ignored in that dword and reported once as ``SX_EV_BAR_ACCESS``
  with the beat address. A doorbell for a queue number the QID field cannot
  carry is ignored and reported as event 1 or 2 with FW_EVENT[23] clear,
  every QID bit set and the value written. Each dword of a beat has its own
  event source, so one beat can report two events.
- Events of one cycle are queued in source order, the two BAR events last.
  Room is counted before a pop in the same cycle. An event that finds no room
  sets FW_EVENT_LOST, and no event is dropped otherwise.
- An MBX_ANSWER write to a full answer queue holds B until there is room.

Not built
---------

- WRAP bursts advance like INCR. Responses are always OKAY.
- ASQ and ACQ bits 63:52 are kept and read back but do not reach the queue
  configuration.

Verification
------------

The unit testbench is ``dv/unit/regs``. Besides the register map, doorbells,
bursts and MSI-X offsets, it checks fire merging, the FLR and plain clears, the
CC rules, vectors opened in a drain, after a completed shutdown and with CC.EN
clear, the firmware handshakes, the HMB registers with ``hmb_busy_i``, and
events in the cycle of a clear.
