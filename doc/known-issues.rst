Known issues
============

The one list of failing tests, missed targets, features not yet built, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet built
----------------------

* I-cache: not built. A fetch outside ITCM returns an instruction access fault; the AXI
  instruction master is idle.
* D-cache, uncached and device paths: the load-store unit's D-cache port drives the D-cache
  in ``ib_top``; the cache runs on its bring-up bench (``dv/tb_dcache``). No top-level test
  reaches the Memory, Uncached or Device regions yet. The cache-control registers are
  reachable only once the system-register bus exists; the D-cache's error events and
  injection inputs are not connected (tied off in ``ib_top``); the I-cache's maintenance port
  is answered in ``ib_top``.
* Zicbom privilege: a cbo in U-mode is executed whatever ``menvcfg.CBIE`` and ``CBCFE`` say;
  the decoder has no privilege input and ``menvcfg`` is not built.
* I-cache maintenance: ``ib_cache_ctrl`` (D-cache side) is not built, so ``ib_top`` drives the
  I-cache's maintenance port idle and ``fence.i`` does not invalidate the I-cache yet: code in
  Memory rewritten by stores is not refetched (``doc/icache.rst``, "Maintenance").
* I-cache error events and injection: the fault collector is not built; ``icache_err_event`` is
  not logged and the injection inputs are tied off in ``ib_top``.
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
* Fault collector, connections not yet made (``doc/fault.rst``, "Integration in this
  state"): its registers are not reachable by software until the system-register bus
  (``ib_sysreg_bus``) exists, so every register keeps its reset value (AXI timeouts 1024
  cycles, peripheral timeout 256 cycles, both watchdogs off, no injection); the I-cache,
  D-cache and load-store unit events are tied to zero; no TCM or cache takes the injection
  outputs; ``scrub_interval`` is not connected; the debug-halt input of the retire watchdog is
  tied to 0. No top-level test of the fault collector exists yet, and ``make bench`` does not
  measure ``axi_timeout_nmi_cycles`` (the AXI masters are idle in this tree).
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

* ``dcache_port`` (ftl, channel): the program expects the stand-in that answered every access
  of the D-cache port with a bus error before the D-cache was built; with the D-cache in place
  its loads and atomics complete, so its expected trap list no longer holds. It is to be
  rewritten against ``doc/dcache.rst``.
* ``irq_amo`` (ftl, channel): a controller interrupt is taken while a DTCM AMO is between its
  read and its write: the load-store unit's assertion ``a_amo_not_flushed`` fails
  (``lsu_flush_i`` high with ``mem_state_q`` in ``MEM_AMO_READ``..``MEM_AMO_WRITE``; at
  48,642,393 ps in ftl, 34,907,932 ps in channel, the first ``amoadd.w`` of phase 7). ``lsu_side_effect_o``
  is set only from the grant of the AMO's write, so the writeback stage's ``take_irq`` is not
  held off during the locked read, against ``doc/irq.rst`` ("a memory operation that has
  started a side effect" blocks the interrupt). ``irq_nest`` runs the same program with LR/SC
  in place of the AMOs.

Missed targets
--------------

* ``make pnr`` (layout of the smallest configuration): not reached. channel synthesizes to
  about 90,000 cells, past the 40,000 of a whole layout; the backend alone is about 46,000,
  past the limit even unit by unit. The unit-by-unit layout flow is not built, so the target
  stops with an error (``doc/implementation.rst``).

Weaknesses found by tests, probes or reading
--------------------------------------------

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

* A load fully covered by a buffered byte or halfword store into a word with a double-bit error
  takes the buffered bytes without a fault in the RTL, while the reference model faults; the
  tests avoid that sequence (``doc/model.rst``).
* An NMI that becomes pending in the cycle after an exception is taken is taken at the
  handler's first instruction: the exception's ``mepc`` and ``mcause`` are overwritten, as the
  specification's NMI has no state of its own (``doc/backend.rst``).
* The model learns of a DMA write when its write response arrives; a DMA write racing an SC
  with no gap between them is not checked (``lrsc_dma`` leaves a gap).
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
* The reference model's Memory, Uncached memory, Device and core-local register regions,
  Zicbom, PMP, Smrnmi, ``time`` and ``mseccfg`` are checked by the model's self-test only: the
  RTL has none of them yet, so every top-level run keeps them off in the model
  (``doc/testplan.rst``). The model's core-local registers take the RTL's value on every
  load, and it has no cache state, so a ``cbo.inval`` that drops dirty data is not modelled
  (``doc/model.rst``).
* The AXI memory agents of both masters, their error injection (SLVERR, DECERR, a missing or
  late response) and the AXI4 protocol checker see idle ports in every top-level test: no
  cache is built. Their own bench (``tb_axi_mem``) drives them from a small master; the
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
  have been done. ``tb_cdc_reset`` tests the cell alone; no top-level test resets one domain
  during a debug operation, and ``ib_sync_pulse`` (resume, resumed) and ``ib_sync_2ff`` still
  lose or show stale values across a reset of one side (a resume pulse sent while the core is
  in reset is lost; the debugger sees ``allresumeack`` stay 0).
* Debug triggers on loads and stores with a side effect: triggers are matched as the
  instruction enters writeback, so a peripheral-port or system-register access, an SC and an
  AMO have already accessed memory when their trigger fires (the instruction still does not
  retire). ``doc/debug.rst`` specifies that a firing trigger makes no access; TCM loads and
  buffered stores meet it, these do not.
* Debug triggers and the reference model: the model has no triggers, so a program whose
  trigger with action 0 fires (breakpoint exception) makes the checker fail. The tests use
  action 1 triggers only, set by abstract commands while halted; action 0, U-mode matching,
  load and store-data matching and the greater-or-equal and less-than matches are not run.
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
  ``ndmreset`` only (not after ``rst_ni``); the step of a trapping instruction, ``stepie`` and
  a command while busy are not tested.
* I-cache, found by reading: a tag bit stuck so that its entry always fails parity makes that
  way miss and be refilled on every lookup of its set, with a corrected event each time (no
  hang, but the events repeat and the way is lost); a stuck data bit alternates a refetch and
  a ``bus_err`` answer for its block (``doc/icache.rst``, "Parity and recovery").
* I-cache performance: a sequential stream that misses runs at 0.483 blocks a cycle on ftl
  (``icache_throughput``): the prefetch chain allocates only while two buffers are free, and a
  request accepted during a refill write whose line is in no buffer, or moved from the skid,
  costs one re-read cycle.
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
* The I-cache is checked by its unit bench (``dv/tb_icache``) only: no top-level program is
  fetched from Memory yet, and ``make synth`` has not been run with it (``doc/icache.rst``).

* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them once
  every unit runs at the top level; they are not part of CI yet. The proofs of
  ``dv/formal`` and the covergroup report (``make coverage-report``) exist but are not run by
  CI; line and branch coverage of the RTL is not measured.
* The netlist test (``make netlist-test``) and the hold checks after a clock tree: not run in
  CI; ``doc/implementation.rst`` says what was run.
