Known issues
============

The one list of failing tests, missed targets, features not yet built, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet built
----------------------

* I-cache maintenance: ``ib_cache_ctrl`` (D-cache side) is not built, so ``ib_top`` drives the
  I-cache's maintenance port idle and ``fence.i`` does not invalidate the I-cache yet: code in
  Memory rewritten by stores is not refetched (``doc/icache.rst``, "Maintenance").
* I-cache error events and injection: the fault collector is not built; ``icache_err_event`` is
  not logged and the injection inputs are tied off in ``ib_top``.
* D-cache, uncached and device paths: not built. A data access outside the TCMs and the
  peripheral window raises an access fault; the AXI data master is idle. LR/SC and AMOs work on
  DTCM only.
* PMP: not built; every access is permitted in both modes. The PMP CSRs read zero and ignore
  writes.
* Interrupt controller and machine timer: not built; ``irq_i`` is not sampled and ``mip`` shows
  no machine external, timer or software interrupt. The NMI input reaches the core.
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
* A BTB entry left over from code rewritten without ``fence.i`` costs one mispredict or
  refetch before it is removed; a wrong-length 32-bit entry that spans from the previous
  block is not found by the removal and stays until replaced (``doc/frontend.rst``).
* After a mispredicted jump the global history drops the bit of an earlier branch of the same
  fetch block (prediction accuracy only).
* The backend's writeback keeps a second AMO unit that forms the stored word for the retire
  record only; synthesis keeps it while the backend's hierarchy is kept.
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

Checks not run
--------------

* The I-cache is checked by its unit bench (``dv/tb_icache``) only: no top-level program is
  fetched from Memory yet, and ``make synth`` has not been run with it (``doc/icache.rst``).

* ``make coverage``, ``make formal`` and ``make mutants``: the sign-off section adds them once
  every unit runs at the top level; they are not part of CI yet. The proofs of
  ``dv/formal`` and the covergroup report (``make coverage-report``) exist but are not run by
  CI; line and branch coverage of the RTL is not measured.
* The netlist test (``make netlist-test``) and the hold checks after a clock tree: not run in
  CI; ``doc/implementation.rst`` says what was run.
