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
* System-register blocks 2 (fault collector) and 3 (cache control): not built; every access
  answers ``err``, a precise access fault.
* U-mode accesses to the system-register window are not refused: the load-store unit's
  ``lsu_user_i`` (effective data privilege) is tied to 0 until the PMP unit drives it, so the
  interrupt controller and the timer see every access as an M-mode access.
* Debug module: not built; every APB4 access completes at once with PSLVERR. ``wfi`` has no
  halt request to end its wait yet.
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
* No test runs ``time``/``timeh`` (the reference model has no such CSRs), the ``err`` answers
  of blocks 0 and 1, the ``SIE``/``CIE`` clear path, priorities above 5, nesting deeper than
  two levels, sources 32..63, or U-mode entries through the controller; they are linted and
  elaborated only. ``timer_irq`` runs the timer and software interrupts.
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
* The test benches are not linted by ``make lint``; slang flags the top-level bench's SRAM
  backdoor (a second writer of the RAM model's array), which Verilator accepts.

Checks not run
--------------

* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them once
  every unit runs at the top level; they are not part of CI yet. The proofs of
  ``dv/formal`` and the covergroup report (``make coverage-report``) exist but are not run by
  CI; line and branch coverage of the RTL is not measured.
* The netlist test (``make netlist-test``) and the hold checks after a clock tree: not run in
  CI; ``doc/implementation.rst`` says what was run.
