sx_irq
======

``sx_irq`` turns posted CQEs into fires for ``sx_regs``, aggregates the CQEs
of coalesced vectors, and writes the granted MSI-X messages to the host.

Fire
----

A posted CQE with IEN set reads its vector's state word in the cycle it is
reported, the word is registered, and the decision is made two cycles after
the report. Any fire leaves registered one cycle later, three cycles after the
report. A CQE fires when its vector does not aggregate, which is the case for
vector 0, for a vector with its CFG_IV_CD bit set, while CFG_COAL[0] is clear
and after a shutdown flush. An aggregated CQE fires when the vector's count of
CQEs since its last message has reached the threshold, so the (threshold +
1)th CQE sends the message, and a count left above a lowered threshold fires
with the next CQE. Any other aggregated CQE adds one to the count and, on the
first one, stores the current tick.

``sx_regs`` takes one fire per cycle. A CQE fire owns the output, and a sweep
decision that finds it taken waits for the next round.

Vector state
------------

.. list-table::
   :header-rows: 1

   * - state
     - per vector
     - kept in
   * - armed (CQEs held that no message covers)
     - 1 bit
     - flops with reset
   * - CQE count and tick of the first CQE
     - 8 and 8 bits
     - one ``sx_ram_1r1w`` word, read only while armed

The armed bits are flops so that a drain clears every vector at once. The
state RAM holds vectors 1 and up, because vector 0 never aggregates, and has
no reset. On the client its 64 words of 16 bits fill one register-file macro.
The boot build makes it 32 deep and 32 bits wide, so that it reaches the macro
threshold of the RAM wrapper instead of sitting in flops. A CQE's read has the read port in the
cycle it is reported, and the sweep takes the port in every other cycle. The
words written in the two cycles before a decision are forwarded to it, because
its read did not see them.

A vector is disarmed when it fires, when ``sx_regs`` grants it for any reason
(a release from the PBA included), when the host mux takes a message of the
vector, and by ``ctl.drain`` and ``ctl.clear``. The grant is applied one cycle
late and the issue three cycles late. Every CQE decided before the clear was
taken by the host mux before the message, so the message still follows it,
and the clear wins over the count.

An aggregated CQE on an open vector whose message is granted and not yet
issued (``queued_open`` from ``sx_regs``) is covered by that message. It is
neither counted nor fired. ``queued_open`` is sampled in the decision cycle,
two cycles after the report, and is still high in the cycle of ``issued``.

Time
----

One 16-bit counter divides the clock by CFG_TICK (0 and 1 tick every clock)
and one 8-bit counter counts ticks. A sweep pointer steps through the vectors,
one per cycle, and reads the vector's word unless a CQE has the read port. The
decision is made two cycles later on the registered word. The vector fires
when it is armed and one of these holds:

- CFG_COAL[23:16] is not zero and that many ticks have passed since the
  vector's first CQE (modulo 256 ticks);
- the vector no longer aggregates (CFG_COAL[0] cleared or its CD bit set).

A word written while its read was in flight is stale, and that vector is
looked at again on the next round, as is a vector whose turn fell on a CQE
read or whose fire lost the output to a CQE. A message therefore leaves
between time - 1 and time ticks after the first CQE, plus up to one round of
the sweep (65 cycles on the client, 9 on boot) and one more round for each
such collision. With 8-bit stamps a vector whose time is missed for 256 ticks
would wait for the next wrap, which needs a collision on every round for that
long.

Shutdown and drain
------------------

``ctl.flush`` starts a flush that lasts until ``ctl.clear`` or ``ctl.start``.
During it the sweep takes the lowest armed vector instead of its turn, so every
armed vector fires on consecutive free cycles, and every new CQE fires at once.

While ``ctl.drain`` is high no fire is raised, every vector is disarmed and a
new message is taken and dropped. A message already offered to the mux is
finished, because a valid is never withdrawn.

Message writes
--------------

A message from ``sx_regs`` is loaded into one hold register with its vector,
which offers its AW and its single W beat together. The next message is loaded
in the cycle both handshakes complete, so back-to-back messages go out one per
cycle.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - AW
     - address with bits 1:0 cleared, len 0, size 2, INCR, ID 0
   * - W
     - the 32-bit data repeated on every dword of the beat, strobe 0xF on the
       lanes of address bits below log2(DW / 8), last 1

Three cycles after the mux accepts the AW, ``issued`` reports the vector to
``sx_regs``, which clears the queued bit at the end of that cycle. The delay
matches the three cycles from a reported CQE to its fire. Take a message AW
accepted in cycle m and a CQE beat in cycle c, reported in c + 1:

.. list-table::
   :header-rows: 1

   * - step
     - cycle
     - sees the message queued when
   * - cover decision in ``sx_irq``
     - c + 3
     - c <= m
   * - merge in ``sx_regs``
     - c + 4
     - c < m

The mux takes no message in the cycle of a CQE beat, so c = m never occurs
and both steps cover exactly the CQEs written before the message. A CQE beat
in m + 1 is decided in m + 4, after the queued bit has fallen, and fires.

Up to 8 writes wait for B. AW is held back at 8. A B with a response other
than OKAY raises ``SX_EV_MSIX_WRITE`` (FW_EVENT[23] clear) with the response in
``info``. The vector is not recorded.

``idle_o`` is high with no CQE decision, fire, message or B outstanding and no
vector armed.

Verification
------------

``dv/unit/irq`` runs ``sx_irq`` with ``sx_regs_msix`` against rules written
from the interface specification: threshold only, time only at several tick
values, both, vector 0 and CD bits, coalescing turned off, the shutdown flush,
a drain, merging behind a stalled mux, a message taken by the mux from 3
cycles before to 3 cycles after a CQE of its vector (threshold 0, and
coalescing off), a masked fill then unmask with coalescing on and off, and
random traffic. Every message must follow a CQE of its vector or an unmask
since its previous message, and after a final flush every CQE must be covered
by a message or a PBA bit.
