Known issues
============

The one list of failing tests, missed targets, features not yet complete, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet complete
-------------------------

* Predictor tables: the gshare counters and BTB entries are flops with per-entry resets, not
  ``ib_ram_1r1w`` register-file macros with a hardware initialization after reset.
* The backend does not scale with the configuration (about 46,000 cells in both), and the
  multiplier and divider are not configuration fields.
* The unit benches still build with ``-Wno-fatal -Wno-lint -Wno-style``, and some modules
  keep whole-struct unused sinks (``unused_*``) that hide unused fields.
* The retire record's stored word of an AMO is still formed by a second AMO unit in
  writeback, not taken from the load-store unit's response.
* Zicbom in U-mode: ``menvcfg.CBIE`` and ``CBCFE`` are stored (``doc/registers.rst``) but not
  applied: the decoder has no privilege input, so a ``cbo`` in U-mode executes whatever they
  say.
* Frontend: predictor repair on traps, interrupts, ``mret`` and ``fence.i`` (global history
  and return stack from the oldest flushed instruction's checkpoint), a checkpoint of the
  return stack's top entry, the pop-then-push return-address hint and a decode-stage redirect
  for a direct jump that missed the BTB are not built (``doc/frontend.rst``).
* Pairing: a memory operation still does not pair behind a control transfer in slot 0, and
  ``jalr`` still issues in slot 0 only. Removing the first was built and measured (``make
  bench``: ``ftl_ipc`` 1.329 before, 1.330 after) and taken back because ``make synth`` failed
  by 179 ps on the branch compare into the TCM request; the second was not tried
  (``doc/backend.rst``).
* TCM ECC hardening: the word address is not folded into the SECDED code (a read of a wrong
  row or a stuck address line is not detected), the all-zero and all-one codewords are valid
  codewords, and ``ib_tcm`` has no error-injection port, so the fault collector's TCM
  injection registers reach nothing (``fault_inj_tcm``, below).
* Reset domains: a core reset (``rst_ni`` or the debug module's ``ndmreset``) runs both TCM
  initializers again, which wipes the TCMs, and drops the AXI slave's outstanding host
  transactions; only the power-on reset should do that.
* ``nmi_latency_cycles`` is measured over ``nmi_wfi`` only, not over the interrupt workload of
  ``irq_work`` that ``irq_latency_cycles`` uses.
* Not tested at the top level: the instruction master's missing response and its timeout, a
  refill error while ``fence.i`` waits, U-mode fetches from Memory, a reset during a refill;
  write-back errors of the D-cache and stores merged into a refill that fails; U-mode accesses
  to the core-local registers.

Failing tests
-------------

Each is in ``dv/known_failing.txt``; ``make test`` counts it and does not fail on it.

* ``debug_steps`` (ftl, channel): a single-stepped ``csrsi mstatus, 8`` retires (its record is
  checked) but ``mstatus.MIE`` stays 0, read by an abstract command before and after the step:
  the CSR write of a stepped CSR instruction is lost.
* ``debug_reset_dbg`` (ftl, channel): with the core halted, a reset of the debug domain alone
  lets the core leave debug mode without ``resumereq`` (55 to 77 instructions retire within
  100 cycles); the resume crossing (``ib_sync_pulse``) passes a pulse at the reset of its
  source side.
* ``debug_trigger_amo`` (ftl, channel): triggers are matched as the instruction enters
  writeback, so an AMO (and an SC, a peripheral or system-register access) has already written
  memory when its trigger fires; ``doc/debug.rst`` specifies that a firing trigger makes no
  access.
* ``fault_inj_tcm`` (ftl, channel): the TCMs have no injection input (above), so the fault
  collector's TCM injection never completes.
* ``fault_axi``, ``fault_axi_unit``, ``fault_wdt`` (ftl, channel) and
  ``bench_axi_timeout_nmi_cycles`` (measured by ``fault_axi_unit``): the programs' NMI handlers
  and log expectations were written before the NMI became resumable (Smrnmi) and before each
  AXI error was logged once (by the timeout units, not also by the D-cache): they return with
  ``mret`` and count the D-cache's entries, so they end with a wrong count or, for
  ``fault_wdt``, never end (the test bench's cycle watchdog ends them). To be rewritten against
  ``doc/fault.rst``.
* ``directed_ftl``, ``directed_channel``, ``directed_ftl_asap7``, ``directed_channel_asap7``
  (``dv/tb_dcache``) and ``icache_random``, ``icache_random_channel`` (``dv/tb_icache``): the
  unit benches expect the caches' own AXI error events, which the caches no longer send (the
  masters' timeout units log AXI errors, ``doc/fault.rst``).
* ``model_selftest``: its detection check "a changed rd_wdata is reported" (a replay of
  ``isa/traps`` with one record's ``rd_wdata`` changed) finds no mismatch since the start-up
  code sets ``mnstatus.NMIE``; not analysed.
* ``random_icache_5`` (ftl, channel): a program that starts from Memory at once after reset
  stores into DTCM while the DTCM initializer still walks the array, and the core's DTCM wait
  passes the four-cycle bound (``a_dtcm_core_wait_bound``); the bound does not cover the
  initializer's walk, or the drain must wait for it.

Missed targets
--------------

* 425 MHz after placement: the last ``make synth`` that reached the place stage (run 6 of
  ``doc/implementation.rst``, on the design before the caches, the PMP, the interrupt
  controller, the debug module and the fault collector) gave -844 ps of worst setup slack at
  the slow corner with placement parasitics and the SDC's 60 ps uncertainty (2,814 failing
  endpoints; +43 ps at the floorplan stage). The worst path, from ``fetch_enable_i`` through
  the fetch request into the ITCM macros, is registered now. The execute-stage memory request
  no longer enters the TCM arbitration, the fetch, AXI-slave or scrubber grants, or the
  store-buffer drain's grant (``doc/lsu.rst``, *Speculative reads*; ``doc/tcm.rst``,
  *Arbitration and the starvation bound*); ``make synth`` on it reached the floorplan stage
  only (stopped by a termination signal in global placement; -612 ps, 2,513 failing endpoints, none in the TCMs, their macros, the AXI slave or
  the scrubber; ``doc/lsu.rst``, *Verification status*), and the worst of those run from the
  memory-stage PMP check through the load-store unit's response and the backend's advance into
  the frontend's queue and the memory-stage registers. The backend redirect into the frontend
  and DTCM read data into writeback are not restructured.
  The runs on the design with every unit did not finish (run 7), so the present design has no
  placement figure. A floorplan-stage run on the PMP's own tree missed by 55 ps at the
  execute-stage request into the DTCM macros (``doc/pmp.rst``).
* ``make pnr`` (layout of the smallest configuration): not reached. channel synthesized to
  about 90,000 cells before the new units and about 99,000 with the debug module, past the
  40,000 of a whole layout; the unit-by-unit layout flow is not built, so the target stops
  with an error (``doc/implementation.rst``).

Data loss and hangs that these leave open
-----------------------------------------

* A byte or halfword store whose read-modify-write finds a double-bit error in its TCM word
  writes nothing (the store has retired, so it cannot trap); the TCM reports it on its error
  events and the fault collector logs it, but not as a fatal ``ERR_SRC_TCM_RMW`` event with
  its byte enables (``doc/tcm.rst``).
* A dirty D-cache line with a tag parity error is dropped (an uncorrected event, the access
  answers ``ecc_err``), a double-bit error in a dirty victim is written back as read (a fatal
  event), and stores merged into a refill that ends in a bus error are lost (a fatal event)
  (``doc/dcache.rst``).
* A late AXI response that never comes keeps its ID blocked in the timeout unit until reset
  (``doc/fault.rst``).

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
* The retire record's CSR write is the value the instruction formed, before the WARL fields of
  the CSR apply; a checker that compares it with a model must legalize it the same way.
* A load fully covered by a buffered byte or halfword store into a word with a double-bit error
  takes the buffered bytes without a fault in the RTL, while the reference model faults; the
  tests avoid that sequence (``doc/model.rst``).
* The model learns of a DMA write when its write response arrives; a DMA write racing an SC
  with no gap between them is not checked (``lrsc_dma`` leaves a gap). Telling the model at
  the write's TCM grant instead would order it correctly only if the model also knew when
  each SC's write was granted, which the retire record does not carry.
* The DTCM arbiter's starvation count of the core port is a backstop: a refused core request
  has priority on its bank in the next cycle (a claim), so the count reaches its limit only
  when successive requests of the port change bank; ``dtcm_drain_force`` takes a claimed
  cycle or a starved one as its premise, and no test is known to reach the count's limit.
  With the claim removed on a copy of the source the count alone held the longest wait at 4
  cycles and the top-level tests passed; only ``a_core_claim_wait_bound`` (``ib_tcm``, 2
  cycles) catches that fault.
* Speculative TCM reads (``doc/lsu.rst``, *Speculative reads*): a load that stays in execute
  while the memory stage answers (a peripheral load's wait states, a divide beside it)
  presents its read in every such cycle, so a double-bit error in its word is reported once
  per read, not once per load, and the reads take bank cycles from the AXI side (bounded by
  the AXI side's starvation count). Found by reading; no test counts the repeated events.
* A core TCM access that meets a fetch, AXI-side or scrubber request on its bank is refused
  once and granted in the next cycle (``doc/tcm.rst``): an ITCM load beside a fetch of the
  same banks (always in channel, whose fetch takes both banks) and a DTCM load under DMA cost
  one more cycle than before (``dtcm_drain_force``, ftl: 5,699 of 10,333 core DTCM accesses
  waited, 1,723 before). The store buffer's drain waits while any load or LR is in execute,
  also one of the other TCM or the D-cache.
* D-cache port (``doc/lsu.rst``, *D-cache port*): a load of Memory directly behind another
  D-cache operation of the memory stage is not presented from execute and costs one more
  cycle; uncached loads request from the memory stage (one more cycle); a speculative load
  that misses refills its line even when it does not leave execute (its response is killed).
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
* ``make bench`` measures ``irq_latency_cycles`` and ``irq_preempt_latency_cycles`` over
  ``irq_work``'s workload without AMOs (``irq_amo`` runs interrupts during AMOs, without a
  latency figure); ``nmi_latency_cycles`` is still measured over ``nmi_wfi`` only, not over
  that workload. ``irq_random`` drives sources 0..15 only and does not measure latency.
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
* The AXI memory agents' error injection of a missing or late response is not used by any
  top-level test; SLVERR and DECERR windows (``+daxi_slverr_*``, ``+daxi_decerr_*``) answer
  reads and writes alike, so a write-back error cannot be set apart from a refill error.
  Their own bench (``tb_axi_mem``) drives them from a small master; the
  WRAP and FIXED write paths, the instruction agent's read-only mode and a 32-bit port are not
  covered there. A Device load takes the RTL's value in the model; the data agent's register
  space is not yet the expected-value source.
* A host read is compared with the model only for words that no host write and no core store
  may have changed while it was in flight; the raced words are skipped, not checked.
* ``rtl/lsu/ib_lsu.sv`` holds about 760 lines of code before its assertions (ports and
  declarations included), past the coding standard's split point of about 600 lines of logic:
  the D-cache port selection and the peripheral and system-register ports are modules of their
  own, but the memory-stage state machine and its response multiplexer are still one module.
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

* Repeated code: ``duplicates --change`` over the units of this release lists several hundred
  pairs of repeated blocks, among them the event and state logic of the AXI timeout unit's
  read and write halves, the flat AXI port assigns of ``ib_top`` and many test programs;
  none is folded into a shared module or include yet. ``rtl/icache/ib_icache.sv`` is, like
  ``ib_lsu.sv``, a little past the 600-line split point.

Checks not run
--------------

* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them to CI
  once every unit runs at the top level; they are not part of CI. The proofs of
  ``dv/formal`` and ``make coverage-report`` exist but are not run by CI; line and branch
  coverage of the RTL is not measured. The covergroups added with the caches, the PMP, the
  interrupt controller, the debug module and the fault collector were read back once at most,
  on ftl (``doc/testplan.rst``).
* ``make synth`` on the design with every unit (run 7 did not finish) and ``make
  netlist-test``: not run to a figure; ``doc/implementation.rst`` says what was run.
* The test benches are not linted by ``make lint``; slang flags the top-level bench's SRAM
  backdoor (a second writer of the RAM model's array), which Verilator accepts.
