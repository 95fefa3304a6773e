# Sanxenxo-NVMe

Sanxenxo-NVMe is an NVMe host-interface controller in SystemVerilog. It sits between the AXI4 ports of a PCIe endpoint and the flash side of a
DRAM-less SSD controller. The host rings doorbells through BAR0, and the block
fetches and checks submission entries, hands commands to the flash translation
layer (FTL), moves data between host memory and the controller's data SRAM on
the FTL's request, and posts completions and MSI-X messages. Two builds come
from one configuration struct:

- client: 256-bit AXI, 64 I/O queue pairs, 256 commands, SGL and HMB, and
  SR-IOV with a physical function and seven virtual functions;
- boot: 128-bit AXI, 8 I/O queue pairs, 64 commands, PRP only, one function.

The tree holds release 1.0 and the SR-IOV of the client build, whose boot
build changes only by the bus master enable rule. They become release 1.1
once every unit has been laid out on the present RTL (Known issues).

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

- BAR0 registers, doorbells with the CAP.DSTRD stride, and the MSI-X table and
  PBA. A fire is merged into a queued message of the same vector.
- Interrupt coalescing by threshold and time per vector, with per-vector
  coalescing disable and a flush of aggregated vectors at shutdown.
- Round robin and weighted round robin with an urgent class and arbitration
  burst. SQEs are fetched in batches of up to 8 under 16 fetch tags. The
  reads of one SQ share a read ID, so they return in order, reads of
  different SQs return in any order and interleaved, and the SQ head moves
  past each entry as it arrives.
  Doorbell traffic cannot starve fetching, because BAR0 write beats are held
  while a fetch pick waits (at most 6 cycles for the pick, 8 for the beats).
- Invalid doorbell writes (missing queue, value past the size, an SQ tail that
  moves back over submitted entries, a CQ head outside the posted entries) are
  ignored and reported to firmware.
- Streaming SQE parser with per-tag partial state and a 192-bit command table
  entry per slot. Read, write, flush, write zeroes and dataset management are
  checked, and field, namespace and LBA-range errors complete locally.
- Create and Delete I/O CQ and SQ and Abort in hardware. Every other admin
  command goes through a two-entry firmware mailbox.
- PRP1, PRP2 and chained PRP lists, and on the client build SGL data block,
  bit bucket, segment and last segment descriptors. Lists are walked on demand
  through a small prefetch buffer by three walker contexts (boot: two).
- Host Memory Buffer (client build): descriptor list from firmware and an
  8-entry descriptor cache on its own read class.
- Transfer splitting at 4 KiB, MPS and MRRS, with 32 host data reads in flight
  in a 16 KiB reorder buffer and byte-lane alignment both ways. Each transfer
  request gets one answer, after its last write response. A request for a
  slot that its sender does not own is refused with no walk and no host
  access.
- Per-CQ pending lists, CQE build with the phase tag across wraps, CQ head
  doorbell checks and CQ credits. An MSI-X message follows the CQEs it
  signals.
- CC.EN clear, normal and abrupt shutdown and function-level reset, with an
  ordered drain of up to 256 commands in flight and no host access after
  CSTS.RDY falls or CSTS.SHST reads 10b. A shutdown requested with CC.EN or
  while disabled follows the NVMe rules for CC.SHN and CSTS.SHST.
- SR-IOV (client build): the PF and seven VFs are NVMe controllers of their
  own, each with its BAR0 registers, admin queues, enable, shutdown and FLR.
  Firmware gives each function a range of the 64 I/O queue pairs and 72 MSI-X
  vectors, and attaches namespaces to functions. Every host request carries
  its function in AxUSER. Functions take fetch grants in turn, and Abort and
  AER park limits, coalescing settings and event-queue entries are per
  function. A drain of one function (CC.EN clear, abrupt shutdown, VF FLR or a
  fatal error) leaves the others running, and a PF FLR drains them all.
- A host request of a function whose bus master enable is low is never
  issued. It makes a fatal error of that function, which is drained, on both
  builds.

## Using it

Simulation uses Verilator 5.052, lint also slang, elaboration Yosys with
`read_slang`, and `make synth`, `make sta`, `make gls` and `make pnr` the
OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

```
make lint      # Verilator -Wall and slang on both builds
make test      # unit testbenches and the top-level harness on both builds
make coverage  # line, branch and cover-point figures of the last make test
make elab      # Yosys: no latch, loop, undriven or multiply driven net, no FTL same-cycle path
make model     # Murphi models of the queue protocol and the completion pipeline
make formal    # SymbiYosys proofs of slot ownership, exactly-once completion and function drain ends
make mutants   # the one-line RTL mutants of dv/mutants/mutants.tsv against their tests
make perf      # the use cases' 20,000 commands per direction on both builds
make synth     # synthesis of both builds, cells and flops per unit against the cell limits
make area      # the per-unit table of the last synthesis, against syn/budgets.txt
make sta       # setup slack per unit on the synthesized netlist, slow corner
make gls       # one harness test and a reset check from X on both netlists
make pnr       # layout of every unit of both builds alone, each with its pass check
```

`BUILD` is `client` (the default) or `boot`, and `make synth` and `make pnr`
take both builds unless it is given. `TOP` names one unit for `make synth`,
`make area`, `make sta` and `make pnr` (default `sx_nvme`, the whole build).
`make pnr` lays out one unit at a time and writes each unit's output to
`build/pnr/<unit>_<build>.log`, because a whole build does not fit one layout
run in 24 GiB (Layout results).
`NUM_CORES` sets the threads of the flow (the number of cores), and `JOBS` how many simulations,
proofs and mutant builds run side by side (2). CI runs `.ci/run`, which calls
`make lint elab`, then `make test formal mutants` side by side with
`JOBS` set to the number of cores, and then `make coverage`. `make perf`
takes about 30 minutes and `make gls` builds a
large Verilator model of each netlist, so both stay out of CI.

## Measured results

Cycle counts are at the 360 MHz clock. Host reads in the throughput runs
return after 300 to 600 cycles, reordered across IDs, and the FTL model
answers with zero wait.

| measure | target | client | boot | measured by |
|---|---|---|---|---|
| SQ doorbell to SQE read request, idle, 1 and 8 entries | 12 cycles | 8, 8 | 8, 8 | `make test` (`lat_idle`) |
| longest SQE read gap, a BAR0 doorbell in every cycle | 12 cycles | 9 | 12 | `make test` (`doorbell_storm`) |
| same, SQ tail doorbells in every cycle | 12 cycles | 12 | 12 | `make test` (`doorbell_storm_tails`) |
| Create I/O CQ under a CQ head doorbell in every cycle, over idle latency | 20 and 28 cycles | 1 and 8 | 1 and 8 | `make test` (`create_cq_head_storm`) |
| FTL completion to CQE write request, idle | 16 cycles | 9 | 9 | `make test` (`lat_idle`) |
| 4 KiB reads / writes, 4 queues at depth 64, PRP, 2,000 commands | 6.5 / 6.0 GB/s client, 3.9 boot | 9.63 / 7.94 | 5.24 / 5.33 | `make test` (`perf_4k`) |
| same, the PF and three VFs at one queue each, sum and smallest share of a function | 6.5 / 6.0 GB/s, 20% | 9.62 / 7.98, 23.8% / 23.7% | | `make test` (`sriov_perf_4k`) |
| same, SGL1 data block | 6.5 / 6.0 GB/s, client | 9.61 / 7.90 | | `make test` (`perf_sgl`) |
| same, eight 512-byte SGL data blocks in one segment | none | 3.32 / 3.33 | | `make test` (`perf_sgl`) |
| 4 KiB reads / writes, PRP, 20,000 commands (8) | 6.5 / 6.0 GB/s client, 3.9 boot | 9.64 / 7.96 | 5.25 / 5.34 | `make perf` |
| same, SGL1 data block | 6.5 / 6.0 GB/s, client | 9.64 / 7.97 | | `make perf` |
| same, eight 512-byte SGL data blocks | none | 3.38 / 3.35 | | `make perf` |
| 512-byte reads, 16 queues at depth 32 (boot: 8), cycles per command | 100 | 22.8 | 39.7 | `make test` (`perf_small`) |
| same, the 16 queues over four functions | 100 | 22.8 | | `make test` (`sriov_perf_small`) |
| SQ doorbell to SQE read / FTL completion to CQE write, idle, every function | 12 / 16 cycles | 8 / 9 | | `make test` (`sriov_latency`) |
| longest SQE read gap in both storms, doorbells over eight functions | 12 cycles | 11, 12 | | `make test` (`sriov_latency`) |
| PF and three VFs, 4 KiB reads / writes, 20,000 commands, sum and smallest share (8) | 6.5 / 6.0 GB/s, 20% | 9.64 / 7.98, 24.7% / 24.5% | | `make perf` |
| cells without RAM macros (10) | 200,000 / 90,000 | 196,905 | 87,673 | `make synth` |
| SRAM in RAM macros, at full macro capacity | 40 KiB | 40,512 bytes | 26,768 bytes | `make synth` |
| worst / total negative setup slack, synthesized netlist, slow corner (10) | 0 ps | +338.4 / 0 ps | +533.0 / 0 ps | `make sta` |
| `rw_multi` and reset from X on the synthesized netlist, release 1.0 RTL (1) | pass | pass | pass | `make gls` |
| same, function build RTL, commit 49fa974 | pass | `rw_multi` failed, reset check passed | `rw_multi` failed, reset check passed | `make gls` |
| same, commit 1a9a974 (9) | pass | pass | pass | `make gls` |
| same, commit f404f1b, the present RTL (11) | pass | pass | pass | `make gls` |
| unit layouts passing, release 1.0 RTL | all | 12 of 12 | 11 of 11 | `make pnr TOP=<unit> BUILD=<build>` |
| unit layouts passing on the present RTL (7) | all | 10 of 12 | 11 of 11 | `make pnr` |
| RTL line / branch coverage, both builds and unit runs merged | 90% | 96.2% (4,669 of 4,853) / 95.3% (7,145 of 7,500) (12) | | `make coverage` |
| cover points of the test plan | all | 57 of 57 (12) | | `make coverage` |
| one-line RTL mutants (deliberate test bugs) | all killed | 53 killed, 2 proved equivalent, of 55 (12) | | `make mutants` |
| slot ownership (`sx_sqf`), exactly-once completion (`sx_cpl`), function drain end (`sx_ctl` with `sx_sqf`), two functions | proved | all three unbounded (k-induction), drain end also to 16 steps by bounded check (12) | | `make formal` |
| queue-protocol model `sx_queue.m` / completion-pipeline model `sx_cpl_pipe.m` | no error | 2,409,705 / 36,936 states, no error | | `make model` |
| function-drain model `sx_fn_drain.m` | no error | 1,029,197 states, no error | | `make model` |
| CI on a clean clone, 8 cores | 30 minutes | 1,500 s, passed, with nothing beside it (12); 1,589 s, passed (6) | | `.ci/run` |

1. On commit 6d52902, whose RTL is that of release 1.0: `rw_multi` (seed 1
   on the client, 3 on boot) and the reset check from X on both netlists.
6. One `.ci/run` on a clean clone of commit 67e54b1 with `JOBS` at 8, an
   empty HOME and nothing else running: lint, elaboration, 495 test runs, 9
   proofs, 54 mutant rows and coverage passed.
7. Each run once with the present set-up, on RTL with the logic of the
   present tree for its unit (Layout results). The other units changed after
   their last layout, which passed, and were not laid out again.
8. One `make perf` on commit 6552b56, before the `sx_adm` answer mend:
   479 s for client PRP, 1,704 s for SGL, 211 s for boot and 523 s for the
   PF and three VFs, two runs side by side with unit layouts beside them.
9. One `make gls` with the netlists of the `make synth` of commit 1a9a974,
   before the area cuts of `sx_regs`, `sx_sqf`, `sx_cpl`, `sx_irq` and
   `sx_ctl`: `rw_multi` (seed 1 on the client, 3 on boot) and the reset check from X on both netlists, in 31
   minutes for both builds with four unit layouts beside it.
10. One `make synth` and `make sta` of each build on commit f404f1b, whose
   RTL is that of the present tree.
11. One `make gls` with the netlists of the `make synth` of note 10:
   `rw_multi` (seed 1 on the client, 3 on boot) and the reset check from X
   on both netlists, in 13 minutes and at most 5.1 GB for both builds, with
   a unit layout and a mutant run beside it for its first 8 minutes.
12. One `.ci/run` on a clean clone of commit 0bb1efd, whose RTL is that of
   the present tree, with `JOBS` at 8, an empty HOME and nothing else
   running: lint, elaboration, 497 test runs, 9 proofs, 55 mutant rows and
   coverage passed in 1,500 s.

The figures of `make test` are from the `.ci/run` of note 12. A row
over several seeds gives the worst. The `make perf` rows (note 8) predate the
shared SQE read IDs, the SQ head per entry, the area cuts of `sx_cpl`,
`sx_ctl`, `sx_hmb`, `sx_regs`, `sx_sqf` and `sx_irq` and the Abort DW0 mend
of `sx_adm`, and were not run again. NVMe writes stay below reads in the
throughput rows because the FTL model places SRAM buffers up to 63 bytes
off a beat. A piece that ends at a 4 KiB SRAM
boundary then ends inside a host beat, and its last bytes take narrow reads
that each hold a reorder slot for a full read latency.

`lat_idle`, `perf_small`, `doorbell_storm`, `perf_4k`, and on the client
build `perf_sgl`, fail when a figure misses its target. The boot target is
the 3.9 GB/s raw rate of Gen4 x2, which the boot 4 KiB reads and writes
exceed at 5.24 / 5.33 GB/s in `perf_4k` and 5.25 / 5.34 GB/s in `make perf`.

## Layout results

The first table is of the release 1.0 RTL. The second gives the units laid
out again after the functions were added.

The whole builds do not fit one layout run on a 24 GiB machine, so each unit
is laid out alone from the same `syn/config.mk` and `syn/constraint.sdc`
(`doc/signoff.rst` gives the method). Each row is one run on the RTL of release
1.0. Cells include the buffers of the layout and exclude RAM macros and
fillers. Slack is in ps, worst / total negative, at the slow (WC) and fast
(BC) corners.

| unit | build | cells | core area (µm²) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC violations | measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `sx_regs` | client | 17,671 | 7,019.2 | 42.9% | 113.0 / 0 | 28.4 / 0 | 609.0 / 0 | 30.6 / 0 | 0 | 0 | `make pnr TOP=sx_regs BUILD=client` |
| `sx_ctl` | client | 294 (a) | 71.0 | 46.7% | 1,111.2 / 0 | 35.2 / 0 | 1,111.2 / 0 | 40.4 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=client` |
| `sx_arb` | client | 31,448 | 10,532.3 | 42.2% | 95.0 / 0 | 34.6 / 0 | 635.9 / 0 | 31.3 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=client` |
| `sx_sqf` | client | 11,745 | 4,393.7 | 44.2% | 521.1 / 0 | 37.5 / 0 | 968.0 / 0 | 26.8 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=client` |
| `sx_cmd` | client | 10,816 | 10,207.9 | 42.2% | 454.5 / 0 | 42.3 / 0 | 811.2 / 0 | 22.3 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=client` |
| `sx_adm` | client | 11,446 | 5,134.9 | 43.2% | 397.3 / 0 | 39.0 / 0 | 760.0 / 0 | 26.3 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=client` |
| `sx_prp` | client | 24,082 | 8,651.8 | 42.5% | 518.6 / 0 | 52.2 / 0 | 962.4 / 0 | 19.8 / 0 | 0 | 0 | `make pnr TOP=sx_prp BUILD=client` |
| `sx_hmb` | client | 4,158 (a) | 1,733.4 | 42.6% | 350.4 / 0 | 44.8 / 0 | 757.3 / 0 | 30.0 / 0 | 0 | 0 | `make pnr TOP=sx_hmb BUILD=client` |
| `sx_dma` | client | 21,610 | 6,609.2 | 46.3% | 564.8 / 0 | 36.1 / 0 | 860.3 / 0 | 21.2 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=client` |
| `sx_buf` | client | 21,812 | 23,066.0 | 41.1% | 554.1 / 0 | 54.9 / 0 | 856.1 / 0 | 30.1 / 0 | 0 | 0 | `make pnr TOP=sx_buf BUILD=client` |
| `sx_cpl` | client | 37,444 | 14,795.1 | 41.6% | 107.0 / 0 | 51.6 / 0 | 645.4 / 0 | 36.8 / 0 | 0 | 0 | `make pnr TOP=sx_cpl BUILD=client` |
| `sx_irq` | client | 3,549 (a) | 1,218.8 | 44.5% | 918.2 / 0 | 33.7 / 0 | 1,025.2 / 0 | 27.4 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=client` |
| `sx_regs` | boot | 12,044 | 4,901.5 | 43.3% | 409.7 / 0 | 23.6 / 0 | 879.4 / 0 | 19.4 / 0 | 0 | 0 | `make pnr TOP=sx_regs BUILD=boot` |
| `sx_ctl` | boot | 289 (a) | 67.8 | 47.8% | 1,111.2 / 0 | 38.2 / 0 | 1,111.2 / 0 | 37.9 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=boot` |
| `sx_arb` | boot | 11,200 | 3,509.1 | 42.5% | 174.3 / 0 | 38.7 / 0 | 835.7 / 0 | 36.3 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=boot` |
| `sx_sqf` | boot | 7,680 (a) | 2,957.0 | 43.7% | 523.8 / 0 | 50.8 / 0 | 993.3 / 0 | 8.2 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=boot` |
| `sx_cmd` | boot | 9,566 | 6,495.5 | 42.8% | 623.9 / 0 | 43.1 / 0 | 890.9 / 0 | 11.6 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=boot` |
| `sx_adm` | boot | 6,922 | 2,812.0 | 43.3% | 517.7 / 0 | 39.8 / 0 | 849.8 / 0 | 19.2 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=boot` |
| `sx_prp` | boot | 12,565 | 4,758.9 | 42.8% | 896.7 / 0 | 33.4 / 0 | 1,007.7 / 0 | 9.7 / 0 | 0 | 0 | `make pnr TOP=sx_prp BUILD=boot` |
| `sx_dma` | boot | 16,560 | 5,557.2 | 45.1% | 632.8 / 0 | 37.5 / 0 | 896.3 / 0 | 15.8 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=boot` |
| `sx_buf` | boot | 17,188 | 20,123.7 | 41.8% | 542.6 / 0 | 44.8 / 0 | 848.6 / 0 | 35.5 / 0 | 0 | 0 | `make pnr TOP=sx_buf BUILD=boot` |
| `sx_cpl` | boot | 10,057 (a) | 4,758.9 | 42.5% | 271.8 / 0 | 39.8 / 0 | 723.8 / 0 | 5.8 / 0 | 0 | 0 | `make pnr TOP=sx_cpl BUILD=boot` |
| `sx_irq` | boot | 1,786 (a) | 759.9 | 44.7% | 913.5 / 0 | 44.5 / 0 | 1,023.2 / 0 | 29.0 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=boot` |

(a) Laid out without the 20 ps hold margin of `syn/config.mk`, on the same
unit RTL, and for client `sx_hmb` and boot `sx_sqf` also with the stock
clock-tree clustering. Every other row uses the present set-up.

Client `sx_cpl` and `sx_buf` passed in their third run, client `sx_prp` in
its second and boot `sx_regs` in its fourth. The earlier runs were stopped
for time or memory, and `doc/signoff.rst` lists them.

Layouts of the function build, each one run with the present set-up. The
RTL of each unit at the commit of its row has the logic of the present tree,
except in the rows marked (b): those units were cut for area after their
layout and have not been laid out again (Known issues). Before the area
cuts, boot `sx_regs`, `sx_ctl` and `sx_arb` were laid out again on commit
34a0de3 by `make pnr BUILD=boot` and gave exactly the figures of their
earlier rows, so the flow repeats a result on the same RTL. Detailed route of client
`sx_regs` started from the saved global route of a run that had run out of
memory, and that of both `sx_cpl` builds from the saved global route of a run
stopped in detailed route, each on the same RTL and set-up.

| unit | build | commit | cells | core area (µm²) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC violations | measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `sx_regs` | client | 9370f31 | 41,651 (b) | 14,274.3 | 42.8% | 7.7 / 0 | 38.1 / 0 | 580.5 / 0 | 32.4 / 0 | 0 | 0 | `make pnr TOP=sx_regs BUILD=client` |
| `sx_ctl` | client | 12e10da | 2,223 | 545.4 | 46.6% | 1,111.2 / 0 | 48.7 / 0 | 1,111.2 / 0 | 37.1 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=client` |
| `sx_arb` | client | 69fbbe1 | 40,015 | 13,242.0 | 43.1% | 12.2 / 0 | 37.8 / 0 | 712.0 / 0 | 36.5 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=client` |
| `sx_sqf` | client | 12e10da | 12,120 | 4,644.1 | 43.3% | 290.3 / 0 | 31.1 / 0 | 885.4 / 0 | 25.7 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=client` |
| `sx_cmd` | client | 69fbbe1 | 11,268 | 10,213.3 | 42.2% | 631.3 / 0 | 42.5 / 0 | 881.9 / 0 | 18.6 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=client` |
| `sx_adm` | client | f404f1b | 14,442 | 6,670.8 | 43.0% | 303.0 / 0 | 61.3 / 0 | 730.2 / 0 | 32.2 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=client` |
| `sx_prp` | client | 69fbbe1 | 24,625 | 8,782.9 | 42.4% | 433.6 / 0 | 45.5 / 0 | 929.4 / 0 | 22.3 / 0 | 0 | 0 | `make pnr TOP=sx_prp BUILD=client` |
| `sx_hmb` | client | 54bdd92 | 4,168 | 1,737.9 | 42.7% | 317.7 / 0 | 41.1 / 0 | 745.0 / 0 | 29.4 / 0 | 0 | 0 | `make pnr TOP=sx_hmb BUILD=client` |
| `sx_dma` | client | 69fbbe1 | 25,197 | 8,899.6 | 44.3% | 351.5 / 0 | 36.7 / 0 | 801.5 / 0 | 23.6 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=client` |
| `sx_buf` | client | 69fbbe1 | 23,018 | 23,362.2 | 41.2% | 571.7 / 0 | 50.6 / 0 | 863.1 / 0 | 13.0 / 0 | 0 | 0 | `make pnr TOP=sx_buf BUILD=client` |
| `sx_cpl` | client | 1a9a974 | 34,059 (b) | 14,716.4 | 41.8% | 316.7 / 0 | 52.6 / 0 | 719.6 / 0 | 26.2 / 0 | 0 | 0 | `make pnr TOP=sx_cpl BUILD=client` |
| `sx_irq` | client | 12e10da | 5,650 | 1,939.3 | 45.4% | 176.4 / 0 | 39.6 / 0 | 1,035.6 / 0 | 27.1 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=client` |
| `sx_regs` | boot | ded802f | 12,677 | 4,985.1 | 43.5% | 558.1 / 0 | 41.2 / 0 | 864.7 / 0 | 22.9 / 0 | 0 | 0 | `make pnr TOP=sx_regs BUILD=boot` |
| `sx_ctl` | boot | 12e10da | 285 | 71.0 | 47.8% | 1,111.2 / 0 | 37.9 / 0 | 1,111.2 / 0 | 37.2 / 0 | 0 | 0 | `make pnr TOP=sx_ctl BUILD=boot` |
| `sx_arb` | boot | 1a843d4 | 11,096 | 3,505.9 | 42.6% | 328.1 / 0 | 37.2 / 0 | 911.9 / 0 | 36.1 / 0 | 0 | 0 | `make pnr TOP=sx_arb BUILD=boot` |
| `sx_sqf` | boot | 12e10da | 7,655 | 2,954.0 | 42.7% | 248.8 / 0 | 38.5 / 0 | 897.1 / 0 | 22.7 / 0 | 0 | 0 | `make pnr TOP=sx_sqf BUILD=boot` |
| `sx_cmd` | boot | 69fbbe1 | 9,070 | 6,275.5 | 42.6% | 585.5 / 0 | 62.6 / 0 | 869.4 / 0 | 22.1 / 0 | 0 | 0 | `make pnr TOP=sx_cmd BUILD=boot` |
| `sx_adm` | boot | f404f1b | 7,081 | 2,872.4 | 43.9% | 439.7 / 0 | 45.5 / 0 | 813.9 / 0 | 14.1 / 0 | 0 | 0 | `make pnr TOP=sx_adm BUILD=boot` |
| `sx_prp` | boot | 69fbbe1 | 12,697 | 4,781.3 | 42.9% | 875.0 / 0 | 37.4 / 0 | 997.8 / 0 | 21.9 / 0 | 0 | 0 | `make pnr TOP=sx_prp BUILD=boot` |
| `sx_dma` | boot | 69fbbe1 | 17,224 | 5,772.6 | 45.0% | 333.5 / 0 | 43.0 / 0 | 857.2 / 0 | 17.1 / 0 | 0 | 0 | `make pnr TOP=sx_dma BUILD=boot` |
| `sx_buf` | boot | 69fbbe1 | 16,689 | 20,123.7 | 41.6% | 465.3 / 0 | 42.0 / 0 | 818.1 / 0 | 28.3 / 0 | 0 | 0 | `make pnr TOP=sx_buf BUILD=boot` |
| `sx_cpl` | boot | dfe5d05 | 9,882 | 4,758.9 | 42.6% | 345.6 / 0 | 44.5 / 0 | 765.5 / 0 | 18.2 / 0 | 0 | 0 | `make pnr TOP=sx_cpl BUILD=boot` |
| `sx_irq` | boot | 12e10da | 1,698 | 734.8 | 45.5% | 913.2 / 0 | 41.9 / 0 | 1,024.4 / 0 | 29.7 / 0 | 0 | 0 | `make pnr TOP=sx_irq BUILD=boot` |

## Known issues

`make test` passes on both builds with no run listed as a known failure.

- Eight client units and six boot units are over their unit budgets in
  `make synth` of commit f404f1b (`doc/signoff.rst` gives the reasons),
  although both builds are under their cell limits. The client build has
  3,095 cells of room and 448 bytes of macro room. The functions added about
  37,000 cells against the 25,000 planned, mostly in `sx_regs` (the merging
  event queue, about 7,500 cells, per-function registers and the owner of
  each vector), `sx_arb` (admin queues and the two-level pick) and `sx_cpl`.
- Client `sx_regs` and `sx_cpl` were not laid out after their area cuts, so
  `make pnr` is not shown to pass on the present client RTL. The detailed route of client `sx_regs` was killed
  for lack of memory at 13.5 GB in its second optimization pass, beside
  other layouts and builds, and client `sx_cpl` was stopped before detailed
  route to leave it room. Their last layouts passed (Layout results), client
  `sx_regs` with 7.7 ps and client `sx_arb` with 12.2 ps of setup slack at
  the slow corner.
- On a 24 GiB machine the detailed route of client `sx_regs`, `sx_arb` or
  `sx_cpl` (11 to 14 GB) must run with at most one small layout beside it,
  which is why `make pnr` lays out one unit at a time. `make elab` of the
  client build also takes about 12.5 GB.
- Until a function's drain begins, a few cycles after its bus master enable
  error, requests of other functions can wait behind its blocked request in a
  source queue (the data hold register, `sx_buf` staging, the SQE, list, CQE
  and MSI-X queues). The AR stage and the write mux never hold one.
- A Delete I/O SQ waiting for its entries to be fetched and its commands to
  end still holds the hardware admin engine for a second Delete, or a command
  of its own function, behind it. Other functions' commands pass it only from
  the engine's field register. The fetches need CQ credit, so a host that
  leaves the deleted SQ's CQ full holds the engine for as long as it does so.
- On the client build a park that arrives in the cycle before the answer of
  its slot is taken is ignored, one cycle earlier than the firmware register
  rules allow.
- Events 6 and 9 carry function 0, and `fn_active` of `sx_irq` is a
  per-function flag that can stay high after its vectors have disarmed, so a
  drain can wait for the next flag clear.
- A FN_QUEUES or FN_VECTORS write holds its B response while its range is
  checked against one other function per cycle (8 cycles on the client), and
  a taken FN_VECTORS write also for the 72-cycle sweep that resets joining
  vectors.
- A fatal error of the PF while it is disabled is dropped and starts no
  drain, so an HMB descriptor read held by bus master enable low is not
  discarded, and HMB transfers of VF commands wait until bus master enable
  returns.
- The `sx_adm` scan that releases a drained function's admin slots (and now
  clears their ownership in `sx_dma`) is not cut short when the drain ends,
  and the drain does not wait for it. A function enabled again within about
  512 cycles, whose firmware holds a new admin slot before the scan reaches
  it, could have that live slot released, which `a_release_not_set` in
  `sx_dma` would flag. No run has shown it, and it was found by reading.
- After the clear of any function, hardware admin commands of every function
  wait until the created-queue walks of the cleared functions end, up to 64
  cycles, so that a queue moved to a new owner is never seen as created.
- On the client build a message read of the MSI-X table waits while a table
  write is registered, and a BAR0 read beat is not issued in the decode cycle
  of a table write, so both can lose a cycle.
- The function-drain proof takes the activity of `sx_dma`, `sx_irq` and
  `sx_regs` as free inputs, so it shows that a drain ends only when its
  function holds no slot, but not that the drain waits for those units or
  that it ends at all.
- The cover-point monitors see a drain end only at the next CSTS read and
  count no fatal drain as a drain start, so `cover_two_function_drains` is
  hit by `sriov_two_drains` alone.
- A data read ends at a beat boundary or is one narrow beat, so the tail of
  a piece past its last beat boundary takes one narrow read per set bit of
  its length (up to five on the client, four on boot), and a piece that
  starts and ends inside one beat up to two per bit (eight for 30 bytes at
  lane 1 on the client). Pieces end at every host segment end and at every
  4 KiB block of the data SRAM, because the splitter cuts host reads there
  rather than letting `sx_buf` write a piece across the block as two SRAM
  bursts. Each narrow read holds a reorder slot for a whole read latency,
  which costs the client 4 KiB writes of `perf_4k` about a sixth of their
  rate.
- One RAM output is used before a register, against the design rule: the
  slot-function word of the `sx_adm` drain scan (`scan_hit`) reaches the
  release and answer handshakes. The unit layouts of `sx_adm` meet timing
  with it.
- Found by reading and not yet measured on a layout: one cycle of the
  `sx_dma_piece` splitter chains about five carry chains from a context RAM
  output to the address adds, and the commit of the `sx_arb` batch stage now
  reads the pick through the doorbell mux and a 72-way decode.
- Found by reading, not mended: no assertion checks that a Delete I/O SQ
  leaves its fetch wait only once its SQ has no entry left to fetch, and the
  4-cycle grant lag of `sx_adm_queue` follows the `sx_arb` pipeline depth
  without a check.
- An SQ whose first SQE read the endpoint holds can gather every fetch tag,
  because each later read of that SQ keeps its tag until its data, which
  comes after the held read. SQs of other functions then wait for a tag until
  that read returns (DR-91 of the design review). A cap on the reads of one
  SQ would need a change to `sx_arb`.
- The reference model takes the completion of a command answered by
  firmware, or ended by an Abort answer, as the arrival of its own entry, so
  its bound on the SQ head in those CQEs is weaker than the interface allows.
  No test checks that the head moves past an entry read with an error
  response, or that a read discarded in a drain moves no head, and the read-ID
  check counts a read as in flight through the cycle of its last beat.
- `delete_sq_abort_dnr` does not close the PRP list pages of the aborted
  transfers, so a list read for one of them would not be seen there, and the
  reference model does not check that the block passes the FTL's own DNR
  through unchanged.
- A normal shutdown stops fetching, so a Delete I/O SQ waiting for entries
  still to be fetched completes without them, and those entries get no CQE,
  like the unfetched entries of every other SQ at that shutdown.
- At the top level the withdrawal of a waiting Abort request at a drain and
  a park written in the cycle its slot is released are seen only through the
  assertions `a_req_held` and `a_park_entry_held`, because neither changes
  what the ports show. On the client build `park_release_race` does not
  reach the release cycle of the parked slot, and the `sx_adm` testbench
  covers that case.
- Boot `dv/unit/dma` seeds 6, 9, 10, 12, 13, 18 and 20, which CI does not run,
  fail the testbench's own check that the write owner queue filled once.
  Seeds 6 and 9 fail the same way before the `rpiece` fix.
- `dv/unit/buf` seed 6 on the client build, which CI does not run, fails the
  testbench's check that a write drain of one function skips no waiting
  piece. It was seen on the tree before the area cuts, which left `sx_buf`
  unchanged, and its cause was not looked into.

- The R channel of BAR0 can leave one idle cycle after a cycle of RREADY low, because the read queue keeps one head register in front of its RAM.
- A hardware admin command (Create or Delete I/O queue, Abort) can wait for firmware reads of MBX_SQE, because the mailbox has priority on the read port of the admin entry RAM.
- An Abort past the I/O queue count waits for the check of an earlier Abort, because hardware admin commands are checked one at a time, so a stalled FTL command port can delay it (`abort_past_behind_full`).
- `abort_offered` and `delete_sq_states` accept both orders the interface allows between an Abort or a Delete I/O SQ and a command waiting to be sent, but each round has only shown one of them.
- `admin_answer_take` finds the take cycle of a firmware answer and its CQE latency from its own timing runs, so an error common to both would not be seen.
- Seven rows of the release 1.0 layout table are not from the present set-up. Those units were laid out again with it on the function build RTL, and client `sx_cmd` then kept only 7.4 ps of hold slack at the fast corner.
- Whole-build timing is measured only before placement (`make sta`, without recovery and removal), because no whole-build layout has been run. Wires and clock skew between units are not measured.
- `make gls` has no delays, its Verilator run takes each cell from its Liberty function, and its reset check runs with idle inputs, so a flop that stays X only under traffic is not seen.
- The client macro bytes of `sx_cmd`, `sx_cpl` and `sx_adm` exceed the per-unit macro shares of the design review, because `make area` checks only the build total.
- A second FTL completion for a slot whose first completion is held in `sx_dma` is dropped and reported (event 9 with bit 15), unless the requests the first one waits for have answered by then.
- A firmware answer held over an open transfer request of its slot also holds every answer behind it and raises no event, because it waits at the head of the answer queue.
- `a_no_answer_over_open_transfer` does not see a firmware answer that `sx_adm` drops, and no assertion checks that an unowned request (status 4) holds the answer, because the check sees the answer only through the ownership clear. The `sx_dma` testbench checks the second case.
- The last three rounds of `delete_sq_walk` need the walker to read the next list line ahead, so a change to the read-ahead can leave the Delete's wait for list reads untested.
- BAR0 takes no write beat for up to 8 cycles while a pick or a Create I/O CQ waits, so WREADY was low in about 45% of storm cycles on the client and 34% on boot (`sx_arb` testbench).
- The 6-cycle pick and 8-cycle create bounds hold only for the fixed delays from BAR0 to `sx_arb`, because a longer path fails `a_pick_wait_bound` or `a_create_wait_bound` in simulation and nothing checks it in synthesis.
- The fetch rule is measured from an SQE read request, so a design that stopped reading in a storm would meet it. `doorbell_storm_tails` fails a storm phase in which the rule never applied. `doorbell_storm_tails` on both builds, `doorbell_storm` on boot and one of the two storms of `sriov_latency` reach the 12-cycle bound exactly.
- A tail doorbell that moves back over fetched but uncompleted entries is taken as new entries, because it cannot be told from an advance.
- A coalescing timer message can be up to one sweep round (72 cycles on the client) late, plus one round per collision with CQE traffic, because the timers are swept. A release from the PBA is never merged into a queued message.
- `sx_cpl` takes at most one CQE every three cycles on its write port, because a CQE is read, captured and offered. No target is affected.
- A walker context gives one segment every five cycles for PRP list pages and small SGL blocks, because it has one operation in flight, and `sx_hmb` translates one request at a time (HMB read ID 53 is unused).
- With three walker contexts (boot: two), transfers over PRP lists overlap their list reads less, and their throughput was not measured.
- 20 of the 46 drawn mutant rows are control, fewer than the half that was drawn, because nine of the twelve drawn rows that left the table were control rows. The eight rows left of those chosen on earlier repaired lines add 3 control rows. Three of the six rows drawn on the shared SQE read IDs fall in the induction invariants of `sx_sqf`, which the draw takes for logic, and one of them (`m67`) can only weaken a check, so it is proved equivalent.
- No test of the client build makes a firmware park meet the drain scan's release of the same slot, not even `park_release_spread`, so mutant `m62` is killed only by the boot builds of `park_release_race` and `dv/unit/adm`.
- The repaired CQE and data AWADDR lines are plain casts with no mutant row, so only the address checks of the testbench guard them.
- The time of `.ci/run` depends on the machine. The run of note 6 took
  1,589 s, while an earlier run of the same targets on commit 2816533, on
  another 8-core machine, took 3,187 s, with each Verilator build of the
  client `sx_arb` unit testbench at 1,280 to 1,460 s against 79 s here.
- `make formal` proves the CQE contents and position of `sx_cpl` only to 12 steps, because the induction step gave no answer.
- The `sx_sqf` slot proof does not reach the refill of the head window from the free-list RAM, because at the proof size the window holds the whole free list.
- The queue-protocol model leaves out the abrupt shutdown, which drains as a CC.EN clear does, the deletion of SQ 1 and the other cases listed in the protocol models note. It takes 153 s on two threads, 89 s of it in a liveness pass that runs on one thread, against its five-minute limit.
- `fw_ack_cycle` does not check that FW_STATUS[3] rises in the cycle SHST becomes 01b, because SHST is seen only through BAR0 reads.
- An Abort whose target completed before the check can end a later command with the same CID on that SQ, because matching is by SQID and CID only.
- A target whose SQE arrives after its Abort's can be sent to the FTL after the kind-1 answer, and the Abort then reports it not found (DR-94). No test sends a target whose SQE arrives just before the Abort's, so the three cycles of margin by which such a target still counts as waiting were found by reading and not at the top level.
- No test runs an Abort beside a Delete I/O SQ of its target's SQ (DR-95), and the Abort monitor leaves that row of the outcome table unchecked.
- The DW0 check of the Abort monitor sees the PF's CQEs in `tests_abort_rules.cpp` only. Elsewhere, and for the VFs, the reference model accepts DW0 bit 0 of an Abort as 0 or 1 unless a test names the outcome.
- The `sx_adm` testbench puts no hit in the cycle in which an Abort entry ends in a drain. That end builds DW0 through the same path as the end on an answer, and `sx_cpl` discards its completion.
