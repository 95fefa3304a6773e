sx_buf
======

``sx_buf`` holds the data of both transfer directions. The write path
(``sx_buf_rob``) collects host read data in the reorder buffer and writes each
piece to data SRAM. The staging path (``sx_buf_stage``) reads data SRAM and
hands the host write mux one complete burst per piece. Both use
``sx_buf_align``, which moves a piece from one byte-lane offset to another.

Reorder buffer and drain
------------------------

The buffer is two ``sx_ram_1p`` banks (client 2 x 256 x 256, boot 2 x 512 x
128). Beat ``k`` of slot ``rob`` sits at line ``rob x L + k`` with
``L = 512 / (DW / 8)``, in bank ``k mod 2``. Per slot we keep the descriptor,
a beat counter and a sticky RRESP error in flops. A beat is registered on
arrival and written in the next cycle. Its ``rlast`` pushes the slot on the
completion queue.

The drain runs these stages:

- Set-up. The oldest completed slot is popped and its descriptor registered.
  Host and SRAM beat counts are computed, and in one cycle the piece goes to
  the AW queue, the response tracker (eight pieces), the aligner job queue and
  one job queue per bank.
- Bank read. Each bank has its own reader that walks the piece's lines of its
  parity into a two-entry read-ahead queue. A reader reads only when no
  incoming beat holds its bank, so incoming beats always win.
- Align. Beats are taken from the two read-ahead queues in turn, rotated and
  merged (see below), and written to a two-entry W queue.
- Response. B returns in order on ID 0. Each one answers ``wdone`` with the
  slot and the OR of its RRESP and BRESP errors, one cycle later.

Aligner
-------

``sx_buf_align`` takes a job (input lane, output lane, length) and steps once
per output beat, plus one priming step when the input lane is larger than the
output lane. Each input beat is rotated down by ``(in - out) mod DW/8`` bytes
and merged lane by lane with the previous rotated beat. Strobes cover exactly
the piece's bytes. The stages are step, rotate and merge, each registered.

Staging
-------

For each ``rpiece`` we reserve the host beats in the 2 KiB buffer (four
``sx_ram_1r1w`` columns) before the SRAM read is issued, so aligned data can
always be written. The read uses ID 0 and is split in two bursts when it
crosses a 4 KiB SRAM boundary. A piece is offered on ``aw_o`` once all its
lines are in. The output register of the staging RAM is the W data register,
and the next line is read in the cycle the current beat is taken, so bursts
stream back to back at one beat per cycle with no W queue. The AW is offered
in the cycle the first line of its burst is read.

Hazards
-------

- A bank read and an incoming write never share a cycle. The drain reads at
  most one line per bank per cycle and keeps reading the other bank.
- A slot's lines are read only after its last beat was written, because the
  slot joins the drain one cycle after that write.
- Staging lines are freed when they are read, and a line is read only after
  the burst that owns it was complete.

Drain, clear and idle
---------------------

During ``ctl.drain`` no new SRAM request starts:

- No new ``rpiece`` is accepted. For pieces already taken, a read burst not
  yet issued is not issued. Its beats are replaced by zero beats, which enter
  the R queue once every issued beat is in, so the aligner and the staging
  buffer stay in step. The piece is still offered on ``aw_o`` and ``w_o``,
  and the host write mux drops it.
- The write path keeps accepting descriptors and beats, so reads that were
  issued complete. A completed piece set up during the drain skips the
  banks and the SRAM write. It enters the response tracker marked as
  skipped, and ``wdone`` answers it in order once the B of every earlier
  piece is in. A piece that had started its SRAM write before the drain
  finishes it.

``ctl.clear`` invalidates every descriptor. ``idle_o`` is low while any slot
has received a beat and is not yet answered, or any ``rpiece`` has not sent
its last W beat. A slot that holds only a descriptor is not counted, because
``sx_dma`` counts its own outstanding reads. Such a slot may be handed out
again with its stale descriptor, which the new ``wpiece`` overwrites.

Results
-------

Measured by ``make test`` (unit testbench ``buf``, client build, seed 1), with
a host read beat on every cycle and no SRAM backpressure:

.. list-table::
   :header-rows: 1

   * - measure
     - target
     - result
   * - SRAM W beats per cycle while pieces wait to drain
     - 0.74
     - 0.93
   * - host W beats per cycle, full 512-byte pieces
     - none set
     - 0.93

The unit testbench runs a drain with reads and writes in flight. It takes
and drops the host bursts offered during the drain, as the mux does, and
checks that no SRAM read starts after the drain begins, that no completed
piece is written to SRAM, that issued reads finish and that ``idle_o`` rises.
It requires at least one dropped burst, one skipped SRAM write and one
withheld SRAM read in the run.

Not built yet
-------------

- SRAM read errors are not reported. An assertion checks that none occur.
