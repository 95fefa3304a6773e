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
  returns, in-order SQ head retirement. While doorbell traffic holds off a
  fetch pick, BAR0 write beats are held, so doorbells cannot starve fetching.
  A pick is held off for at most 6 cycles and BAR0 write beats for at most 8.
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
  per request after the last write response. Every transfer request is
  checked against the slots the FTL and firmware own, and one for a slot its
  sender does not own is refused with no walk and no access.
- Per-CQ pending lists, CQE build with phase across wraps, CQ head doorbell
  checks and CQ credits, MSI-X after the CQEs it signals.
- CC.EN clear, normal and abrupt shutdown and function-level reset with an
  ordered drain of up to 256 commands in flight, exact idle in every unit and
  no host access after CSTS.RDY falls or CSTS.SHST reads 10b. Shutdown
  requests written with CC.EN or while disabled follow the NVMe rules for
  CC.SHN and CSTS.SHST.

The interface is specified in `doc/interface.rst`, the internal contracts in
`doc/microarchitecture.rst`, each unit in `doc/units/`, and the design review
in `doc/design_review.rst`.

## Using it

```
make lint     # Verilator -Wall and slang, client and boot builds
make test     # unit testbenches on both builds and the top-level C++ testbench
make coverage # line, branch and cover-point figures of the last make test
make elab     # Yosys read_slang, no latch, loop, undriven or multiply driven net,
              # no same-cycle path between FTL streams
make model    # Murphi models of the queue protocol and the completion pipeline
make formal   # SymbiYosys proofs of slot ownership and exactly-once completion
make mutants  # the one-line RTL mutants of dv/mutants/mutants.tsv against their tests
make synth    # ASAP7 synthesis through the OpenROAD flow, cells and flops per unit
make area     # the per-unit table of the last synthesis again
make sta      # setup slack per unit on the synthesized netlist at the slow corner
make gls      # one harness test and the reset check from X on each build's synthesized netlist
make perf     # the use case's 20,000 commands per direction on both builds
make pnr      # layout of one unit to detailed route and finish, with its pass check
```

`make synth`, `make area` and `make sta` take `BUILD=client` (the default)
or `BUILD=boot`, and `TOP=<unit>` to synthesize and time one unit alone with
the same flow, configuration and SDC. `make area` prints each unit's cells,
flops and macro bytes beside its budget from `syn/budgets.txt`, and fails
when the build is over its cell limit or its 40 KiB of macros, counted at
each macro's full capacity. `make sta` times `1_2_yosys.v` with
`syn/constraint.sdc` and the slow-corner libraries of the flow, and reads
another synthesis result with `SYNTH_RESULTS=<folder>`. It leaves out
recovery and removal checks, because the reset net is not buffered before
placement, and it fails when any setup slack is negative.

`make gls` simulates the `1_2_yosys.v` netlist of both builds, after a
`make synth` of any build whose netlist is older than the RTL. The harness
runs `rw_multi` on it in Verilator, with each cell taken from its Liberty
function because the platform's cell models of a whole build take hours to
compile there, and Icarus, with the platform's cell models, starts it from X
with idle inputs and checks that every handshake, interrupt and status
output is 0 or 1 through the end of reset and the 100 cycles after. Without
synthesis, with two compile jobs and four layout runs beside it (a load of
about 9), it took 19 minutes on the client netlist and 10 on boot. In an
earlier run with one synthesis beside it, the Verilator model took 21 and 10
minutes of 25 and 12 to build, and `rw_multi` and the Icarus check with its
build about a minute and a half on each build. The model
builds keep `make gls` out of `.ci/run`. The verification plan describes
both checks.

`make perf` runs `perf_4k` on both builds and `perf_sgl` on the client with
the use case's 20,000 commands per direction, the three side by side. It
fails when a client figure misses its target or a run prints no figure. It
takes about an hour of processor time, so it stays out of `.ci/run`.

`make pnr TOP=<unit> BUILD=<build>` takes one unit through the stock flow
from synthesis to detailed route and finish, with the same `syn/config.mk`
and `syn/constraint.sdc`, and then runs `scripts/pnr_report.tcl` on the
flow's reports and final database. It prints cells, core area, utilization,
unrouted nets, router DRC violations, and the worst and total negative setup
and hold slack at the slow (WC) and fast (BC) corners. It fails on a missing
report or figure, and when a net is unrouted, a DRC violation is left or any
slack is negative. `NUM_CORES` sets the threads of the flow (4 unless set).

The layout goes unit by unit, the twelve client units and the eleven boot
units, because a whole build (172,519 and 89,912 cells) does not fit one
run on a 24 GiB machine, where 60,000 ASAP7 cells already take 18 GB. A unit
laid out alone sees the rest of the design only through the port delays of
the SDC. They are measured from the clock at one of the unit's own flops
(`-reference_pin`), because the far end of every unit port is a flop on the
same clock tree. Before clock-tree synthesis this is the ideal clock edge.
After it, the port delays start from that flop's insertion delay, as they
would from the far-end flop in the whole build. Measured from the ideal
edge, the input minimum delay of 2% of the period would leave every input
path of a unit short by about the insertion delay: `sx_irq` (boot) fails
hold by up to 99.9 ps at 149 endpoints after clock-tree synthesis with it,
and an earlier `make pnr TOP=sx_cmd BUILD=client` stopped there when hold
repair at the `fakeram_32x46` inputs reached its buffer limit.

`JOBS` sets how many simulations, proofs and mutant builds run side by
side (2 unless set). `.ci/run` sets it to the number of cores and runs
`make lint elab`, then `make test formal mutants`, and then `make
coverage` on the data of that `make test`. The three middle targets run
side by side, and their builds, simulations and proofs take turns in one
pool of `JOBS` slots, the jobserver of that `make -j` (`scripts/slot`).
`.ci/run` installs ccache, which `make` then puts in front of the compiler
of every Verilator build, and it writes the wall and processor time of every
build, run and proof to `build/times.txt`. Simulation uses Verilator 5.052, lint also slang, elaboration
Yosys with `read_slang`, and `make synth` the OpenROAD flow scripts in
`$FLOW_HOME`. The C register header is `sw/sx_nvme_regs.h`.

## Measured results

Cycle counts are at the 360 MHz clock, so 1 GB/s is 2.78 bytes per cycle.
Host reads in the throughput runs return after 300 to 600 cycles, reordered
across IDs with beats of different IDs interleaved, and the FTL model answers
with zero wait.

| measure | target | client | boot | measured by |
|---|---|---|---|---|
| SQ doorbell to SQE read request, idle, 1 and 8 entries | 12 cycles | 8, 8 | 8, 8 | `make test` (`lat_idle`) |
| longest SQE read gap under the fetch rule, a BAR0 doorbell in every cycle | 12 cycles | 10 | 12 | `make test` (`doorbell_storm`) |
| same, SQ tail doorbells in every cycle with free slots and a fast FTL | 12 cycles | 12 | 12 | `make test` (`doorbell_storm_tails`) |
| Create I/O CQ under a CQ head doorbell in every cycle, over idle latency | 20 and 28 cycles | 1 and 5 | 1 and 8 | `make test` (`create_cq_head_storm`) |
| FTL completion to CQE write request, idle | 16 cycles | 9 | 9 | `make test` (`lat_idle`) |
| 4 KiB reads, 4 queues at depth 64, PRP | 6.5 GB/s, client | 9.62 | 5.24 | `make test` (`perf_4k`) |
| 4 KiB writes, same set-up, PRP | 6.0 GB/s, client | 9.49 | 5.47 | `make test` (`perf_4k`) |
| 4 KiB reads, same set-up, SGL1 data block | 6.5 GB/s, client | 9.60 | | `make test` (`perf_sgl`) |
| 4 KiB writes, same set-up, SGL1 data block | 6.0 GB/s, client | 9.45 | | `make test` (`perf_sgl`) |
| 4 KiB reads and writes over eight 512-byte SGL data blocks in one segment | none | 3.31 reads, 3.34 writes | | `make test` (`perf_sgl`) |
| 512-byte reads, 16 queues at depth 32 (boot: 8 queues) | 100 cycles per command | 22.8 | 39.6 | `make test` (`perf_small`) |
| cells without RAM macros | 200,000 / 90,000 | 172,519 | 89,912 | `make synth` |
| SRAM in RAM macros, at full macro capacity | 40 KiB | 36,912 bytes | 26,768 bytes | `make synth` |
| worst setup slack at the slow corner, synthesized netlist | 0 ps or more | +479.6 ps | +533.0 ps | `make sta` |
| total negative setup slack, same | 0 ps | 0 ps | 0 ps | `make sta` |
| synthesized netlist: `rw_multi` in the harness, and control outputs 0 or 1 after reset from X | pass | pass | pass | `make gls` |
| RTL line coverage, both builds and the unit runs merged | 90% | 95.6% (3,277 of 3,427) | | `make coverage` |
| RTL branch coverage, same | 90% | 95.5% (5,270 of 5,518) | | `make coverage` |
| cover points of the test plan | all | 39 of 39 | | `make coverage` |
| one-line RTL mutants killed (deliberate test bugs) | all | 31 killed, 1 proved equivalent, of 32 | | `make mutants` |
| slot ownership in `sx_sqf`, exactly-once completion in `sx_cpl` | proved | both unbounded (k-induction) | | `make formal` |
| queue-protocol model, `sx_queue.m` | no error | 7,920,684 states, no error | | `make model` |
| completion-pipeline model, `sx_cpl_pipe.m` | no error | 36,936 states, no error | | `make model` |
| `.ci/run` on a clean clone, 8 cores | 30 minutes | 1,373 s (22.9 minutes), with two layout runs beside it | | `.ci/run` |

The `.ci/run` figure is one run on a clean clone of the tree before its last
changes. They touch this README and move two test helpers that three test
files each had a copy of into `dv/tb/tests_common.cpp`, after which twelve
runs of the tests that use them gave the same results as before. It ran lint, elaboration, 389 test
runs (8 of them the known failures listed below), 6 proofs, 32 mutant rows
and coverage, with two layout runs of two threads each beside it on the
8 cores. The run before, on a tree with 32 fewer top-level runs and nothing
else on the machine, took 900 s. Every job's wall and processor
time goes to `build/times.txt`. Its jobs took about 6,100 processor-seconds
in an earlier run at a load of 20 to 30, and the longest chain is the `-O1`
build of `tb_arb` followed by the rebuild for its mutant row.

`lat_idle`, `perf_small`, `doorbell_storm`, and on the client build `perf_4k`
and `perf_sgl`, fail when a figure misses its target. The throughput figures
above are from `make test`, which runs `perf_4k` and `perf_sgl` with 2,000
commands per direction. `make perf` runs the use case's 20,000 commands per
direction. On the RTL before the CQ set-up hold of `sx_adm`, which leaves the
data path alone, it gave 9.64 GB/s of reads and 9.53 GB/s of writes with PRPs
on the client and 5.25 and 5.48 GB/s on the boot build. With an SGL1 data
block it gave 9.64 and 9.53 GB/s, and over eight 512-byte data blocks 3.38 and
3.36 GB/s. The boot build has no throughput target of its own, so its
`perf_4k` figures are only printed. Its datapath carries 16 bytes per cycle
(5.8 GB/s).

The mutant table in `dv/mutants/mutants.tsv` and its results are described
in `dv/mutants/README.rst`. These one-line faults are deliberate test bugs,
applied to a copy of the tree by `make mutants`. The proofs are described in
`doc/formal.rst`, the models in `doc/models.rst` and the test plan with its
cover points in `doc/verification.rst`.

### Area and timing per unit

`make synth` keeps each unit of `sx_nvme` as a module of its own, so the
Yosys report counts cells per unit. Cells exclude the RAM macros, and macro
bytes count each macro at its full capacity. Slack is the worst setup slack
of the unit's endpoints from `make sta`, in ps. Every figure is from one
`make synth` and `make sta` of each whole build on the same RTL.

| unit | client cells (budget) | client flops | client macro bytes | client slack | boot cells (budget) | boot flops | boot macro bytes | boot slack |
|---|---|---|---|---|---|---|---|---|
| `sx_regs` | 16,734 (11,000) | 2,489 | 1,392 | 750.4 | 11,033 (8,000) | 1,781 | 920 | 1,134.1 |
| `sx_ctl` | 242 (300) | 27 | 0 | 1,311.3 | 239 (300) | 27 | 0 | 1,569.5 |
| `sx_arb` | 28,436 (30,000) | 3,344 | 920 | 814.3 | 10,427 (6,000) | 1,481 | 0 | 1,317.6 |
| `sx_sqf` | 10,020 (10,000) | 1,618 | 736 | 1,425.4 | 6,493 (7,000) | 1,001 | 552 | 1,661.0 |
| `sx_cmd` | 8,900 (9,000) | 1,602 | 7,432 | 1,433.6 | 7,880 (8,000) | 1,527 | 3,040 | 1,062.5 |
| `sx_adm` | 10,353 (9,000) | 1,471 | 1,472 | 761.7 | 6,720 (6,000) | 1,138 | 552 | 1,023.1 |
| `sx_prp` | 20,529 (26,000) | 2,821 | 920 | 722.2 | 10,667 (12,000) | 1,515 | 736 | 1,600.4 |
| `sx_hmb` | 3,575 (5,000) | 446 | 368 | 1,166.1 | | | | |
| `sx_dma` | 15,435 (17,000) | 2,239 | 736 | 479.6 | 12,478 (11,000) | 1,853 | 736 | 533.0 |
| `sx_buf` | 21,037 (32,000) | 2,554 | 18,616 | 1,010.7 | 14,131 (14,000) | 1,814 | 18,616 | 897.3 |
| `sx_cpl` | 34,385 (28,000) | 4,626 | 4,136 | 949.9 | 8,345 (11,000) | 1,219 | 1,432 | 937.7 |
| `sx_irq` | 2,774 (3,000) | 389 | 184 | 1,110.9 | 1,392 (1,500) | 246 | 184 | 1,356.1 |
| `sx_nvme` top level | 99 | 1 | | | 107 | 1 | | |
| ports | | | | 589.2 | | | | 667.8 |
| total | 172,519 (200,000) | 23,627 | 36,912 | 479.6 | 89,912 (90,000) | 13,603 | 26,768 | 533.0 |

The client macros are 42 `fakeregfile_32x46`, 7 `fakeregfile_64x64`, 3
`fakeregfile_128x64`, 3 `fakeram_256x64` and 2 `fakeram7_256x256`. The boot
macros are 34 `fakeregfile_32x46`, 7 `fakeram7_64x28`, 4 `fakeram_256x128`,
2 `fakeregfile_128x64` and 1 `fakeregfile_64x64`. The RAM wrappers put every
array of 1,024 bits and more into macros, and the 1R1W wrapper folds narrow
tables into macro words through the write mask and picks the shape with the
fewest macro bits.

Both builds are under their cell and macro limits. Four units are over their
own budgets on the client build (`sx_regs`, `sx_cpl`, `sx_adm`, `sx_sqf`) and
five on boot (`sx_regs`, `sx_arb`, `sx_adm`, `sx_dma`, `sx_buf`), and the other
units leave room for them. The boot build is 88 cells under its limit. The
known issues below say what is left in each.

On the RTL before the count RAM write of `sx_adm` was changed, `make sta
BUILD=client` failed by 197.5 ps at 16 endpoints of `sx_adm` (3,160.0 ps in
total), the write mask pins of the count RAM of `sx_adm_queue`. The low bit
of the write address picks the mask lane of the folded macro word, and the
address was chosen by the same check result that enables the write, so the
mask waited for the whole check. The mapped net ended in an `AOI221x1` and
an `INVx1` that drove 17 and 16 loads of about 80 fF each. The address and
data now come from the pending decrement and the command kind alone, and
only the write enable waits for the check (`doc/units/sx_adm.rst`). The
worst path of `sx_adm` still ends at those mask pins, now from `qid_q`.

On the RTL before the one-hot beat of the `sx_cmd` field stage, `make sta
BUILD=boot` failed by 502.2 ps at 75 endpoints of `sx_cmd` (27,872.3 ps in
total). The mask bit of a held beat, which drives the mask pins of its 64 or
128 held bits on the field RAM macros, also chose between the stage and the
RAM for a last beat, so the select waited for that net. The mask and the
select now come from flops of their own (`doc/units/sx_cmd.rst`).

### Layout per unit

Each row is one `make pnr` run of a unit alone, with the figures that
`scripts/pnr_report.tcl` prints from the flow's final reports. Cells include
the buffers, clock buffers and tie cells of the layout and exclude RAM
macros, fillers and tap cells. Utilization is the area of every instance,
macros included, over the core area. Slack is in ps, as the worst slack and
the total negative slack of the corner (worst / total). A run passes with
every net routed, no router DRC violation and no negative slack.

| unit | build | cells | core area (µm²) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC violations | measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `sx_regs` | client | 19,750 | 7,572.6 | 42.5% | 208.1 / 0 | 47.3 / 0 | 698.3 / 0 | 19.3 / 0 | 0 | 0 | `make pnr TOP=sx_regs BUILD=client` |
| `sx_ctl` | client | 294 | 71.0 | 46.7% | 1,111.2 / 0 | 35.2 / 0 | 1,111.2 / 0 | 40.4 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=client` |
| `sx_arb` | client | 31,448 | 10,532.3 | 42.2% | 95.0 / 0 | 34.6 / 0 | 635.9 / 0 | 31.3 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=client` |
| `sx_sqf` | client | 11,745 | 4,393.7 | 44.2% | 521.1 / 0 | 37.5 / 0 | 968.0 / 0 | 26.8 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=client` |
| `sx_cmd` | client | 10,816 | 10,207.9 | 42.2% | 454.5 / 0 | 42.3 / 0 | 811.2 / 0 | 22.3 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=client` |
| `sx_adm` | client | 11,924 | 5,413.3 | 43.0% | 306.9 / 0 | 43.6 / 0 | 730.2 / 0 | 21.1 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=client` |
| `sx_prp` | client | stopped (below) | | | | | | | | | `make pnr TOP=sx_prp BUILD=client` |
| `sx_hmb` | client | 4,158 | 1,733.4 | 42.6% | 350.4 / 0 | 44.8 / 0 | 757.3 / 0 | 30.0 / 0 | 0 | 0 | `make pnr TOP=sx_hmb BUILD=client` |
| `sx_dma` | client | 21,274 | 6,534.8 | 45.5% | 323.1 / 0 | 36.2 / 0 | 751.4 / 0 | 33.9 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=client` |
| `sx_buf` | client | stopped twice (below) | | | | | | | | | `make pnr TOP=sx_buf BUILD=client` |
| `sx_cpl` | client | stopped twice (below) | | | | | | | | | `make pnr TOP=sx_cpl BUILD=client` |
| `sx_irq` | client | 3,549 | 1,218.8 | 44.5% | 918.2 / 0 | 33.7 / 0 | 1,025.2 / 0 | 27.4 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=client` |
| `sx_regs` | boot | stopped three times (below) | | | | | | | | | `make pnr TOP=sx_regs BUILD=boot` |
| `sx_ctl` | boot | 289 | 67.8 | 47.8% | 1,111.2 / 0 | 38.2 / 0 | 1,111.2 / 0 | 37.9 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=boot` |
| `sx_arb` | boot | 11,200 | 3,509.1 | 42.5% | 174.3 / 0 | 38.7 / 0 | 835.7 / 0 | 36.3 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=boot` |
| `sx_sqf` | boot | 7,680 | 2,957.0 | 43.7% | 523.8 / 0 | 50.8 / 0 | 993.3 / 0 | 8.2 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=boot` |
| `sx_cmd` | boot | 9,566 | 6,495.5 | 42.8% | 623.9 / 0 | 43.1 / 0 | 890.9 / 0 | 11.6 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=boot` |
| `sx_adm` | boot | 7,715 | 3,096.6 | 43.1% | 518.0 / 0 | 39.4 / 0 | 838.3 / 0 | 21.6 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=boot` |
| `sx_prp` | boot | 12,565 | 4,758.9 | 42.8% | 896.7 / 0 | 33.4 / 0 | 1,007.7 / 0 | 9.7 / 0 | 0 | 0 | `make pnr TOP=sx_prp BUILD=boot` |
| `sx_dma` | boot | 16,923 | 5,481.0 | 45.1% | 408.4 / 0 | 49.7 / 0 | 786.9 / 0 | 21.0 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=boot` |
| `sx_buf` | boot | 17,188 | 20,123.7 | 41.8% | 542.6 / 0 | 44.8 / 0 | 848.6 / 0 | 35.5 / 0 | 0 | 0 | `make pnr TOP=sx_buf BUILD=boot` |
| `sx_cpl` | boot | 10,057 | 4,758.9 | 42.5% | 271.8 / 0 | 39.8 / 0 | 723.8 / 0 | 5.8 / 0 | 0 | 0 | `make pnr TOP=sx_cpl BUILD=boot` |
| `sx_irq` | boot | 1,786 | 759.9 | 44.7% | 913.5 / 0 | 44.5 / 0 | 1,023.2 / 0 | 29.0 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=boot` |

The rows of `sx_cmd`, `sx_adm` and `sx_arb` on both builds, of `sx_prp`
and `sx_buf` on boot, of `sx_dma` on both and of client `sx_sqf` and `sx_regs` were laid out on
the current RTL with the current `syn/config.mk`. Detailed route of client
`sx_arb` started from the saved global route of its first run, which had
been stopped at the start of detailed route, on the same RTL and set-up.
The assertion added to `sx_dma` after these runs sits in its simulation-only
code and leaves the netlist unchanged. The `sx_ctl` and `sx_irq` rows of both builds and
the rows of boot `sx_cpl`, client `sx_hmb` and boot `sx_sqf` are from
earlier runs of the same unit RTL without the 20 ps hold margin below, and
client `sx_hmb` and boot `sx_sqf` also with the stock clock tree.

The clock tree clusters the clock pins of macros within 20 µm (`CTS_ARGS`
in `syn/config.mk`). With the stock clustering, one leaf buffer of client
`sx_buf` drove the clock pins of both `fakeram7_256x256` over a long wire, so
their clock came about 90 ps after the flops' (316 ps against 226 ps at the
fast corner), and hold repair after clock-tree synthesis added 1,608 buffers
at 505 macro inputs. With the setting, that step found no hold violation in
the same unit.

The flow repairs hold after clock-tree synthesis and after global route, on
estimated wires. Boot `sx_cmd`, laid out first with the stock clock tree and
no margin, was routed without a DRC violation but failed hold at the fast
corner by 4.8 ps (53.3 ps in total at 31 field RAM inputs), as repair had
stopped at +0.1 ps and the routed wires took another 4.9 ps. Hold repair now
aims at 20 ps (`HOLD_SLACK_MARGIN`), and the row above passes with 11.6 ps.
Every run with the margin ends with 9.7 ps or more of hold slack at the fast
corner.

Runs that were stopped before the end of detailed route are listed below
with the slack that the flow gave them after global route, at the worse of
the two corners.

| unit | build | stopped in | setup slack after global route | hold slack after global route | set-up | measured by |
|---|---|---|---|---|---|---|
| `sx_cpl` | client | detailed route, second pass | 91.2 | 18.3 | current | `make pnr TOP=sx_cpl BUILD=client` |
| `sx_buf` | client | start of detailed route | 532.2 | 0.8 | no hold margin | `make pnr TOP=sx_buf BUILD=client` |
| `sx_prp` | client | start of detailed route | 486.8 | 23.7 | current | `make pnr TOP=sx_prp BUILD=client` |
| `sx_regs` | boot | detailed route, third pass | 464.5 | 26.0 | current | `make pnr TOP=sx_regs BUILD=boot` |

A second run of client `sx_buf` with the current set-up was ended by the
kernel for lack of memory during detailed route, at 9.1 GB. An earlier run of
client `sx_cpl` ended during its first detailed-route pass without a result.
The client `sx_prp` run was stopped at the start of detailed route so that
smaller units could finish in the time there was, and the boot `sx_regs`
run in detailed route, when that time was up. It had been stopped
twice before, at the start of detailed route on earlier RTL and during
detailed route on the current RTL, the second time with the same slack after
global route. The first run of client `sx_dma` was stopped in its second
detailed-route pass, when the three detailed routes beside each other left
less than 600 MB of memory (client `sx_arb` alone took 10.1 GB), and the
row above is its second run.
Client `sx_arb`, with 17.5 ps of setup slack after global route, ends
with 95.0 ps. Its worst path starts at `ctl_i`, which the SDC gives 30% of
the period as input delay, and runs through the SQ configuration compare
and the pick ring into the count table.

## Known issues

Everything in `make test` passes except `abort_sqid_past` (seed 1),
`msix_drain_unmask` (seeds 1 and 2) and `msix_shutdown_function_mask`
(seed 1) on both builds, which are listed as known failures (the first
item below and the MSI-X item).

- An Abort whose SQID is past the I/O queue count reaches the FTL as a
  request for the SQ of its low SQID bits. An Abort of SQ 129 on the client
  (17 on boot), 257 or 32,769 therefore ends the command of SQ 1 with that
  CID and reports it aborted (DW0 0), although matching is by SQID and CID
  (`dv/tests/cases/abort_sqid_past.txt`).
- Layout. Nineteen of the 23 unit runs pass `make pnr`. Client `sx_cpl`
  and `sx_buf` did not finish in two runs each. `sx_cpl` (34,385 cells)
  was stopped in its second detailed-route pass, with 91.2 ps of setup and
  18.3 ps of hold slack after global route, and the second `sx_buf` run ran
  out of memory in detailed route at 9.1 GB. Boot `sx_regs` did not finish
  in three runs, stopped in detailed route with 464.5 ps of setup and
  26.0 ps of hold slack after global route. Client `sx_prp` (one run,
  stopped at the start of detailed route, 486.8 ps and 23.7 ps) has had no
  second run. The earlier rows laid out without the hold margin keep
  less than 10 ps of hold slack at the fast corner on boot `sx_sqf` and
  `sx_cpl` (8.2 and 5.8 ps). Detailed route took 31 to 65 minutes and 3.3
  to 5.4 GB for the units of 7,700 to 16,900 layout cells that passed, and
  98 and 155 minutes and 6.9 and 10.1 GB for client `sx_regs` (19,750 cells)
  and `sx_arb` (31,448), on two threads with two other layouts beside them.
  A release needs every unit of both builds through `make pnr`.
- Timing of the whole builds at 360 MHz is measured only on the synthesized
  netlist at the slow corner, before placement (`make sta`). No whole-build
  layout has been run. A unit laid out alone meets the paths to other units
  only through the port delays of the SDC, so the wires between units and
  the skew between the reference flop and the far-end flop of the whole
  build are not measured. One path crosses three units in a cycle: an FTL
  transfer request taken by `sx_dma` in the cycle a firmware answer of its
  slot is at the head of the answer queue holds that answer, so the path
  runs from `ftl_xfer_i` through the intake and the slot compare of `sx_dma`
  and the answer gate of the top level into `sx_adm` and the answer queue of
  `sx_regs`. `make sta` gives it +1,023.1 ps on boot (the worst path of
  `sx_adm` there). Laid out alone, each unit sees it only through the port
  delays of 30% of the period at both ends, which together give it more
  than a period.
- The boot build is 88 cells under its 90,000-cell limit. Cell counts move
  between syntheses of units whose RTL has not changed. Two client syntheses
  that differed only in one flop and one gate of `sx_cmd_field` gave `sx_prp`
  20,128 and 20,478 cells and `sx_sqf` 9,780 and 9,729. The firmware answer
  hold, which changed only `sx_dma`, `sx_regs` and the top level, moved
  client `sx_adm` from 10,119 to 10,425 cells and boot `sx_buf` from 13,984
  to 14,131, over its budget of 14,000. The count RAM change of `sx_adm`
  moved boot `sx_prp` from 10,533 to 10,667 cells. An unrelated change
  elsewhere in the tree can therefore take the boot build over its limit.
- `make gls` simulates without delays, and its Verilator run takes each
  cell from its Liberty function rather than the platform's cell models.
  The reset check from X runs with idle inputs, so a flop without reset that
  stays X only under traffic is not seen there.
- Units over their own budgets (the builds are under their limits). `sx_regs`
  keeps the firmware configuration registers and the event queue in flops,
  because `sx_cmd`, `sx_prp`, `sx_arb` and `sx_irq` read the configuration
  every cycle and the queue takes an event from each of six sources in one
  cycle. `sx_cpl` on the client keeps the per-CQ allocation tail, phase and
  list head and tail (about 1,900 flop bits) in flops, and its per-slot
  tables could be laid out in 3,072 bytes with more writers on one word,
  which is not built. `sx_arb` on boot keeps its 8-deep tables in flops,
  below the macro threshold. `sx_adm` copies the opcode, CDW10, CDW11 and
  queue base of both entry buffers into 228 flops for the hardware queue.
  The slot ownership table of `sx_dma` (256 and 64 flops with its check)
  added about 2,000 cells on the client and 560 on boot, and splitting
  `sx_dma` into its intake, flags and answer modules about 180 and 110.
  Client `sx_sqf` (20 cells over) and boot `sx_buf` (131 over) went over
  their budgets with no change to their RTL.
- The macro bytes of `sx_cmd` (7,432), `sx_cpl` (4,136) and `sx_adm` (1,472)
  on the client build are above the per-unit macro shares of the area plan
  (6,500, 3,500 and 1,024). `syn/budgets.txt` does not hold these shares and
  `make area` does not check them. The build total is under its 40 KiB.
- An FTL completion taken while a transfer request of its slot is open is
  held in `sx_dma` until the request has answered and is reported with
  event 9. A firmware answer of an admin slot waits at the head of the
  answer queue in the same case, without an event, and the answers behind
  it wait as well. A second FTL completion for a held slot is dropped
  (event 9 with bit 15), unless the requests the first one waits for have
  answered by then, in which case both reach the CQ. The assertion
  `a_no_answer_over_open_transfer` of `sx_dma` checks that a firmware
  answer is never taken while an owned request of its slot is open. It sees
  the answer only through the ownership clear that `sx_adm` reports in the
  next cycle, so an answer that `sx_adm` drops is not checked. That requests
  of a slot that was not owned (status 4) also hold the answer is checked
  by no assertion, only by the `sx_dma` testbench.
- The completion gate of `sx_dma` added about 2,100 cells to `sx_dma` on
  the client build and 1,900 on boot, and one `fakeregfile_32x46` (184
  bytes) to each. It keeps a slot copy, an entry number and two flags for
  each of the 16 contexts and its input stage in flops. The boot `sx_dma`
  is 1,478 cells over its budget.
- A Delete I/O SQ now also waits for the PRP list and SGL segment reads of
  its commands to return. The last three rounds of `delete_sq_walk` end the
  command with a list line read ahead still in flight, and fail without that
  wait. They rely on the walker reading the next list line ahead when the
  first line holds two or eight entries.
- While a fetch pick is held off or a Create I/O CQ waits for the credit
  table, BAR0 takes no write beat for up to 8 cycles. In the `sx_arb`
  testbench storm, with fast SQE returns, WREADY was low in about 45% of
  cycles on the client and 34% on boot. The 6-cycle pick bound and the
  8-cycle create bound rest on the fixed delays from BAR0 to `sx_arb`
  (2 cycles for a tail, 5 for a CQ head credit). A longer path fails
  `a_pick_wait_bound` or `a_create_wait_bound` in simulation, and nothing
  checks it in synthesis.
- The fetch rule is measured from an SQE read request, so a design that
  made no SQE read at all once a doorbell storm began would meet it.
  `doorbell_storm_tails` starts its storm at a read while entries still
  wait and fails a storm phase in which the rule never applied. Its longest
  gap on the current design is exactly the 12-cycle bound on both builds.
- SQ heads retire in global grant order, so a slow SQE read delays the head
  reports of other SQs (never their data), and a Delete I/O SQ can wait for
  other SQs' fetches queued ahead of its last one. Grants also stop while
  32 fetches stand behind the oldest SQE read still outstanding, which the
  fetch rule of `doc/interface.rst` names.
- A tail doorbell that moves back over entries whose fetch has completed (but
  whose commands have not) cannot be told from an advance and is taken as
  new entries. A move back over entries not yet fetched is detected.
- An MSI-X vector with its PBA bit set sends its message after the next
  enable, before any CQE of that enable, when the host clears the function
  mask after SHST reads 10b, or unmasks the vector or clears the function
  mask during the drain of a CC.EN clear. Its PBA bit still reads 1 after
  that release, where the interface specification clears it and drops the
  message. Only the unmask after SHST 10b is handled (`shutdown_unmask`).
  `msix_drain_unmask` and `msix_shutdown_function_mask` fail on it, and
  the stimulus and what was seen are in `dv/tests/cases/msix_drain_unmask.txt`.
- A coalescing timer message can leave up to one sweep round (65 cycles on
  the client) plus one round per collision with CQE traffic late, and a
  release from the PBA is never merged into a queued message.
- `sx_cpl` takes at most one CQE every three cycles on its write port and no
  longer one completion append every cycle. No target is affected.
- One operation per walker context is in flight, so a context gives one
  segment every five cycles for PRP list pages and small SGL blocks. Data
  blocks that span pages leave at one segment per cycle. `sx_hmb` translates
  one request at a time, so HMB read ID 53 is unused.
- The walker has three contexts on the client and two on boot, so `perf_sgl`
  over eight 512-byte data blocks fell from 4.36 and 4.33 GB/s with four
  contexts to the figures above. It has no target. Runs with PRP lists
  overlap their list reads less in the same way on both builds, and were
  not measured.
- `make formal` proves the CQE contents and position of `sx_cpl` only to 12
  cycles. At the proof size the `sx_sqf` head window holds the whole free
  list, so the slot proof does not reach the path that refills the window
  from the free-list RAM.
- The queue-protocol model leaves out the abrupt shutdown, which drains as a
  CC.EN clear does, and the other cases listed in `doc/models.rst`. It takes
  220 s on two threads (`make model`), against its five-minute limit.
- `fw_ack_cycle` checks at the top level, on both builds, that FW_STATUS[3]
  reads 1 in the cycle before BVALID of the FW_CTRL[2] write rises and 0
  from that cycle on. It places the rise of FW_STATUS[3] only between the W
  handshake of the CC write and the cycle after its B, because SHST is seen
  only through BAR0 reads, whose sampling cycle the interface does not give.
  So the rule that FW_STATUS[3] rises in the cycle SHST becomes 01b is not
  checked to the cycle.
- An Abort matches by SQID and CID only. When its target completed before
  the Abort was checked, one later command with that CID on that SQ can
  complete with Command Abort Requested.
- The interface specification does not say when an Abort is checked. While
  the FTL held its command ready low with the request of one Abort waiting,
  a second Abort did not end a command queued behind an offered descriptor.
  The command was sent and the FTL ended it, with the same statuses
  (`abort_offered`, round 1). Nor does it say whether a command of an SQ
  being deleted can still be sent. In `delete_sq_states` one command queued
  behind the offered one was sent ahead of the abort-SQ request and ended by
  the FTL with the SQ Deletion status.
