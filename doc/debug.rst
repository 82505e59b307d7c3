Debug
=====

Run-control debug of one hart over the APB4 debug port: halt, resume, single-step,
halt-on-reset, abstract access to every GPR and CSR while halted, system-bus memory access of
8, 16 and 32 bits through the load-store unit, and four hardware triggers. Where a register of
the *RISC-V External Debug Support* specification (version 1.0) serves the same function, it
has that register's name, fields and semantics; its address on the port is the
specification's DMI register number times four, so that a standard debugger needs only an
adapter from DMI accesses to APB4 transfers. There is no program buffer and no
abstract-command memory access: memory is reached through the system-bus registers. OpenOCD
0.12 (which implements version 0.13 of the specification and accepts this module's version
1.0) drives it through the test bench's JTAG debug transport model, and GDB through OpenOCD
("Tests").

This page is the specification of the debug module (``rtl/debug``) and of debug mode in the
core (``rtl/csr/ib_csr_debug.sv``, writeback, ``ib_dbg_lsu_mux``). What is not built yet is
listed in ``doc/known-issues.rst``; everything on this page is built, and only what "Tests"
names has been run.

Structure
---------

::

   dbg_clk_i domain                     |  clk_i domain (core)
                                        |
   APB4 --> ib_dbg_apb  (registers) ----+--> ib_dbg_core_if --> ib_core dbg_* ports
                 |   command / sb access  |   halt_req level, resume pulse, abstract register
                 |   ib_sync_handshake ---+-> request, system-bus request
                 |   <--- ib_sync_handshake   response (data, error code)
                 |   <--- ib_sync_handshake   status word: halted, running, resumed
                 |   <--- ib_sync_2ff         core out of reset
                 |   ---> ib_sync_2ff         haltreq, resethaltreq levels
                 |   ---> ib_sync_pulse       resumereq
                 +-- ndmreset --> core reset synchronizer (ib_rst_sync_guard of clk_i)

The registers live in the debug clock domain and keep their state through a core reset
(``rst_ni`` or ``ndmreset``). They are reset by ``dbg_rst_ni`` and by ``dmcontrol.dmactive``
= 0, and held in reset while debug is disabled (``dbg_disable_i``) or the debugger is not
authenticated (``dbg_auth_i`` low; ``doc/integration.rst``, "Debug integration"). The
operation tag alone is reset by the power-on reset, not by ``dbg_rst_ni``.

APB4 port
---------

* 12-bit byte address (``ib_if_pkg::ApbAddrWidth``), 32-bit registers at word addresses.
  ``PADDR[1:0]`` are ignored.
* ``PREADY`` is high in the first access cycle for every transfer, except a transfer that
  starts an operation in the core (an abstract command, a system-bus access; the table says
  which). Such a transfer waits, with ``PREADY`` low, until the core has answered, at most
  ``WaitLimit`` = 12 debug-clock cycles of access phase. If the answer has not arrived by then the
  transfer completes without error and the operation goes on (``abstractcs.busy`` or
  ``sbcs.sbbusy`` stays 1 until it ends; its result is read later).
* ``PSLVERR`` is set, and a write then changes nothing unless stated, for:

  - an address not in the register map;
  - a write with ``PSTRB`` other than ``4'b1111`` (every register is written whole);
  - a write to ``command`` while ``abstractcs.busy`` is 1 or a system-bus access is in flight
    (``sbcs.sbbusy``: one operation at a time; ``cmderr`` becomes 1, busy), or an abstract
    command that ends with ``cmderr`` other than 0 within the transfer;
  - a system-bus access that is refused while ``sbcs.sbbusy`` is 1 (``sbbusyerror`` becomes
    1), or that ends with ``sberror`` other than 0 within the transfer;
  - a read or write of ``data0``/``data1``, or a write of ``abstractcs``, while
    ``abstractcs.busy`` is 1: ``cmderr`` becomes 1 (busy) if it was 0, the write changes
    nothing;
  - any access but to ``dmcontrol`` while ``dmcontrol.dmactive`` is 0 (``dmcontrol`` is read
    and written whatever ``dmactive``, as a debugger's first accesses do);
  - any access but a read of ``dmstatus`` while the module is locked (``dbg_disable_i`` high or
    ``dbg_auth_i`` low).

  Every error that ``PSLVERR`` reports on an access to a register of the map is also recorded
  in the registers (``cmderr``, ``sberror``, ``sbbusyerror``), as the specification reports
  errors; a DMI adapter need not turn ``PSLVERR`` into a DMI failure.

* ``PPROT`` is not used: the port is reached only by the debug probe, so every access is
  served whatever its protection attributes. Reads ignore ``PSTRB``.
* A read of ``sbdata0`` returns the value the register held before the transfer; if it starts
  a read (``sbreadondata``), ``PSLVERR`` reports that new read.

Register map
------------

Access: RW read-write, RO read-only (writes ignored, no error), W1 write 1 to act (reads 0),
W1C write 1 to clear. Unlisted bits read 0.

========= =============== ====== ===============================================================
Address   Name            Reset  Fields
========= =============== ====== ===============================================================
0x010     ``data0``       0      RW. Abstract-command data: the value written to a register by a
                                 write command, the value read by a read command.
0x014     ``data1``       0      RW. Second data register; no command uses it.
0x040     ``dmcontrol``   0      see below
0x044     ``dmstatus``    --     RO, see below
0x048     ``hartinfo``    0      RO: 0 (no data registers in memory, no dscratch shadows)
0x058     ``abstractcs``  --     progbufsize [28:24] = 0 RO; busy [12] RO; cmderr [10:8] W1C;
                                 datacount [3:0] = 2 RO
0x05C     ``command``     --     W, reads 0. Writing starts an abstract command (waits, see
                                 "APB4 port"). Ignored while ``cmderr`` is not 0.
0x0E0     ``sbcs``        see    sbversion [31:29] = 1 RO; sbbusyerror [22] W1C; sbbusy [21] RO;
                                 sbreadonaddr [20] RW; sbaccess [19:17] RW (reset 2);
                                 sbautoincrement [16] RW; sbreadondata [15] RW; sberror
                                 [14:12] W1C; sbasize [11:5] = 32 RO; sbaccess32 [2],
                                 sbaccess16 [1], sbaccess8 [0] = 1 RO
0x0E4     ``sbaddress0``  0      RW. Bus address. A write with ``sbreadonaddr`` = 1 starts a read
                                 (waits).
0x0F0     ``sbdata0``     0      RW. A write starts a bus write of the low ``sbaccess`` bytes
                                 (waits). A read returns the register; with
                                 ``sbreadondata`` = 1 it then starts a read (waits).
0x100     ``haltsum0``    --     RO: bit 0 = the hart is halted
========= =============== ====== ===============================================================

``dmcontrol`` (0x040)

========= ================ ====== =============================================================
Bits      Field            Access Function
========= ================ ====== =============================================================
31        haltreq          W      level held by the module (reads 0, as in the specification):
                                  1 requests a halt, 0 withdraws the request. A write of 1
                                  while halted has no further effect.
30        resumereq        W1     resume once if halted and ``haltreq`` is 0 in the same write;
                                  clears ``allresumeack``/``anyresumeack``
29        hartreset        RO     0 (not supported; use ``ndmreset``)
28        ackhavereset     W1     clears ``allhavereset``/``anyhavereset``
25:16     hartsel          RO     0 (one hart)
3         setresethaltreq  W1     sets the halt-on-reset request
2         clrresethaltreq  W1     clears it (set wins if both are 1)
1         ndmreset         RW     1 holds the core in reset like ``rst_ni``: the TCMs keep their
                                  contents and the AXI slave keeps answering the host
                                  (``doc/integration.rst``); the debug domain is not reset
0         dmactive         RW     0 resets the module's state: ``haltreq``, resume state,
                                  halt-on-reset request, ``ndmreset``, ``data0/1``,
                                  ``abstractcs.cmderr``, every ``sbcs`` field and
                                  ``sbaddress0``/``sbdata0``, and abandons the pending
                                  operation (``busy`` and ``sbbusy`` read 0 at once; its late
                                  answer matches no tag and is dropped; a request still
                                  offered to the crossing stays offered until taken, and
                                  shows as busy meanwhile). While 0 only this bit is
                                  written; the register reads 0 then.
========= ================ ====== =============================================================

``dmstatus`` (0x044), read-only

========= =========================== ===========================================================
Bits      Field                       Value
========= =========================== ===========================================================
22        impebreak                   0
19, 18    allhavereset, anyhavereset  1 from a core reset (either cause) or a debug reset until
                                      ``ackhavereset``
17, 16    allresumeack, anyresumeack  0 from a ``resumereq`` write until the core has resumed
                                      (or has been reset)
13, 12    allunavail, anyunavail      1 while the core domain is in reset
11, 10    allrunning, anyrunning      1 while the core is out of reset and not halted
9, 8      allhalted, anyhalted        1 while the core is in debug mode
7         authenticated               1 unless the module is locked (``dbg_disable_i`` high or
                                      ``dbg_auth_i`` low)
5         hasresethaltreq             1
3:0       version                     3 (specification 1.0)
========= =========================== ===========================================================

The run-control status comes from the core domain as one word (halted, running, and a bit
that toggles each time the core leaves debug mode) through a handshake crossing that is sent
again whenever it is free, so a read never mixes two states (never halted and running at
once); it lags the core by up to about eight debug-clock cycles. ``allresumeack`` is set from
the same word, so the word that acknowledges a resume also shows the state after it. "Core
out of reset" crosses alone through two flops: while it is low, and after it rises until the
first word has arrived, the hart is unavailable (``allunavail``). After a ``resumereq`` write
a debugger waits for ``allresumeack`` before it polls ``allhalted`` (after a single step the
core may halt again before ``allrunning`` was ever seen).

Run control
-----------

* Halt. ``haltreq`` = 1 reaches the core as a level. The core stops issue, lets the
  instructions in writeback retire (both slots, as at an interrupt entry), flushes every younger
  instruction and enters debug mode. ``dpc`` is the address of the oldest instruction that did
  not retire; an instruction in writeback with an exception does not retire and its exception is
  not taken (it recurs after the resume). An operation in the memory stage that was allowed its
  side effect (peripheral or system-register access) retires first. A halt request ends ``wfi``
  (``wfi`` retires, ``dpc`` is the next instruction). The halt has priority over interrupts and
  the NMI (they stay pending). ``dcsr.cause`` = 3.
* Debug mode. The frontend fetches nothing and nothing issues; interrupts and the NMI are not
  taken; the privilege is M and ``dcsr.prv`` holds the privilege the core halted in.
  ``mcycle`` and ``minstret`` stop while ``dcsr.stopcount`` is 1; ``dbg_stoptime`` (core clock
  domain, from ``ib_core``) is 1 while halted and ``dcsr.stoptime`` is 1, for the machine timer.
* Resume. ``resumereq`` while halted: the core leaves debug mode at ``dpc`` with privilege
  ``dcsr.prv``. A resume that arrives while an operation is in progress in the core domain
  (a system-bus access in the load-store unit, an abstract register access) is held there
  until the operation has ended, then carried out; ``allresumeack`` stays 0 meanwhile. The core
  never leaves debug mode under a debug memory access. ``resumereq`` while ``haltreq`` is 1 in
  the same write, or while not halted, is
  ignored. A core reset also takes the core out of debug mode: a resume request that the core
  reset meets is dropped by the crossing and ends with the reset (``allresumeack`` = 1 once the
  debug domain sees the core in reset); it is never carried out after the reset, where it
  would resume a halt-on-reset halt that the debugger has not seen.
* Single step. Resume with ``dcsr.step`` = 1 issues exactly one instruction, alone in slot 0.
  When it retires the core halts with ``dpc`` = the next instruction and ``dcsr.cause`` = 4. If
  it traps, the trap is taken and the core halts before the handler's first instruction
  (``dpc`` = the trap vector). While stepping, interrupts are not taken unless ``dcsr.stepie``
  is 1; the NMI is taken (then the core halts at the NMI handler). ``wfi`` stepped retires at
  once. ``mret`` and ``fence.i`` stepped halt at their target.
* ``ebreak``. In M-mode with ``dcsr.ebreakm`` = 1, or U-mode with ``dcsr.ebreaku`` = 1,
  ``ebreak`` and ``c.ebreak`` enter debug mode instead of the breakpoint exception:
  ``dpc`` = the ``ebreak``, ``dcsr.cause`` = 1; the instruction does not retire.
* Halt-on-reset. With the halt-on-reset request set, the core halts after every core reset
  before its first instruction retires (``dpc`` = ``boot_addr_i``, ``dcsr.cause`` = 5). The
  request lives in the debug domain and survives the core reset; the core domain starts with a
  pending halt-on-reset check that the synchronized request confirms or cancels within three
  core cycles, before the first instruction can reach writeback.
* Halt causes, highest priority first: trigger (2), ``ebreak`` (1), halt-on-reset (5), halt
  request (3), step (4).

Debug CSRs
~~~~~~~~~~

Reached by abstract commands while halted; ``dcsr``, ``dpc``, ``dscratch0/1`` raise an
illegal-instruction exception when a program accesses them (debug mode runs no instructions).

========= ============= ====== ====== ============================================================
Address   Name          Access Reset  Fields
========= ============= ====== ====== ============================================================
0x7B0     ``dcsr``      RW     see    debugver [31:28] = 4 RO; ebreakm [15]; ebreaku [12];
                                      stepie [11]; stopcount [10]; stoptime [9]; cause [8:6]
                                      RO; nmip [3] RO (NMI pending); step [2]; prv [1:0] (WARL:
                                      3 = M, any other value written reads 0 = U; reset 3).
                                      Other bits 0. Reset 0x4000_0003, with the core (the
                                      debug CSRs are core-domain state).
0x7B1     ``dpc``       RW     0      bit 0 reads 0
0x7B2     ``dscratch0`` RW     0
0x7B3     ``dscratch1`` RW     0
========= ============= ====== ====== ============================================================

Abstract commands
-----------------

Only Access Register (``cmdtype`` 0). ``command`` fields: cmdtype [31:24], aarsize [22:20],
aarpostincrement [19], postexec [18], transfer [17], write [16], regno [15:0].

* ``cmderr`` not 0: the write of ``command`` is ignored (no error on the transfer beyond that
  the command did not run: ``PSLVERR`` is set).
* ``busy``: a write while busy sets ``cmderr`` = 1 and ``PSLVERR``.
* cmdtype other than 0, aarsize other than 2 (32 bits), aarpostincrement = 1 or postexec = 1:
  ``cmderr`` = 2 (not supported); nothing runs.
* transfer = 0: nothing runs, the command succeeds.
* regno 0x0000..0x0FFF: the CSR of that number; 0x1000..0x101F: GPR x0..x31 (x0 reads 0,
  writes are ignored). Any other regno: ``cmderr`` = 3 (exception).
* The core is not halted: ``cmderr`` = 4 (halt/resume). A CSR that does not exist, or a write to
  a read-only CSR (address bits [11:10] = 11): ``cmderr`` = 3. A CSR access has the effects of a
  CSR instruction in M-mode (a write of ``mstatus`` changes ``mstatus``); ``dcsr``, ``dpc``,
  ``dscratch0/1`` and the trigger CSRs are accessible.
* write = 1 writes ``data0`` into the register; write = 0 reads the register into ``data0``.
* ``busy`` is 1 from the write of ``command`` until the core's answer has arrived.

System bus
----------

Memory access through the load-store unit, reaching what a load or store of the core reaches
(ITCM, DTCM, the peripheral port, the core-local registers; the AXI regions once the D-cache
is built), with the core's address decode and access faults. Only while the core is halted.

* Access size: ``sbaccess`` 0, 1, 2 (8, 16, 32 bits); others: ``sberror`` = 4.
* The address must be aligned to the size, else ``sberror`` = 3 and nothing is accessed.
* The core is not halted: ``sberror`` = 7 (other) and nothing is accessed.
* An access fault of the load-store unit (unmapped address, double-bit ECC error, peripheral
  or system-register error, a load outside what the core may load): ``sberror`` = 2.
* A read returns the value zero-extended into ``sbdata0``. A write stores the low bytes of
  ``sbdata0`` and completes when it has left the store buffer (the store is followed by a
  fence), so a following fetch after resume sees it. A store error that the memory reports
  only after the store left the buffer (an imprecise error, e.g. a double-bit error in a
  read-modify-write) is not seen by ``sberror``.
* With ``sbautoincrement`` = 1, ``sbaddress0`` increases by the access size after each access
  that succeeded.
* While ``sberror`` or ``sbbusyerror`` is not 0 no access starts (the transfer that would start
  one gets ``PSLVERR``).
* An access that would start while ``sbbusy`` is 1 sets ``sbbusyerror`` and ``PSLVERR``.

Triggers
--------

``Cfg.DbgTriggers`` (4) triggers of type 6 (``mcontrol6`` of the Sdtrig extension), selected by
``tselect``. The trigger CSRs are accessible from M-mode programs and from abstract commands.

========= ============ =========================================================================
Address   Name         Fields
========= ============ =========================================================================
0x7A0     ``tselect``  index of the trigger the other CSRs show, 0..DbgTriggers-1; a write of a
                       larger value leaves it unchanged
0x7A1     ``tdata1``   ``mcontrol6``: type [31:28] = 6 RO; dmode [27] (writable only in debug
                       mode; when 1, M-mode writes to this trigger's tdata1..2 are ignored);
                       hit0 [22] (set when the trigger fires, written by software); select [21]
                       (kept only with store = 1, load = 0 and execute = 0, else reads 0);
                       action [15:12] (0 breakpoint exception, 1 enter debug mode; 1 only with
                       dmode = 1, else it reads 0; other values read 0); chain [11] (reads 0 in
                       the last trigger, and with dmode = 0 when the next trigger has dmode =
                       1; a debugger write that sets dmode behind a trigger with dmode = 0 and
                       chain = 1 is ignored); match [10:7] (0 equal, 1 NAPOT, 2 greater or equal,
                       3 less than; other values read 0); m [6]; u [3]; execute [2]; store [1];
                       load [0]. Reset 0x6000_0000. Every other field reads 0.
0x7A2     ``tdata2``   compare value (reset 0)
0x7A3     ``tdata3``   reads 0, writes ignored
0x7A4     ``tinfo``    RO 0x0100_0040: version 1, type 6 only
0x7A5     ``tcontrol`` mte [3], mpte [7]; other bits 0. Reset: mte = 1, mpte = 0. A trap
                       into M-mode sets mpte = mte and mte = 0, ``mret`` sets mte = mpte
========= ============ =========================================================================

Matching, for a trigger with m (M-mode) or u (U-mode) set for the current privilege:

* execute: the address of an instruction (``select`` = 0). With ``select`` = 1 execute does not
  match.
* load, store with ``select`` = 0: the byte address of the access. An AMO is a load and a
  store; a cache-block operation (``cbo.*``) is a store, matched on its address (rs1) only.
* store with ``select`` = 1: the store data, right-aligned as in the register (``sb`` compares
  the low byte zero-extended). Load data is not compared (load with ``select`` = 1 does not
  match).
* match 0: value = ``tdata2``; 2: value >= ``tdata2``; 3: value < ``tdata2`` (unsigned);
  1 (NAPOT): the trailing ones of ``tdata2`` up to bit 30 give the mask, so ``tdata2`` =
  base | (size/2 - 1) covers the naturally aligned range base..base+size-1, of at least 2 bytes.
* chain = 1 on trigger i: trigger i+1 fires only when trigger i matches the same instruction;
  trigger i does not fire on its own.
* Timing: every trigger fires before the instruction: it does not retire, has no effect and,
  for a load or store, makes no access. action 0: breakpoint exception, ``mcause`` = 3,
  ``mtval`` = the instruction's address (execute) or the access address (load, store).
  action 1: debug mode, ``dcsr.cause`` = 2, ``dpc`` = the instruction. ``hit0`` of each firing
  trigger is set. Native M-mode triggers (the debug specification's ``tcontrol`` solution): a
  trigger with action 0 does not fire in M-mode while ``tcontrol.mte`` = 0, so a breakpoint
  trigger does not fire again inside its own trap handler; ``mret`` re-enables it.
* Priority: a trigger of the instruction in slot 0 before one of slot 1; triggers before every
  other exception of the same instruction.
* Implementation (``rtl/csr/ib_dbg_triggers.sv``): the compare is made in every cycle of the
  memory stage from the stage's registers (the PCs and the memory record with its registered
  address), beside the PMP's check of the same address, and registered beside writeback's
  record as the pair moves on; writeback then turns the firing slot into a non-retiring
  breakpoint exception or a debug-mode entry. While a trigger fires on the memory operation,
  or on the older instruction of its pair, the load-store unit answers the operation at once
  without an access, as it answers a PMP denial (``trig_deny_i``): no store-buffer entry, no
  peripheral, system-register, device, SC, AMO or cache-block access. A TCM load whose read was
  already granted from execute reads the word and drops it. The execute stage's address path
  into the TCM request is not touched: the compare adds one OR gate to the PMP's denial into
  the memory-stage answer.

Core interface
--------------

``ib_core`` ports (core clock domain, ``ib_if_pkg``):

* ``dbg_halt_req_i`` (level), ``dbg_halt_on_reset_i`` (the halt request is a halt-on-reset:
  ``dcsr.cause`` 5 instead of 3), ``dbg_resume_req_i`` (one-cycle pulse, taken only while
  halted), ``dbg_halted_o``, ``dbg_running_o`` (out of reset and not halted),
  ``dbg_stoptime_o``.
* ``dbg_reg_req_valid_i`` (one-cycle pulse) with ``ib_dbg_reg_req_t``; ``dbg_reg_rsp_valid_o``
  (one-cycle pulse) with ``ib_dbg_reg_rsp_t`` in a later cycle; ``err`` = no such register, a
  read-only CSR written, or not halted (the core-domain half tells these apart by
  ``dbg_halted_o``). One request at a time.
* ``dbg_mem_req_valid_i``/``dbg_mem_req_ready_o`` with ``ib_dbg_mem_req_t``;
  ``dbg_mem_rsp_valid_o`` with ``ib_dbg_mem_rsp_t``, one response per request, in order.
  ``ready`` only while halted and no debug memory access is in flight.

Inside the core, ``ib_dbg_lsu_mux`` sits between the backend and the load-store unit. While
halted it presents a debug access as a memory-slot operation: a load (zero-extending) or a
store in the execute-to-memory handshake, ``lsu_nonspec`` = 1 while it waits, ``lsu_commit`` in
the cycle after its response (``lsu_flush`` instead if it faulted), then for a store a
``fence`` that completes when the store buffer is empty. The backend sees no response of these
operations.

Clock-domain crossings and resets
---------------------------------

* ``ib_sync_handshake`` carries a request (kind, register or address, size, write data) from
  the debug domain to the core domain, and one carries the answer (read data, error code)
  back; a third carries the run-control status word (halted, running, a toggle per resume)
  from the core domain, offered again whenever it is free. ``ib_sync_2ff`` carries the levels
  ``haltreq`` and ``resethaltreq`` into the core domain and "core out of reset" into the debug
  domain, and synchronizes ``dbg_disable_i`` (both domains) and ``dbg_auth_i``;
  ``ib_sync_pulse`` carries ``resumereq`` in.
* ``ndmreset`` is a register of the debug domain; it is combined with ``rst_ni`` in front of
  the core reset's ``ib_rst_sync_guard``, whose first flop samples it, so it asserts and
  releases the core reset synchronously to ``clk_i`` (three to four core cycles after it
  rises, ``doc/integration.rst``). It does not reset the TCMs or the AXI slave.
* Every crossing tolerates a reset of one side while the other runs. The resume crossing is
  ``ib_sync_pulse`` with ``ResetTolerant`` = 1 (``doc/common.rst``): a reset of either side
  makes no resume; a pulse that a reset of the destination meets is dropped. The synchronizer
  of "core out of reset" carries a constant 1 beside it: until it reads 1 after a debug reset,
  an APB4 transfer waits (``PREADY`` low, not seen by the registers), so no register answers
  from the synchronizer's reset values. A status word that arrives while "core out of reset"
  reads 0 is dropped (a word from before a core reset can arrive only in the first two debug
  cycles of the reset, and the low time below exceeds that), and the hart counts as unavailable
  until a word has arrived since it left reset. In the core
  domain, ``haltreq`` and ``resethaltreq`` show their reset values for two core cycles after a
  core reset; the halt-on-reset check holds for ``SettleCycles`` = 3 cycles, and no instruction
  can retire within them. "Core out of reset" rises only after that check has settled, so the
  shortest core reset keeps it low for at least six core cycles (14 ns, longer than the 10 ns
  debug clock period): the debug domain sees every core reset.
* A core reset while the debug domain runs: the debug domain sees "core out of reset" fall and
  ends a pending command with ``cmderr`` = 4 and a pending system-bus access with ``sberror``
  = 7; sets ``allhavereset``. Each operation carries a tag, the next value of a 3-bit counter
  (``ib_dbg_pkg::OpTagWidth``), that comes back with its answer; an answer whose tag is not the
  pending operation's is dropped. The counter is reset only by the power-on reset: after a
  debug reset (or a module reset) during an operation, the next operation's tag differs from
  the one whose answer may still arrive. One operation at a time means a new one can start
  while an old answer is outstanding only after a debug or module reset, so a stale answer
  would need eight operations started while it is in flight. Both handshakes are reset tolerant
  (``doc/common.rst``): an operation
  in flight when the core domain is reset is dropped, not carried out after the reset; one
  that had reached the core may or may not have been done.
* Static timing: each crossing's data register is held stable from request to acknowledge, so
  its paths to the destination domain carry a ``set_max_delay -ignore_clock_latency`` of one
  destination period in ``syn/ib_top.sdc``.

Microarchitecture
-----------------

* ``ib_dbg_apb`` (debug domain): the registers, the APB4 completer and one operation at a time
  towards the core (request held until the crossing takes it, answer always taken).
* ``ib_dbg_core_if`` (core domain): turns an operation into an abstract register access or a
  debug memory access, answers "not halted" at once when the core is not halted, forms the
  halt request (``haltreq``, or the halt-on-reset check after a core reset; masked while debug
  is disabled), holds a resume until no operation is in progress, and releases a halted core
  while debug is disabled.
* ``ib_dbg_module``: both halves and the crossings.
* ``ib_csr_debug`` (backend): debug-mode state (halted, single step), ``dcsr``, ``dpc``,
  ``dscratch0/1``; its read port wraps the CSR unit's, so the debug CSRs are reached by the
  same read and write ports as every CSR.
* ``ib_wb_stage``: the halt decision, taken between instructions as an interrupt is, before
  interrupts and the NMI; the resume redirect. The frontend's fetch enable is low while halted.
* ``ib_dbg_reg_access`` (backend): abstract access through register-file ports 0 and the CSR
  ports, two cycles per access.
* ``ib_dbg_lsu_mux`` (core): debug memory access as memory-slot operations.

Tests
-----

``debug_bringup`` (``dv/env/ib_test_debug.sv``, both configurations): halt, register and
memory access, a missing CSR, an unmapped and a misaligned bus access, one single step,
triggers with action 1 (execute at ``dpc``, a NAPOT range chained with an execute address, a
store to ``tohost``; ``tinfo``, ``tdata1`` and ``hit0`` read back), ``ebreak`` into debug mode
(written into free ITCM over the system bus, ``dpc`` pointed at it) and the resume while
``alu_pairs`` runs under the reference-model checker, with ``mcycle`` read twice in debug
mode with ``stopcount`` 0 (it counts) and 1 (it stops); after the program's end, ``ndmreset``
with halt-on-reset (cause 5 at the boot address, ``allhavereset`` until ``ackhavereset``) and
``dmactive`` = 0 (``data0`` refused, then 0). ``apb_idle`` accesses only addresses outside the
register map. ``tb_cdc_reset`` resets each side of a reset-tolerant handshake and of the
reset-tolerant pulse crossing (both directions) alone.

``ib_test_debug_ops`` (``dv/env/ib_test_debug_ops.sv``, both configurations) runs
``dv/tests/cases/debug_target.S`` (loads and stores of each size, divides, AMOs, compressed
instructions, an ecall every eighth round and a timer interrupt waited for in ``wfi`` every
sixteenth) under the reference-model checker with host DMA into the DMA window: ``debug_halts``
and ``debug_halts_noamo`` (halts at random points and in ``wfi``, with and without the AMOs),
``debug_regs`` (every GPR, CSRs and the debug CSRs' fields, every ``cmderr`` but 1, a command
and a bus access while running), ``debug_sysbus`` (8, 16 and 32 bits with auto-increment and
read-on-data, ``sberror`` 3 and 4), ``debug_sbbusy`` (a peripheral read with up to 200 wait
states outlasts the transfer: ``sbbusy``, ``sbbusyerror`` with ``PSLVERR``, an access refused
while it is set, an abstract command written while such a read is in flight: ``cmderr`` 1 with
``PSLVERR``), ``debug_steps`` (steps with ``stepie`` 0 and 1, of an ``ecall`` and of
``wfi`` with the timer interrupt pending; ``mstatus`` read before and after a stepped
``csrsi``), ``debug_triggers`` (action 1: execute, load and
store address and store data with each match, a chain, a trigger with u only),
``debug_trigger_amo`` (an execute trigger on an AMO: the AMO makes no access),
``debug_reset_dbg`` (the debug domain alone during a system-bus write while halted: the core
stays halted), ``debug_reset_core`` (the core domain alone during an abstract command, then
halt-on-reset after ``rst_ni``; the TCMs keep their contents) and ``debug_stoptime`` (after the
program's end: the ``time`` CSR counts while halted with ``dcsr.stoptime`` 0, holds with 1 and
counts again after the resume). ``reset_ndm_dma`` (``doc/testplan.rst``) runs ``ndmreset``
under host DMA. ``debug_nmi`` (``dv/env/ib_test_debug_nmi.sv``, ``nmi_wfi.S``): a halt while
the core sleeps in ``wfi``, an NMI that comes while halted (pending: ``dcsr.nmip`` 1, no entry)
and is taken at once after the resume, an execute trigger that halts at the NMI handler's
first instruction (``mnepc``, ``mnstatus`` read there), a step inside the handler, then every
later ``wfi`` woken by an NMI; each pulse gives one NMI entry. ``debug_trig_m`` (a program that sets triggers with action 0 itself; the
reference model models them) runs execute, load, store and store-data triggers, a chain and a
u-only trigger, each breakpoint exception checked on the retire port. The APB4 rules are
checked on every transfer of every test (``dv/tb/ib_apb_checker.sv``). Not run yet: triggers in
U-mode, a trigger on an SC, peripheral or system-register access, action 0 on an AMO, a command
while an abstract command is busy (not reachable from the port: every register access ends
within ``WaitLimit``), an NMI that arrives while the core is stepping.

``debug_openocd`` and ``debug_gdb`` (``dv/env/ib_test_debug_openocd.sv``,
``ib_test_debug_gdb.sv``, both configurations) drive the module with real debuggers. The test
bench's JTAG TAP and debug transport model (``dv/debug/ib_jtag_dtm.sv``: IDCODE, ``dtmcs`` at IR
0x10, ``dmi`` at IR 0x11 with 7 address bits; a test-bench model, not product RTL) turns each
DMI access into one APB4 transfer, and answers a scan that finds an access still in flight with
the specification's busy status. A DPI-C server of OpenOCD's remote_bitbang protocol
(``dv/debug/ib_rbb_server.cc``) listens on 127.0.0.1 on a port the kernel chooses; the test
starts OpenOCD 0.12 with ``dv/debug/openocd.cfg`` (memory through system-bus access) and ends
itself: each debugger runs under a wall-clock limit and a cycle watchdog, and a missing or
failing debugger fails the test. ``debug_openocd`` runs ``dv/debug/debug_openocd.tcl`` on
``debug_openocd.S``: examine, halt (cause 3, ``pc`` at the spin loop), every GPR read against
the program's values, written and read back, ``misa``, ``mhartid``, ``mvendorid``, ``mtvec`` and
``mstatus`` against the specification and the program, ``mscratch``, ``mepc`` (bit 0),
``dscratch0/1`` written and read, ``mcycle`` counting in debug mode, memory read and written
through the system bus in 8, 16 and 32 bits and a block read, a hardware breakpoint (a
trigger, cause 2), a single step (cause 4) and the resume; the program then checks every
register and the memory the debugger wrote. ``debug_gdb`` starts the core on a spin loop
(``debug_gdb_boot.S``); gdb-multiarch, connected with ``target extended-remote`` to OpenOCD's
GDB port (free at run time), halts it, loads ``debug_gdb.elf`` into ITCM and DTCM, stops at a
function on a software breakpoint (``ebreak`` with ``dcsr.ebreakm``), reads its argument and
an array against the program's values, stops at the end of test and lets the program end.
OpenOCD 0.12 steps with a hardware breakpoint's trigger set (it takes out only watchpoints), so
the script removes the breakpoint before the step, as GDB does. The reference-model checker
runs in both.

``ib_test_debug_robust`` (``dv/env/ib_test_debug_robust.sv``, both configurations, on
``debug_target.S`` with host DMA): ``debug_dmactive_read`` (``dmcontrol`` read while
``dmactive`` is 0: no ``PSLVERR``, 0), ``debug_module_reset`` (``dmactive`` 0 and 1 while a
system-bus read of a slow peripheral is in flight: ``sbbusy`` and ``sberror`` 0 at once, then an
abstract read of x5 that waits behind the abandoned access: ``data0`` read and ``data1``
written while busy give ``PSLVERR`` and ``cmderr`` 1, ``data1`` unchanged, x5 as the checked
records wrote it), ``debug_reset_tag`` (the debug domain reset alone during such a read, then
x5 read: its value, not the read's answer), ``debug_resume_sysbus`` (``resumereq`` during such
a read: ``dmstatus`` shows the core halted while ``sbbusy`` reads 1, the read completes, the core
resumes and the program ends under the checker) and
``debug_integration`` (``dbg_auth_i`` low and ``dbg_disable_i`` high: ``authenticated`` 0,
``dmcontrol`` refused, no halt request at the core for 3000 cycles; a halted core released by
``dbg_disable_i``; after the program's end the ``dbg_ndmreset_o`` output follows
``dmcontrol.ndmreset``) and ``debug_status_word`` (after the program's end, 40 core resets by
``ndmreset`` with halt-on-reset, ``dmstatus`` read back to back from each release to the
halt: no read shows the hart halted or running while unavailable, or halted and running).

Figures
-------

Measured by ``debug_bringup`` and reported by ``make bench`` (its run ``debug``; the
specification states no target, so they are reported and never missed), ftl; channel measures
the same values:

* ``debug_halt_latency_cycles`` = 1: core cycles from the halt request at the core
  (``dbg_halt_req_i``) to ``dbg_halted_o``, for a halt that finds nothing blocking it. The test
  counts the core clock edges from the first sample with ``dbg_halt_req`` high to the first
  with ``dbg_halted`` high (a halt in the next cycle counts 1).
* ``debug_abstract_read_dbg_cycles`` = 7: access-phase cycles of the APB4 write of ``command``
  that reads a register, until ``PREADY``, the cycle with ``PREADY`` high included (a transfer
  without wait states counts 1). The write also has its one setup-phase cycle; reading the
  value is a second transfer, of ``data0`` (two cycles).
