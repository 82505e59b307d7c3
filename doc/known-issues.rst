Known issues
============

The one list of failing tests, missed targets, features not yet built, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet built
----------------------

* I-cache: not built. A fetch outside ITCM returns an instruction access fault; the AXI
  instruction master is idle.
* D-cache, uncached and device paths: not built. A data access outside the TCMs and the
  peripheral window raises an access fault; the AXI data master is idle. LR/SC and AMOs work on
  DTCM only.
* PMP: not built; every access is permitted in both modes. The PMP CSRs read zero and ignore
  writes.
* Interrupt controller and machine timer: not built; ``irq_i`` is not sampled and ``mip`` shows
  no machine external, timer or software interrupt. The NMI input reaches the core.
* Debug, ``dbg_stoptime``: the output exists on ``ib_core`` but the machine timer that it
  stops is not built, so ``dcsr.stoptime`` has no effect yet.
* Fault collector (timeouts, retire watchdog, windowed watchdog, error logs, error injection,
  safe state): not built; ``fault_o``, ``fault_fatal_o`` and ``safe_state_o`` stay low and the
  TCMs' error events are not logged anywhere at the top level.

* Peripheral wait states and errors: ``pp_ready_i`` and ``pp_err_i`` are ports of ``ib_top``,
  but the load-store unit still completes every access in one cycle and ignores both.

Data loss and hangs that these leave open
-----------------------------------------

* A byte or halfword store whose read-modify-write finds a double-bit error in its TCM word
  writes nothing (the store has retired, so it cannot trap) and is reported only on the TCM's
  error-event interface (``doc/tcm.rst``). Until the fault collector logs that event, the lost
  store is silent at the top level.
* No AXI or peripheral timeout and no retire watchdog exist yet (fault collector), so nothing
  bounds a hang of the core in time.

Failing tests
-------------

None: ``make test`` passes every test it runs (``dv/known_failing.txt`` is empty).

Missed targets
--------------

* ``make pnr`` (layout of the smallest configuration): not reached. channel synthesizes to
  about 90,000 cells, past the 40,000 of a whole layout; the backend alone is about 46,000,
  past the limit even unit by unit. The unit-by-unit layout flow is not built, so the target
  stops with an error (``doc/implementation.rst``).

Weaknesses found by tests, probes or reading
--------------------------------------------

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
* A BTB entry left over from code rewritten without ``fence.i`` is never removed by training;
  it costs a mispredict or refetch each time it is used (``doc/frontend.rst``).
* After a mispredicted jump the global history drops the bit of an earlier branch of the same
  fetch block (prediction accuracy only).
* The backend's writeback keeps a second AMO unit that forms the stored word for the retire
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
* The test benches are not linted by ``make lint``; slang flags the top-level bench's SRAM
  backdoor (a second writer of the RAM model's array), which Verilator accepts.

Checks not run
--------------

* ``make synth`` of ftl has not been run since the debug module and the triggers were added
  (its figures in ``README.md`` do not include them); channel was synthesized with them
  (``make synth SYN_CFG=channel``: no setup or hold violation at the floorplan stage, with the
  debug crossings' constraints of ``syn/ib_top.sdc`` applied).
* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them once
  every unit runs at the top level; they are not part of CI yet. The proofs of
  ``dv/formal`` and the covergroup report (``make coverage-report``) exist but are not run by
  CI; line and branch coverage of the RTL is not measured.
* The netlist test (``make netlist-test``) and the hold checks after a clock tree: not run in
  CI; ``doc/implementation.rst`` says what was run.
