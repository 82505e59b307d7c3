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
 iaxi,daxi<-|   I-cache, D-cache, interrupt controller, debug, fault collector:      |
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
- Load-store unit with alignment checks, a store buffer (4 entries in ftl, 2 in channel) with
  load forwarding, LR/SC and AMOs in DTCM, fences and `fence.i`, and the 32-bit single-cycle
  peripheral port.
- ITCM and DTCM with SECDED on every word: single-bit errors corrected in line and written
  back, double-bit errors as precise access faults or SLVERR, read-modify-write for partial
  stores, a background scrubber, a hardware initializer, and bank arbitration between fetch,
  core, AXI slave and scrubber with starvation counters.
- AXI4 slave into both TCMs (INCR and WRAP bursts, 4-bit IDs, strobes, narrow beats, several
  outstanding transactions, SLVERR and DECERR).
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
make lint test elab      # the test command (CI runs it through .ci/run)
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

`make synth` (ASAP7, floorplan stage with ideal clocks and wire-load estimates, not a layout):
ftl meets 425 MHz at the slow corner with +213 ps worst setup slack, 140,731 cells and
125,209 um2 (of which 107,338 um2 are the 32 TCM macros); channel +103 ps. `make pnr` is not
reached (`doc/known-issues.rst`).

Not measured yet: the interrupt-controller latency and preemption, D-cache and timeout
recovery (their units are not built; `doc/known-issues.rst`).
