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
retirement, no agent reports a protocol or data error, the fault outputs stay low, and the
model's and the test bench's retirement counts agree.

Checks
------

========== ===================================================================================
Check      What it compares
========== ===================================================================================
model      each retirement (PC, instruction, destination and value, memory effect, trap cause
           and mtval) against the reference model; the first mismatch ends the test
self       the program's own checks; a failed check ends the test with its code
spike      the RTL retire trace (``+trace``) against Spike's ``--log-commits`` trace of the same
           ELF (``dv/scripts/spike_compare.py``: PC, instruction, register write, store address
           and data, up to the tohost store)
axi        slave-port responses: BRESP/RRESP as the specification requires (OKAY in the TCMs,
           DECERR outside, SLVERR for FIXED bursts), RLAST on the last beat only, read data of
           the program load read back
periph     peripheral-port protocol: no read and write in one cycle, word-aligned addresses in
           the window, byte enables on writes; read data sampled in the cycle after the request
apb        every debug-port access completes within 16 cycles with PSLVERR, reads return 0
idle       the AXI masters issue no request (no cache is built); the fault outputs stay low
nmi        every nmi_i pulse of the test bench gives exactly one NMI entry on the retire port,
           none comes without one (``dv/env/ib_nmi_monitor.sv``)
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
Misaligned load/store traps in      ``align_traps``           model, self, spike
either slot, compressed, precise
Illegal instructions (16 and 32     ``illegal_instr``         model, self, spike
bit), mtval = instruction
ecall, ebreak, c.ebreak, mepc,      ``ecall``                 model, self, spike
mcause, mscratch
DTCM and ITCM data accesses, bank   ``tcm_access``            model, self, spike
conflicts, access faults outside
the TCMs and in unbuilt regions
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
70-100 % compressed), mem (loads,   any; seeds 1 and 2        the rules forbid, or an operand
stores, AMOs, LR/SC aliasing, ITCM                            select that is not one-hot
loads, peripheral accesses), memdma
(mem with host DMA), muldiv (zero
divisors, INT_MIN / -1), traps
(misaligned, illegal, ecall,
ebreak, access faults, fences,
code written at run time and
fence.i), any (every knob drawn)
Debug port idle (module not built)  ``apb_idle``              apb, model, self
AXI masters idle (caches not built) every test                idle
Fault outputs idle (not built)      every test                idle
=================================== ========================= ================================

Measurements (``make bench``)
-----------------------------

Each figure is measured by a simulation of the ftl configuration; none is a constant. The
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
=================================== ======================= ====================================

The check ``ecc`` (``dv/env/ib_err_monitor.sv``): every error event of both TCMs names an
injected word, its syndrome (worked out from the code of ``doc/common.rst``, not from the
design's package), its port's source and the injection's kind; a single-bit error is reported
exactly once and its SRAM codeword is clean afterwards.

The frontend has its own bench (``dv/tb_frontend``, ``make test-frontend``): stream,
throughput, backpressure, ecc, ecc_random, outside, icache, predictor, predictor_random and
rewrite on ftl and channel, predictor_nested on ftl only (its four control-transfer sites need
four BTB ways); what each checks is in the header of ``dv/tb_frontend/fe_test_<name>.svh``.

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
  must not trap: ``ecc_fetch``. Planned with their units: a dirty eviction racing a
  clean-by-address operation (D-cache); a late AXI response in the cycle its timeout fires
  (fault collector).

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
