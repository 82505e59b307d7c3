Known issues
============

The one list of failing tests, missed targets, features not yet built, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet built
----------------------

* I-cache: not built. A fetch outside ITCM returns an instruction access fault; the AXI
  instruction master is idle.
* D-cache, uncached and device paths: the top-level tests ``dcache_port``, ``dcache_lines``,
  ``dcache_device``, ``dcache_bus_err`` and ``random_dcache_1`` to ``_4`` reach the Memory,
  Uncached and Device regions, the whole-cache flush through the cache-control registers and
  the fault collector's log of the D-cache's AXI error events (``doc/testplan.rst``). Not run
  at the top level: errors on write-backs and on stores merged into a refill, data and tag
  errors injected through the fault collector, error injection in the random streams, and
  cbo.inval of dirty lines (the reference model has no cache state and keeps the data).
* D-cache, uncached and device paths: the load-store unit's D-cache port drives the D-cache
  in ``ib_top``; the cache runs on its bring-up bench (``dv/tb_dcache``). At the top level
  ``icache_smc`` and ``random_icache_*`` reach it with stores into code and loads of code in
  Memory. The cache-control registers are
  reachable only once the system-register bus exists; the D-cache's error events and
  injection inputs are not connected (tied off in ``ib_top``); the I-cache's maintenance port
  is answered in ``ib_top``.
* Zicbom privilege: a cbo in U-mode is executed whatever ``menvcfg.CBIE`` and ``CBCFE`` say;
  the decoder has no privilege input and ``menvcfg`` is not built.
* D-cache, uncached and device paths: not built. A data access outside the TCMs and the
  peripheral window raises an access fault; the AXI data master is idle. LR/SC and AMOs work on
  DTCM only.
* PMP: not built; every access is permitted in both modes. The PMP CSRs read zero and ignore
  writes. The load-store unit's inputs ``pmp_deny_i`` and ``lsu_user_i`` are tied to 0 in
  ``ib_core``, so its handling of a denied operation has not been exercised by any test.
* U-mode accesses to the system-register window are not refused: the load-store unit's
  ``lsu_user_i`` (effective data privilege) is tied to 0 until the PMP unit drives it, so the
  interrupt controller and the timer see every access as an M-mode access.
* Debug module: not built; every APB4 access completes at once with PSLVERR. ``wfi`` has no
  halt request to end its wait yet.
* Fault collector, connections not yet made: the TCMs take no injection (their inject ports
  are tied off in ``ib_top``; ``fault_inj_tcm``). The registers, the D-cache's and the
  load-store unit's events and the D-cache's injection are reached by the
  fault tests (``doc/fault.rst``, "What was run"); the section "Integration in this state" of
  ``doc/fault.rst`` still describes the earlier tree. No top-level test runs the instruction
  master's timeouts or the I-cache's injection (no test fetches from Memory).
  writes.
* Debug, ``dbg_stoptime``: the output exists on ``ib_core`` but the machine timer that it
  stops is not built, so ``dcsr.stoptime`` has no effect yet.
* Fault collector (timeouts, retire watchdog, windowed watchdog, error logs, error injection,
  safe state): not built; ``fault_o``, ``fault_fatal_o`` and ``safe_state_o`` stay low and the
  TCMs' error events are not logged anywhere at the top level.

* System-register bus: the load-store unit's port to the core-local registers exists, but no
  fabric or target is behind it: ``ib_top`` answers every access with ``err`` (a precise access
  fault).
* Error events of the load-store unit (``lsu_err_event``, an error answer to a posted
  peripheral store) reach no logger until the fault collector is built; the error of such a
  store is silent at the top level meanwhile.

Data loss and hangs that these leave open
-----------------------------------------

* A byte or halfword store whose read-modify-write finds a double-bit error in its TCM word
  writes nothing (the store has retired, so it cannot trap). The fault collector logs the
  TCM's fatal event and raises ``fault_fatal_o``, ``safe_state_o`` and the NMI, but software
  cannot read the log entry until the system-register bus exists.
* The peripheral timeout unit completes a request waiting past its limit with ``err``, but the
  load-store unit still completes every peripheral access in one cycle and ignores ``ready``
  and ``err`` (above), so a peripheral that stalls is not yet turned into an access fault.
  The retire watchdog is off at reset and cannot be turned on until the system-register bus
  exists, so no hang of the core is bounded in time yet in this tree.

Failing tests
-------------

* ``irq_latency`` (ftl, channel): the checker now compares every retirement's CSR write, and
  the reference model does not model the interrupt controller's context stack (``mret`` of a
  controller handler restores ``mstatus.MPP`` from the stack in the RTL, not in the model), so
  the first ``csrci mstatus`` after a popping ``mret`` writes a different ``MPP`` in the two.
  The program's own checks and the latency figures are unaffected.
* ``dcache_port`` (ftl, channel): the program expects the stand-in that answered every access
  of the D-cache port with a bus error before the D-cache was built; with the D-cache in place
  its loads and atomics complete, so its expected trap list no longer holds. It is to be
  rewritten against ``doc/dcache.rst``.
* ``scrub_intvl_raise`` (ftl, channel): raising the fault collector's ``SCRUB_INTVL``
  while a scrub read waits for its bank withdraws that read: ``ib_tcm_scrub`` computes its
  request from the count against the new interval, so a count below the new value drops a
  request that was not granted, and its own handshake assertion ``a_req_held`` fails in
  ``u_dtcm.u_scrub`` (seed 1: ftl at 20,241,683 ps, about cycle 8,600 from the start; channel
  at 3,370,673 ps). The scrub read is delayed, not lost, but the request breaks the rule that
  a request is held until granted.

* ``fault_axi_err``, ``fault_axi`` (ftl, channel): every AXI error response and every
  timeout on the data master is logged twice: once by the data timeout unit (input 12, as
  ``doc/fault.rst`` specifies) and once more by the D-cache (input 9, ``ERR_SRC_AXI_READ`` or
  ``ERR_SRC_AXI_WRITE``; a posted store's entry carries its byte enables 1111), while
  ``doc/fault.rst``, "Event sources", says that the caches do not report AXI responses
  themselves (``doc/dcache.rst``, "Uncached and device paths", says that they do: the two
  specifications disagree). A line refill that times out gave five entries: the unit's and
  four of the D-cache. The log fills faster, ``CNT_UNC`` counts each error more than once, and
  with ``NMI_EN.UNC`` each error requests the NMI twice: two NMIs two cycles apart, the second
  taken inside the first one's handler, which overwrites ``mepc`` and ``mstatus.MPP`` (seen
  with the start-up code's trap entry as the NMI handler of the posted-store timeouts: the
  handler's ``mret`` ran in U-mode and trapped as an illegal instruction). ``fault_axi_unit``,
  ``fault_axi_err_unit`` and ``fault_axi_refill`` run the same checks with the D-cache's
  entries read and ignored, and an NMI vector that needs no ``mret``.
* ``fault_periph`` (ftl, channel): a peripheral load whose pins answer after ``PP_TMO`` (limit
  20, answer 21 cycles after the start) stops the simulation with the peripheral timeout
  unit's own assertion ``a_pins_held`` (``rtl/fault/ib_periph_timeout.sv``): the request on
  the ``pp_`` pins changes while ``pp_ready_i`` is low around the timeout cycle (the unit
  switches from the live request of the load-store unit to its copy). The peripheral agent's
  check (address, direction, byte enables and write data held) does not see a change, so a
  field it does not compare (the write data of a read) is the one that moves.
  ``fault_periph_inj`` runs the rest of the peripheral checks (answers in time up to the limit
  cycle, ``INJ_PP``, limit 0). The unit's own bench fails on the same rule: ``tb_fault_pp``
  reports "request on the pins changed before their ready" at cycles 85 and 122 (this tree's
  RTL; the bench is unchanged).
* ``fault_inj_tcm`` (ftl, channel): the TCMs take no error injection yet (their inject ports
  are tied off in ``ib_top``), so ``INJ_MEM_CTRL.ARM`` with target ITCM or DTCM never clears
  and no error is injected. The other fault tests inject TCM errors with the test bench's ECC
  injector instead.
* ``irq_amo`` (ftl, channel): a controller interrupt is taken while a DTCM AMO is between its
  read and its write: the load-store unit's assertion ``a_amo_not_flushed`` fails
  (``lsu_flush_i`` high with ``mem_state_q`` in ``MEM_AMO_READ``..``MEM_AMO_WRITE``; at
  48,642,393 ps in ftl, 34,907,932 ps in channel, the first ``amoadd.w`` of phase 7). ``lsu_side_effect_o``
  is set only from the grant of the AMO's write, so the writeback stage's ``take_irq`` is not
  held off during the locked read, against ``doc/irq.rst`` ("a memory operation that has
  started a side effect" blocks the interrupt). ``irq_nest`` runs the same program with LR/SC
  in place of the AMOs.
* ``debug_halts`` (ftl, channel; debug_target with four AMOs back to back per round): a halt
  request that meets an ``amoadd.w`` between its read and its write in the memory stage flushes
  it: ``lsu_flush_i`` is high while ``ib_lsu``'s ``mem_state_q`` is in one of ``MEM_AMO_READ``
  to ``MEM_AMO_WRITE``, and the assertion ``a_amo_not_flushed`` of ``rtl/lsu/ib_lsu.sv`` fails
  (ftl at 46,322,335 ps, channel at 11,702,646 ps, seed 1; the last retired instruction is the
  one before an ``amoadd.w``). ``doc/debug.rst`` lets a memory-stage operation with a side
  effect retire before the halt; the halt must either wait for the AMO or not start it.
* ``debug_steps`` (ftl, channel): a single-stepped ``csrsi mstatus, 8`` retires (its record is
  on the retire port and checked) but ``mstatus.MIE`` stays 0: ``mstatus`` reads 0x0000_0080 by
  an abstract command before and after the step. An abstract write of ``mstatus`` and the step
  of a ``nop`` keep MIE as written, and a step with ``stepie`` 1 then takes the pending timer
  interrupt and halts at the handler, so the write of the stepped CSR instruction is lost.
* ``debug_reset_dbg`` (ftl, channel): with the core halted, a reset of the debug domain alone
  (``dbg_rst_ni`` low for about one debug-clock cycle during a system-bus write, ``rst_ni``
  high) lets the core leave debug mode: 61 (ftl) and 58 (channel) instructions retire within
  100 core cycles after the release, with no ``resumereq``, and ``dmstatus`` then shows
  ``allrunning``. ``doc/debug.rst`` leaves the core only through ``resumereq``; the resume
  crossing (``ib_sync_pulse``) seems to pass a pulse at the reset of its source side.
* ``debug_trigger_amo`` (ftl, channel): an execute trigger (action 1) on an ``amoadd.w`` halts
  before the AMO retires, but the AMO has already added to memory; after the resume it runs
  again and the reference model sees the doubled sum. This is the deviation named below ("Debug
  triggers on loads and stores with a side effect"), shown by a test.

Missed targets
--------------

* ``make pnr`` (layout of the smallest configuration): not reached. channel synthesizes to
  about 90,000 cells, past the 40,000 of a whole layout; the backend alone is about 46,000,
  past the limit even unit by unit. The unit-by-unit layout flow is not built, so the target
  stops with an error (``doc/implementation.rst``).

Weaknesses found by tests, probes or reading
--------------------------------------------

* A load fully covered by a buffered full-word store into a DTCM word with a double-bit error
  still reads the TCM word and reports its uncorrected error again (one more log entry for a
  word that the store replaces); ``fault_log`` drains the store buffer with ``fence`` first.
* The retire watchdog can fire more than once for one stall: an NMI taken while an uncached
  load waits restarts the load, which waits again for the uncached read slot (``fault_wdt``
  accepts one to four fatal entries, each with its NMI).

* AXI timeout units (``doc/fault.rst``): one outstanding transaction per ID and direction (a
  cache that reuses one ID for several outstanding reads is held to one at a time); AR and AW
  take one cycle more on the way to the port; the completion of an expired read waits while
  another read burst is open at the cache, up to one more limit; a late response that never
  comes keeps its slot and ID blocked until reset (there is no register to release it).
* The collector's NMI reaches the core as ``nmi_i || fault_nmi`` and the core takes an NMI on
  a rising edge, so fault NMIs are not seen while ``nmi_i`` is held high.
* Under a flood from many sources at once the collector's one holding register per source
  drops events; they are counted in ``CNT_OVF.QUEUE_DROP`` but not logged or classed.
* The windowed watchdog's crossings assume that ``rst_ni`` and ``wdt_rst_ni`` are asserted
  together; a reset of one domain alone can lose or repeat a configuration or a fault.
* PMP: a load denied in the memory stage whose TCM read already started from execute still
  reads the TCM (no side effect other than a possible corrected-error event for the scrubber
  log); the fetch check of I-cache responses runs only against the error responder that
  stands in for the I-cache. The random PMP programs (``pmp_random_1``, ``pmp_random_2``)
  run from ITCM only, use two fixed generator seeds, and lock regions only over their own
  arenas (a lock is kept until reset, so one locked round ends each program).
* The PMP covergroup (``ib_cov_pmp``) classes data accesses by the instruction's privilege:
  an access in M-mode with ``mstatus.MPRV`` and MPP = U is counted as an M-mode access.
* Spike, the comparison reference, sends an exception taken from U-mode while
  ``mnstatus.NMIE`` = 0 to its RNMI exception handler (address 0), where the RTL and the model
  take it at ``mtvec`` (the Smrnmi text gives the RNMI exception handler to M-mode exceptions
  only); the programs compared with Spike that trap from U-mode set NMIE first.
* The retire record's CSR write is the value the instruction formed, before the WARL fields of
  the CSR apply; a checker that compares it with a model must legalize it the same way.

* A load fully covered by a buffered byte or halfword store into a word with a double-bit error
  takes the buffered bytes without a fault in the RTL, while the reference model faults; the
  tests avoid that sequence (``doc/model.rst``).
* The model learns of a DMA write when its write response arrives; a DMA write racing an SC
  with no gap between them is not checked (``lrsc_dma`` leaves a gap). Telling the model at
  the write's TCM grant instead would order it correctly only if the model also knew when
  each SC's write was granted, which the retire record does not carry.
* The DTCM arbiter's starvation count of the core port decides no grant in any test: with the
  count held at 0 (tried on a copy of the source) the longest core DTCM wait in
  ``dtcm_drain_force`` stays at 3 cycles, as with the real count, because the urgent flag of
  forced drains and their loads does the count's work there. The test catches that fault
  only through its premise check (the arbiter must count the core port starved), not through
  a wait longer than 4 cycles; ``a_dtcm_starved_core_wins`` would catch a starved core that
  loses to a starved AXI-side or scrubber request, which no run has produced.
* The issue, forwarding and hazard covergroups are sampled by the random tests only, and 13
  of their bins were never hit in the last coverage report (``doc/testplan.rst``).
* A BTB entry left over from code rewritten without ``fence.i`` costs one mispredict or
  refetch before it is removed; a wrong-length 32-bit entry that spans from the previous
  block is not found by the removal and stays until replaced (``doc/frontend.rst``).
* After a mispredicted jump the global history drops the bit of an earlier branch of the same
  fetch block (prediction accuracy only).
* The backend's writeback keeps a second AMO unit that forms the stored word for the retire
  record only; synthesis keeps it while the backend's hierarchy is kept. The load-store unit's
  response (``ib_lsu_rsp_t``) has no field for that word yet: a field that the backend's memory
  stage does not read fails ``make lint``, so it comes together with the backend's use of it.
* TCM ECC hardening not built: the word address is not folded into the SECDED code (a read of
  a wrong row or a stuck address line is not detected), the all-zero and all-one codewords are
  valid, ``ib_tcm`` has no error-injection port (``inject_i``, ``inject_done_o``), and a
  partial store lost to a double-bit error is reported as an uncorrected event of the core
  source, not as a fatal ``ERR_SRC_TCM_RMW`` event with its byte enables.
* Timing of the memory-access path: the execute-stage request still runs from the operand
  forwarding select through the address add into the TCM port selection and bank arbitration
  in one cycle (``doc/implementation.rst``). ``make synth`` was not run on the D-cache port,
  the peripheral and system-register ports or the TCM lock; the D-cache request of an
  execute-stage load leaves from the same address adder.
* The reference model's interrupt controller and machine timer (``dv/model/ib_irq_model.cc``,
  ``doc/model.rst``) do not model the RTL's cycle of entry. The checker takes each controller
  entry when the RTL reports it, with the source and priority of the core's acknowledge, and
  the model checks that it may be taken (ME and HIE, the source enabled, above ``THRESH`` and
  the current level, not in service, pending within the last 12 cycles) and that no source of
  higher rank had been pending and eligible, with no write, entry or pop, for 12 cycles. A
  wrong winner inside that window, and an offer held back longer than it should be, are not
  seen by the model (the latency figures bound the second). Reads of ``ISR`` are checked only
  for bits of sources that do not exist; ``IPR`` bits only once they have held their value for
  12 cycles; ``WIN`` only for its source's priority and enable; ``MTIME``/``MTIMEH`` within 64
  of the model's count and ``time``/``timeh`` only by the counter bounds; ``mip`` is the
  RTL's. That no instruction of the interrupted context retires between a pop and a
  tail-chained entry is not checked.
* No test runs U-mode accesses to blocks 0 and 1 (``lsu_user_i`` is tied to 0, above), an
  entry with a full nesting stack (it cannot happen with 3 priority bits: the level rises with
  every entry), an NMI inside a controller handler, ``TRIG`` changed while a source is pending,
  or handlers in the cacheable region (0x8000_0000): every interrupt program keeps its
  handlers in ITCM.
* ``make bench`` measures ``irq_latency_cycles`` and ``irq_preempt_latency_cycles`` over
  ``irq_work``'s workload without AMOs (an interrupt during an AMO hits the failure of
  ``irq_amo``, above); ``nmi_latency_cycles`` is still measured over ``nmi_wfi`` only, not over
  that workload. ``irq_random`` drives sources 0..15 only and does not measure latency.
* The reference model does not model the interrupt controller, the machine timer or the
  ``time``/``timeh`` CSRs (``doc/irq.rst`` is its specification). It treats blocks 0 and
  1 of the system-register window like the peripheral window (loads take the RTL's value,
  stores are kept; their ``err`` answers are not modelled) and the other blocks as unmapped, and enters every interrupt at ``mtvec`` with
  ``mstatus.MIE`` = 0 and no nesting stack. The bring-up program ``irq_latency`` therefore
  gives every source the ``mtvec`` address as its handler, sets ``MIE`` in software and saves
  and restores ``mepc`` and ``mstatus`` in software; the checker checks every retirement and
  that each interrupt record is enabled in the model, but not the choice of handler address
  among sources, the hardware's ``MIE`` = 1 on entry, the restore from the nesting stack on
  ``mret``, the register fields of the controller and the timer, nor the ``err`` cases. The
  program checks counts, order (tail-chaining), the threshold and the end state itself.
* ``user_tasks`` reads ``time`` in U-mode under ``mcounteren.TM`` and checks only that it
  never decreases (the reference model has no ``time``/``timeh`` CSRs). No test runs
  ``timeh``, the ``err`` answers of blocks 0 and 1, the ``SIE``/``CIE`` clear path, priorities
  above 5, nesting deeper than two levels, sources 32..63, or U-mode entries through the
  controller; they are linted and elaborated only. ``timer_irq`` runs the timer and software interrupts.
* A level source that drops its line by itself can still be offered for up to four cycles
  (the line register and the two tree stages): its handler may find no request in the device.
  A handler of a level source lowers the line before its ``mret`` (a read-back of the device
  after the clearing store orders them); otherwise the source is entered again.
* The offer is held invalid for three cycles after every write to block 0, also a write that
  changes nothing; a polling loop that writes the controller delays entries.
* An NMI taken inside a controller handler overwrites ``mepc`` and ``mcause``; if its handler
  returns, the controller handler's ``mret`` no longer sees ``mcause`` = 0x8000_000B and does
  not pop, so the controller keeps that level in service and holds lower sources off. An NMI
  handler that returns restores both CSRs (the NMI has no state of its own).
* An interrupt that arrives while an exception handler runs with ``mstatus.MIE`` = 0 waits for
  its ``mret`` (as the privileged specification has it); ``irq_latency`` measures entries from
  the main line and from a running controller handler only.
* The reference model's PMP, Smrnmi, ``time`` and ``mseccfg`` are checked by the model's
  self-test only (``doc/testplan.rst``); its Memory, Uncached memory, Device and core-local
  register regions and Zicbom are on in every top-level run. The model's core-local registers
  and Device words take the RTL's value on every load (the D-cache tests check Device data
  in the program), and it has no cache state, so a ``cbo.inval`` that drops dirty data is not
  modelled (``doc/model.rst``). Its reservation is one word, the D-cache's one line: the
  tests keep every SC at the address of the LR just before it.
* The AXI memory agents' error injection of a missing or late response is not used by any
  top-level test; SLVERR and DECERR windows (``+daxi_slverr_*``, ``+daxi_decerr_*``) answer
  reads and writes alike, so a write-back error cannot be set apart from a refill error.
  Their own bench (``tb_axi_mem``) drives them from a small master; the
  WRAP and FIXED write paths, the instruction agent's read-only mode and a 32-bit port are not
  covered there. A Device load takes the RTL's value in the model; the data agent's register
  space is not yet the expected-value source.
* A host read is compared with the model only for words that no host write and no core store
  may have changed while it was in flight; the raced words are skipped, not checked.
* ``rtl/lsu/ib_lsu.sv`` holds about 720 lines of code before its assertions (ports and
  declarations included), past the coding standard's split point of about 600 lines of logic:
  the D-cache port selection and the peripheral and system-register ports are modules of their
  own, but the memory-stage state machine and its response multiplexer are still one module.
  record only; synthesis keeps it while the backend's hierarchy is kept.
* Debug crossings and one-sided resets: the two handshakes of the debug module are reset
  tolerant (``doc/common.rst``) and a core reset during an operation ends it with ``cmderr`` 4
  / ``sberror`` 7. A system-bus write that had reached the core before the reset may or may not
  have been done. ``tb_cdc_reset`` tests the cell alone; ``debug_reset_dbg`` resets the debug
  domain alone during a system-bus write (it fails, above) and ``debug_reset_core`` the core
  domain alone during an abstract command (busy clears, cmderr 0 or 4); ``ib_sync_pulse``
  (resume, resumed) and ``ib_sync_2ff`` still lose or show stale values across a reset of one
  side (a resume pulse sent while the core is in reset is lost; the debugger sees
  ``allresumeack`` stay 0).
* Debug triggers on loads and stores with a side effect: triggers are matched as the
  instruction enters writeback, so a peripheral-port or system-register access, an SC and an
  AMO have already accessed memory when their trigger fires (the instruction still does not
  retire). ``doc/debug.rst`` specifies that a firing trigger makes no access; TCM loads and
  buffered stores meet it, these do not.
* Debug triggers and the reference model: the model has the triggers with action 0 as M-mode
  software sets them (``doc/model.rst``; ``debug_trig_m`` runs execute, load, store, store data,
  each match but NAPOT on loads and >= on stores, and a chain), but no debug mode: ``dcsr``,
  ``dpc``, the halt causes, ``ebreak`` with ``ebreakm``/``ebreaku``, step and resume are checked
  by the debug tests' own means (no record retires while halted; the first record after a
  resume is at ``dpc``; a step gives one record), not by the model. Triggers in U-mode and
  action 0 on an AMO, SC, peripheral or system-register access are not run; ``debug_triggers``
  runs action 1 (set by abstract commands) with each kind and match.
* Debug, halt while the core is held (``fetch_enable_i`` low before its first fetch): the halt
  is taken only once the first instruction has reached decode, so ``allhalted`` stays 0 until
  fetch is enabled.
* Debug mode and the reference model: the model does not model debug mode. While the core is
  halted nothing retires, so the checker keeps working; a GPR, CSR or memory write by the
  debugger that the program later reads would make the model disagree, so the bring-up test
  restores every register it writes and writes memory only in the DMA buffer, which the
  program does not use. Single-stepped instructions are checked like any other.
* Debug, halt-on-reset: the core-domain check assumes the request until the synchronized value
  arrives (three core cycles after the core reset); it relies on no instruction reaching
  writeback within those cycles, which holds because fetch needs at least four. Tested through
  ``ndmreset`` (``debug_bringup``) and ``rst_ni`` alone (``debug_reset_core``). A command while
  ``busy`` (cmderr 1) is not tested (``debug_sbbusy`` tests ``sbbusyerror``): every register
  access ends within the transfer's ``WaitLimit``, so no test reaches ``busy`` from the port;
  debug during an NMI and ``dcsr.stoptime`` are not tested either.
* I-cache, found by reading: a tag bit stuck so that its entry always fails parity makes that
  way miss and be refilled on every lookup of its set, with a corrected event each time (no
  hang, but the events repeat and the way is lost); a stuck data bit alternates a refetch and
  a ``bus_err`` answer for its block (``doc/icache.rst``, "Parity and recovery").
* I-cache performance: a sequential stream that misses runs at 0.483 blocks a cycle on ftl
  (``icache_throughput``): the prefetch chain allocates only while two buffers are free, and a
  request accepted during a refill write whose line is in no buffer, or moved from the skid,
  costs one re-read cycle.
* ``random_icache_5`` fails (listed in ``dv/known_failing.txt``): a program that starts from
  Memory at once after reset, with nothing loaded into the TCMs to wait for, stores into DTCM
  while the DTCM initializer still walks the array; the store buffer's drain then waits
  longer than the load-store unit's bound and the assertion ``a_drain_lock_bound`` of
  ``ib_lsu_port_sel`` fails (at 952 ns on ftl and 582 ns on channel, some 400 and 250 core
  cycles after reset). Either the bound does not cover the initializer's walk (``TcmBytes / 4 /
  TcmBanks`` cycles) or the drain must not start before the walk ends. The other
  ``random_icache_*`` wait ``DtcmBytes / 4`` cycles before starting the core.
* BTB, observed by a variant of ``predictor`` (not in the suite): jumps cycling through one
  BTB set are all predicted after warm-up up to ``BtbWays`` + 1 of them (ftl: five in a set of
  four ways; channel: three in two), and none is predicted at ``BtbWays`` + 2 (four bubbles
  each). The geometry and the tree pseudo-LRU of ``doc/frontend.rst`` ("BTB replacement")
  would evict every entry at ``BtbWays`` + 1; the cause (an entry held outside the set, or a
  replacement that differs from the page) is not found. ``predictor`` checks ``BtbWays`` jumps
  (predicted) and ``BtbWays`` + 2 (correctness only).
* I-cache miss latency (``make bench``, ``icache_miss_first_instr_cycles``, zero-wait memory):
  13 to 16 cycles from the request of a line that misses to its first instruction in decode,
  of which the slowest spends 13 before its AR handshake and 3 after it. The AXI trace
  (``+icache_trace``) of ``icache_miss`` shows each demand AR eight cycles after the last beat
  of the previous line's two prefetches, i.e. after their two four-cycle line writes: the
  lookup of the request that misses appears to wait while refill writes hold the arrays'
  single port (``doc/icache.rst``, "Lookup and hit timing": the write outranks the incoming
  request). Not a missed target (none is stated).
* I-cache request tags are two bits and wrap after four redirects; a stale response is kept
  out by the kill protocol first, the tag compare second.
* The test benches are not linted by ``make lint``; slang flags the top-level bench's SRAM
  backdoor (a second writer of the RAM model's array), which Verilator accepts.

* D-cache (``doc/dcache.rst``), found by reading and by the bring-up bench:

  * a store takes the arrays twice (read, then write one cycle later), so the store buffer
    drains into the D-cache at one store every two cycles;
  * an MSHR writing its line (eight cycles), a victim copy (eight cycles) and a whole-cache
    operation hold off new requests; streaming loads reach about 1.5 bytes per cycle on the
    bench;
  * a miss in a set with an active MSHR, an access to a line in the write-back buffer, and a
    store to a line on which a load waits, wait until that MSHR or write-back is done;
  * a double-bit error in a dirty line being written back is written back as read (a fatal
    event); a dirty line with a tag parity error is lost (an uncorrected event, the access
    answers ``ecc_err``); stores merged into a refill that ends with a bus error are lost (a fatal
    event);
  * the victim-copy reads take no error injection;
  * the address path from the execute-stage adder to the RAM pins and the hit path to the LSU
    have not been timed (``make synth`` was not run with the D-cache);
  * not covered by the bench: an uncorrectable error in a victim copy.

Checks not run
--------------

* ``make synth`` of ftl has not been run since the debug module and the triggers were added
  (its figures in ``README.md`` do not include them); channel was synthesized with them
  (``make synth SYN_CFG=channel``: no setup or hold violation at the floorplan stage, with the
  debug crossings' constraints of ``syn/ib_top.sdc`` applied).
* I-cache: ``make synth`` has not been run with it (``doc/icache.rst``). Not tested at the top
  level (``doc/testplan.rst``, "I-cache and fetch path"): the instruction master's missing
  response and its AXI timeout, a refill error while ``fence.i`` waits (an invalidation
  during OKAY refills is tested), U-mode fetches from Memory, a reset during a refill. The covergroups of ``ib_test_icache`` were read back on ftl only
  (``doc/testplan.rst``, "Cover points"); not in CI.

* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them once
  every unit runs at the top level; they are not part of CI yet. The proofs of
  ``dv/formal`` and the covergroup report (``make coverage-report``) exist but are not run by
  CI; line and branch coverage of the RTL is not measured.
* The netlist test (``make netlist-test``) and the hold checks after a clock tree: not run in
  CI; ``doc/implementation.rst`` says what was run.
* ``make synth`` (ftl, floorplan stage) on the design with the PMP checkers and the Smrnmi
  state misses 425 MHz at the slow corner: worst setup slack -55 ps, total -4218 ps, 140
  failing endpoints, all from the backend's execute stage (operand forwarding select and
  address adder) to DTCM macro inputs, the load request path of ``ib_lsu``; before these
  units the README records +213 ps. The cause is not analysed yet (the new fan-out of the
  request address into ``ib_pmp_data`` is a candidate). The README's synthesis figures
  predate the PMP. A run that also held the withdrawn pairing change of ``doc/backend.rst``
  failed with -179 ps on that change's paths.
