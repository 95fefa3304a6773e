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
  with a single-stage grant-or-pend decision, fires merged into a queued
  message of the same vector.
- Interrupt coalescing by threshold and time per vector, with per-vector
  coalescing disable and a flush of aggregated vectors at shutdown.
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
| 4 KiB reads, 4 queues at depth 64, 20,000 commands | 6.5 GB/s, client | 10.38 | 5.46 | `make -C dv/tb perf` |
| 4 KiB writes, same set-up | 6.0 GB/s, client | 9.46 | 5.52 | `make -C dv/tb perf` |
| 512-byte reads, 16 queues at depth 32 (boot: 8 queues) | 100 cycles per command | 20.1 | 36.8 | `make test` (`perf_small`) |
| cells without RAM macros | 200,000 / 90,000 | 235,648 | 171,011 | `make synth` |
| SRAM in RAM macros | 40 KiB | 45,096 bytes | 24,176 bytes | `make synth` |
| worst setup slack at the slow corner, synthesized netlist | 0 ps or more | −123.0 ps | +522.6 ps | `make sta` |
| total negative setup slack, same | 0 ps | −1,296.7 ps | 0 ps | `make sta` |
| one-line RTL mutants killed (deliberate test bugs) | all | 28 killed, 1 proved equivalent, of 29 | | `make mutants` |
| queue-protocol model, `sx_queue.m` | no error | 3,902,652 states, no error | | `make model` |
| completion-pipeline model, `sx_cpl_pipe.m` | no error | 36,936 states, no error | | `make model` |

Host reads in the throughput runs return after 300 to 600 cycles, reordered
across IDs with beats of different IDs interleaved, and the FTL model answers
with zero wait. `lat_idle`, `perf_small` and, on the client build, `perf_4k`
fail when a figure misses its target. `make test` runs `perf_4k` with 2,000
commands per direction. The boot build has no throughput target of its own,
so its `perf_4k` figures are only printed. Its datapath carries 16 bytes per
cycle (5.8 GB/s), and the figures above show it stays near that with the same
16 KiB reorder buffer.

The synthesis and timing figures were taken before the drain, deletion, SGL,
HMB, weighted arbitration and coalescing RTL landed, and will change with it.

### Area and timing per unit

`make synth` keeps each unit of `sx_nvme` as a module of its own, so the
Yosys report counts cells per unit. Cells exclude the RAM macros. Slack is
the worst setup slack of the unit's endpoints from `make sta`, in ps.

| unit | client cells | client flops | client macros | client slack | boot cells | boot flops | boot macros | boot slack |
|---|---|---|---|---|---|---|---|---|
| `sx_regs` | 13,160 | 2,209 | 2 | 1,254.1 | 14,990 | 2,812 | 0 | 1,451.4 |
| `sx_ctl` | 88 | 12 | 0 | 1,553.9 | 88 | 12 | 0 | 1,596.7 |
| `sx_arb` | 43,107 | 5,323 | 1 | 1,325.2 | 9,838 | 1,305 | 0 | 1,604.6 |
| `sx_sqf` | 11,187 | 1,908 | 1 | 1,567.8 | 11,399 | 1,961 | 0 | 1,545.6 |
| `sx_cmd` | 10,235 | 2,368 | 10 | −123.0 | 14,678 | 3,110 | 13 | 522.6 |
| `sx_adm` | 13,842 | 2,271 | 0 | 1,061.7 | 9,798 | 1,748 | 0 | 1,168.7 |
| `sx_prp` | 24,953 | 4,389 | 1 | 1,392.1 | 24,290 | 4,355 | 1 | 1,399.8 |
| `sx_dma` | 23,909 | 3,919 | 0 | 770.7 | 21,445 | 3,612 | 0 | 756.2 |
| `sx_buf` | 51,600 | 9,892 | 6 | 1,297.7 | 33,885 | 6,475 | 8 | 1,287.8 |
| `sx_cpl` | 42,731 | 6,751 | 11 | 1,312.1 | 29,923 | 5,407 | 1 | 1,236.9 |
| `sx_irq` | 739 | 111 | 0 | 1,525.3 | 581 | 108 | 0 | 1,523.4 |
| `sx_nvme` top level | 97 | 1 | 0 | | 96 | 1 | 0 | |
| output ports | | | | 661.0 | | | | 671.5 |
| total | 235,648 | 39,154 | 32 | −123.0 | 171,011 | 30,906 | 23 | 522.6 |

The client macros are 19 `fakeregfile_128x64`, 5 `fakeregfile_64x64`, 3
`fakeram_256x64`, 3 `fakeregfile_32x46` and 2 `fakeram7_256x256`. The boot
macros are 7 `fakeram7_64x28`, 6 `fakeregfile_32x46`, 4 `fakeram_256x128`, 4
`fakeregfile_128x64` and 2 `fakeregfile_64x64`.

Every failing client endpoint is in `sx_cmd`. The worst path starts at
`u_sqf/sqe_o[1]`, whose buffer drives 137 loads (645 fF) in the parser, and
ends at `u_cmd/tag_busy_q[10]`. Synthesis does not buffer for fan-out, and
placement will. Whether these paths then close has not been checked.

Before this flow kept the units and gave ABC the clock period, a flat
synthesis of the same RTL gave 229,502 and 165,095 cells. `make sta` on
those netlists gave −2,935.0 ps worst and −778,142.8 ps total slack on the
client build (333 endpoints, all in `sx_cmd` but one in `sx_sqf`) and
−1,471.2 ps and −188,315.9 ps on the boot build (128 endpoints in `sx_cmd`).
The worst path of each starts at the same unbuffered `sqe_o` fan-out.

## Known issues

A failing test listed here still runs in `make test` and is reported as
XFAIL. Everything else in `make test` passes.

- Area. `make synth` gives 235,648 cells for the client build and 171,011 for
  the boot build, against 200,000 and 90,000. Two rounds of reduction (RAM
  arrays of 2,048 bits and more moved into macros, queues and per-queue state
  moved into RAMs) took the client build down from 458,690 cells and the
  boot build from 185,475. The largest remaining blocks are the per-SQ read
  ports and credit-flag lanes in `sx_arb` and the per-CQ list heads and tails
  in `sx_cpl` (client, from a per-module Yosys count). The boot build has not
  been broken down by module.
- Timing at 360 MHz is not measured: `make synth` stops before static timing,
  and `make pnr` has not been run. No gate-level simulation has been run.
  boot build from 185,475. The largest units are `sx_buf`, `sx_arb` and
  `sx_cpl` on the client build and `sx_buf` and `sx_cpl` on the boot build
  (per-unit table above).
- The RAM macros of the client build hold 45,096 bytes, above the 40 KiB of
  SRAM allowed. Macro shapes are rounded up from the arrays they hold.
- Timing at 360 MHz is measured only on the synthesized netlist at the slow
  corner, before placement (`make sta`). The client build misses by 123.0 ps
  on 11 endpoints in `sx_cmd`. `make pnr` has not been run, so neither hold
  nor the fast corner has been checked, and no gate-level simulation has been
  run.
- `msix_merge` (client and boot) fails. Fires that reach a vector while its
  earlier messages are still queued are not merged, so a burst of CQEs is
  followed by one message per CQE. The specification allows this, and the
  test asks for the stricter merge.
- Not built yet: SGL, the HMB path (`sx_hmb`), weighted round robin with the
  urgent class, Delete I/O SQ and CQ and Abort in
  hardware (they go to firmware), the ordered drain of commands in flight on
  CC.EN clear (DR-06), FLR (DR-08) and shutdown (DR-09). Their top-level
  tests in `dv/tb/tests_reset.cpp`, with the Murphi model cases that need
  Delete I/O SQ or the drain, run in `make test` and fail as known issues.
  CC.EN clear (DR-06), FLR (DR-08) and shutdown (DR-09). CC.EN clear is
  tested only on an idle controller. The Murphi model cases that need Delete
  I/O SQ or the drain are not yet top-level tests.
- The feature runs listed in `dv/tests/cases/tb_features.txt` (SGL, HMB,
  weighted round robin, coalescing, shutdown and the invalid doorbell detail
  bit, 32 runs on the two builds) fail until those features are built.
  `arb_rr` also finds that round robin does not take strict turns: the grant
  order mostly steps by two SQs, and over 420 grants single SQs get 53 to 68
  against 60 (client seed 1, boot seed 3).
- Not in CI yet: line and branch coverage, and the mutant runs.
- Coalescing is checked by the `sx_irq` unit testbench only. No top-level test
  enables CFG_COAL yet.
- The per-vector coalescing count and tick stamp share one RAM word per
  vector, and only the armed bits are flops, but the unit still adds to the
  area overrun. `make synth` has not been run on this change.
- The drain and flush acknowledges (FW_CTRL[1] and [2]) and the HMB register
  outputs are not yet taken by any unit, and `hmb_busy` is tied low.
- Not in CI yet: line and branch coverage.
- `make formal` gives bounded results only (24 cycles for slot ownership in
  `sx_sqf`, 16 and 12 for exactly-once completion in `sx_cpl`). The
  unbounded proof of `sx_sqf` gives no answer within its 300 s limit.
- The third DR-02 bypass in `sx_cpl_list` (a link read meeting an append to
  the same slot) cannot be reached with this pipeline's timing. The Murphi
  model, the formal cover and the unit test all show it unused.
- `sx_cpl` keeps one pending event, so a second CQE write error that arrives
  while the first event waits is not reported to firmware.
- `bme_toggle` (client, seed 1) fails, and so do seeds 2 and 9 of the
  seeds 1 to 9 that were run. The host memory model reports any AR or AW
  handshake while bus master enable is low, including a request that the
  controller showed before the enable fell and that AXI does not let it
  withdraw while the model's ready is low. Whether a run fails depends on
  whether such a request is waiting when the enable falls, and it did so on
  seeds 5 and 8 before the host mux changes of this round as well. The
  controller shows no new request while the enable is low, which
  `dv/unit/dma` checks. The model should take no request while the enable
  is low, or report only requests first shown then.
- `reset_first_cycle` (client, seed 1) fails. It sends a transfer with
  `hmb` set in the first cycle after reset and waits for event 6, as written
  when no build had an HMB. The client build now answers it as the
  specification's Host memory buffer section says for a disabled HMB: a
  protocol error (which the test sees) and event 8 with information 1. The
  test should expect event 8 on the client build and event 6 on the boot
  build.
- `sx_hmb` is built and has its unit testbench, but `sx_regs` does not
  drive the HMB registers yet, so at the top level every HMB access is
  refused as disabled and no top-level test moves HMB data.
- SQ heads retire in global grant order, so a slow SQE read delays the head
  reports of other SQs (never their data).
- A tail doorbell that moves an SQ tail backwards is not detected.

