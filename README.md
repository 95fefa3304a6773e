# Sanxenxo-NVMe

Sanxenxo-NVMe is an NVMe host-interface controller in SystemVerilog. It sits
between the AXI4 ports of a PCIe endpoint and the flash side of a DRAM-less SSD
controller: the host rings doorbells through BAR0, the block fetches and
checks submission entries, hands commands to the flash translation layer (FTL),
moves data between host memory and the controller's data SRAM on the FTL's
request, and posts completions and MSI-X messages. Two builds come from one
configuration struct: a client build (256-bit AXI, 64 I/O queue pairs, 256
commands, SGL and HMB) and a boot build (128-bit AXI, 8 I/O queue pairs, 64
commands, PRP only).

```
 BAR0 ──► sx_regs ──SQ tail──► sx_arb ──grant──► sx_sqf ──SQE beats──► sx_cmd ──► FTL command
             │  └──CQ head────────────────────────────────────┐          │  ▲
             │                                                 ▼          │  └── FTL completion
 firmware ◄──┴──► sx_adm (admin, delete, abort, mailbox)  sx_cpl ◄─done─┘
                                                       │  └──► sx_irq ──MSI-X──┐
 FTL transfer ──► sx_dma ◄── segments ── sx_prp (PRP, SGL) / sx_hmb (client)   │
                    │  └──► sx_buf (reorder buffer, staging, aligners) ◄──► data SRAM
                    └──────────── host AXI master (AR/R, AW/W/B) ◄─────────────┘
 sx_ctl: enable, drain, shutdown and FLR sequencing across every unit
```

## Features

- BAR0 registers, doorbells with the CAP.DSTRD stride, MSI-X table and PBA
  with a single-stage grant-or-pend decision, fires merged into a queued
  message of the same vector.
- Interrupt coalescing by threshold and time per vector, with per-vector
  coalescing disable and a flush of aggregated vectors at shutdown.
- Round robin and weighted round robin with an urgent class and arbitration
  burst, with one-stage credit, slot, tag and mailbox accounting, batched SQE
  fetch of up to 8 entries, 16 fetch tags, out-of-order and interleaved read
  returns, in-order SQ head retirement.
- Invalid doorbell writes (missing queue, value past the size, an SQ tail that
  moves back over submitted entries, a CQ head outside the posted entries)
  ignored and reported to firmware.
- Streaming SQE parser with per-tag partial state, checks for read, write,
  flush, write zeroes and dataset management, local completion of field,
  namespace and LBA-range errors, a 192-bit command table per slot.
- Create and Delete I/O CQ and SQ and Abort in hardware, every other admin
  command through a two-entry firmware mailbox.
- PRP1, PRP2 and chained PRP lists, and on the client build SGL data block,
  bit bucket, segment and last segment descriptors, walked on demand through
  a clipped prefetch buffer by three walker contexts (boot: two), with the
  SGL checks of the specification.
- Host Memory Buffer (client build): descriptor list from firmware, 8-entry
  descriptor cache on its own read class, HMB transfers split like any other.
- Transfer splitting at 4 KiB, MPS and MRRS, 32 host data reads in flight in a
  16 KiB reorder buffer, byte-lane alignment both ways, one transfer answer
  per request after the last write response.
- Per-CQ pending lists, CQE build with phase across wraps, CQ head doorbell
  checks and CQ credits, MSI-X after the CQEs it signals.
- CC.EN clear, normal and abrupt shutdown and function-level reset with an
  ordered drain of up to 256 commands in flight, exact idle in every unit and
  no host access after CSTS.RDY falls or CSTS.SHST reads 10b.

The interface is specified in `doc/interface.rst`, the internal contracts in
`doc/microarchitecture.rst`, each unit in `doc/units/`, and the design review
in `doc/design_review.rst`.

## Using it

```
make lint     # Verilator -Wall and slang, client and boot builds
make test     # unit testbenches on both builds and the top-level C++ testbench
make coverage # line, branch and cover-point figures of the last make test
make elab     # Yosys read_slang, no latch, loop, undriven or multiply driven net
make model    # Murphi models of the queue protocol and the completion pipeline
make formal   # SymbiYosys proofs of slot ownership and exactly-once completion
make mutants  # the one-line RTL mutants of dv/mutants/mutants.tsv against their tests
make synth    # ASAP7 synthesis through the OpenROAD flow, cells and flops per unit
make area     # the per-unit table of the last synthesis again
make sta      # setup slack per unit on the synthesized netlist at the slow corner
```

`make synth`, `make area` and `make sta` take `BUILD=client` (the default)
or `BUILD=boot`. `make sta` times `1_2_yosys.v` with `syn/constraint.sdc` and
the slow-corner libraries of the flow, and reads another synthesis result
with `SYNTH_RESULTS=<folder>`. It leaves out recovery and removal checks,
because the reset net is not buffered before placement, and it fails when
any setup slack is negative.

`JOBS` sets how many simulations, proofs and mutant builds run side by
side (2 unless set). `.ci/run` sets it to the number of cores and runs
`make lint elab` and then `make test formal mutants`, the three targets side
by side on six cores or more. Simulation uses Verilator 5.052, lint also
slang, elaboration Yosys with `read_slang`, and `make synth` the OpenROAD
flow scripts in `$FLOW_HOME`. The C register header is `sw/sx_nvme_regs.h`.

## Measured results

Cycle counts are at the 360 MHz clock, so 1 GB/s is 2.78 bytes per cycle.
Host reads in the throughput runs return after 300 to 600 cycles, reordered
across IDs with beats of different IDs interleaved, and the FTL model answers
with zero wait.

| measure | target | client | boot | measured by |
|---|---|---|---|---|
| SQ doorbell to SQE read request, idle, 1 and 8 entries | 12 cycles | 8, 8 | 8, 8 | `make test` (`lat_idle`) |
| FTL completion to CQE write request, idle | 16 cycles | 8 | 8 | `make test` (`lat_idle`) |
| 4 KiB reads, 4 queues at depth 64, PRP | 6.5 GB/s, client | 9.63 | 5.24 | `make test` (`perf_4k`) |
| 4 KiB writes, same set-up, PRP | 6.0 GB/s, client | 9.53 | 5.47 | `make test` (`perf_4k`) |
| 4 KiB reads, same set-up, SGL1 data block | 6.5 GB/s, client | 9.61 | | `make test` (`perf_sgl`) |
| 4 KiB writes, same set-up, SGL1 data block | 6.0 GB/s, client | 9.55 | | `make test` (`perf_sgl`) |
| 4 KiB reads and writes over eight 512-byte SGL data blocks in one segment | none | 3.38 reads, 3.35 writes | | `make test` (`perf_sgl`) |
| 512-byte reads, 16 queues at depth 32 (boot: 8 queues) | 100 cycles per command | 22.8 | 39.6 | `make test` (`perf_small`) |
| cells without RAM macros | 200,000 / 90,000 | 269,172 | 177,021 | `make synth` |
| SRAM in RAM macros | 40 KiB | 46,160 bytes | 24,176 bytes | `make synth` |
| worst setup slack at the slow corner, synthesized netlist | 0 ps or more | +589.9 ps | +522.0 ps | `make sta` |
| total negative setup slack, same | 0 ps | 0 ps | 0 ps | `make sta` |
| RTL line coverage, both builds and the unit runs merged | 90% | 95.7% | | `make coverage` |
| RTL branch coverage, same | 90% | 96.3% | | `make coverage` |
| cover points of the test plan | all | 39 of 39 | | `make coverage` |
| one-line RTL mutants killed (deliberate test bugs) | all | 23 killed, 1 proved equivalent, of 24 | | `make mutants` |
| queue-protocol model, `sx_queue.m` | no error | 3,902,652 states, no error | | `make model` |
| completion-pipeline model, `sx_cpl_pipe.m` | no error | 36,936 states, no error | | `make model` |

`lat_idle`, `perf_small`, and on the client build `perf_4k` and `perf_sgl`,
fail when a figure misses its target. The throughput figures above are from
`make test`, which runs `perf_4k` and `perf_sgl` with 2,000 commands per
direction. With the use case's 20,000 commands per direction,
`make -C dv/tb perf` gives on the client 9.64 GB/s of reads and 9.53 GB/s
of writes with PRPs, 9.64 and 9.52 GB/s with an SGL1 data block, and 3.37
and 3.37 GB/s over eight 512-byte data blocks, and 5.25 and 5.48 GB/s on
the boot build. The boot build has no
throughput target of its own, so its `perf_4k` figures are only printed. Its
datapath carries 16 bytes per cycle (5.8 GB/s).

The synthesis and timing figures were taken on the design after the drain,
deletion, Abort, SGL, HMB, arbitration and coalescing work was merged, and
before the fixes that followed the second design review (DR-17 to DR-30),
which change a few dozen flops. `make synth` was not run again after them.
The mutant table in `dv/mutants/mutants.tsv` and its results are described in
`dv/mutants/README.rst`. These one-line faults are deliberate test bugs, applied
to a copy of the tree by `make mutants`.

### Area and timing per unit

`make synth` keeps each unit of `sx_nvme` as a module of its own, so the
Yosys report counts cells per unit. Cells exclude the RAM macros. Slack is
the worst setup slack of the unit's endpoints from `make sta`, in ps.

| unit | client cells | client flops | client slack | boot cells | boot flops | boot slack |
|---|---|---|---|---|---|---|
| `sx_regs` | 17,653 | 2,491 | 992.0 | 12,381 | 1,783 | 1,022.5 |
| `sx_ctl` | 207 | 23 | 1,221.3 | 195 | 23 | 1,524.7 |
| `sx_arb` | 52,019 | 5,738 | 1,259.2 | 10,886 | 1,384 | 1,583.2 |
| `sx_sqf` | 9,954 | 1,616 | 1,217.9 | 6,611 | 1,001 | 1,237.7 |
| `sx_cmd` | 7,664 | 1,463 | 1,130.7 | 6,901 | 1,386 | 522.0 |
| `sx_adm` | 14,744 | 2,376 | 1,084.7 | 11,359 | 2,039 | 1,140.0 |
| `sx_prp` | 21,655 | 2,835 | 246.7 | 11,174 | 1,526 | 1,009.3 |
| `sx_hmb` | 6,782 | 1,108 | 1,115.3 | | | |
| `sx_dma` | 24,450 | 3,942 | 912.3 | 22,220 | 3,603 | 882.6 |
| `sx_buf` | 44,842 | 8,523 | 1,085.0 | 30,838 | 5,796 | 1,014.1 |
| `sx_cpl` | 34,250 | 4,645 | 482.2 | 8,802 | 1,236 | 575.3 |
| `sx_irq` | 2,904 | 404 | 1,220.9 | 1,403 | 262 | 1,302.0 |
| `sx_nvme` top level | 86 | 1 | | 96 | 1 | |
| output ports | | | 631.4 | | | 703.9 |
| total | 269,172 | 42,658 | 589.9 | 177,021 | 31,345 | 522.0 |

The `sx_regs` and `sx_sqf` rows come from `make synth TOP=sx_regs` and `make
synth TOP=sx_sqf` (with `make sta` on the same netlists) on both builds, after
their tables and the `sx_regs` R queue moved into RAM. Their macros are now 2
`fakeregfile_64x64` and 1 `fakeregfile_128x64` with 4 `fakeregfile_32x46` on
the client (2,784 bytes, against 3,072 before), and 8 `fakeregfile_32x46` on
the boot build (1,472 bytes). The other rows, the totals and the macro lists
below are from the last `make synth` of the whole design, which was not run
again. `sx_sqf` meets
both of its budgets. `sx_regs` is over both of its budgets (8,000 and 11,000).

The `sx_cpl` and `sx_irq` rows were measured unit by unit with
`make synth TOP=sx_cpl` (and `TOP=sx_irq`) and `make sta` after their
redesign, and the totals do not include that change. `sx_cpl` then holds six
`fakeregfile_128x64` and two `fakeregfile_64x64` on the client (7,168 bytes)
and three `fakeregfile_64x64` and two `fakeregfile_32x46` on boot (1,904
bytes). Its worst slack on both builds is at the ready outputs of the
completion sources, which now depend on the transfer error input. `sx_irq` holds one `fakeregfile_64x64` on the client (512 bytes) and
one `fakeregfile_32x46` on boot (184 bytes).

The `sx_prp` row is from `make synth TOP=sx_prp` and `make sta` on both
builds after the walker went to three contexts on the client and two on boot,
and the totals do not include it. `sx_prp` then holds five
`fakeregfile_32x46` on the client (920 bytes) and one `fakeregfile_64x64` with
two `fakeregfile_32x46` on boot (880 bytes). Both builds are under the unit's
budgets.

The client macros are 20 `fakeregfile_128x64`, 6 `fakeregfile_32x46`, 4
`fakeregfile_64x64`, 3 `fakeram_256x64` and 2 `fakeram7_256x256`. The boot
macros are 7 `fakeram7_64x28`, 6 `fakeregfile_32x46`, 4 `fakeram_256x128`, 4
`fakeregfile_128x64` and 2 `fakeregfile_64x64`.

The `sx_cmd` and `sx_adm` rows and the slack figures come from later runs of
the whole build than the other rows and the totals. Both `sx_adm` rows were
measured before the queue set-up outputs shared one register. After that,
`make synth TOP=sx_adm` gives 14,741 cells and 2,300 flops on the client build
and 11,777 cells and 1,972 flops on boot. With the admin entry data in RAM
it gives 10,499 cells, 1,484 flops and 2,128 macro bytes on the client build
and 6,966 cells, 1,155 flops and 552 macro bytes on boot, and `make synth
TOP=sx_regs` gives 17,522 client and 12,274 boot cells.

The worst client path used to start at `u_sqf/sqe_o[1]`, the SQE beat number,
whose decode drove the write mask of the `sx_cmd` field RAM on 129 macro pins.
On the client build only beat 0 writes that RAM, so the mask is now constant
and no client endpoint fails.

## Known issues

A failing run listed here still runs in `make test` and is reported as
XFAIL. Everything else in `make test` passes. The cases are written up in
`dv/tests/cases/tb_features.txt`.

- Area. `make synth` gives 269,172 cells for the client build and 177,021 for
  the boot build, against 200,000 and 90,000, after earlier reduction rounds
  (RAM arrays of 2,048 bits and more in macros, queues and per-queue state in
  RAMs) and one more in `sx_buf` (about 5,000 cells fewer on the client, from
  dropping FIFOs that held data a RAM already holds). The drain, deletion,
  Abort, SGL, HMB, weighted arbitration and coalescing logic added about
  34,000 client cells. The largest units are `sx_arb`, `sx_buf` and `sx_cpl`
  on the client and `sx_buf` and `sx_cpl` on the boot build. The limits are
  missed after two reduction rounds, and the best figures are those above.
- A transfer request for a slot the FTL no longer owns is walked with the
  table word of the completed command, because no unit checks slot
  ownership on the transfer stream. A command later bound to that slot with
  the same DPTR, CID, SQID, direction and list entry count then reuses the
  old list lines, so a list page rewritten in between is not read again.
- The SQ-to-CQ map of `sx_adm` adds two `fakeregfile_64x64` to the client
  build, and the widened boot queues of `sx_cmd` two to the boot build, so
  `make synth` of this branch gives 47,184 bytes of macros on the client
  build and 25,712 on boot. The admin entry RAM adds 1,104 bytes to the
  client build and 552 to boot (`make synth TOP=sx_adm`). The whole build
  has not been synthesized again since.
- `sx_cmd` meets its cell budget on both builds (`make synth TOP=sx_cmd`:
  7,879 client and 7,032 boot cells against 9,000 and 8,000), but its client
  macros hold 10,792 bytes against the 6,500 allowed. Beside the 6,144-byte
  command table, the dispatch and local-completion queues take 2,048 bytes
  each and the field RAM 552. Folding them into a 1R1W table written beat by
  beat, with one pending bit per slot, is planned and not built.
- `sx_adm` misses its cell budget (`make synth TOP=sx_adm`: 10,499 client and
  6,966 boot cells against 9,000 and 6,000). The admin entry data is in RAM,
  but the opcode, CDW10, CDW11 and queue base of both buffers are still
  copied into 228 flops for the hardware queue. Its client macros hold 2,128 bytes
  against its 1,024, because the entry RAM (1,104 bytes) comes on top of the
  SQ-to-CQ map.
- `make sta BUILD=boot TOP=sx_cmd` fails by 246.6 ps on 192 endpoints. With
  30% of the period as input delay at the `sqe_i` port, the SQE beat number
  drives the write mask of the boot field RAM, whose held fields come from
  three different beats. The boot field RAM and its mask are unchanged, and
  this unit-alone run was not made before the change.
- The RAM macros of the client build hold 46,160 bytes, above the 40 KiB of
  SRAM allowed. Small arrays are rounded up to the macro shapes the platform
  has (twenty `fakeregfile_128x64`).
- `sx_cpl` on the client stays above its share: 34,250 cells against 28,000
  and 7,168 macro bytes against 3,500 (`make synth BUILD=client
  TOP=sx_cpl`). Its per-slot state fills three 256-entry words (parsed,
  result and link), each in two `fakeregfile_128x64`. A layout of 96 bits a
  slot in 3,072 bytes exists, with more writers on one word and holding
  registers, and is not built. The per-CQ allocation tail, phase and list
  head and tail (about 1,900 flop bits) could move into the spare bits of
  the head RAM with a pipelined pop, which is not built either. The boot
  build meets its share (8,802 cells against 11,000).
- Timing at 360 MHz is measured only on the synthesized netlist at the slow
  corner, before placement (`make sta`). `make pnr` has
  not been run, so neither hold nor the fast corner has been checked, and no
  gate-level simulation has been run.
- `sx_arb` on the boot build is 10,815 cells (`make synth BUILD=boot
  TOP=sx_arb`) against its budget of 6,000. Its 8-deep tables stay flops
  inside the RAM wrapper, so moving them into RAMs saved only read muxes.
- A segment request that `sx_prp` has started walking when a Delete I/O SQ
  begins finishes normally, so a transfer loaded before the delete can still
  reach host memory.
- A tail doorbell that moves back over entries whose fetch has completed (but
  whose commands have not) cannot be told from an advance and is taken as
  new entries. A move back over entries not yet fetched is detected.
- SQ heads retire in global grant order, so a slow SQE read delays the head
  reports of other SQs (never their data), and a Delete I/O SQ can wait for
  other SQs' fetches queued ahead of its last one.
- A CC.SHN written in the same write that sets CC.EN is not acted on, and a
  CC.SHN written while disabled raises FW_STATUS[3] although no shutdown
  starts.
- A coalescing timer message can leave up to one sweep round (65 cycles on
  the client) plus one round per collision with CQE traffic late, and a
  release from the PBA is never merged into a queued message.
- One operation per walker context is in flight, so a context gives one
  segment every five cycles for PRP list pages and small SGL blocks. Data
  blocks that span pages leave at one segment per cycle. `sx_hmb` translates
  one request at a time, so HMB read ID 53 is unused.
- The client walker has three contexts, so at most three requests wait for
  list lines or SGL segments at once. `perf_sgl` over eight 512-byte data
  blocks fell from 4.36 and 4.33 GB/s with four contexts to 3.38 and 3.35
  GB/s. It has no target. Runs with PRP lists overlap their list reads less
  in the same way on both builds, and were not measured.
- The Murphi protocol model has no drain or deletion states.
- `make formal` proves slot ownership in `sx_sqf` and exactly-once, in-order
  completion in `sx_cpl` for every depth by k-induction, but the CQE contents
  only to 12 cycles. At the proof size the `sx_sqf` head window holds the whole
  free list, so the proof does not reach the path that refills the window from
  the free-list RAM.
- The third DR-02 bypass in `sx_cpl_list` (a link read meeting an append to
  the same slot) cannot be reached: the link written is the tail's, and a
  link is read only for a head that is not the tail. The forward was removed,
  and an assertion, the formal proof and the Murphi model check that the
  two never meet.
- `.ci/run` runs lint, elaboration, both builds' unit tests, the top-level
  tests, the proofs and the mutants. The whole run has not been timed on this
  version. Its parts took about 100 processor-minutes in separate runs, so it
  takes longer than the ten minutes aimed at on eight cores.
