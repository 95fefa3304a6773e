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

- Stage 0: W handshake with the address from the burst register. A read beat
  is issued when the R queue has room for every beat in flight, and the table
  RAM is read.
- Stage 1: decode, register and table writes, mask update and grant or pend.
  B is queued on the last beat. The RAM word of a read arrives.
- Stage 2: doorbells and BAR events leave registered. Read data is selected
  from registered values and queued on R.

AW of the next burst is taken with the last W beat of the current one.

MBX_POP and MBX_PARK writes leave ``sx_regs_fw`` as one-cycle pulses in the
cycle after the write. The park pulse (``park_valid``) carries the slot from
bits 23:16 in ``park_slot``. ``sx_regs`` does not check the slot, because
``sx_adm`` knows which slots firmware holds and ignores the others.

A fire on a vector that is open (mask clear after this cycle's write, MSI-X
enabled, function mask clear) is granted, otherwise its PBA bit is set. An
open pending vector is released by an unmask write, by a fire, or by a
lowest-first pick that releases one vector per cycle. A grant sets the
vector's granted bit, and a round-robin pick reads one granted vector per
cycle into the 2-entry message queue.

Hazards
-------

- A mask write and a fire in the same cycle: the write is applied first. An
  unmask write and a fire on a pending vector in one cycle give one grant.
- A vector granted again before its table read merges into one message. A
  grant in the cycle of its read keeps the granted bit, so a second message
  follows.
- Host reads own the table read port. The message read waits a cycle.
- A message read in the cycle of a host write to that entry returns the old
  words. An unmask write has always landed before its own read.
- ``idle_o`` stays low while an open vector is still pending.
- Doorbells are dropped while ``ctl.run`` is low. Partial dword writes, and
  doorbells for a queue number the QID field cannot carry, are ignored and
  reported as ``SX_EV_BAR_ACCESS`` with the beat address.
- Events of one cycle are queued in source order, the BAR event last. Room is
  counted before a pop in the same cycle.
- An MBX_ANSWER write to a full answer queue holds B until there is room.

Not built
---------

- WRAP bursts advance like INCR. Responses are always OKAY.
- FLR does not return the MSI-X state to reset values. Only ``rst_n`` does.
- ASQ and ACQ bits 63:52 are kept and read back but do not reach the queue
  configuration.

The unit testbench is ``dv/unit/regs``.
