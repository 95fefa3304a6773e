sx_ctl
======

``sx_ctl`` sequences enable, drain, shutdown and function-level reset, drives
``ctl`` to every unit and builds CSTS. It holds one state machine per
function (a generate loop over ``functions``), each as described below for
its own function. ``fetch``, ``run`` and ``drain`` are decoded from the state
register, and the other ``ctl`` fields come from flops. The client build has
eight, the boot build one.

Ports
-----

F is ``functions`` (8 on the client build, 1 on boot). ``PARK_W`` is
``SX_PARK_W``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cc_i[F]``
     - in
     - CC of each function from ``sx_regs``
   * - ``pcie_i.flr_req[F]``
     - in
     - FLR request of each function, a level. Bit 0 is the PF.
   * - ``fw_enable_ack_i[F]``, ``fw_flush_ack_i[F]``
     - in
     - pulses for FN_CTRL[0] and FN_CTRL[2] of each function (FW_CTRL for
       the PF)
   * - ``cfs_i[F]``
     - in
     - CSTS.CFS of each function from ``sx_regs``
   * - ``fatal_i[F]``
     - in
     - a fatal error of each function (event 10 or FN_CTRL[3])
   * - ``unit_idle_i``
     - in
     - exact idle of every unit
   * - ``fetch_quiet_i``
     - in
     - ``sx_sqf`` holds no fetch, entry or pulse (its idle without the slot
       count). Read with one function only.
   * - ``free_slots_i``, ``parked_slots_i``
     - in
     - free-list count from ``sx_sqf`` and parked count from ``sx_adm``.
       Read with one function only.
   * - ``fn_held_i[F]``, ``fn_parked_i[F]``, ``fn_active_i[F]``
     - in
     - slots held, parked admin slots and activity of each function (see
       the microarchitecture note). Read with several functions only.
   * - ``ctl_o``
     - out
     - controller state, one bit per function in every field, and ``all``
   * - ``csts_o[F]``, ``flr_done_o[F]``
     - out
     - RDY, CFS and SHST (``sx_csts_state_t``) and FLR done of each function.
       ``sx_nvme`` sets the other CSTS bits to zero.
   * - ``fw_flush_request_o[F]``
     - out
     - a normal shutdown of the function waits for its flush
       acknowledgement (FN_STATUS[5], FW_STATUS[3] for the PF)

States
------

.. list-table::
   :header-rows: 1

   * - state
     - fetch, run, drain
     - RDY, SHST
     - leaves when
   * - Disabled
     - 0, 0, 0
     - 0, kept
     - CC.EN set (to WaitAck, SHST back to 00b), FLR (to Drain), a normal
       shutdown request with SHST 00b (OffShutdown). An abrupt request with
       SHST 00b sets SHST to 10b and stays.
   * - OffShutdown
     - 0, 0, 0
     - 0, 01b
     - the flush acknowledgement (Disabled, SHST 10b), CC.EN set (WaitAck,
       SHST 00b), FLR (Drain)
   * - WaitAck
     - 0, 0, 0
     - 0
     - enable acknowledgement and the start arbitration (Start), CC.EN
       clear (Disabled), FLR or a fatal error (Drain)
   * - Start
     - 0, 0, 0
     - 0
     - next cycle. ``start`` pulses here, so queue 0 loads a cycle before
       any grant.
   * - Ready
     - 1, 1, 0
     - 1, 00b
     - CC.EN clear, an abrupt shutdown request, a fatal error or FLR
       (Drain), a normal shutdown request (Shutdown)
   * - Shutdown
     - 0, 1, 0
     - 1, 01b
     - every shutdown condition (Halted), CC.EN clear, a fatal error or FLR
       (Drain)
   * - Drain
     - 0, 0, 1
     - kept from the state it came from, except 01b for an abrupt shutdown
     - every unit idle (the function's counts with several functions),
       and CC.EN clear after a fatal error
   * - Halted
     - 0, 0, 0
     - 1, 10b
     - CC.EN clear, a fatal error or FLR (Drain)
   * - FlrDone
     - 0, 0, 0
     - 0, 00b
     - ``flr_req`` low

Drain
-----

A drain starts from Ready on CC.EN clear, an abrupt shutdown or an FLR, from
Shutdown on CC.EN clear or FLR, and from Halted on CC.EN clear or FLR. In the
first cycle ``fetch`` and ``run`` are low and ``drain`` is high. From the
second cycle on we look at ``unit_idle_i``, and the first cycle in which every
bit is high ends the drain: ``clear`` pulses, ``drain`` falls and, unless the
drain was an abrupt shutdown, RDY falls in the same cycle. RDY and SHST keep
the values of the state the drain came from, so an FLR in Disabled or WaitAck
drains with RDY at 0 and a drain from Halted keeps SHST at 10b. No filter is
applied, because every unit reports idle exactly (see the microarchitecture
note). The wait of one cycle lets units that start work on the rising
``drain`` (the abort-all in ``sx_cmd``) show it.

At the end of the drain:

- after an FLR, ``flr`` pulses with ``clear``, RDY falls, SHST returns to
  00b, and ``flr_done_o`` rises one cycle later and stays high until
  ``flr_req`` falls;
- after an abrupt shutdown with CC.EN still set, SHST becomes 10b and RDY
  stays 1 (Halted);
- otherwise RDY falls, SHST is kept and we return to Disabled. A CC.EN
  written to 1 during the drain is then seen in Disabled, so it is acted on
  only after RDY fell.

An FLR request during a drain turns it into an FLR drain. A CC.EN clear seen
in any cycle of an abrupt shutdown drain is latched (``abrupt_q`` falls), so
the drain ends in Disabled with RDY low even when CC.EN was set again before
the end. The stored CC.EN of 1 then starts a new enable.

Normal shutdown
---------------

A CC write that changes SHN from 00b to 01b in Ready lowers ``fetch``,
pulses ``flush`` and sets SHST to 01b. ``run`` stays high, so commands complete and post their CQEs. SHST
becomes 10b and ``run`` falls in the cycle after all of these hold:

- ``fw_flush_ack_i`` has pulsed since the shutdown started;
- every unit except ``sx_sqf`` is idle, and ``fetch_quiet_i`` is high;
- ``free_slots_i + parked_slots_i`` equals the slot count.

The condition is checked from the second cycle of the shutdown, for the same
reason as in a drain. Parked slots stay out until the next CC.EN clear, whose
drain collects them.

``sx_regs`` stores every CC.SHN write, and SHN keeps its value through a
shutdown and the reset after it. We therefore keep CC.SHN of the previous
cycle, and a change away from 00b is a request. A host that leaves SHN at 01b
through a reset gets no shutdown on the next enable and has to write 00b
before a new request. SHST returns to 00b when CC.EN is set again.

A request is taken in Ready and in Disabled with SHST 00b. In WaitAck and
Start, in the Disabled cycle that sets CC.EN, and in a drain with SHST 00b
that is not an FLR it sets ``held_q`` instead. The held request is taken in
the first cycle of Ready or Disabled with the CC.SHN of that cycle, so a
shutdown written with CC.EN starts in the cycle after RDY rises, and one
written with a CC.EN clear follows the drain as a shutdown of the disabled
controller. An FLR clears ``held_q``. Requests in Shutdown, Halted,
OffShutdown, an abrupt or FLR drain, or Disabled with SHST 10b are dropped.

OffShutdown is the normal shutdown of a disabled controller. Nothing is in
flight, so it waits only for the flush acknowledgement and moves to Disabled
with SHST 10b in the cycle after ``fw_flush_ack_i``. ``fw_flush_request_o`` is
high in Shutdown and OffShutdown until the acknowledgement.

Functions
---------

Every state machine above runs for its own function, with its own CC,
acknowledgements, FLR request and fatal input, and drives its own bit of each
``ctl`` field. With one function the drain ends on every ``unit_idle_i`` bit
and the normal shutdown on ``fetch_quiet_i``, ``free_slots_i`` and
``parked_slots_i``, exactly as described above. With several functions we use
the counts of the function instead:

- a drain of f ends on the first cycle, from the second cycle of the drain
  on, in which ``fn_held_i[f]`` is zero and ``fn_active_i[f]`` is low;
- a normal shutdown of f completes in the cycle after its flush
  acknowledgement has been seen, ``fn_held_i[f]`` equals ``fn_parked_i[f]``
  and ``fn_active_i[f]`` is low, checked from its second cycle.

Several functions can drain at once, and each ends on its own counts.

The admin queues of one function load per ``start`` pulse, so at most one
start bit is set in a cycle. Functions whose enables are acknowledged in the
same cycle start one per cycle, lowest function first. An acknowledgement
that loses this arbitration is kept in WaitAck, and the start follows as soon
as no lower function asks, unless CC.EN clears or an FLR arrives first.

A PF FLR (``flr_req[0]``) is a global drain. Every state machine that is not
in FlrDone enters Drain in the same cycle, ``ctl.all`` is high from then until
the drain ends, and every ``drain`` bit is set. The drain ends, as with one
function, on the first cycle in which every ``unit_idle_i`` bit is high, from
the second cycle of ``all`` on (from the second cycle of the PF's drain with
one function). Every ``clear`` and every ``flr`` bit then pulses together.
The PF goes to FlrDone and raises ``flr_done_o[0]``. A VF goes to Disabled,
or to FlrDone if its own FLR request is high. A VF drain in progress when the
PF FLR arrives joins the global drain and no longer ends on its own counts.

A VF FLR drains that VF only, and a CC.EN clear or abrupt shutdown of the PF
drains the PF only.

Fatal errors
------------

``fatal_i[f]`` in WaitAck, Start, Ready, Shutdown or Halted starts a drain
of f: ``fetch`` and ``run`` fall and ``drain`` rises, while RDY and SHST keep
their values. The drain does not end while CC.EN of f is set, even when the
function is idle. Once CC.EN is cleared it ends as usual, RDY falls and the
function is Disabled. An FLR ends it as an FLR drain. This holds on both
builds, because a host request of a function whose bus master enable is low
is a fatal error there too.

CSTS
----

CSTS.RDY and CSTS.SHST of each function are flops, and CSTS.CFS is
``cfs_i``. ``run`` and ``drain`` are never high together, ``fetch`` implies
``run``, and ``flr`` is only high with ``clear``.

Verification
------------

``dv/unit/ctl`` drives CC, FLR and the firmware acknowledgements against a
model of units that pass work between each other, and checks on every cycle
that ``clear`` follows the first idle cycle of a drain exactly, that RDY falls
only with ``clear``, and the shutdown and FLR handshakes. It runs disable
under traffic, CC.EN set again during a drain, both shutdown kinds, CC.EN
clear during a normal shutdown, FLR under traffic and while disabled, and
``rst_n`` in the middle of a drain. Directed cases then check that SHN
cleared or kept after a completed shutdown starts no shutdown on the next
enable (DR-20), that an FLR from Disabled or WaitAck drains with RDY at 0
(DR-27), that SHST stays 10b in every cycle of a disable or FLR drain from
Halted (DR-28), and that CC.EN cleared and set again during an abrupt
shutdown drain ends it with RDY low and then waits for a new acknowledgement
(DR-30). RDY is checked to rise only in the cycle after ``start``. Further
directed cases write CC.SHN with CC.EN set (the shutdown starts in the cycle
after RDY rises), with CC.EN clear (the drain runs with SHST 00b and the
shutdown of the disabled controller follows), and while disabled (normal:
SHST 01b and ``fw_flush_request_o`` until the acknowledgement, abrupt: SHST
10b at once, a CC.EN set ending it, a second request with SHST 10b ignored).
A request held during an enable is followed through a CC.EN clear before the
acknowledgement and through an FLR, and one written during a CC.EN clear
drain with CC.EN set again through the next enable. ``fw_flush_request_o`` is
checked on every cycle to be high only with SHST 01b outside a drain.

On the client build the per-cycle checks apply to every function, with the
end of a drain taken from that function's counts, and five function cases
run ten times each with VF models of their own: two VFs cleared together,
each ending on its own counts while the PF runs (with three acknowledgements
in one cycle giving starts one per cycle, lowest first), a VF normal shutdown
that completes only after its acknowledgement with held equal to parked, a
PF FLR during a VF drain (``all`` and every drain bit set, the VF does not end
on its own counts, every clear and flr bit at the end, FLR done on the PF
only), a VF FLR that drains the VF alone, and a fatal error of one VF that
holds its drain until its CC.EN clears while another VF keeps running.

