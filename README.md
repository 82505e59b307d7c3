# Ibadan-CPU

A dual-issue, in-order RV32IMAC core complex (Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr, Zifencei) in
SystemVerilog for flash-translation-layer firmware that runs out of SECDED-protected tightly
coupled memories. Target: ASAP7, core clock 425 MHz, debug clock 100 MHz, watchdog clock 50 MHz.

```
            +------------------------------ ib_top -----------------------------------+
 boot_addr->|  +------------------------- ib_core -------------------------------+    |
 fetch_en ->|  | ib_frontend            ib_backend                      ib_lsu  |    |
            |  | F1 -> F2 -> IQ ==> D -> IS -> EX -> MEM -> WB     store buffer |    |
            |  | gshare, BTB, RAS      2 ALU pipes, MUL, DIV, CSR   periph port  |    |
            |  +------+-----------------------+-------------------------+-------+    |
            |         | fetch                 | data                    | data       |
            |   +-----v------+        +-------v------+          +-------v------+     |
 saxi ----->|-->| ITCM ctrl  |<-------| ib_axi_slave |--------->| DTCM ctrl    |     |
            |   | SECDED,RMW |        +--------------+          | SECDED,RMW   |     |
            |   +------------+                                  +--------------+     |
 pp_* <-----|   peripheral port (32-bit, single cycle)                               |
 irq_i ---->|   interrupt controller, machine timer on the system-register bus       |
 iaxi,daxi<-|   D-cache behind the LSU; AXI and peripheral timeouts, watchdogs,      |
 dbg APB <->|   error log: fault collector; I-cache, PMP, debug: not built yet       |
 dbg APB <->|   debug module: run control, abstract and system-bus access, triggers  |
 iaxi,daxi<-|   I-cache, D-cache, PMP, interrupt controller, fault collector:        |
            |   not built yet (doc/known-issues.rst)                                 |
 iaxi ----<-|   I-cache (fetch outside ITCM), AXI4 instruction master               |
 daxi ----<-|   D-cache, PMP, interrupt controller, debug, fault collector:          |
 dbg APB <->|   not built yet (doc/known-issues.rst)                                 |
            +-------------------------------------------------------------------------+
```

## Features that work

Everything below runs at the top level (`ib_top`) in both shipped configurations and is checked
by `make test`; the units that are not built yet are listed in `doc/known-issues.rst`.

- Dual-issue, in-order RV32IMAC with Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr and Zifencei, seven
  stages (two fetch, decode, issue with register read, execute, memory, writeback).
- Frontend: 64-bit fetch from ITCM, gshare, set-associative BTB and return stack looked up in
  the first fetch stage and repaired from execute, an eight-halfword realignment buffer for
  compressed instructions across fetch blocks, a six-entry instruction queue.
- Pairing rules (one memory operation, one multiply or divide, one control transfer per pair;
  system instructions alone), a scoreboard, intra-pair RAW and WAW splits, forwarding from
  execute, memory and writeback of both pipes, a pipelined two-cycle multiplier and an
  early-out divider.
- Precise exceptions in either slot, machine and user mode, vectored `mtvec`, the resumable
  NMI (Smrnmi: `mnepc`, `mncause`, `mnstatus`, `mnret`), `wfi`, the machine-mode CSRs and
  counters (`doc/registers.rst`).
- PMP with 16 regions (ftl) or 4 (channel): OFF, TOR, NA4 and NAPOT at 4-byte granularity,
  locks, `mstatus.MPRV`, checked beside the fetch ports and in the memory stage
  (`doc/pmp.rst`); `mcounteren`, `menvcfg`, `mseccfg` and the U-mode CSR rules.
- Interrupt controller (`doc/irq.rst`): 64 sources in ftl, 16 in channel, each level or edge
  with enable, pending, software set and clear, a 3-bit priority and its own handler address;
  a registered priority tree; vectored entry straight to the handler; hardware nesting with a
  stack of one entry per level (mepc, mcause, MPIE, MPP restored on `mret`) and
  tail-chaining. Machine timer (`mtime`, `mtimecmp`, `msip`, `time` CSRs) and the
  system-register bus at 0x5000_0000.
- Run-control debug over the APB4 port (`doc/debug.rst`): halt, resume, single step,
  abstract access to GPRs and CSRs while halted and system-bus memory access of 8, 16 and 32
  bits through the load-store unit, four triggers, `ebreak` into debug mode, `ndmreset` and
  halt-on-reset (`debug_bringup`; what it does not test: `doc/known-issues.rst`).
- Load-store unit with alignment checks, a store buffer (4 entries in ftl, 2 in channel) with
  load forwarding, LR/SC and AMOs in DTCM, fences and `fence.i`, and the 32-bit single-cycle
  peripheral port.
- ITCM and DTCM with SECDED on every word: single-bit errors corrected in line and written
  back, double-bit errors as precise access faults or SLVERR, read-modify-write for partial
  stores, a background scrubber, a hardware initializer, and bank arbitration between fetch,
  core, AXI slave and scrubber with starvation counters.
- AXI4 slave into both TCMs (INCR and WRAP bursts, 4-bit IDs, strobes, narrow beats, several
  outstanding transactions, SLVERR and DECERR).
- Fault collector (`doc/fault.rst`) in `ib_top`: AXI timeout units on both masters, a
  peripheral timeout unit, retire and windowed watchdogs, a severity-classed error log that
  takes the TCMs' events, error-injection registers, the NMI and the safe state; checked by
  its unit benches (`dv/tb_fault`). Software cannot reach its registers until the
  system-register bus exists (`doc/known-issues.rst`).
- I-cache (`doc/icache.rst`): 32 KiB 4-way (4 KiB 2-way in channel), 32-byte lines, tag walk
  after reset, critical-word-first WRAP refills served from line-fill buffers as beats arrive,
  next-line prefetch over up to four outstanding AXI reads, tag and data parity with
  invalidate and refetch, invalidate maintenance and `fence.i`. Checked by its unit bench
  (`dv/tb_icache`) and at the top level by programs that run from Memory (`icache_*`,
  `random_icache_*`; `doc/testplan.rst`).
- Verification: a C++ reference model over DPI checks every retirement of both slots;
  directed, constrained-random and ECC-injection programs on both configurations; Spike
  commit-log comparison; unit benches for the common cells, the execute units, the frontend
  and the TCMs; covergroups read back with `make coverage-report`.

## Configurations

| field | ftl (main) | channel (smallest) |
|---|---|---|
| AXI data width | 64 | 32 |
| ITCM / DTCM | 128 KiB / 128 KiB | 8 KiB / 8 KiB |
| I-cache / D-cache | 32 KiB 4-way / 32 KiB 4-way | 4 KiB 2-way / 4 KiB 2-way |
| gshare / BTB / return stack | 1024 / 64 / 4 | 64 / 8 / 2 |
| store buffer / MSHRs | 4 / 2 | 2 / 1 |
| PMP regions / interrupt sources | 16 / 64 | 4 / 16 |

All fields: `rtl/pkg/ib_pkg.sv` and `doc/architecture.rst`.

## Commands

```
make run                 # the main job: FTL benchmark kernel on ftl (PROG=, CFG= choose others)
make lint test elab      # the test command (CI runs it through .ci/run); every bench figure
                         # with a target is one of its tests
make bench               # measured cycle figures against the targets
make synth               # ASAP7 synthesis and timing of ftl (OpenROAD flow, not part of CI)
```

The build needs Verilator, slang, Yosys with `read_slang`, Verible, the Debian packages
`gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and `device-tree-compiler`, and the
PyPI package `spike` (a Spike binary) in `build/venv`; `.ci/run` installs the last four.

## Measured results

`make bench` on ftl (each figure from a simulation; targets from the requirements):

| figure | measured | target |
|---|---|---|
| `ftl_ipc` (FTL kernel from ITCM) | 1.329 | >= 1.25 |
| `alu_pair_ipc` (independent ALU stream) | 1.992 | >= 1.9 |
| `branch_taken_predicted_bubbles` | 0 | <= 1 |
| `branch_mispredict_cycles` | 4 | <= 4 |
| `dma_write_beats_per_cycle` (64-bit AXI writes into DTCM, core idle) | 1.000 | >= 0.9 |
| `dtcm_core_wait_max_cycles` (under continuous DMA) | 2 | <= 4 |
| `nmi_latency_cycles` (NMI to the handler's first instruction, ITCM) | 8 | <= 20 |
| `irq_latency_cycles` (interrupt-controller source to the handler's first instruction, ITCM, random workload with and without DMA) | 13 | <= 20 |
| `irq_preempt_latency_cycles` (higher-priority source during a handler to its first instruction, same workload) | 13 | <= 20 |

`make synth` now times ftl after the stock place stage with placement parasitics and the SDC's
clock uncertainty (`doc/implementation.rst`). The last figures of the earlier flow were from
the floorplan stage, with ideal clocks, no clock uncertainty and zero wire capacitance (the
ASAP7 libraries have no wire-load models), so they are not figures to close on: ftl +213 ps
worst setup slack at the slow corner, 140,731 cells and 125,209 um2 (of which 107,338 um2 are
the 32 TCM macros); channel +103 ps. `make pnr` is not reached (`doc/known-issues.rst`).
| `debug_halt_latency_cycles` (halt request at the core to halted) | 1 | none stated |
| `debug_abstract_read_dbg_cycles` (APB4 command reading a register, debug cycles) | 7 | none stated |

I-cache (unit benches, not yet at the top level): `make test-icache` (`icache_throughput`) measures
one block a cycle for hits (0.999 blocks a cycle on ftl, 0.992 on channel) and 0.483 (ftl) and
0.384 (channel, 32-bit AXI) for a sequential stream that misses, with an AXI latency of 1 to 8
cycles; `make test-frontend` (`frontend_icache_rate1`, `frontend_icache_rate4`) measures a
delivered IPC of 2.000 at I-cache latencies of 1 and 4 cycles.

`make synth` (ASAP7, floorplan stage with ideal clocks and wire-load estimates, not a layout):
ftl meets 425 MHz at the slow corner with +213 ps worst setup slack, 140,731 cells and
125,209 um2 (of which 107,338 um2 are the 32 TCM macros), measured before the debug module was
added. `make synth SYN_CFG=channel` with the debug module and triggers: +338 ps worst setup
slack at the slow corner, 98,895 cells, 25,985 um2. `make pnr` is not reached
(`doc/known-issues.rst`).

D-cache on its bring-up bench (`make build/test/dcache/perf_ftl.result`, zero-wait memory):
load hit answered 1 cycle after the grant, miss to first use 4 cycles, streaming loads 1.523
bytes per cycle (`doc/dcache.rst`); not yet measured at the top level.

Not measured yet: the D-cache at the top level and timeout recovery (`doc/known-issues.rst`).
