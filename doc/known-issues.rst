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

* ``pmp_machine``, ``pmp_user`` (both configurations): the reference model has no PMP yet
  (its PMP CSRs read zero), so its check fails at the first PMP CSR read or denied access.
  The programs' own checks pass on the RTL, and their retire traces, continued past the
  model's mismatch (``+trace_after_mismatch``), match Spike's commit log
  (``spike_pmp_machine``, ``spike_pmp_user`` pass).
* ``nmi_wfi``, ``nmi_fault_store``, ``nmi_nest`` (both configurations): the NMI is resumable
  (Smrnmi: ``mnepc``, ``mncause``, ``mnstatus``, ``mnret``) and the reference model has no
  Smrnmi yet: it fails at the programs' first ``mnstatus`` access. The runs continue past the
  mismatch (``+trace_after_mismatch``); the programs' own checks pass on the RTL and the test
  bench's NMI check (one entry per pulse) passes. Spike cannot drive an NMI, so these
  programs have no independent comparison until the model has Smrnmi.

Missed targets
--------------

* ``make pnr`` (layout of the smallest configuration): not reached. channel synthesizes to
  about 90,000 cells, past the 40,000 of a whole layout; the backend alone is about 46,000,
  past the limit even unit by unit. The unit-by-unit layout flow is not built, so the target
  stops with an error (``doc/implementation.rst``).

Weaknesses found by tests, probes or reading
--------------------------------------------

* PMP: a load denied in the memory stage whose TCM read already started from execute still
  reads the TCM (no side effect other than a possible corrected-error event for the scrubber
  log); random PMP programs do not exist yet; the fetch check of I-cache responses runs only
  against the error responder that stands in for the I-cache.
* The retire record's CSR write is the value the instruction formed, before the WARL fields of
  the CSR apply; a checker that compares it with a model must legalize it the same way.

* A load fully covered by a buffered byte or halfword store into a word with a double-bit error
  takes the buffered bytes without a fault in the RTL, while the reference model faults; the
  tests avoid that sequence (``doc/model.rst``).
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
* ``make synth`` (ftl, floorplan stage) on the design with the PMP checkers and the Smrnmi
  state misses 425 MHz at the slow corner: worst setup slack -55 ps, total -4218 ps, 140
  failing endpoints, all from the backend's execute stage (operand forwarding select and
  address adder) to DTCM macro inputs, the load request path of ``ib_lsu``; before these
  units the README records +213 ps. The cause is not analysed yet (the new fan-out of the
  request address into ``ib_pmp_data`` is a candidate). The README's synthesis figures
  predate the PMP. A run that also held the withdrawn pairing change of ``doc/backend.rst``
  failed with -179 ps on that change's paths.
