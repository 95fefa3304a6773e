sx_ctl
======

``sx_ctl`` sequences controller enable and disable and drives ``ctl`` to every
unit. It is one state machine with registered outputs.

Enable
------

When CC.EN is set, we wait for the firmware acknowledgement
(``fw_enable_ack_i``). The acknowledgement pulses ``ctl.start``, and in the
next cycle ``ctl.run`` and CSTS.RDY rise together, so the admin queues are
loaded one cycle before any grant can happen. An acknowledgement while CC.EN is
clear, or after RDY is set, is ignored. Clearing CC.EN before the
acknowledgement returns to the disabled state without a start.

Disable
-------

When CC.EN is cleared, ``ctl.run`` falls at once. In the next cycle we look at
``unit_idle_i``:

- If every unit is idle, ``ctl.clear`` pulses and CSTS.RDY falls one cycle
  later.
- Otherwise ``ctl.drain`` rises and stays high until every unit is idle. Then
  ``ctl.clear`` pulses, ``ctl.drain`` falls with it, and CSTS.RDY falls one
  cycle later.

Idle must be seen in two cycles in a row before it counts. Work passed between
two units on a valid-only interface could otherwise show both units idle for a
cycle.

CSTS.CFS follows ``fatal_i``. ``run`` and ``drain`` are never high together.

Not built yet
-------------

- The ordered drain. We raise ``ctl.drain`` and wait, but send no abort-all to
  the FTL and do not wait for the firmware reset acknowledgement.
- Shutdown (CC.SHN). CSTS.SHST stays 00b.
- Function-level reset. ``pcie_i.flr_req`` is ignored and ``flr_done_o`` stays
  low.
