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
* Interrupt controller and machine timer: not built; ``irq_i`` is not sampled and ``mip`` shows
  no machine external, timer or software interrupt. The NMI input reaches the core.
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
* ``irq_latency`` (ftl, channel): the checker now compares every retirement's CSR write, and
  the reference model does not model the interrupt controller's context stack (``mret`` of a
  controller handler restores ``mstatus.MPP`` from the stack in the RTL, not in the model), so
  the first ``csrci mstatus`` after a popping ``mret`` writes a different ``MPP`` in the two.
  The program's own checks and the latency figures are unaffected.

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
* ``make synth`` (ftl, floorplan stage) on the design with the PMP checkers and the Smrnmi
  state misses 425 MHz at the slow corner: worst setup slack -55 ps, total -4218 ps, 140
  failing endpoints, all from the backend's execute stage (operand forwarding select and
  address adder) to DTCM macro inputs, the load request path of ``ib_lsu``; before these
  units the README records +213 ps. The cause is not analysed yet (the new fan-out of the
  request address into ``ib_pmp_data`` is a candidate). The README's synthesis figures
  predate the PMP. A run that also held the withdrawn pairing change of ``doc/backend.rst``
  failed with -179 ps on that change's paths.
