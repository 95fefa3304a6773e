sx_irq
======

``sx_irq`` turns posted CQEs into fires for ``sx_regs``, aggregates the CQEs
of coalesced vectors, and writes the granted MSI-X messages to the host.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctl_i`` (``sx_ctl_t``)
     - in
     - ``start``, ``drain``, ``flush`` and ``clear`` per function
   * - ``fw_cfg_i`` (``sx_fw_cfg_t``)
     - in
     - ``fn[f]`` coalescing enable, threshold and time, ``fn[f].vec_base``,
       the tick and the per-vector CD bits
   * - ``posted_valid_i``, ``posted_i``
     - in, pulse
     - CQE taken by the host mux: function, CQ, vector, IEN
   * - ``vector_fn_i``
     - in
     - owner function of each vector
   * - ``vector_reset_i``
     - in, pulse per vector
     - the vector joined a function's range
   * - ``fire_valid_o``, ``fire_vector_o``
     - out, pulse
     - fire to ``sx_regs``
   * - ``grant_i``, ``queued_open_i``
     - in
     - per vector, from ``sx_regs``
   * - ``msg_*``, ``msg_vector_i``
     - in, valid/ready
     - granted message with its function
   * - ``issued_valid_o``, ``issued_vector_o``
     - out, pulse
     - message AW taken, three cycles late
   * - ``aw_*``, ``w_*``, ``b_valid_i``, ``b_resp_i``
     - out, in
     - MSI-X writes: the vector's function (``aw_user_o``), address bits 63:2,
       the 32-bit data and the byte strobes. ``sx_nvme`` adds the fixed AW
       fields and copies the data into every lane.
   * - ``ev_valid_o``, ``ev_fn_o``, ``ev_resp_o``
     - out
     - MSI-X write error, with the function of the write and its response.
       ``sx_nvme`` builds the event.
   * - ``fn_active_o``
     - out
     - per function: a CQE being decided, a fire, a held message or a
       possibly armed vector
   * - ``idle_o``
     - out
     - nothing in flight and no vector armed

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

The armed bits are flops so that a drain clears the vectors of its function in
one cycle. The
state RAM has no reset. On the boot build it holds vectors 1 and up, because
vector 0 never aggregates, and is made 32 deep and 32 bits wide, so that it
reaches the macro threshold of the RAM wrapper instead of sitting in flops. On
the client the first vector of each function can be any vector, so the RAM
holds all 72 words of 16 bits in two ``fakeregfile_32x46``. A CQE's read has the read port in the
cycle it is reported, and the sweep takes the port in every other cycle. The
words written in the two cycles before a decision are forwarded to it, because
its read did not see them.

A vector is disarmed when it fires, when ``sx_regs`` grants it for any reason
(a release from the PBA included), when the host mux takes a message of the
vector, and by a drain or clear of its function. The grant is applied one cycle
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
the sweep (72 cycles on the client, 9 on boot) and one more round for each
such collision. With 8-bit stamps a vector whose time is missed for 256 ticks
would wait for the next wrap, which needs a collision on every round for that
long.

Functions
---------

A vector takes everything per function from its owner, given by
``vector_fn_i``: the coalescing enable, threshold and time of
``fw_cfg.fn[f]``, its drain, clear and flush. The CD bits stay per vector and
the tick is shared. The decision of a posted CQE uses ``posted_i.fn`` (the
CQ's function, which owns the vector). The sweep of a timer uses the function
in the vector's state word, and drops and flushes compare ``vector_fn_i`` with
one function per cycle. The first vector of a function (``fn[f].vec_base``,
the vector of its admin CQ) never aggregates, as vector 0 does with one
function.
On the boot build a function field is taken as zero, and vector 0 is the
first vector whatever the resource registers hold.

Drops and flushes act on one function per cycle, the work function. Every
vector's owner is compared with it, which costs far less than looking up the
drain, clear and flush state of every vector's owner. The start of a drain of
f and a clear of f each ask for a drop of f, which waits as pending until it
is served. Drops are served first, lowest function first, and disarm every
vector of f in the cycle after. f posts no CQE while it drains, so one drop at
the start of the drain is enough. Until its drop is served, f keeps its
vectors from firing and stays active in ``fn_active_o``, so its drain cannot
end with a vector armed. Several drains that start together are served on
consecutive cycles. f's posted CQEs, fires and messages are dropped while it
drains. ``vector_reset_i`` disarms its vector at once, which clears its count
and timer because the state word is only read while the vector is armed.

A flush of f sets the flush state of f until its clear or start: its new CQEs
fire at once, and with no drop waiting the work function is the lowest
flushing function whose armed flag is set. The sweep takes the lowest armed
vector of that function, so its armed vectors leave on consecutive free cycles
while other functions keep aggregating, and a flushing function found with no
armed vector clears its flag and leaves the next cycle to the next one. With
one function every drop and flush covers all vectors at once. The MSI-X AW carries ``msg_i.fn`` in ``user``, and each write's
function waits in an 8-entry ring for its B, so an error event names it.

``fn_active_o[f]`` is high with a CQE of f in the two decision stages, a
message of f in the hold register, any fire on its way, or the armed flag of
f. That flag is set with every CQE that arms a vector of f and falls when a
drain or clear of f has disarmed its vectors, when a flush of f finds no armed
vector of f, or when no vector is armed. It is
a flag and not an OR over every vector's owner, which cost about 2,900 cells.
It may stay high after timers or grants disarmed f's vectors, which is busy
but never falsely idle, and a drain or shutdown of f clears it. An
assertion checks that it or a pending drop covers every armed vector, and
another that a draining function whose drop was served has no armed vector. Issued writes are
counted by the host mux, not here.

Shutdown and drain
------------------

``ctl.flush`` starts a flush that lasts until ``ctl.clear`` or ``ctl.start``.
During it the sweep takes the lowest armed vector instead of its turn, so every
armed vector fires on consecutive free cycles, and every new CQE fires at once.

While ``ctl.drain`` is high no fire of the function is raised, its vectors
are disarmed at the start of the drain (see Functions) and a new message is
taken and dropped. A message already offered to the mux is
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
from the interface specification, and checks the ``user`` of every message
against the owner of its vector: threshold only, time only at several tick
values, both, vector 0 and CD bits, coalescing turned off, the shutdown flush,
a drain, merging behind a stalled mux, a message taken by the mux from 3
cycles before to 3 cycles after a CQE of its vector (threshold 0, and
coalescing off), a masked fill then unmask with coalescing on and off, and
random traffic. Every message must follow a CQE of its vector or an unmask
since its previous message, and after a final flush every CQE must be covered
by a message or a PBA bit.

A vector reset after three CQEs below a threshold of 3 must restart the count
(three more CQEs send nothing, the fourth sends one), and one after the first
CQE with a time of 2 ticks must cancel the timer. On the client build the
vectors are then split into one range per function for three more cases:

- Functions 1, 2 and 3 with thresholds 1 and 4 and coalescing off send every
  second, every fifth and every CQE, the first vector of function 2 sends
  each CQE, and a time set on function 1 only sends its vector while function
  2 waits for its count.
- A flush of function 1 sends its armed vectors on consecutive cycles, leaves
  those of function 2 armed and active, and after it function 1 fires each
  CQE while function 2 still aggregates.
- A drain of function 1 with one of its messages held by a stalled mux and one
  more waiting in ``sx_regs``: the offered one leaves, the waiting one is
  dropped, no fire of function 1 is raised, its armed vector is cleared,
  function 2 reaches its threshold meanwhile, and function 1's counts restart
  after the clear.
