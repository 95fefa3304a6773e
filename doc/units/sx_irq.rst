sx_irq
======

``sx_irq`` turns posted CQEs into fires for ``sx_regs`` and writes the granted
MSI-X messages to the host.

Fire
----

A posted CQE with IEN set raises ``fire`` for its vector one cycle later. There
is one fire per CQE and no queue, because ``sx_regs`` takes a fire every cycle.
Coalescing is not built yet. With CFG_COAL enabled, every vector still fires at
once, and CFG_COAL and CFG_TICK have no effect.

Message writes
--------------

A message from ``sx_regs`` is loaded into one hold register, which offers its
AW and its single W beat together. The next message is loaded in the cycle
both handshakes complete, so back-to-back messages go out one per cycle.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - AW
     - address with bits 1:0 cleared, len 0, size 2, INCR, ID 0
   * - W
     - data on the byte lanes of address bits below log2(DW / 8), strobe 0xF
       on those lanes, last 1

Up to 8 writes wait for B. AW is held back at 8. A B with a response other
than OKAY raises ``SX_EV_MSIX_WRITE`` with the response in ``info``. The vector
is not recorded.

During a drain no fire is raised, and a new message is taken and dropped. A
message already offered to the mux is finished, because a valid is never
withdrawn. ``idle_o`` is high with no fire, message or B outstanding.

Not built
---------

- Coalescing by threshold and time, and the shutdown flush of coalesced
  vectors.
- There is no unit testbench. The top-level test covers the unit.
