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
  a clipped prefetch buffer by four walker contexts, with the SGL checks of
  the specification.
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
make formal   # bounded SymbiYosys checks of slot ownership and exactly-once completion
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
| 4 KiB reads, 4 queues at depth 64, PRP | 6.5 GB/s, client | 10.37 | 5.46 | `make test` (`perf_4k`) |
| 4 KiB writes, same set-up, PRP | 6.0 GB/s, client | 9.35 | 5.22 | `make test` (`perf_4k`) |
| 4 KiB reads, same set-up, SGL1 data block | 6.5 GB/s, client | 10.35 | | `make test` (`perf_sgl`) |
| 4 KiB writes, same set-up, SGL1 data block | 6.0 GB/s, client | 9.33 | | `make test` (`perf_sgl`) |
| 4 KiB reads and writes over eight 512-byte SGL data blocks in one segment | none | 4.41 reads, 4.52 writes | | `make test` (`perf_sgl`) |
| 512-byte reads, 16 queues at depth 32 (boot: 8 queues) | 100 cycles per command | 19.9 | 36.6 | `make test` (`perf_small`) |
| cells without RAM macros | 200,000 / 90,000 | 269,172 | 177,021 | `make synth` |
| SRAM in RAM macros | 40 KiB | 46,160 bytes | 24,176 bytes | `make synth` |
| worst setup slack at the slow corner, synthesized netlist | 0 ps or more | −135.5 ps | +522.6 ps | `make sta` |
| total negative setup slack, same | 0 ps | −1,434.2 ps | 0 ps | `make sta` |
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
`make -C dv/tb perf` gives on the client 10.38 GB/s of reads and 9.36 GB/s
of writes with PRPs, 10.38 and 9.37 GB/s with an SGL1 data block, and 4.51
and 4.46 GB/s over eight 512-byte data blocks, and 5.46 and 5.23 GB/s on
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
| `sx_regs` | 16,998 | 2,558 | 1,040.3 | 16,601 | 2,903 | 1,407.5 |
| `sx_ctl` | 207 | 23 | 1,221.3 | 195 | 23 | 1,524.7 |
| `sx_arb` | 52,019 | 5,738 | 1,259.2 | 10,886 | 1,384 | 1,583.2 |
| `sx_sqf` | 14,633 | 2,436 | 1,552.6 | 12,577 | 2,105 | 1,602.4 |
| `sx_cmd` | 10,889 | 2,433 | −135.5 | 15,167 | 3,161 | 522.6 |
| `sx_adm` | 18,321 | 3,015 | 1,012.4 | 11,458 | 2,033 | 1,060.3 |
| `sx_prp` | 33,773 | 5,636 | 734.7 | 24,530 | 4,432 | 1,374.1 |
| `sx_hmb` | 6,782 | 1,108 | 1,115.3 | | | |
| `sx_dma` | 24,450 | 3,942 | 912.3 | 22,220 | 3,603 | 882.6 |
| `sx_buf` | 44,842 | 8,523 | 1,085.0 | 30,838 | 5,796 | 1,014.1 |
| `sx_cpl` | 43,493 | 6,857 | 1,265.6 | 30,285 | 5,499 | 1,212.1 |
| `sx_irq` | 2,679 | 388 | 986.0 | 2,168 | 405 | 1,293.8 |
| `sx_nvme` top level | 86 | 1 | | 96 | 1 | |
| output ports | | | 631.4 | | | 703.9 |
| total | 269,172 | 42,658 | −135.5 | 177,021 | 31,345 | 522.6 |

The client macros are 20 `fakeregfile_128x64`, 6 `fakeregfile_32x46`, 4
`fakeregfile_64x64`, 3 `fakeram_256x64` and 2 `fakeram7_256x256`. The boot
macros are 7 `fakeram7_64x28`, 6 `fakeregfile_32x46`, 4 `fakeram_256x128`, 4
`fakeregfile_128x64` and 2 `fakeregfile_64x64`.

Every failing client endpoint is in `sx_cmd`. The worst path starts at
`u_sqf/sqe_o[1]`, whose buffer drives more than 130 loads in the parser, and
ends at `u_cmd/tag_busy_q[10]`. Synthesis does not buffer for fan-out, and
placement will. Whether these paths then close has not been checked.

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
- The RAM macros of the client build hold 46,160 bytes, above the 40 KiB of
  SRAM allowed. Small arrays are rounded up to the macro shapes the platform
  has (twenty `fakeregfile_128x64`).
- Timing at 360 MHz is measured only on the synthesized netlist at the slow
  corner, before placement (`make sta`). The client build misses by 135.5 ps
  on 11 endpoints in `sx_cmd`, behind an unbuffered fan-out. `make pnr` has
  not been run, so neither hold nor the fast corner has been checked, and no
  gate-level simulation has been run.
- `abort` (client and boot) fails. An Abort is compared with a command only
  when the command is read from the command table for dispatch, so a command
  already queued for the FTL reaches it ahead of the abort request, and when
  the FTL has completed it by then, the command ends normally and the Abort
  reports it not aborted. An Abort entry matches at most one command, but a
  command that reuses the CID after the target completed, before the Abort
  was checked, can still be aborted.
- `hmb` (client) fails. HMB requests taken by the block but not yet
  translated when firmware clears HMB_CTRL[0] are answered with a protocol
  error. The specification does not say whether such a request counts as in
  flight.
- `arb_wrr` (client and boot) and `arb_burst` (client) fail. Under weighted
  round robin a lower class can take one grant while a higher SQ waits for
  its fetch count to be refreshed after a 4 KiB page end or back-to-back
  grants, and an SQ can take a second short turn. The bounds are in
  `doc/units/sx_arb.rst`.
- The boot run of `dv/unit/arb` fails in its order test, which rings 128
  entries on one SQ so that it takes all 16 fetch tags, more than the boot
  build's 64 slots hold. The test needs a boot variant.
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
- The Murphi protocol model has no drain or deletion states.
- `make formal` gives bounded results only (10 cycles for slot ownership in
  `sx_sqf`, cut from 24 because the drain and deletion logic made each step
  about twice as slow as the one before, and 16 and 12 for exactly-once
  completion in `sx_cpl`). The unbounded proof of `sx_sqf` gives no answer
  within its 300 s limit.
- The third DR-02 bypass in `sx_cpl_list` (a link read meeting an append to
  the same slot) cannot be reached with this pipeline's timing. The Murphi
  model, the formal cover and the unit test all show it unused.
- The coverage figures were taken before the area rework of the units, and
  `make coverage` has not been run on the merged design. Its flow and cover
  points are described in `doc/verification.rst`. `.ci/run` does not call
  `make coverage` yet.
- `.ci/run` runs lint, elaboration, both builds' unit tests, the top-level
  tests, the proofs and the mutants. The whole run has not been timed on this
  version. Its parts took about 100 processor-minutes in separate runs, so it
  takes longer than the ten minutes aimed at on eight cores.
