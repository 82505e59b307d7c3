Test plan
=========

This page maps the features of the specification (``doc/architecture.rst``) to the tests that
exercise them and to the checks that judge them, lists the cover points, and says what CI
runs. The environment that runs the tests is described in ``doc/verification.rst``. Results
are not kept here: ``make test`` prints them, and failing tests and missed targets are listed
in ``doc/known-issues.rst``.

Every top-level test runs a bare-metal program from ITCM on the whole core complex, with every
retirement of both slots compared with the reference model (``dv/model/``), from random
initial state (``+verilator+rand+reset+2``, fixed seed), with concurrent assertions on, with
random back-pressure on every interface the test drives (the slave port's BREADY and RREADY
and valid gaps, the memory agents' ready signals and latencies; the peripheral port is
single-cycle and has no handshake to hold; the throughput runs of ``make bench`` run the slave
port at full rate by definition), and under a cycle watchdog (``+timeout``; the reset test
bounds its first phase by its random run length, the drains of DMA and APB by their own
limits). A test
passes only when the program writes tohost with code 0, the model agrees with every
retirement, no agent reports a protocol or data error, the fault outputs keep the rule of the
check ``idle`` below, and the model's and the test bench's retirement counts agree.

Checks
------

========== ===================================================================================
Check      What it compares
========== ===================================================================================
model      each retirement (PC, instruction, destination and value, memory effect, trap cause
           and mtval; privilege and CSR write where the record carries them, not in this
           tree) against the reference model; the first mismatch ends the test
self       the program's own checks; a failed check ends the test with its code
spike      the RTL retire trace (``+trace``) against Spike's ``--log-commits`` trace of the same
           ELF (``dv/scripts/spike_compare.py``: PC, instruction, register write, store address
           and data, up to the tohost store)
axi        slave-port responses: BRESP/RRESP as the specification requires (OKAY in the TCMs,
           DECERR outside, SLVERR for FIXED bursts), RLAST on the last beat only, read data of
           the program load read back
periph     peripheral-port protocol: no read and write in one cycle, word-aligned addresses in
           the window, byte enables on writes; read data sampled in the cycle ``ready`` is
           high; a request held unchanged through its wait states and gone in its answer
           cycle; one load-store error event for each store answered with ``err``, none else
store      every write of the core into ITCM and DTCM (the LSU's TCM data ports) and onto the
           peripheral port against the retired stores, SCs and AMO writes: word address, byte
           enables, data, program order
           (``dv/env/ib_store_monitor.sv``); every top-level test
apb        every debug-port access completes within 16 cycles with PSLVERR, reads return 0
memory     at the end, every word of both TCMs (SRAM backdoor, corrected) and of the AXI
           memory image against the model's memory; host DMA reads against the model's memory
           where no write or store raced them (``dv/env/ib_mem_compare.sv``,
           ``ib_axi_master_agent``); every top-level test (``reset_traffic``: the image only)
axiproto   the AXI4 rules of ``dv/env/ib_axi_checker.sv`` on both master ports, every cycle;
           the agent and the checker themselves are tested by ``tb_axi_mem`` (``dv/tb_env``),
           planted violations included
idle       ``fault_o`` rises only after a TCM error event, ``fault_fatal_o`` and
           ``safe_state_o`` stay low
           the window, byte enables on writes; read data sampled in the cycle after the request
apb        every debug-port access completes within 16 cycles; accesses outside the debug
           module's register map get PSLVERR and read 0
debug      ``ib_test_debug``: halt, dcsr and dpc, every written GPR against the checked records,
           GPR and dscratch0 write and read back, a missing CSR (cmderr 3), system-bus word,
           halfword and byte accesses of DTCM, ITCM words against the model's image with
           auto-increment, an unmapped and a misaligned access (sberror 2, 3), one single step
           (one record, at dpc; cause 4) and the resume; the program then ends as usual
idle       the AXI masters issue no request (no cache is built); the fault outputs stay low
idle       the AXI masters issue no request (the programs run from ITCM, so the I-cache reads
           nothing; the D-cache is not built); the fault outputs stay low
nmi        every nmi_i pulse of the test bench gives exactly one NMI entry on the retire port,
           none comes without one (``dv/env/ib_nmi_monitor.sv``)
irq        every interrupt request of the program gives exactly one controller entry on the
           retire port, unless it asks for none (``dv/env/ib_test_irq.sv``)
slot       a directed trap test's premise: every instruction the program names with a symbol
           ``ib_trap_slot<s>_<name>`` trapped at least once in retire slot ``s``
           (``ib_checker::trap_slot_error``)
sva        the concurrent assertions of the RTL (``--assert``)
========== ===================================================================================

Features, tests and checks
--------------------------

The tests are ``build/test/top/<cfg>/<name>.result`` for both shipped configurations (ftl and
channel); the programs are in ``dv/tests/cases/``.

=================================== ========================= ================================
Feature                             Tests                     Checks
=================================== ========================= ================================
Both pipes, ALU, Zba, Zbb, Zbs,     ``alu_pairs``             model, self (paired and split
Zbkb, Zicond                                                  runs agree), spike
ISA of each extension               ``isa/*`` (model's        model, self, spike
                                    directed programs)
Forwarding from EX, MEM, WB of      ``forwarding``            model, self, spike
both pipes, every distance 0..7,
both operands, store data and
address, branch operands, jalr
Load-use, sign/zero extension,      ``load_use``              model, self, spike
pointer chasing
Pipelined multiplier, multiply-use  ``mul_use``               model, self, spike
Divider results, divide then        ``div_redirect``          model, self, spike
redirect, divide on a wrong path,
divide in flight at a trap
Branches, loops, compressed         ``branches``              model, self, spike
branches, computed jumps
Calls and returns, return stack     ``calls``                 model, self, spike
overflow, x5 link, tail calls
Store buffer forwarding (full and   ``store_buffer``          model, self, spike
partial overlap), ordering, fence,
ITCM data writes
Peripheral port reads and writes,   ``periph_regs``,          model, self, periph, spike
byte enables, program order         ``periph_counter``        (not periph_counter)
Misaligned load/store traps in      ``align_traps``           model, self, spike, slot (a load
either slot, compressed, precise                              in slot 1 and in slot 0, a store
                                                              in slot 1)
Illegal instructions (16 and 32     ``illegal_instr``         model, self, spike, slot (slot
bit), mtval = instruction; an                                 0: an instruction with a decode
illegal instruction behind an ALU                             exception is serializing)
one
ecall, ebreak, c.ebreak, mepc,      ``ecall``                 model, self, spike, slot (slot
mcause, mscratch; ecall behind an                             0: ecall is serializing)
ALU instruction
DTCM and ITCM data accesses, bank   ``tcm_access``            model, self, spike
conflicts, access faults outside
the TCMs and in unbuilt regions
Peripheral wait states and error    ``periph_err``,           model (error words marked),
answers: held requests, precise     ``periph_regs_wait``,     self, periph (held request,
load faults, posted stores and      ``random_mem_3``,         error events)
their error events                  ``random_any_3``
D-cache port: loads of Memory,      ``dcache_port``           model, self, spike
Uncached and Device, LR, SC, AMOs
there, a flushed load with its
response outstanding (access faults
while no D-cache answers)
Program load through the AXI slave  every test                axi
port with the core held
DMA into DTCM while firmware runs,  ``dma_poll``,             model (DMA window volatile),
random bursts, IDs, strobes, narrow ``dma_stress``            self, axi
beats, WRAP, DECERR and SLVERR
bursts, back-pressure; a polled
flag written after a pattern
DMA and the core on one DTCM bank,  ``dma_bank_stress``       model, self, axi
byte stores (a read-modify-write in
the TCM) and loads behind them
Reset under traffic, then a clean   ``reset_traffic``         model, self, axi (no BVALID or
run: the reset must meet a running                            RVALID during reset); fails
program with DMA bursts in flight,                            unless the reset met retired
and DMA must complete after it                                instructions and bursts in flight
                                                              and DMA writes completed after it
PMP in M-mode: WARL pmpcfg and      ``pmp_machine``           self, spike (trace continued
pmpaddr, unlocked regions without                             past the model, which has no
effect, locked NA4, NAPOT and TOR                             PMP yet: ``dv/known_failing.txt``)
regions (stores and AMOs fault,
locked CSRs and the pmpaddr below a
locked TOR ignore writes), fetch
faults at both edges of a denied
range, prefetch into it silent
PMP in U-mode: TOR and NA4 priority ``pmp_user``              self, spike (as ``pmp_machine``)
(lowest region wins), denied loads,
stores, AMO, SC, fetch; LR allowed;
CSR access, mcounteren CY/IR/TM,
mstatus.TW, mret illegal; MPRV with
MPP = U and M, mret clears MPRV
Every pmpcfg and pmpaddr field:     ``pmp_csr``               model, self (values of the page
all pmpaddr bits stored (G = 0),                              and the privileged
unimplemented regions and                                     specification), spike
pmpaddr16-63, pmpcfg4-15 read 0,
bits [6:5] read 0, W without R
reads W = 0, every A value, U-mode
access illegal; locked NA4, TOR,
NAPOT ignore writes, the pmpaddr
below a locked TOR (also across
pmpcfg registers) ignores writes,
L not cleared, locked regions
apply to M-mode
Random PMP region sets (every mode, ``pmp_random_1``,         model, spike, self (every fault
R/W/X including R = 0, W = 1,       ``pmp_random_2``          kind taken at least once)
reserved bits, TOR pairs, NAPOT 8
to 256 bytes, overlapping, locked
in the last round); random loads,
stores, LR/SC, AMOs, compressed,
every size and alignment in U-mode,
M-mode with MPRV and random MPP,
M-mode; calls into a code arena
with 32-bit instructions straddling
words, prefetch past its return
PMP faults in each retire slot in   ``pmp_trap_slots``        model, slot, self, spike
U-mode: load and store in slot 0
and 1, fetch fault and the upper
half of a straddling instruction
(fetch faults issue alone: slot 0)
Task switcher: three U-mode tasks,  ``user_tasks``            model, self (each task's end,
per-task PMP regions, mcounteren                              fault cause and mtval, counts,
and mstatus.TW switched by the                                block contents); no Spike (the
kernel, ecall yield and exit, timer                           machine timer)
preemption, faults end a task,
wfi with TW and a denied counter
read stepped over
wfi woken by the NMI (mie = 0,      ``nmi_wfi``               self (mncause, mnepc,
mstatus.MIE 0 and 1, direct and                               mnstatus, mstatus untouched,
vectored mtvec), NMI latency                                  mnret sets NMIE), nmi (one entry
                                                              per pulse, latency); model fails
                                                              (no Smrnmi yet)
Resumable NMI (Smrnmi) nesting: a   ``nmi_nest``              self (mnstatus, mnepc, counts),
second NMI pending while NMIE = 0,                            nmi; model fails (no Smrnmi
taken after mnret with the same                               yet: ``dv/known_failing.txt``)
mnepc; an ecall inside the NMI
handler; an NMI in U-mode (MNPP =
U, mnret back to U)
NMI around a faulting instruction   ``nmi_fault_store``       self (the store has not
followed by a store (load access,                             happened when the exception is
misaligned load, store access,                                taken; one NMI per trial), nmi;
                                                              model fails (no Smrnmi yet)
illegal, ecall, and a faulting
load with an (ALU, store) pair
behind it), 16 NMI offsets each
NMI swept across the entry of a     ``nmi_irq_entry``         model, self (mcause and mepc of
machine software interrupt, 24                                the interrupt kept across the
offsets, from M-mode (MIE = 1) and                            NMI, one interrupt and one NMI
from U-mode (interrupt taken at the                           per trial), nmi
mret into U-mode, mnret to U)
Interrupt controller bring-up: edge ``irq_latency``             model (every retirement; each
and level sources from the main                               interrupt record enabled in the
line at 24 and 8 offsets, a higher                            model), self (counts, B inside A,
priority preempting a running                                 entry order B then A, no entry
handler at 16 offsets, a pair whose                           under the threshold, LEVEL 0 and
older instruction faults with a                               IVR none at the end), irq (one
store behind it at 12 offsets,                                entry per request, latency); what
tail-chaining, threshold and IAR,                             the model cannot check:
polled mode, software requests                                ``doc/known-issues.rst``
(ISP) of a level and an edge source
Machine timer and software          ``timer_irq``             model, self (mcause, mtime past
interrupt: mtime counts, four                                 the compare value in the handler,
timer interrupts from wfi, msip,                              counts, MSIP cleared, read-back,
MTIMECMPH read-back, a store to                               mtval of the fault)
block 2 faults
TCM single-bit errors corrected in  ``ecc_load``,             model, self, ecc, axi
line, written back and reported     ``ecc_fetch``,
once (core load, fetch, slave read, ``ecc_axi``,
scrubber; ITCM and DTCM; byte store ``ecc_scrub``,
read-modify-write; AMO)             ``ecc_burst``
Double-bit errors: load access      ``ecc_load``,             model, self, ecc, axi
fault (lw, lh, LR: cause 5; AMO:    ``ecc_fetch``,
cause 7, nothing written), fetch    ``ecc_axi``
access fault on a retired fetch
(mtval = PC, or PC + 2), SLVERR on
a slave read beat and a partial
slave write, byte store dropped,
full-word write replaces the word
Wrong-path fetch of a bad block: no ``ecc_fetch``,            model, self, ecc
trap, reported; a load killed by an ``ecc_load``
older trap: corrected, reported
once, no trap
A single-bit and a double-bit error ``ecc_axi``,              ecc
in one cycle on two ports (core     ``ecc_fetch`` (fetch and
load and slave read; fetch and      slave read: ftl only)
slave read)
Many errors in a row (event queues  ``ecc_burst``             model, self, ecc
of the 64-bit ports), one word read
by several readers
A slave read that corrects a word   ``ecc_race``              model, self, ecc, axi
racing a slave write of that word
(0..3 cycles, either order)
About 1,000 single-bit errors at    ``ecc_stress``            model, ecc, axi
random times in code and data under
DMA
LR/SC with slave writes between LR  ``lrsc_dma``              model, self, axi
and SC (reserved word, other word
of the 8-byte block, one byte,
other blocks) under DMA
Random instruction streams of both  ``random_<mix>_<seed>``:  model, spike, self, sva; the
slots: alu (short hazard distances) alu, branchy, mem,        test also fails on a split that
branchy (25-30 % control transfers, memdma, muldiv, traps,    no pairing rule explains, a pair
70-100 % compressed), mem (loads,   any; seeds 1 to 4 (memdma the rules forbid, or an operand
stores, AMOs, LR/SC aliasing, a     offsets its seed, so it   select that is not one-hot
base register set in the item with  runs programs of its own)
loads overlapping a store through
x8 and through it, ITCM loads,
peripheral accesses and loads of
peripheral words just written),
memdma (mem with host DMA), muldiv
(zero divisors, INT_MIN / -1),
traps (misaligned, illegal, ecall,
ebreak, access faults, fences,
code written at run time and
fence.i), any (every knob drawn);
bounded loops close with a backward
branch in every mix
Debug port idle (module not built)  ``apb_idle``              apb, model, self
fence.i), any (every knob drawn)
Debug port outside the register map ``apb_idle``              apb, model, self
Debug bring-up (doc/debug.rst)      ``debug_bringup``         debug, apb, model, self
AXI masters idle (caches not built) every test                idle
Fault outputs idle (not built)      every test                idle
=================================== ========================= ================================

Not in the suite yet: top-level tests of the Memory, Uncached memory, Device and core-local
register regions, of ``cbo.*``, the PMP, Smrnmi, ``time`` and ``mseccfg``. The RTL of this
tree has none of them (an access to those regions faults, ``doc/known-issues.rst``), so the
test bench runs the model with all of them off (``ib_tb_cfg``, ``ib_model_configure``) and a
test that used them would only show the faults. The model's rules for them are checked by
``ib_model_selftest`` (``doc/model.rst``); the tests join the suite with their units. The
random generator's accesses to Memory and Uncached memory (knob ``w_axi_mem``,
``+knob_w_axi_mem=<n>``) stay off in every mix until the D-cache and its uncached path are
built: until then each of them is an access fault.

Measurements (``make bench``)
-----------------------------

Each figure is measured by a simulation of the ftl configuration; none is a constant. Every
figure with a target is also a test of ``make test``: ``build/test/bench/<figure>.result``
passes when the figure meets its target and fails when it misses it or is not measured. The
definitions (cycles are core clock cycles; a gap is the number of cycles between two
retirements as the retire port shows them):

=================================== ======================= ====================================
Figure                              Program                 Definition
=================================== ======================= ====================================
``ftl_ipc`` (>= 1.25)               ``ftl_bench``           minstret / mcycle deltas of the
                                                            request loop as the program reports
                                                            them; the test bench's own count of
                                                            the window must agree within 32
                                                            instructions and 32 cycles
``alu_pair_ipc`` (>= 1.9)           ``alu_pair_ipc``        retirements between the start and
                                                            stop markers / cycles between the
                                                            markers' retirements (512
                                                            independent ALU instructions)
``branch_taken_predicted_bubbles``  ``branch_taken_loop``   largest gap - 1 between the taken
(<= 1)                                                      loop branch and its target, after 32
                                                            warm-up iterations (cycles with no
                                                            retirement)
``branch_mispredict_cycles``        ``branch_mispredict``   largest gap between the
(<= 4)                                                      data-dependent branch and the next
                                                            retirement, minus the no-mispredict
                                                            gap (the smallest gap >= 1 of the
                                                            same branch); at least a tenth of
                                                            the instances must be mispredicted
                                                            (gap >= no-mispredict gap + 2), else
                                                            not measured
``dma_write_beats_per_cycle``       (core held)             W beats / cycles from the first AW
(>= 0.9)                                                    to the last W handshake of 1024
                                                            beats of 16-beat INCR writes with no
                                                            back-pressure
``dtcm_core_wait_max_cycles``       ``dtcm_bank_stress``    the larger of the longest run of
(<= 4)                                                      cycles with the core's DTCM request
                                                            valid and not ready and the longest
                                                            wait of a DTCM load from the cycle
                                                            it leaves execute to the grant of
                                                            its word (a load held back behind a
                                                            forced store-buffer drain is not
                                                            seen at the port), while full-rate
                                                            DMA writes run into DTCM, 30 % of
                                                            their beats partial
                                                            (read-modify-write, which outranks
                                                            the core);
                                                            every core access is on one bank,
                                                            and the figure is not measured
                                                            unless some core accesses met an
                                                            AXI-side request for their bank
``nmi_latency_cycles``              ``nmi_wfi``             largest number of cycles from the
(<= 20)                                                     clock edge at which the DUT samples
                                                            nmi_i high to the retirement of the
                                                            NMI handler's first instruction
                                                            (handler in ITCM, core in wfi)
``irq_latency_cycles`` (<= 20)      ``irq_latency``         largest number of cycles from the
                                                            clock edge at which the DUT samples
                                                            irq_i high to the retirement of the
                                                            handler's first instruction, entries
                                                            from the main line (handler in
                                                            ITCM)
``irq_preempt_latency_cycles``      ``irq_latency``         the same for a higher-priority
(<= 20)                                                     source raised while a handler runs
=================================== ======================= ====================================

The check ``ecc`` (``dv/env/ib_err_monitor.sv``): every error event of both TCMs names an
injected word, its syndrome (worked out from the code of ``doc/common.rst``, not from the
design's package), its port's source and the injection's kind; a single-bit error is reported
exactly once and its SRAM codeword is clean afterwards.

The frontend has its own bench (``dv/tb_frontend``, ``make test-frontend``): stream,
throughput, backpressure, ecc, ecc_random, outside, icache, icache_rate1, icache_rate4,
predictor, predictor_random and rewrite on ftl and channel, predictor_nested on ftl only (its
four control-transfer sites need four BTB ways); what each checks is in the header of
``dv/tb_frontend/fe_test_<name>.svh``.

The I-cache has a smoke bench (``dv/tb_icache``, ``make test-icache``): random (hits, misses,
set conflicts, refills killed by redirects, SLVERR and DECERR lines, fetches outside Memory, a
reset under traffic), parity (data and tag errors injected on reads and on refill writes, the
second error of a refetched line), maint (the image rewritten, an invalidate-all, only new
data after it; then lines invalidated by address, which must give new data while the others
may keep the old) and throughput (hit and miss-stream rates), on ftl and channel, each on one
fixed seed. Every response is compared in order with an independent memory image (data, tag,
``bus_err``); the AXI memory model checks every AR (length, size, burst, alignment, ARCACHE,
ARPROT, ID reuse). Not covered yet: the I-cache at the top level (no program is fetched from
Memory).

The fault collector has its own benches (``dv/tb_fault``, ``make test-fault``):
``tb_fault_axi`` and ``tb_fault_axi_i`` (AXI timeout unit of the data and instruction
masters against a model of ``doc/fault.rst``, responses early, at the limit, past it and
never, injection, stray responses, quarantine), ``tb_fault_log`` (registers, event queue and
log, counters, NMI, sticky outputs, lock, injection registers, retire watchdog),
``tb_fault_wdt`` (windowed watchdog on two clocks) and ``tb_fault_pp`` (peripheral timeout);
``doc/fault.rst``, "What was run", lists what each checks.

Cover points
------------

The covergroups are built with ``COVERAGE=1`` and read back with ``make coverage-report``
(``dv/scripts/coverage_report.sh`` over ``verilator_coverage``; exclusions with their reasons
in ``dv/scripts/coverage_exclusions.txt``). The issue, forwarding and hazard covergroups are
sampled by the random tests only; the retire covergroups by every test.

* ``ib_cov_issue``: issue outcome (paired, single, split by each rule: serializing slot 0 or
  1, solo, two memory operations, two multiply/divide, two control transfers, memory behind a
  control transfer, RAW, WAW, slot-1 source busy; an unexplained split must stay empty);
  classes of the pairs issued together and of the pairs split.
* ``ib_cov_fwd``: forwarding source (register file, MEM or WB of pipe 0 or 1) x pipe x operand
  x first cycle or held; source x consumer class.
* ``ib_cov_hazard``: producer-to-consumer distance 1, 2, 3, 4, 5..8 x producer (ALU, load,
  multiply, divide) x operand x retire slot.
* ``ib_cov_retire``: classes retiring together; each exception cause and interrupt (NMI,
  software, timer, external) x slot.
* ``ib_cov_pmp`` (every retirement, from its own copy of the PMP registers): the matching
  region's mode (none, TOR, NA4, NAPOT) x access kind (fetch, load, store, AMO) x privilege
  (M, U) x outcome (allowed, or the access fault of the kind, from the PMP or from an unmapped
  address); lock bit of the matching region x kind x outcome; instructions in the upper half
  of a word: 32-bit ones allowed or denied at their upper halfword, any denied at their first
  halfword; the state each NMI is taken in (M-mode, U-mode, first instruction of an exception
  or interrupt handler, after an mret). Data accesses are classed by the instruction's
  privilege (MPRV is not modelled in the covergroup). Measured once (COVERAGE=1, ftl, over
  ``pmp_csr``, ``pmp_random_1``, ``pmp_random_2``, ``pmp_trap_slots``, ``user_tasks``,
  ``pmp_machine``, ``pmp_user``, ``nmi_irq_entry``, ``nmi_fault_store``, ``nmi_nest``; not
  part of CI): every NMI state and every straddle bin but "denied at the first halfword" (hit
  by ``pmp_trap_slots`` only after that measurement) hit; of the 80 PMP cross bins, 4 are
  excluded (a U-mode access that no region matches is never allowed) and 9 were never hit:
  NA4 x (M fetch denied, M load denied, M store allowed, U store allowed), NAPOT x U AMO
  allowed, TOR x (U AMO denied, M fetch denied, U fetch allowed), no match x M fetch denied.

The last measured report (COVERAGE=1 over the passing top-level runs, not part of CI) had 772
bins: 634 hit, 125 excluded with a reason, 13 never hit (AMO next to CSR, system, illegal,
jump or divide; store followed by a jump, split; forwarding from WB of pipe 1 into a load; jal
followed by multiply or divide retiring together). The software, timer and external interrupt
bins stay empty until the interrupt controller is built.

The first list below is the plan the covergroups were written from.

* Pairing: which instruction classes issue together (ALU, branch, multiply, divide, load,
  store, CSR, system) in slot 0 and slot 1; pairs split by each rule (two memory operations,
  two multiply/divide, RAW, WAW, CSR or system alone, branch predicted taken in slot 0).
* Hazards: the distance (0..4 and more) from producer to consumer for ALU, load and multiply
  producers, per operand, per slot.
* Forwarding source of each operand (EX, MEM, WB of pipe 0 or pipe 1, register file).
* Traps: each exception cause in slot 0 and slot 1; interrupts (when the interrupt controller
  lands).
* Memory: load and store sizes, store-buffer forwarding (full, partial wait), peripheral and
  ITCM accesses.
* Corner cases of the requirements: an interrupt while the older instruction of a pair faults
  and the younger is a store is run with the NMI (``nmi_fault_store``; the pairing rules never
  pair a faulting instruction with a store, so the store follows it one issue cycle behind),
  with the maskable interrupts once the interrupt controller lands. A DMA write to a reserved
  DTCM block between LR and SC: ``lrsc_dma``. A double-bit error on a wrong-path fetch, which
  must not trap: ``ecc_fetch``. A dirty eviction racing a clean-by-address operation: on
  the D-cache's bring-up bench only (``directed_ftl``, ``directed_channel`` of
  ``dv/tb_dcache``, which check that the line is written once and memory ends equal to the
  model), not yet at the top level. A late AXI response in the cycle its timeout fires: in the
  unit bench ``tb_fault_axi`` (beats offered exactly at the limit win; the top-level test
  waits for the caches).

What CI runs
------------

``make test`` runs every ``.result`` of ``TESTS_TOP`` and of the Spike comparison
(``TESTS_SPIKE``) on ftl and channel, plus the unit tests and the model's own Spike check, and
prints ``N passed, N failed``; failing tests listed in ``dv/known_failing.txt`` are counted
and printed but do not fail the run. ``make bench`` is run on ftl and prints the seven
figures with their targets. Not compared with Spike: ``periph_counter`` (the counter is a
test-bench model) and the programs that read ``mcycle`` or ``minstret`` (``alu_pair_ipc``,
``ftl_bench``, ``isa/csr``, ``isa/traps``, whose U-mode counter reads keep the values):
Spike's mcycle counts instructions and its minstret includes the
five instructions of its boot ROM. ``dma_poll``, ``dma_stress``, ``dma_bank_stress`` and
``reset_traffic`` depend on the test bench's DMA, ``nmi_wfi`` and ``nmi_fault_store`` on its
NMI; they run on the RTL only.
