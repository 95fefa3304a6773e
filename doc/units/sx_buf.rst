sx_buf
======

``sx_buf`` holds the data of both transfer directions. The write path
(``sx_buf_rob``) collects host read data in the reorder buffer and writes each
piece to data SRAM. The staging path (``sx_buf_stage``) reads data SRAM and
hands the host write mux one complete burst per piece. Both use
``sx_buf_align``, which moves a piece from one byte-lane offset to another.

Ports
-----

The ports are those of release 1.0. The staging path takes the function of
each host write from ``rpiece_i.fn`` and puts it in ``aw_o.user``. The write
path takes the function of each piece from ``wpiece_i.fn``, so that a drain
of that function can skip its SRAM write.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, asynchronous reset
   * - ``ctl_i``
     - in
     - ``sx_ctl_t``
     - ``drain``, ``clear`` and ``all`` are used, one bit per function
   * - ``r_valid_i``, ``r_i``
     - in
     - ``sx_host_r_t``
     - host read beats of the data class, registered by ``sx_dma``
   * - ``wpiece_valid_i``, ``wpiece_ready_o``, ``wpiece_i``
     - in
     - ``sx_wpiece_t``
     - pieces from the host to data SRAM, ``fn`` the transfer's function
   * - ``wdone_valid_o``, ``wdone_o``
     - out
     - ``sx_wpiece_done_t``
     - piece written (or skipped), with its error
   * - ``rpiece_valid_i``, ``rpiece_ready_o``, ``rpiece_i``
     - in
     - ``sx_rpiece_t``
     - pieces from data SRAM to the host, ``fn`` the transfer's function
   * - ``aw_valid_o``, ``aw_ready_i``, ``aw_o``
     - out
     - ``sx_host_ax_t``
     - host write burst address, ``user`` the piece's function
   * - ``w_valid_o``, ``w_ready_i``, ``w_o``
     - out
     - ``sx_host_w_t``
     - host write data
   * - ``sram_req_o``, ``sram_rsp_i``
     - out, in
     - ``sram_req_t``, ``sram_rsp_t``
     - data SRAM master
   * - ``idle_o``
     - out
     - logic
     - nothing in flight

RAMs
----

.. list-table::
   :header-rows: 1

   * - table
     - word
     - depth
     - wrapper
     - macros (client, boot)
   * - reorder buffer, one per bank
     - DW
     - 256 client, 512 boot
     - ``sx_ram_1p``
     - 2 ``fakeram7_256x256``, 4 ``fakeram_256x128``
   * - piece descriptors
     - SRAM address 32, host lane, length minus one 9 (46 client, 45 boot)
     - 32
     - ``sx_ram_1r1w``
     - 1 ``fakeregfile_32x46`` on both
   * - staging buffer
     - DW
     - 2048 / (DW / 8)
     - ``sx_ram_1r1w``
     - 4 ``fakeregfile_64x64``, 2 ``fakeregfile_128x64``

Both builds hold 18,616 bytes of macros at full capacity. Per slot we keep
the beat count and the sticky RRESP error in flops, because both change on
every beat. The client build also keeps the function of each slot in flops
(32 x 3 bits), because three more bits would take the descriptor word past
one ``fakeregfile_32x46``.

Reorder buffer and drain
------------------------

Beat ``k`` of slot ``rob`` sits at line ``rob x L + k`` with
``L = 512 / (DW / 8)``, in bank ``k mod 2``. ``sx_dma`` presents every R beat
from a register, so a beat is written to its bank in the cycle it arrives, at
the line given by the slot's beat count. Its ``rlast`` pushes the slot on the
completion FIFO.

The drain runs these stages:

- Lookup. The oldest completed slot is popped and its descriptor read. The
  slot's error bit and function are registered beside it. The RAM output holds the
  descriptor until the next pop, which waits until the piece leaves.
- Set-up. Host and SRAM beat counts are computed from the descriptor, and in
  one cycle the piece goes to both bank readers, the aligner's waiting job,
  the AW register and the response tracker (four pieces). All of them must
  have room, so a piece is either fully started or, during a drain, fully
  skipped.
- Bank read. Each bank reader walks the piece's lines of its parity. The
  drain holds up to three lines: one in the RAM output of each bank and an
  older line of either bank in a shared skid register. A bank reads when no
  incoming beat holds it and its RAM output is free after this cycle's take,
  or when the line still in its RAM output can move to the skid. Bank 0 gets
  the skid first. A reader takes its next piece in the cycle it issues its
  last read.
- Align. Beats are taken from the two banks in turn, rotated and merged (see
  below). The aligner output drives the SRAM W channel. It holds while W
  waits, because the bank lines, the skid and the previous beat change only
  when a beat is taken.
- Response. B returns in order on ID 0. Each one answers ``wdone`` with the
  slot and the OR of its RRESP and BRESP errors, one cycle later.

Aligner
-------

``sx_buf_align`` takes a job (input lane, output lane, length) and steps once
per output beat, plus one priming step when the input lane is larger than the
output lane. In each step the input beat is rotated down by
``(in - out) mod DW/8`` bytes and merged lane by lane with the previous
rotated beat, which is the only data register of the aligner. The output is
combinational. A step without an input beat (the
last beat of a piece that spreads over one more output beat) takes every
lane from the previous beat. Strobes cover exactly the piece's bytes and are
decoded from the first and last lane.

Staging
-------

An ``rpiece`` is taken when a slot of the four-piece table is free, the SRAM
reader is free or issuing its last burst, and the host beats of the piece fit
in the free staging lines. These lines are reserved at once, so aligned data
can always be written. The table keeps host address bits 51 to 0, the SRAM
lane and the length. The SRAM reader loads the SRAM address itself, splits
the read in two bursts when it crosses a 4 KiB SRAM boundary and issues them
on ID 0.

The aligner takes SRAM R beats directly and writes each output beat into the
staging buffer in the same cycle, so ``r_ready`` is high whenever the aligner
wants an input beat. A piece is offered on ``aw_o`` once all its lines are
in. Its table entry drives ``aw_o`` and is freed when the AW is taken. The
output register of the staging RAM is the W data register, and the next line
is read in the cycle the current beat is taken, so bursts stream back to back
at one beat per cycle. The AW is offered in the cycle the first line of its
burst is read.

Hazards
-------

- A bank read and an incoming write never share a cycle. The drain reads at
  most one line per bank per cycle and keeps reading the other bank.
- A slot's lines and its descriptor are read only after its last beat was
  written. The completion FIFO takes the slot in that cycle, and the lookup
  pops it one cycle later at the earliest.
- A descriptor is written only for a slot that ``sx_dma`` has freed, so its
  read and write never meet.
- The RAM wrappers keep ``rdata_o`` from the cycle after a read until the
  next read, through write and idle cycles, which the bank readers and the
  lookup rely on. A bank reads again while its RAM output holds a line only
  when that line leaves in the same cycle, to the aligner or to the skid.
- Staging lines are freed when they are read, and a line is read only after
  the burst that owns it was complete.

Drain, clear and idle
---------------------

The staging path drains per function. While ``ctl.drain[f]`` is set:

- No new ``rpiece`` of f is accepted. Pieces of other functions are
  accepted as usual, since ``sx_dma`` withdraws the piece of f it offered.
- For a piece of f already taken, a read burst not yet issued is not
  issued. Its beats are replaced by zero beats, which reach the aligner once
  every issued beat is in, so the aligner and the staging buffer stay in
  step. A burst of another function is issued only after every zero beat
  before it has reached the aligner, so its beats cannot take the place of
  the zero beats. The piece of f is still offered on ``aw_o`` and ``w_o``,
  and the host write mux drops it.

The write path drains per piece. The set-up stage looks at ``ctl.drain`` of
the piece's function, so a global drain and the one function of the boot
build act as in release 1.0:

- The write path keeps accepting descriptors and beats, so reads that were
  issued complete. A completed piece set up while its function drains skips
  the banks and the SRAM write. It enters the response tracker marked as
  skipped, and ``wdone`` answers it in order once the B of every earlier
  piece is in, with the slot's RRESP error as its only error. Its reorder
  slot is then free in ``sx_dma``, which marks the transfer aborted.
- A piece set up in a cycle in which its function does not drain raises its
  SRAM AW in the next cycle and is written, even if the drain begins in that
  cycle. So no SRAM write of a function rises after the first cycle of its
  drain. A piece whose AW had risen before the drain finishes its write.
- Pieces of other functions are set up and written as usual, in completion
  order with the skipped ones.

``ctl.clear`` clears the count of busy slots when every function clears at
once (or with ``ctl.all``), because the count covers the slots of every
function. ``idle_o`` is low while an R
beat arrives, while any slot has received a beat and is not yet answered, or
while any ``rpiece`` has not sent its last W beat. A slot that holds only a
descriptor is not counted, because ``sx_dma`` counts its own outstanding
reads. Such a slot may be handed out again with its stale descriptor, which
the new ``wpiece`` overwrites.

Results
-------

``make synth TOP=sx_buf`` and ``make sta TOP=sx_buf`` give these figures.
Cells exclude the macros, and slack is the worst setup slack at the slow
corner. The worst path of both builds is the port path from ``rpiece_i`` to
``rpiece_ready_o``, which includes the drain bit of the piece's function.
Inside the unit the worst endpoint has 1,134.4 ps (client) and 1,050.7 ps
(boot).

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - flops
     - macro bytes
     - slack (ps)
   * - client
     - 20,731
     - 2,570
     - 18,616
     - 686.7
   * - boot
     - 13,742
     - 1,819
     - 18,616
     - 572.9

The client build is under the unit's budget of 32,000 cells, and the boot
build under its 14,000.

Measured by ``make test`` (unit testbench ``buf``, client build, seed 1), with
a host read beat on every cycle and no SRAM backpressure:

.. list-table::
   :header-rows: 1

   * - measure
     - target
     - result
   * - SRAM W beats per cycle while pieces wait to drain
     - 0.74
     - 0.95
   * - host W beats per cycle, full 512-byte pieces
     - none set
     - 0.94

The unit testbench also runs host beats that follow one another into the
same bank where the open slots allow, so the drain waits for a bank and
lines pass through the skid register, and one-byte pieces back to back, so a
piece is set up every cycle. Its drain phase holds SRAM AR ready low before
the drain starts, so a piece taken before the drain still has a read to
withhold. It takes and drops the host bursts offered during the drain, as the
mux does, and checks that no SRAM read starts after the drain begins, that no
completed piece is written to SRAM, that issued reads finish and that
``idle_o`` rises. It requires at least one dropped burst, one skipped SRAM
write, one withheld SRAM read and one skid load in the run.

Pieces of both directions carry random functions, and every host AW must
carry the function of its piece. The SRAM write model takes answers in
completion order. A piece that gets ``wdone`` without an SRAM AW, or that a
later AW passes, counts as skipped, and the testbench fails unless its
function drains at that time. It also fails when the SRAM AW of a piece rises
more than one cycle after the drain of its function began.

On the client build a drain of one function follows, chosen as the function
of the last piece taken while SRAM reads are held back. Offers of that
function are withdrawn as ``sx_dma`` withdraws them. The testbench checks
that no piece of the function is accepted, that no SRAM read of it starts
after the drain began unless it was shown before, that at least one of its
staged bursts is dropped and one of its reads withheld, and that pieces of
other functions are taken, read and sent with the right bytes during the
drain.

A second drain of one function on the client build exercises the write path.
A third of the pieces belong to the draining function, and half of its slots
get no host beats until 10 cycles after the drain begins. The SRAM AW is
held from 150 cycles before the drain until 10 cycles after it, so completed
pieces wait in the completion queue. The testbench requires at least one
skipped piece that completed before the drain and one whose host read ended
in it, requires a write of another function during the drain, and checks
every written byte as in the other phases.

The testbench ``ram`` runs ``sx_ram_1p`` and ``sx_ram_1r1w`` on their macro
branch against simulation models of the macros that load the old word in a
write cycle and garbage when the port is disabled, and checks that
``rdata_o`` holds the last word read through write and idle cycles.

Not built yet
-------------

- SRAM read errors are not reported. An assertion checks that none occur.
