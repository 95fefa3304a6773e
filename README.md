# Sanxenxo-NVMe

Sanxenxo-NVMe is an NVMe host-interface controller in SystemVerilog. It sits
between the AXI4 ports of a PCIe endpoint and the flash side of a DRAM-less SSD
controller: the host rings doorbells through BAR0, the block fetches and
checks submission entries, hands commands to the flash translation layer (FTL),
moves data between host memory and the controller's data SRAM on the FTL's
request, and posts completions and MSI-X messages. Two builds come from one
configuration struct: a client build (256-bit AXI, 64 I/O queue pairs, 256
commands) and a boot build (128-bit AXI, 8 I/O queue pairs, 64 commands).

```
 BAR0 ──► sx_regs ──SQ tail──► sx_arb ──grant──► sx_sqf ──SQE beats──► sx_cmd ──► FTL command
             │  └──CQ head────────────────────────────────────┐          │  ▲
             │                                                 ▼          │  └── FTL completion
 firmware ◄──┴──► sx_adm (admin, mailbox)            sx_cpl ◄─done─┘
                                                       │  └──► sx_irq ──MSI-X──┐
 FTL transfer ──► sx_dma ◄── segments ── sx_prp                                │
                    │  └──► sx_buf (reorder buffer, staging, aligners) ◄──► data SRAM
                    └──────────── host AXI master (AR/R, AW/W/B) ◄─────────────┘
 sx_ctl: enable and disable sequencing across every unit
```

## Features

- BAR0 registers, doorbells with the CAP.DSTRD stride, MSI-X table and PBA
  with a single-stage grant-or-pend decision.
- Round-robin SQ arbitration with one-stage credit, slot, tag and mailbox
  accounting, batched SQE fetch of up to 8 entries, 16 fetch tags,
  out-of-order and interleaved read returns, in-order SQ head retirement.
- Streaming SQE parser with per-tag partial state, checks for read, write,
  flush, write zeroes and dataset management, local completion of field,
  namespace and LBA-range errors, a 192-bit command table per slot.
- Create I/O CQ and SQ in hardware, every other admin command through a
  two-entry firmware mailbox.
- PRP1, PRP2 and chained PRP lists with a clipped list prefetch buffer, four
  walker contexts.
- Transfer splitting at 4 KiB, MPS and MRRS, 32 host data reads in flight in a
  16 KiB reorder buffer, byte-lane alignment both ways, one transfer answer
  per request after the last write response.
- Per-CQ pending lists, CQE build with phase across wraps, CQ head doorbell
  checks and CQ credits, MSI-X after the CQEs it signals.

The interface is specified in `doc/interface.rst`, the internal contracts in
`doc/microarchitecture.rst`, and each unit in `doc/units/`.

## Using it

```
make lint     # Verilator -Wall and slang, client and boot builds
make test     # unit testbenches on both builds and the top-level C++ testbench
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

Figures measured on the RTL as committed. Cycle counts are at the 360 MHz
clock, so 1 GB/s is 2.78 bytes per cycle.

| measure | target | client | boot | measured by |
|---|---|---|---|---|
| SQ doorbell to SQE read request, idle, 1 and 8 entries | 12 cycles | 8, 8 | 8, 8 | `make test` (`lat_idle`) |
| FTL completion to CQE write request, idle | 16 cycles | 8 | 8 | `make test` (`lat_idle`) |
| 4 KiB reads, 4 queues at depth 64, 20,000 commands | 6.5 GB/s | 10.38 | 5.46 | `make -C dv/tb perf` |
| 4 KiB writes, same set-up | 6.0 GB/s | 9.46 | 5.52 | `make -C dv/tb perf` |
| 512-byte reads, 16 queues at depth 32 (boot: 8 queues) | 100 cycles per command | 20.1 | 36.8 | `make test` (`perf_small`) |
| cells without RAM macros | 200,000 / 90,000 | 229,502 | 165,095 | `make synth` |
| one-line RTL mutants killed (deliberate test bugs) | all | 28 killed, 1 proved equivalent, of 29 | | `make mutants` |
| queue-protocol model, `sx_queue.m` | no error | 3,902,652 states, no error | | `make model` |
| completion-pipeline model, `sx_cpl_pipe.m` | no error | 36,936 states, no error | | `make model` |

Host reads in the throughput runs return after 300 to 600 cycles, reordered
across IDs with beats of different IDs interleaved, and the FTL model answers
with zero wait. The boot build has no throughput target of its own. Its
datapath carries 16 bytes per cycle (5.8 GB/s), and the figures above show it
stays near that with the same 16 KiB reorder buffer.

## Known issues

A failing test listed here still runs in `make test` and is reported as
XFAIL. Everything else in `make test` passes.

- Area. `make synth` gives 229,502 cells for the client build and 165,095 for
  the boot build, against 200,000 and 90,000. Two rounds of reduction (RAM
  arrays of 2,048 bits and more moved into macros, queues and per-queue state
  moved into RAMs) took the client build down from 458,690 cells and the
  boot build from 185,475. The largest remaining blocks are the per-SQ read
  ports and credit-flag lanes in `sx_arb` and the per-CQ list heads and tails
  in `sx_cpl` (client, from a per-module Yosys count). The boot build has not
  been broken down by module.
- Timing at 360 MHz is not measured: `make synth` stops before static timing,
  and `make pnr` has not been run. No gate-level simulation has been run.
- `msix_merge` (client and boot) fails. Fires that reach a vector while its
  earlier messages are still queued are not merged, so a burst of CQEs is
  followed by one message per CQE. The specification allows this, and the
  test asks for the stricter merge.
- Not built yet: SGL, the HMB path (`sx_hmb`), weighted round robin with the
  urgent class, interrupt coalescing, Delete I/O SQ and CQ and Abort in
  hardware (they go to firmware), the ordered drain of commands in flight on
  CC.EN clear (DR-06), FLR (DR-08) and shutdown (DR-09). CC.EN clear is
  tested only on an idle controller. The Murphi model cases that need Delete
  I/O SQ or the drain are not yet top-level tests.
- Not in CI yet: line and branch coverage.
- `make formal` gives bounded results only (24 cycles for slot ownership in
  `sx_sqf`, 16 and 12 for exactly-once completion in `sx_cpl`). The
  unbounded proof of `sx_sqf` gives no answer within its 300 s limit.
- The third DR-02 bypass in `sx_cpl_list` (a link read meeting an append to
  the same slot) cannot be reached with this pipeline's timing. The Murphi
  model, the formal cover and the unit test all show it unused.
- `sx_cpl` keeps one pending event, so a second CQE write error that arrives
  while the first event waits is not reported to firmware.
- `sx_buf` still writes staged host pieces during a drain instead of
  dropping them.
- SQ heads retire in global grant order, so a slow SQE read delays the head
  reports of other SQs (never their data).
- A tail doorbell that moves an SQ tail backwards is not detected.

