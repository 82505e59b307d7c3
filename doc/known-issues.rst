Known issues
============

The one list of failing tests, missed targets, features not yet complete, weaknesses and checks
not run. Each line gives the reason. A release has every feature and no known data corruption
or hang; this list says why the current state is not a release.

Features not yet complete
-------------------------

* Backend size (``doc/backend.rst``, "Area"; Yosys ``synth`` with the hierarchy kept): ftl
  48,110 cells, channel 39,793 (Yosys generic cells). After ASAP7 mapping (``make synth``,
  ``doc/implementation.rst`` run 9) the backend as one unit has 57,748 cells in ftl and 49,745
  in channel; with its execute stage, register file, CSR unit and trigger unit kept as units
  of their own (run 10, channel) the largest is 16,685 (``ib_ex_stage``). The trigger unit
  (about 4,800 cells) and the four-read, two-write register file do not scale with the
  configuration.
* Channel's multiplier is iterative (``MulImpl``, 18 or 19 cycles) and its divider radix 2
  (``DivImpl``, at most 36 cycles): the requirements list a pipelined two-cycle multiplier for
  the execute unit without a configuration exception, so channel departs from that line for
  area; ftl keeps it.
* Pairing: a memory operation still does not pair behind a control transfer in slot 0.
  Removing that rule was built and measured (``make bench``: ``ftl_ipc`` 1.329 before, 1.330
  after) and taken back because ``make synth`` failed by 179 ps on the branch compare into the
  TCM request (``doc/backend.rst``).
* The backend's ``menvcfg_cbie_o`` and ``menvcfg_cbcfe_o`` reach ``ib_core`` only to be sunk
  there (``unused_menvcfg``): the U-mode rule of the cache-block operations is applied at
  decode from the CSR unit's own gates, and nothing outside the backend needs the fields.
* Backend-to-frontend redirect: the structure of ``doc/frontend.rst`` ("Backend to frontend")
  and ``doc/backend.rst`` ("Redirects") has not been timed by ``make synth``, so whether it
  closes the redirect and training paths of the last placement is not known. The late valid
  still selects the next PC, the history, the return-stack pointer and the BTB and gshare
  select registers, which the next cycle's fetch needs, and it still resets the counters of
  the outstanding-fetch queue, the realignment buffer and the instruction queue in its cycle;
  registered copies for those flushes are not built (the next cycle's room decision and queue
  push would then have to see the copy to keep the mispredict at four cycles).
* TCM read-modify-write timing: the correction and the byte merge of a partial write still sit
  in the bank's decode cycle, between the RAM's read data and its write data; only its encoder
  was taken off that path (it encodes the word as read, corrected by the syndrome,
  ``doc/tcm.rst``).
  Writing the merge one cycle later from a register frees the bank in the decode cycle, so a
  second partial write can be granted there and the starved core can then lose two cycles in a
  row to RMW writes: its wait bound grows from ``TcmStarveLimit + 1`` to ``TcmStarveLimit + 2``
  (5 cycles, past the specification's 4). It needs the arbiter to refuse a partial write in the
  cycle after an RMW read, or ``TcmStarveLimit`` = 2 (``doc/tcm.rst``, "Arbitration and the
  starvation bound").
* Not tested at the top level: a response that never comes at all on the instruction master
  (``icache_tmo`` uses a late one: a response that never comes keeps its ID quarantined until
  reset, above).

Failing tests
-------------

Each is in ``dv/known_failing.txt``; ``make test`` counts it and does not fail on it.

None: every test of ``make test`` passes (``dv/known_failing.txt`` lists no test).

Missed targets
--------------

* 425 MHz after placement (``make synth``, ``doc/implementation.rst`` runs 6 to 9, WC setup
  with placement parasitics and the SDC's 60 ps uncertainty): run 6 (the design before the
  caches and the other units) -844 ps; run 8 (every unit, before the restructures) -2939 ps
  (-1380 ps at the floorplan stage); run 9 (the memory-access restructure of both sides, the
  predictor macros, the smaller backend and the redirect restructure) -3564 ps on ftl (its
  worst path from the I-cache fill buffer's discard flag into the I-cache data macros; -389
  ps at the floorplan stage) and -533 ps on channel (-168 ps at the floorplan stage), the best
  figure after placement. The worst paths of
  run 9 at the floorplan stage start at the PMP region registers and run through the
  memory-stage PMP check and the load-store unit's response into the backend's advance; the
  PMP-denial change that takes the denial off that response (``doc/lsu.rst``, *PMP denial*)
  came after run 9; with it, channel's floorplan stage (run 11, not placed) gives -403 ps, and
  the worst path runs from the ``daxi_rid_i`` input through the data master's timeout unit,
  the D-cache's refill response and the load-store unit's response valid into the backend's
  advance (a refill's critical word is not registered between the pins and the pipeline's
  control). The TCM read-modify-write merge is still in the bank's decode cycle (above).
* ``make pnr`` (layout of the smallest configuration): not reached. channel has about 200,000
  cells, past the 40,000 of a whole layout; with the kept hierarchy of ``syn/config.mk`` every
  unit of channel is under 40,000 cells (the largest, ``ib_frontend``, 32,601; run 10), but
  the unit-by-unit layout flow is not built, so the target stops with an error
  (``doc/implementation.rst``).

Data loss and hangs that these leave open
-----------------------------------------

* A dirty D-cache line with a tag parity error is dropped (an uncorrected event, the access
  answers ``ecc_err``), a double-bit error in a dirty victim is written back as read (a fatal
  event), and stores merged into a refill that ends in a bus error are lost (a fatal event)
  (``doc/dcache.rst``).
* A late AXI response that never comes keeps its ID blocked in the timeout unit until reset
  (``doc/fault.rst``).
* A core reset (``rst_ni`` or ``ndmreset``) keeps the TCMs and the host's transactions, but it
  loses what the core domain itself holds: stores that have retired and still wait in the
  store buffer, and the D-cache's dirty lines (``reset_core_dma`` and ``reset_ndm_dma`` accept
  a TCM word that differs from the model only in the bytes of a store cut by the reset). A
  power-on reset drops the host's transactions in flight (``doc/integration.rst``).

Weaknesses found by tests, probes or reading
--------------------------------------------

* ``fault_load_cycles`` in its first form (one timed load each) failed on both configurations
  on the tree with the ownership arbitration of the TCMs: the ITCM reload after the corrected
  load took one cycle more than the clean load (code 0x203), while the same RTL passes with the
  least of four trials and after a change of the program's code placement. Whether a fetch on
  the bank, or a correction write-back not yet done after the 40-cycle wait, caused the extra
  cycle was not analysed.
* TCM code (``doc/tcm.rst``, *SECDED code and word address*): a read at a wrong address is
  detected for addresses that differ in one or two bits; with seven check bits, rows that
  differ in three or more bits can have the same address syndrome and go undetected. The
  decoder flags the all-one codeword itself, so a valid codeword one bit away from all ones
  whose single error makes it all ones is reported uncorrectable instead of corrected. The
  D-cache's data words carry no address in their code (a wrong set or way is not detected).
* The TCM's error detect (the syndrome's OR) now reaches the load-store unit's response valid
  and so the memory stage's hold and the enables of the load-store unit's operation registers:
  a new path from the DTCM read data into stage enables, shorter than the correction it
  replaces on the data path but not timed. If it fails timing, the alternative is a replay of
  the load from writeback, which needs the backend's redirect.
* AXI slave: BVALID and the first RVALID come five cycles after the last W handshake and the
  AR handshake (four before the TCMs registered their AXI-side response).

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
  log); the fetch check of I-cache responses is run at the top level by ``pmp_user_mem`` only (a
  denied page on a miss and on a hit, a straddling instruction). The random PMP programs
  (``pmp_random_1``, ``pmp_random_2``) run from ITCM only, use two fixed generator seeds, and lock
  regions only over their own arenas (a lock is kept until reset, so one locked round ends each
  program).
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
* Return-stack repair writes back the top entry only: a wrong path with two pops and a push
  overwrites an entry below it, and after a mispredicted call or a trap behind a return the
  entry below the new top is not restored (prediction accuracy only, ``doc/frontend.rst``,
  "Repair").
* A BTB-missed direct jump costs three bubbles with the decode redirect (four from execute):
  the redirect leaves from the decode register, one cycle after the instruction queue
  (``doc/frontend.rst``, "Decode redirect").
* The stored word of an AMO in Memory reaches the retire record through the load-store unit's
  AMO arithmetic on the D-cache's old word in the response cycle (``doc/lsu.rst``); that path
  ends in the backend's writeback register and has not been timed (no ``make synth``).
* Spike and ``cbo_user``: with ``--priv=mu`` Spike still reads ``senvcfg.CBIE`` and ``CBCFE``
  (zero; no S-mode sets them) for a cache-block operation in U-mode, so every one traps there;
  ``cbo_user`` is checked by the reference model and its own checks, not against Spike.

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
  ``irq_work``'s workload without AMOs; ``irq_work_amo`` runs the same workload with AMO pairs
  and checks the same 20-cycle bound in ``make test`` (16 and 13 cycles on ftl when it was
  added), and ``nmi_latency_cycles`` is measured over that workload with AMOs
  (``irq_work_nmi``). ``irq_random`` drives sources 0..15 only and does not measure latency.
* With NMI traffic over the workload (``irq_work_nmi``) a controller entry whose offer meets
  a pending NMI waits for the NMI handler (the NMI ranks first): the entry latency of that
  run reached 31 cycles on ftl; the 20-cycle target is for an interrupt alone, so that run
  reports the NMI figure only.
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
* The AXI memory agents' injection of a response that never comes is not used by any
  top-level test (late responses are: ``fault_axi_refill``, ``icache_tmo``). The windows
  ``+daxi_slverr_*`` and ``+daxi_decerr_*`` answer reads and writes alike; the direction
  windows ``+daxi_rd_*`` and ``+daxi_wr_*`` (``dcache_wb_err``) answer one direction only and
  mark the words of each burst they answer as error words in the model, so a test must not
  load a word again after its write failed. Their own bench (``tb_axi_mem``) drives them from a
  small master; the WRAP and FIXED write paths, the instruction agent's read-only mode and a 32-bit
  port are not covered there. A Device load takes the RTL's value in the model; the data agent's
  register space is not yet the expected-value source.
* A host read is compared with the model only for words that no host write and no core store
  may have changed while it was in flight; the raced words are skipped, not checked.
* ``rtl/lsu/ib_lsu.sv`` holds about 760 lines of code before its assertions (ports and
  declarations included), past the coding standard's split point of about 600 lines of logic:
  the D-cache port selection and the peripheral and system-register ports are modules of their
  own, but the memory-stage state machine and its response multiplexer are still one module.
* Debug crossings and one-sided resets (``doc/debug.rst``): a core reset during an operation
  ends it with ``cmderr`` 4 / ``sberror`` 7, and a system-bus write that had reached the core
  before the reset may or may not have been done. A resume request that a core reset meets is
  dropped, not carried out after the reset (``allresumeack`` is set by the reset instead). A
  pulse of the reset-tolerant ``ib_sync_pulse`` in flight when its destination is reset is
  lost by design (never doubled). ``tb_cdc_reset`` tests the cells alone; at the top level
  ``debug_reset_dbg`` resets the debug domain alone while halted and ``debug_reset_core`` the
  core domain alone during an abstract command; a resume request met by a core reset is not
  run by any test.
* Debug triggers: a TCM load whose read was granted from the execute stage still reads its
  word when a trigger on it fires in the memory stage (the word is dropped, as for a PMP
  denial: no effect but a possible corrected-error event of the scrubber log). ``debug_triggers``
  and ``debug_trigger_amo`` run action 1 only; a trigger on a peripheral, system-register,
  SC or cache-block access is not run.
* PMP and trigger denial in the memory stage: the denial reaches only the load-store unit's
  response exception fields, register inputs and access enables, not its response valid, the
  memory-stage hold or the backend's advance (``doc/lsu.rst``, *PMP denial*). This
  structure has not been timed: ``make synth`` was not run on it, neither at the floorplan
  stage nor after placement, so the removal of the path from the PMP region registers to the
  instruction-queue count is by construction only. The comparators of ``ib_pmp_data`` (about
  1.3 ns) into the state and answer registers remain in one cycle, and the denial still gates
  the D-cache request valid of the memory stage, which the D-cache ANDs into its RAM enables
  (an enable path of about 1.3 ns plus the macro's setup, not timed either). No test denies a
  load with a corrected word or a partial store overlap (``MEM_LOAD_FIX``, ``MEM_LOAD_WAIT``)
  or a store facing a full store buffer (``pmp_dcache_deny`` places one behind four uncached
  stores, but the buffer had room when it was denied), and no cover point counts denials by
  state (``doc/lsu.rst``, *What was run*).
* Debug triggers and the reference model: the model has the triggers with action 0 as M-mode
  software sets them and with action 1 as the debugger sets them (``doc/model.rst``;
  ``debug_trig_m`` runs execute, load, store, store data, each match but NAPOT on loads and >=
  on stores, and a chain; ``debug_triggers`` runs action 1 with each kind and match). Triggers
  in U-mode and action 0 on an AMO, SC, peripheral or system-register access are not run.
* Debug mode and the reference model: the model follows debug mode (entries with ``dpc`` and
  the cause and privilege of ``dcsr``, resumes, single steps, ``ebreak`` with
  ``ebreakm``/``ebreaku``, triggers with action 1, abstract register accesses) as the checker
  tells it from the probe of the core's ``dpc``, ``dcsr``, ``dbg_halted_o`` and abstract
  register port. The model is not told of system-bus writes outside the TCMs or of system-bus
  writes while the core runs (the debug tests write only a buffer that the program does not
  use), it does not compare the debugger's memory reads, and ``dcsr.stopcount`` and
  ``stoptime`` have no effect in it (nothing retires while halted; cycle counts are the
  RTL's). The checker sees ``dbg_halted_o`` once a cycle: a resume and a new halt within one
  cycle would not be seen.
* Debug, halt while the core is held (``fetch_enable_i`` low before its first fetch): the halt
  is taken only once the first instruction has reached decode, so ``allhalted`` stays 0 until
  fetch is enabled.
* Debug, halt-on-reset: the core-domain check assumes the request until the synchronized value
  arrives (three core cycles after the core reset); it relies on no instruction reaching
  writeback within those cycles, which holds because fetch needs at least four. Tested through
  ``ndmreset`` (``debug_bringup``) and ``rst_ni`` alone (``debug_reset_core``). A command while
  an abstract command is busy is not reachable from the port (every register access ends
  within the transfer's ``WaitLimit``); ``debug_sbbusy`` reaches cmderr 1 with a command
  written while a system-bus access is in flight. ``debug_nmi`` halts in an NMI handler and
  with an NMI pending; an NMI that arrives during a single step is not tested.
* I-cache, found by reading: a tag bit stuck so that its entry always fails parity makes that
  way miss and be refilled on every lookup of its set, with a corrected event each time (no
  hang, but the events repeat and the way is lost); a stuck data bit alternates a refetch and
  a ``bus_err`` answer for its block (``doc/icache.rst``, "Parity and recovery").
* I-cache performance: a sequential stream that misses runs at 0.483 blocks a cycle on ftl
  (``icache_throughput``): the prefetch chain allocates only while two buffers are free, and a
  request accepted during a refill write whose line is in no buffer, or moved from the skid,
  costs one re-read cycle.
* I-cache miss latency (``make bench``, ``icache_miss_first_instr_cycles``, zero-wait memory):
  14 to 17 cycles from the request of a line that misses to its first instruction in decode,
  of which the slowest spends 14 before its AR handshake and 3 after it (13 to 16 and 13
  on the design before the frontend's repair and decode redirect of ``doc/frontend.rst``). The AXI trace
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

* Unit-bench waivers that stand for bench code still to be cleaned (each scoped to its bench's
  files, with its reason, in ``dv/tb_<name>/tb_<name>.vlt``): ``tb_exec`` (bench variables given
  a value at their declaration, random draws used as conditions, a 32-bit count added to a
  64-bit total, the unused high word of the reference divider), ``tb_tcm`` (the clock's
  declaration value, a random draw as a condition, and UNUSEDSIGNAL and UNDRIVEN over the
  classes and interfaces, where Verilator does not follow class handles and virtual
  interfaces) and ``tb_fault`` (blocking updates and two drivers of the stimulus, width
  conversions, unused read data and constants: the waivers that were global ``-Wno-*`` flags,
  now limited to ``dv/tb_fault``). The only RTL warning the unit-bench builds give is
  UNUSEDPARAM of ``SecdedRows`` (``rtl/common/ib_secded_pkg.sv`` line 39) in every bench that
  compiles ``rtl/common/common.f`` without the SECDED cells; it is waived there.
* Predictor tables (``doc/frontend.rst``, "Predictor tables"), found by reading: the macros'
  write mask (``wmask_in`` in their Liberty files) is tied to all ones, as ``ib_ram_1r1w`` has
  no mask port, so the gshare changes a counter by reading its word from a second RAM (two
  more fakeregfile_32x46, 165 um2, in ftl).
* Repeated code: ``duplicates --change`` over the units of this release lists several hundred
  pairs of repeated blocks, among them the event and state logic of the AXI timeout unit's
  read and write halves, the flat AXI port assigns of ``ib_top`` and many test programs;
  none is folded into a shared module or include yet. ``rtl/icache/ib_icache.sv`` is, like
  ``ib_lsu.sv``, a little past the 600-line split point.
* ``tb_fault_log`` lets two one-line faults of ``ib_fault_regs`` pass (``make mutants``, rows 5
  and 17): it never checks ``STATUS.FAULT`` while the safe state is clear, and it checks
  ``INJ_PP`` after the injection was taken but not before; the top-level tests ``fault_log``
  and ``fault_periph_inj`` catch both.

Checks not run
--------------

* ``make coverage``, ``make formal`` and ``make mutants`` are part of the test command that
  ``.ci/run`` runs (``doc/verification.rst``, "Sign-off checks", with figures and run times).
  A failing test's run writes no coverage file, so it would count nothing. Of the 1,418
  covergroup bins of the measured run, 222 were never hit and are not excluded (``make
  coverage`` lists them in ``build/coverage/coverage_user.txt``); the test plan's cover points
  have no target of their own.
* ``make synth`` after the PMP-denial change reached the floorplan stage only (channel, run
  11; ftl not run), and ``make netlist-test`` was not run on the netlists of runs 4 to 11;
  ``doc/implementation.rst`` says what was run.
* Predictor tables in register-file macros: run 9 places them; their paths are not among the
  worst listed there, but no report of them was read. The macros' read-before-write on a shared clock, which the tables' bypass registers rely on,
  is an assumption: their Liberty files do not say (``doc/common.rst``, "RAM macros").
* The test benches are not linted by ``make lint``; slang flags the top-level bench's SRAM
  backdoor (a second writer of the RAM model's array), which Verilator accepts.
