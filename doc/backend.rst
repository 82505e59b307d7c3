Backend microarchitecture
=========================

The backend (``ib_backend``, ``rtl/core/ib_backend.sv``) takes up to two instructions a cycle
from the frontend's instruction queue and runs them in order through five stages: decode (D),
issue with register read (IS), execute (EX), memory (MEM) and writeback (WB). It holds the
register file, the scoreboard, the forwarding network, both execute pipes with the shared
multiplier, divider and memory-slot address generator, the machine-mode CSRs, trap and
interrupt entry, and the retire port. The leaf units (decoder, ALU, branch unit, multiplier,
divider) are described in ``doc/execute.rst``; the CSRs field by field in
``doc/registers.rst``. The stage handshaking follows the reference document *VSRV1 and VSRV2
RISC-V Cores: Architecture, Design and Implementation*, *Description of the 5-stage Pipeline*
and *Decode Stage*, *Issue Stage*, *Execute Stage*: a stage holds its contents while the next
one cannot take them, and results are forwarded to avoid stalls.

Modules
-------

======================= ====================== ===============================================
Module                  File                   Function
======================= ====================== ===============================================
``ib_backend``          ``rtl/core``           top of the backend, pipeline control, redirect
                                               priority
``ib_backend_pkg``      ``rtl/decode``         stage records, forwarding select and mux
``ib_decode_stage``     ``rtl/decode``         two decoders, two-entry decode register
``ib_issue``            ``rtl/decode``         pairing, hazards, issue, register read, target
                                               precompute
``ib_scoreboard``       ``rtl/decode``         late-result busy check
``ib_regfile``          ``rtl/decode``         31 x 32-bit flops, 4 read, 2 write ports
``ib_ex_stage``         ``rtl/execute``        EX register, steering, AGU, multiplier,
                                               divider, CSR read, resolution, LSU request
``ib_ex_pipe``          ``rtl/execute``        one pipe: forwarding mux, ALU, branch unit
``ib_mem_stage``        ``rtl/execute``        MEM register, LSU response, final values
``ib_wb_stage``         ``rtl/execute``        retire, traps, interrupts, redirects, retire
                                               port, architectural next PC
``ib_csr``              ``rtl/csr``            CSRs, privilege, counters, interrupt pending
======================= ====================== ===============================================

Pipeline
--------

::

 queue head     D register      IS            EX register     MEM register    WB register
 fe_instr[0..1] +---------+  pairing,       +-----------+   +-----------+   +-----------+
 --> 2 decoders |slot 0/1 |->scoreboard, -->|slot 0 pipe|-->|slot 0     |-->|slot 0     |--> RF
                +---------+  RF read,       |slot 1 pipe|   |slot 1     |   |slot 1     |   CSR
                             pc+imm, pc+len |AGU MUL DIV|   |LSU rsp,   |   |retire,    |   redirect
                                            |CSR read   |   |MUL 2nd    |   |trap, irq  |
                                            +-----------+   +-----------+   +-----------+
                                ^  forwarding: MEM and WB results of both slots |
                                +-----------------------------------------------+

Without stalls an instruction spends one cycle in each stage: it enters the decode register
one cycle after it heads the queue and retires four cycles later. Slot 0 is always the older
instruction of a pair, in every stage.

Decode
------

``ib_decode_stage`` decodes the two oldest queue entries with two ``ib_decoder`` instances and
holds up to two decoded entries (``ib_dec_t``: PC, raw bits, length, micro-operation,
prediction metadata, exception, pairing class) for issue. The register behaves as a two-entry
queue: when issue takes both entries, two new ones may enter; when issue takes only slot 0,
slot 1 moves to slot 0 and becomes the older instruction of the next pair, and one new entry
enters slot 1. ``de_ready_o`` reports the free entries after this cycle's issue
(``de_ready_o[1]`` implies ``de_ready_o[0]``). It does not depend on a flush: in a redirect
cycle the frontend empties its queue and the decode register is cleared, so the handshake of
that cycle has no effect on either side.

Decode redirect: a ``jal``, ``c.j`` or ``c.jal`` taken from the queue without a taken
prediction (the BTB did not hold it) redirects the frontend (``REDIRECT_DECODE``) in its first
cycle in the register, to pc + imm from the decode stage's own adder, with the predictor
checkpoint after the jump. Nothing is taken from the queue behind it in the cycle it enters
(the instruction behind it in the queue is dropped) nor in the redirect cycle, and issue sees
the jump as predicted taken to that target, so execute confirms it; a mispredict in execute or
a writeback redirect of the same cycle takes priority (``doc/frontend.rst``, "Decode
redirect").

Exceptions known at decode travel with the entry, in this priority: a fetch fault
(``FE_FAULT_ACCESS``: cause 1, ``FE_FAULT_ALIGN``: cause 0, tval the faulting address), then a
reserved encoding (``rvc_illegal`` or ``uop.illegal``: cause 2, tval the instruction bits, the
16 bits zero-extended for a compressed one). An entry with an exception claims no register.

Cache-block operations below M-mode. The CSR unit gives the decoders three levels formed from
registers only: U-mode with ``menvcfg.CBCFE`` = 0 (``cbo.clean`` and ``cbo.flush`` are
reserved encodings, cause 2), U-mode with ``CBIE`` = 00 (``cbo.inval`` is), and U-mode with
``CBIE`` = 01 (``cbo.inval`` decodes as ``cbo.flush``); ``CBIE`` = 11 and M-mode leave the
operations as they are. ``CBIE`` is WARL: a write of the reserved 10 stores 00 (the Zicbom
chapter of the unprivileged specification and ``menvcfg`` in the privileged one; with no
S-mode there is no ``senvcfg``). The privilege changes only at a trap, an interrupt, ``mret``
or ``mnret``, each of which flushes the decode register and the frontend, and ``menvcfg`` is
written only in M-mode, so every entry in decode was decoded under the state it issues with;
the levels reach the decoders' legality and operation select, not a later stage.

Pairing classes computed at decode:

============= =====================================================================
Class         Instructions
============= =====================================================================
serial        CSR instructions, ``fence``, ``fence.i``, ``ecall``, ``ebreak``, ``mret``,
              ``wfi``, and every instruction with a decode exception
solo          an instruction predicted taken that is no control transfer (a BTB
              alias); a CSR read that does not serialize
memory        ``FU_LSU`` (loads, stores, LR, SC, AMOs, fences)
mul/div       ``FU_MUL``, ``FU_DIV``
control       ``FU_BRANCH``, or predicted taken
late          writes rd with a value known at the end of MEM: loads, LR, SC, AMOs,
              multiplies of the pipelined multiplier (``MulImpl`` = 0)
============= =====================================================================

Issue
-----

``ib_issue`` decides every cycle how many decode entries move to execute: none, slot 0, or
both. Slot 0 issues when all of these hold:

* execute is empty or moves to memory in this cycle;
* no source of slot 0 is busy in the scoreboard;
* no serializing instruction is in EX, in MEM, or held in WB;
* no interrupt or NMI is waiting (pending, enabled and allowed): issue stops so that the
  pipeline drains and writeback can take it;
* a serializing slot 0 also needs a drained pipeline: EX and MEM empty and WB not holding.

Slot 1 issues with slot 0 when the pair obeys the pairing rules of ``doc/architecture.rst``:

* slot 0 is neither serial nor solo, and slot 1 is not serial;
* not both memory operations, not both multiply or divide, not both control transfers;
* no memory operation behind a control transfer in slot 0 (see "Stage budgets": the
  load-store request then never waits for the branch compare);
* slot 1 reads no register that slot 0 writes (RAW) and writes a different register (WAW);
* no source of slot 1 is busy in the scoreboard.

Otherwise slot 1 stays and pairs with the next entry. The younger never issues ahead of the
older. A conditional branch, ``jal`` or ``jalr`` in slot 0 may pair with the instruction after
it (the fall-through or, when the frontend predicted it taken, the target), unless that is a
memory operation or a second control transfer. A ``jalr`` resolves with the target add and
compare in execute; its mispredict cancels the younger slot as a branch's does (see "Stage
budgets").

Serialization. A serializing instruction issues into a drained pipeline and nothing issues
behind it until it has left writeback (or is retiring there in this cycle). CSR instructions
therefore read every CSR, ``minstret`` included, with all older instructions retired, and no
younger instruction runs with stale CSR state. The cost is about six cycles per CSR
instruction; the FTL kernels execute none in their loops.

Scoreboard. ``ib_scoreboard`` marks a source busy when a late producer of it is in execute,
or in memory and not moving to writeback in this cycle. ALU, branch (link), CSR and divide
results are forwardable at the end of execute and never block issue (the divider holds
execute until it is done, so a consumer cannot reach execute before the result). The busy
state is derived from the execute and memory registers, so a flush needs no repair. The check
is conservative: a late producer blocks even when a younger instruction in flight writes the
same register. A load followed by a dependent instruction costs one bubble: the consumer
issues in the cycle the load moves to writeback and forwards from there.

Register read. Four read ports (rs1 and rs2 of both entries). A register written by writeback
in the same cycle is bypassed from the write port (port 1, the younger, first), so the
register file itself has plain write-then-read timing.

Beside the read, issue computes for each slot ``pc + imm`` (branch and ``jal`` target),
``pc + 2`` or ``pc + 4`` (link and next PC) and whether the target equals the predicted one.
Execute then resolves a conditional branch with its comparator alone.

Forwarding
----------

Every operand of both pipes in execute is a one-hot five-way select: the operand register,
the memory-stage result of slot 0 or slot 1, or the writeback result of slot 0 or slot 1.
Priority is the youngest older producer: memory slot 1, memory slot 0, writeback slot 1,
writeback slot 0, then the register. The select is computed one cycle ahead and registered
with the operand: from the issuing instruction's sources (or, while execute holds, its own)
and the destinations that will be in memory and writeback in the next cycle (the current
execute pair if it moves on, else the holding memory pair; the current memory pair if it moves
on, else the holding writeback pair). The memory-stage source is the execute result register
(ALU, link, CSR read, divide); late results are forwarded from writeback only, where the final
value (load data, multiply result) is registered.

While execute holds, each operand register captures its forwarded value every cycle and the
select is recomputed, so a producer that retires from writeback while its consumer waits in
execute is not lost. Intra-pair forwarding is never needed: RAW pairs are split.

Execute
-------

Each pipe (``ib_ex_pipe``) has the forwarding muxes, the pc/imm operand selects, an ALU and a
branch unit. The pair shares one multiplier (first half: partial products), one divider, one
address generator (rs1 + imm of the memory slot) and the CSR read port; each is steered to the
slot that holds its instruction (at most one per pair).

Resolution. The control transfer of the pair resolves in its first cycle in execute whose
operands are complete (an operand forwarded from writeback while a memory operation waits
there is not; see "Memory wait"):

============================= ===================================================
Instruction                   Mispredicted when
============================= ===================================================
conditional branch            direction differs from the prediction, or taken and
                              ``pc + imm`` differs from the predicted target
``jal``                       not predicted taken, or the predicted target differs
``jalr``                      not predicted taken, or ``rs1 + imm`` (bit 0 cleared)
                              differs from the predicted target
predicted taken, no transfer  always (redirect to ``pc + 2/4``)
============================= ===================================================

A mispredict redirects the frontend (``REDIRECT_MISPREDICT``) to the resolved next PC,
clears the decode register and the issuing pair, and, when the branch is in slot 0, cancels
slot 1 of the execute pair (it becomes invalid on its way to memory). Slot 1 is then never a
memory operation (pairing rule above), so the load-store request does not depend on the
branch outcome. One ``ib_bp_update_t`` is sent per control transfer (the pairing rules allow
one per pair), with the resolved direction and target, the mispredict flag and the metadata;
a BTB alias reports kind ``CFI_NONE``. Redirect and update are sent once even when execute
holds afterwards. Neither is sent in a cycle where writeback flushes.

Iterative units. The divider, and the iterative multiplier of a configuration with
``MulImpl`` = ``MulImplIterative`` (channel), share one control: the unit of the pair's divide
or multiply is started once when its instruction is in execute and the unit is idle; execute
holds until ``done_o``, then acknowledges as the pair moves to memory, and the result goes to
memory as an execute result (forwardable from memory, not late). A flush from writeback, an
interrupt, or a slot-0 mispredict that cancels the instruction in slot 1 kills the unit.

Multiplier. With ``MulImpl`` = ``MulImplPipelined`` (ftl) the partial products are
registered as the pair moves to memory, also those of a multiply that a slot-0 mispredict
cancels (its memory slot is invalid), so the mispredict compare does not reach the register
enables; the sum and word select are in memory. With ``MulImplIterative`` ``ib_mul_iter``
runs in execute: 18 cycles from its start to its result, 19 for ``mulh`` with a negative
rs2 (``doc/execute.rst``).

CSR instructions (slot 0 only) read the CSR and its access check in execute and form the new
value (write, set or clear with rs1 or the 5-bit immediate); ``csrrs``/``csrrc`` with
rs1 = x0 or a zero immediate do not write. Execute also raises ``ecall`` (cause 8 in U-mode,
11 in M-mode, tval 0), ``ebreak`` (cause 3, tval = pc), ``mret`` in U-mode and ``wfi`` in
U-mode with ``mstatus.TW`` set (cause 2, tval the instruction bits).

Load-store request. ``lsu_req_valid_o`` is raised when the memory-slot instruction moves to
memory, which happens only when memory is empty or moves on in the same cycle; not in a
writeback flush cycle. A mispredict never cancels it (the memory operation is never slot 1
behind a slot-0 branch). ``ib_lsu_req_t.wdata`` is rs2
in the low bits; LR, SC and AMOs use rs1 as the address.

Address generation. The load-store unit decodes the TCM region from address bits [31:28] in
the execute cycle, and that decode is the valid of a load's speculative TCM read, which
leaves while ``ib_lsu_req_t.live`` (the memory slot is in execute, from registers), before
``lsu_req_valid_o`` (``doc/lsu.rst``, *Speculative reads*). At the end of a
32-bit carry chain those bits are the late ones, so the address generator forms them beside
the adder from the carry of the low 12 bits. A memory operation's immediate is a
sign-extended 12-bit value (zero for LR, SC and AMOs), so bits [27:12] of the sum only pass or
absorb that carry. Bit 28 sees a carry when the low bits carry and base bits [27:12] are all
ones (immediate not negative), or when the low bits carry or base bits [27:12] are not all
zeros (negative immediate). Both versions of the top nibble (base, base + 1, or base - 1,
base) are ready early and the carry selects one. The address is otherwise the adder's sum.
Two assertions check that the immediate has 12 bits and that the address equals the full sum.

Memory
------

``ib_mem_stage`` passes the pair to writeback whenever writeback does not hold, whether or not
its memory operation has been answered: its hold and advance, and therefore every stage enable
behind it, come from registers (see "Memory wait"). When ``lsu_rsp_valid_i`` is there in the
operation's memory cycle, the load data, SC result or AMO old value becomes the slot's value
and ``exc``/``exc_cause``/``exc_tval`` its exception, and the response's byte enables and
written data (``be``, ``wdata``, formed by the load-store unit) go with the pair's address to
writeback for the retire record; otherwise the pair enters writeback marked waiting. The
pipelined multiplier's result is selected here for a multiply.
A mispredict never flushes memory: every instruction in memory is older than the branch in
execute, and the younger slot of a mispredicting slot-0 branch was cancelled in execute before
it could reach the load-store unit. Only a writeback flush (trap, interrupt) empties memory,
with ``lsu_flush_o``.

Memory wait
-----------

The load-store unit's answer is known late in the memory cycle: a TCM word's ECC syndrome, the
D-cache's tag compare, the store buffer's forwarding match. It therefore reaches no stage
enable. Of the two designs that keep it off the enables, a replay (flush the load and
everything younger in the next cycle and fetch it again) and a registered wait at writeback,
the backend has the second: it needs no refetch, no answer buffer matched against a refetched
load, and loses no younger instruction that has already moved.

* A memory operation that is not answered in its memory cycle moves to writeback all the same;
  the wait flag of writeback (``wb_wait_q``) is set from the memory stage's ``wb_wait_o``
  (memory operation and no ``lsu_rsp_valid_i``), a flop input.
* While the flag is set writeback holds (``wb_hold_o``), memory holds, nothing enters memory
  (``mem_free_o`` is ``!wb_hold``), so execute holds and issue fills only an empty execute
  register. Every one of these terms is a register or a few gates after one.
* The load-store unit goes on with the operation (``doc/lsu.rst``, "Memory wait"). Its answer
  loads the slot's result, exception and access fields in writeback (enable: the flag and
  ``lsu_rsp_valid_i``, into about 100 flops of the answer) and clears the flag; the pair
  retires, or takes the operation's precise fault, in the next cycle from registers.
* Neither slot retires while the flag is set; slot 0 of a waiting pair in slot 1 retires with
  it. A trap of slot 0 (a fault it already carries, or a trigger) is taken at once and
  abandons the operation.
* Execute holds with operands that may miss a late result still waiting in writeback: while
  the flag is set, a slot whose operand select (a register) takes writeback resolves no
  control transfer and starts no iterative unit, and the memory slot presents no speculative
  read when its base does (``ib_lsu_req_t.live`` is low); each happens in the first cycle after
  the answer, when the forwarding path from writeback carries it.
* A memory operation that moves into memory in the cycle an older one leaves it unanswered
  waits in the load-store unit's pending register; it starts when the older one is answered.
  A read that starts so is presented one cycle late, and the load-store unit holds the memory
  stage for that one cycle from a register (``lsu_hold_i``), so that the read answers in memory
  and the operations behind it go back to their reads from execute.

Cycle costs. The stages behind a waiting operation hold from the cycle after its memory cycle
until the cycle after its answer; the operation retires in that cycle. That is the cost the
same event had when memory held the operation (memory then held until the answer, and the
pair reached writeback one cycle later): the instructions behind it that had already moved
into memory keep their place, so no cycle is added, except for a memory operation that
entered memory in the same cycle (it waits in the pending register and starts without its
speculative read: one or two cycles more) and for a control transfer or iterative unit in
execute (resolved or started one cycle after the answer instead of in its first cycle).

================================================ ==========================================
Event                                            Stages behind it hold (from the cycle
                                                 after its memory cycle)
================================================ ==========================================
TCM load whose word needs correction             1 cycle (the corrected word is registered)
TCM load refused by its bank in execute          until the grant, plus 1 (the word)
load that overlaps a buffered store partly       the store's drain and a new read
D-cache miss, uncached or device load            until the D-cache's answer
peripheral load                                  3 cycles plus the peripheral's wait states
                                                 (its answer is registered), once issued
system-register access                           2 cycles, once issued
store with a full store buffer                   until the head drains
LR, SC, AMO, cbo, fence, fence.i                 their sequence (``doc/lsu.rst``)
================================================ ==========================================

A load hit in a TCM or the D-cache, answered in its memory cycle, costs nothing: load-use stays
one bubble and ``dcache_load_hit_use_cycles`` equals the DTCM's.

Interrupts, NMIs and halts are taken while an operation waits (see "Interrupts"): the
operation is abandoned with ``lsu_flush_o`` (the D-cache's kill for a D-cache operation, a
refused D-cache request included, and for LR, SC, AMO and cbo not yet answered) and executed
again after the handler, ``mepc`` being slot 0 of the waiting pair. The entry decision is
taken from registers. An operation whose side effect has started (a device or peripheral load
on its bus, an SC or AMO in DTCM after its write or locked read started, fence.i's cache
sequence in its two done cycles) completes first; ``doc/integration.rst`` gives the bounds. No
side effect starts while an interrupt or NMI entry is requested (``lsu_nonspec`` is low then,
see "Interrupts"), so the entry waits only for one that started before the request. An
uncached load abandoned on its bus is no side effect: the D-cache keeps its read's answer for
the load executed again (``doc/lsu.rst``). While an interrupt or NMI waits only for a side
effect, writeback raises ``lsu_irq_wait_o`` (from registers), with which the load-store unit
stops fence.i's D-cache walk at a line boundary.
A single step does not halt before its memory operation is answered.

What was run for the memory wait: ``make lint`` and ``make elab`` (ftl and channel); the
top-level tests random_mem_1 to 4, random_memdma_1 to 4, random_dcache_1 to 4, random_traps_1
to 4, random_any_1 to 4, load_use, forwarding, store_buffer, dcache_port, dcache_lines,
dcache_device, dcache_bus_err, periph_regs, periph_regs_wait, periph_err, ecc_load,
ecc_stress, lrsc_dma, amo_dma, dtcm_drain_force, irq_latency, irq_work, irq_work_amo,
irq_work_nmi, nmi_wfi, nmi_fault_store, pmp_dcache_deny, pmp_trap_slots, fault_load_cycles,
fault_log, debug_halts and debug_steps on ftl and channel, all passing with the assertions on;
the rest of the top-level list on both configurations, all passing except dcache_victim_ue on
channel (``dv/known_failing.txt``: its program arms an on-write injection while a refill may
still be installing, and with this seed's memory latencies it now is); and ``make bench`` on
ftl. A program not kept in the tree, irq_random's random interrupt traffic over a main line
whose loads, stores and divides go to missing lines of Memory and, every fourth round, to
Uncached, ran on ftl and channel and passed, with 285 and 362 controller entries checked by the
reference model. Two one-line faults, each applied to a copy of the tree and run on ftl against
random_dcache_1 and ecc_load, were caught by the new assertions in both tests: memory taking an
execute pair while writeback waits (``mem_free_o`` without ``!wb_hold_i``: ``a_hold_no_move``)
and a wait flag that is never set (``wb_wait_d`` forced to 0 outside a flush:
``a_req_when_free`` of the load-store unit). Two faults of the first build were found by these tests: a branch
resolved in execute with an operand of a load still waiting in writeback (store_buffer and
twenty others: the resolution now waits for complete operands), and a run of back-to-back
loads behind a waiting one that each started from the pending register without their reads
from execute, which left dtcm_drain_force without a forced drain refused (the memory stage
now holds one cycle for such a read). ``make synth`` was not run on this structure.

``make bench`` (ftl) on the tree before the memory wait and on this one, both measured:

======================================= ============ ============ ====================
Figure                                  Before       After        Target
======================================= ============ ============ ====================
``ftl_ipc``                             1.315        1.315        >= 1.25
``alu_pair_ipc``                        1.992        1.992        >= 1.9
``branch_taken_predicted_bubbles``      0            0            <= 1
``branch_mispredict_cycles``            4            4            <= 4
``icache_hit_fetch_ipc``                1.925        1.925        >= 1.9
``dtcm_core_wait_max_cycles``           2            2            <= 4
``dcache_load_hit_use_cycles``          3.00         3.00         == DTCM (3.00)
``nmi_latency_cycles``                  11           10           <= 20
``irq_latency_cycles``                  14           15           <= 20
``irq_preempt_latency_cycles``          13           13           <= 20
``axi_timeout_nmi_cycles``              11           11           <= 16
``dcache_stream_read_bytes_per_cycle``  1.142        1.143        none stated
======================================= ============ ============ ====================

Every other figure of ``make bench`` is the same in both runs. ``nmi_latency_cycles`` is one
cycle shorter and ``irq_latency_cycles`` one cycle longer; which instruction of the interrupted
code makes the difference was not traced.

Writeback
---------

Retirement. The slots retire in order up to the first one with an exception. A trap in slot 0
kills slot 1; a trap in slot 1 lets slot 0 retire. Retiring slots write the register file
(port 1 is slot 1), a retiring CSR instruction writes its CSR, ``minstret`` counts both slots.
``wfi`` waits in writeback (``core_sleep_o``) until ``mip & mie`` is non-zero or an NMI is
pending, whatever ``mstatus.MIE`` and the privilege, then retires (the privileged
specification's condition for resuming). When the interrupt is also enabled it is taken in
the same cycle, after the ``wfi``, with ``mepc`` = the instruction after the ``wfi``; otherwise
execution continues there. ``wfi`` is not a no-op: with no source that can become pending
(``mie`` = 0, or an enabled source that never rises) and no NMI it waits for ever. A halt
request of the debug module ends the wait as well: the ``wfi`` retires and the core enters debug
mode at the next instruction (``doc/debug.rst``).

Traps. A trap (exception) is taken in writeback for the oldest excepting slot: ``mepc`` = its
PC, ``mcause`` = its cause, ``mtval`` = its value, ``mstatus.MPIE`` = ``MIE``, ``MIE`` = 0,
``MPP`` = the current privilege, privilege = M; redirect (``REDIRECT_TRAP``) to the
``mtvec`` base. Every younger instruction in writeback, memory, execute, issue, decode and the
frontend is flushed; ``lsu_flush_o`` kills the memory operation and every uncommitted store.

Interrupts. The decision uses registered state: ``mip`` (timer and software inputs registered;
the external bit is the interrupt controller's registered offer), ``mie``, ``mstatus.MIE``
(ignored below M-mode) and the NMI pending bit. Priority: NMI, external (11), software (3),
timer (7); timer and software wait while the controller's nesting stack is not empty. An
external entry goes to the controller's handler address, acknowledges the controller with the
interrupted context and sets ``mstatus.MIE``; an ``mret`` that pops the controller's stack
restores ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` from it (``doc/irq.rst``). An interrupt is taken between instructions, after the instructions
that retire in this cycle; its record follows them on the retire port and ``mepc`` is the
oldest instruction that did not retire: the excepting slot 0 (the interrupt replaces its
exception, which recurs on return), else the architectural next PC. It is not taken in a cycle

* where both slots retire (the retire port has no third record; issue has stopped, so the
  pipeline drains within a few cycles);
* where a retiring CSR write or ``mret`` changes the interrupt state (it is taken in the next
  cycle with the new state);
* while the load-store unit holds an operation whose side effect has started
  (``lsu_side_effect``: a peripheral or system-register access issued, a D-cache request of a
  device load granted, an SC write or AMO locked read in DTCM granted, fence.i's cache
  sequence; such an operation always retires). An operation that only waits, in memory or in
  writeback (for a TCM grant or word, a D-cache answer of a cached or uncached load, a
  D-cache LR, SC, AMO or cbo not yet answered, store-buffer room or an empty store buffer),
  is abandoned and executed again after the handler (see "Memory wait"). The wait for an
  empty store buffer is bounded by the buffer's depth: each entry ahead drains within the
  TCM's or the D-cache's wait. While an interrupt or NMI is requested (pending, enabled and
  allowed, from the CSR unit's registers) ``lsu_nonspec`` is low, so no side effect starts
  after the request, also not in a cycle where both slots retire: the entry waits at most for
  the side effect that had started before it. The operation so held back is abandoned by the
  entry and executed again after the handler; it is kept back only in cycles with an entry
  requested, so a stream of interrupts holds it back only while it leaves the program fewer
  cycles after each return than the operation needs to reach its start (its fetch and the
  drain of the older stores and posted writes), when no instruction at that place would
  retire either;
* before the first instruction has entered decode after reset (no architectural PC yet).

Vectored ``mtvec`` sends timer and software interrupts to ``base + 4 * cause``; exceptions
always go to the base. A ``fence.i`` that retires in the cycle an interrupt is taken after it
still flushes the BTB: the redirect carries the flush as its own bit (``bp_flush``).

NMI (resumable, Smrnmi). ``nmi_i`` is a level in the core clock domain and edge-triggered:
the CSR unit registers it, and a rising edge (high now, low in the previous cycle) sets a
pending bit, which the NMI's entry clears; a new edge in the entry cycle sets it again. The
NMI is offered only while ``mnstatus.NMIE`` is set; ``NMIE`` resets to 0, so firmware enables
NMIs by setting it (a CSR write cannot clear it). While an offered NMI waits, issue stops, and
the NMI is taken in writeback at the next instruction boundary, like an interrupt and with
priority over the three interrupt causes, whatever ``mstatus.MIE``, ``mie`` and the privilege.
NMI entry writes only the NMI state: ``mnepc`` = the next instruction to retire, ``mncause`` =
0x8000_0000 (interrupt bit, cause 0), ``mnstatus.MNPP`` = the privilege, ``NMIE`` = 0,
privilege = M; ``mepc``, ``mcause``, ``mtval`` and ``mstatus`` keep their values, so an NMI
taken anywhere in a trap handler, also at its first instruction in the cycle after the
exception entry, loses nothing of the exception. The NMI vector is the ``mtvec`` base, in both
modes and in vectored mode too; software tells an NMI from an exception there by
``mnstatus.NMIE`` (0 in the NMI handler). The same cases as for an interrupt delay it (both
slots retiring, a retiring CSR write or ``mret``/``mnret``, a side effect in flight).

While ``NMIE`` is 0 no interrupt is taken, and a second NMI (a new edge) stays pending until
``mnret`` sets ``NMIE`` again; it is then taken at the next boundary, normally with the same
``mnepc`` as the first. ``wfi`` does not end on an NMI that is not offered (``NMIE`` = 0). An
exception while ``NMIE`` is 0 is an ordinary trap: ``mepc``, ``mcause``, ``mtval`` and
``mstatus`` are written and it goes to the ``mtvec`` base (the RNMI exception-handler address
of Smrnmi is the ``mtvec`` base here); its ``mret`` returns into the NMI handler, whose
``mnepc`` and ``mnstatus`` are intact.

``mnret`` (0x7020_0073, M-mode only: illegal in U-mode) retires in writeback: privilege =
``MNPP``, ``NMIE`` = 1, ``MPRV`` = 0 when the new privilege is U; redirect (``REDIRECT_TRAP``)
to ``mnepc``. The decoder gives ``mnret`` the ``mret`` operation (same pipeline rules);
writeback tells the two apart by instruction bit 30.

``mret`` retires in writeback: privilege = ``MPP``, ``MIE`` = ``MPIE``, ``MPIE`` = 1,
``MPP`` = U, ``MPRV`` = 0 when the new privilege is U; redirect (``REDIRECT_TRAP``) to
``mepc``. ``fence.i`` (answered by the load-store unit once its store buffer is empty) retires
and redirects (``REDIRECT_FENCE_I``) to ``pc + 4``; so does a CSR instruction that writes a
PMP CSR (``pmpcfg*``, ``pmpaddr*``), so that the next instruction is fetched and checked under
the new regions (``doc/pmp.rst``).

Architectural next PC. Writeback keeps the PC of the next instruction to retire: the next PC
of each retiring instruction (computed in execute: target of a taken control transfer, else
``pc + 2/4``), the trap vector after a trap, ``mepc`` after ``mret``, ``mnepc`` after
``mnret``, and after reset the PC
of the first instruction to enter decode. It is ``mepc`` of an interrupt taken when writeback
holds nothing.

Load-store unit signals
-----------------------

============== ===============================================================================
Signal         Meaning
============== ===============================================================================
lsu_req_valid  EX to MEM move of the memory operation (MEM free), with ``ib_lsu_req_t``
lsu_rsp_valid  the operation is answered: MEM takes the response in its memory cycle, WB
               when the operation waits there (late in the cycle: the wait flag's input and
               the answer fields only)
lsu_nonspec    WB holds no instruction with an exception, no trap or interrupt is taken in
               this cycle and no interrupt or NMI entry is requested; once a side effect has
               started under it, no interrupt is taken until that operation retires
lsu_wait       WB's wait flag (a register): the operation of the load-store unit is in WB
lsu_hold       from the load-store unit (a register): MEM holds one cycle for a read that
               starts from the unit's pending register
lsu_commit     the memory operation in WB retires (any memory operation: load, store, LR, SC,
               AMO, fence); in a cycle with ``lsu_flush`` it applies first
lsu_flush      a trap or interrupt is taken in WB; never for a mispredict
============== ===============================================================================

Redirects
---------

``redirect_o`` carries the writeback redirect (trap, interrupt, NMI, ``mret``: ``REDIRECT_TRAP``;
``fence.i``: ``REDIRECT_FENCE_I``) when there is one, else the execute mispredict, else the
decode redirect of a direct jump that missed the BTB (``REDIRECT_DECODE``, from
``ib_decode_stage``; ``doc/frontend.rst``, "Decode redirect"). With a correct prediction
nothing is redirected. From a mispredict in execute in cycle t the frontend fetches the correct
path in t+1 and its first instruction reaches execute in t+5: four bubble cycles, the bound of
the requirements.

Every redirect carries the predictor checkpoint of the correct path (``ib_redirect_t.ck``;
``doc/frontend.rst``, "Repair"): each pipe forms the state after its instruction
(``ib_if_pkg::bp_ck_after``: history with the instruction's direction, return stack with its
push, pop or swap) beside the resolution; execute sends the one of the mispredicting slot,
decode the one of its jump, and writeback ``commit_ck_q``, the state after the youngest
retired instruction, which every retirement updates from ``ib_pipe_slot_t.bp_after``.

Structure of the execute redirect (the late paths into the frontend's fetch PC and predictor
state):

* the branch and ``jal`` target ``pc + imm`` and the link address are formed in issue (no
  forwarding needed) and registered with the instruction; execute compares the forwarded
  operands and selects between the two ready addresses (``taken ? target : link``). ``jalr``
  is the exception: its target is ``rs1 + imm`` from the forwarded operand, added in execute
  (``jalr`` issues alone);
* the pair holds at most one control transfer, so the slot that resolves (registered state)
  selects the redirect address and checkpoint; only ``redirect_valid_o`` and the taken select
  wait for the compare;
* the checkpoint's history bit is the compare's direction; its return-stack part depends on
  registered fields only;
* training (``bp_update_o``) reaches only registers in the frontend and writes the BTB and
  gshare one cycle later; the frontend's repair does not use it.

No timing of this structure has been measured (``make synth`` was not run for it).

Retire port
-----------

One ``ib_retire_t`` record per retired instruction, per instruction that trapped, and per
interrupt, in program order, slot 0 first (a record in slot 1 implies one in slot 0):

* retired: ``pc``, ``raw``, ``rvc``, ``rd_we``/``rd``/``rd_wdata`` (the value written), and for a
  memory access ``mem_valid``, ``mem_we``, ``mem_addr`` (the request address), ``mem_be`` (byte
  enables of the access, shifted to its byte lanes) and ``mem_wdata`` (for a write: the store
  data shifted to its lanes, zero outside ``mem_be``). ``mem_be`` and ``mem_wdata`` are the
  load-store unit's, from its response (``ib_lsu_rsp_t.be``, ``.wdata``): the byte enables it
  formed for the access and the data of its write, not recomputed in writeback. Loads and LR
  have ``mem_we`` = 0; an SC has ``mem_we`` = 1 when it succeeded (rd = 0); an AMO has
  ``mem_we`` = 1 with ``rd_wdata`` the old memory value and ``mem_wdata`` the word it stored
  (for an AMO in DTCM the word the unit registered before its write, for one in Memory the
  unit's AMO arithmetic on the D-cache's old word in the response cycle). Fences have no
  memory fields.
* trapped: ``trap`` = 1, ``cause`` and ``tval`` as written to ``mcause``/``mtval``; no register
  or memory fields.
* interrupt: ``irq`` = 1, ``pc`` = ``mepc``, ``cause`` with bit 31 set (0x8000_0000 for the
  NMI), in the slot after the instructions retiring in that cycle.

Stall and flush rules
---------------------

======= ========================================== ==========================================
Stage   Holds while                                Flushed by
======= ========================================== ==========================================
D       issue takes fewer entries than it holds    mispredict in EX, redirect from WB; its
                                                   own redirect drops what is behind the jump
IS      EX cannot take the pair, scoreboard busy,  mispredict in EX, redirect from WB
        serializing instruction ahead, waiting
        interrupt, serial instruction not drained
EX      divider not done, MEM cannot take the pair redirect from WB; slot 1 by a slot-0
                                                   mispredict
MEM     WB holding                                 trap or interrupt in WB
WB      ``wfi`` waiting; a memory operation        (the trapping slot and every younger one)
        waiting for its answer (``wb_wait_q``)
======= ========================================== ==========================================

All hold conditions come from registered state: writeback's wait flag (the load-store
unit's answer reaches only its input and the answer fields), ``wfi`` in writeback, the
divider's ``done_o``, the registered pending and enable bits of the interrupt decision. The
decode register's data enables do not see the mispredict and trap flush either: the flush
clears its valid bits only.

Stage budgets
-------------

At 425 MHz a stage has 2.353 ns; a 32-bit add takes about 1.1 ns at the ASAP7 slow corner.

===== =============================================================== =====================
Stage Longest path                                                    Carry chains in series
===== =============================================================== =====================
D     queue head to decoder tables to the decode register; decode     one (pc + imm of the
      register to the redirect target (pc + imm) and checkpoint        redirecting jump)
IS    decode register to register-file read (31:1 mux) and bypass;    one (pc + imm, then
      in parallel pc + imm and its 32-bit compare with the predicted  the compare)
      target; pairing and scoreboard compares to the issue decision
      and ``de_ready_o``; forwarding-select compares
EX    operand register, 5:1 one-hot forwarding mux, pc/imm mux, ALU   one
      adder or branch comparator, result mux; branch comparator to
      mispredict to redirect and to the slot-1 cancel (never a
      memory operation); AGU (steering mux, one add; the region
      nibble from a 12-bit carry) to the load-store unit; ``jalr``
      target add and compare to the redirect, to the slot-1 cancel
      and to the start of an iterative unit in slot 1 (the
      multiplier's register enables do not see the cancel)
MEM   load-store response data to the 3:1 final-value mux, multiplier one (the multiplier's
      partial-product sum                                             four-operand sum)
WB    trap and interrupt priority, vector ``base + 4 * cause`` (one   one
      small add from registered state), redirect mux
===== =============================================================== =====================

What was run: a quick estimate of ``ib_backend`` alone, not the project's flow (``make synth``).
The steps were Yosys ``synth -flatten`` and ``abc -D 2353`` mapped to the ASAP7 RVT slow-corner
libraries, then OpenROAD ``repair_design`` (maximum fanout 16) and ``repair_timing``. There was
no placement and no wire parasitics; inputs arrive at the clock edge and outputs are required
at the end of the period. Results at the slow corner, for the RTL as it stands:

* register to register: every path meets; the worst slack is +520 ps. Before the carry-select
  split of the 64-bit counters (``ib_csr``) their increment was the worst chain, at +3 ps to
  -22 ps depending on the run.
* outputs towards the load-store unit, which starts a load's TCM request in the same cycle:
  ``lsu_req_valid_o`` arrives at 0.68 ns and address bits [31:28] (the unit's region decode)
  at 1.03 to 1.13 ns. Before the pairing rule and the early nibble they arrived at 1.41 to
  1.61 ns and 1.60 ns. The other address bits arrive at up to 1.62 ns (one 32-bit add after
  the forwarding mux). Other outputs: ``redirect_o`` at 1.58 ns, ``bp_update_o`` at 1.52 ns,
  ``de_ready_o`` at 0.71 ns, and ``lsu_nonspec_o``, ``lsu_commit_o``, ``lsu_flush_o`` before
  0.51 ns. Only the flow's timing of the whole complex checks the paths through the
  load-store unit into the TCMs.

Area
----

What was run: Yosys alone on the backend, with the hierarchy kept so that ``stat`` counts each
module (``read_slang`` flattens by default), for each configuration (channel with
``-G Cfg=ib_pkg::IbCfgChannel``)::

  yosys -p "read_slang -DIB_ASAP7 -DSYNTHESIS --ignore-assertions --keep-hierarchy \
    --top ib_backend -f rtl/ftl.f; synth -top ib_backend; stat"

The counts are Yosys's generic gates and flops after ``synth`` (its ABC mapping), not ASAP7
cells of ``make synth``. "Before" is the backend with the retire record's second AMO unit, the
register file as a packed array indexed by address, and the pipelined multiplier and radix-4
divider in both configurations; "now" is this tree.

======================================== ========== ========== ========== ==========
Unit                                     ftl was    ftl now    chan. was  chan. now
======================================== ========== ========== ========== ==========
two pipes (ALU, branch unit), AGU, CSR   11,012     11,040     11,006     11,200
register file                            9,876      8,720      9,876      8,843
multiplier                               7,647      7,647      7,647      1,044
debug triggers                           5,362      5,367      5,371      5,362
CSRs with PMP and Smrnmi CSRs            4,767      4,763      3,284      3,282
writeback, retire port                   2,994      2,831      3,024      2,940
divider                                  2,481      2,550      2,481      1,925
decode stage                             2,408      2,399      2,415      2,400
issue, scoreboard                        1,359      1,345      1,333      1,349
writeback AMO unit (removed)             768        0          768        0
memory stage                             706        702        706        702
debug CSRs                               473        471        473        471
ib_backend itself                        149        149        149        149
abstract register access                 126        126        126        126
total                                    50,128     48,110     48,659     39,793
======================================== ========== ========== ========== ==========

Where the cells were: the register file's four 32-bit read ports (read as a part-select of a
packed array, each port was a Yosys shift cell over all 992 bits; read from an unpacked array,
each port is a 32:1 multiplexer tree per bit: 1,156 cells fewer in ftl, 1,033 in channel), the
pipelined multiplier's four 17x17 partial products and its 48-bit sum, the trigger unit (four
triggers, address and data compares on both slots), and the two pipes (an ALU with bitmanip
and a branch unit each). Differences of a few dozen cells in unchanged units come from ABC's
mapping. Removed: the
retire record's copy of the AMO arithmetic in writeback (the stored word comes from the
load-store unit's response). Channel takes the iterative multiplier (``MulImpl``) and the
radix-2 divider (``DivImpl``); ftl keeps the mission's latencies (multiply two cycles, divide
at most 20). Every module is under 40,000 cells; the backend as one unit is under 40,000 in
channel only (``doc/known-issues.rst``).

CSR timing
----------

A CSR instruction reads in execute and writes when it retires in writeback; it issues into a
drained pipeline and nothing issues behind it until it retires, so no instruction observes a
stale value. Reads of ``mepc``, ``mcause`` and ``mscratch`` (``csrrs``/``csrrc`` with rs1 =
x0 or a zero immediate) are the exception: they issue like an ALU instruction but alone (the
CSR unit serves slot 0 only), without waiting for a drained pipeline, because every write of these three comes from a serializing
instruction, a trap entry or an ``mret``, which flush or hold everything behind them. A CSR write takes effect for the instruction after it; an interrupt enabled by
it is taken at the next instruction boundary (earliest the cycle after the write). Counter
writes replace that cycle's increment. ``mip`` shows the timer and software inputs one cycle late and the controller's offer as it
is.

Performance notes
-----------------

* Independent ALU instructions issue two a cycle.
* Load-use and multiply-use: one bubble. Divide, and multiply with the iterative multiplier
  (channel): the unit's latency, then forwarding from memory.
* Mispredict: four bubble cycles with the frontend's one-cycle redirect; a correct prediction
  costs execute nothing.
* A pair holds at most one memory operation, one multiply/divide and one control transfer,
  and no memory operation behind a slot-0 control transfer; serializing instructions issue
  alone. The last pairing rule cost ``ftl_ipc`` 1.336 -> 1.322 in ``make
  bench`` (target 1.25). Pairing a memory operation behind a slot-0 control transfer was
  built and measured: with the request withdrawn on a mispredict (and no TCM read from
  execute for such a load) ``make bench`` gave ``ftl_ipc`` 1.330 against 1.329 with the rule,
  and ``make synth`` (ftl, floorplan stage) failed at the slow corner with -179 ps worst setup
  slack and 2204 failing endpoints, on the path from the forwarding select through the branch
  compare and the withdrawal into the load-store unit's TCM request and into the frontend's
  redirect. The withdrawal crosses the kept hierarchy into ``ib_lsu``, where synthesis cannot
  use the fact that such a load never requests from execute. The rule stays.
* ``jalr`` pairs with a younger instruction that is no memory operation and no control
  transfer. Execute's logic does not depend on the pairing classes: the path from the
  ``jalr`` target add and compare through the mispredict into the slot-1 cancel (the memory
  register's valid bit, the start of the divider or iterative multiplier) was in the netlist
  before, since synthesis cannot see that issue never paired a younger instruction with it,
  and so it was in the quick estimate of "Stage budgets". Pairing adds no path and no request
  to the load-store unit (the memory operation still never pairs behind it); the
  multiplier's register enables no longer see the cancel. ``make synth`` was not run.
  ``make bench``: "Pairing figures".

Pairing figures
---------------

``make bench`` on ftl before and after ``jalr`` pairs with a younger instruction (the tree
before and this tree; each figure from a simulation, targets from the requirements):

=========================================== ============== ============== ==============
Figure                                      before         after          target
=========================================== ============== ============== ==============
``ftl_ipc``                                 1.314          1.314          >= 1.25
``alu_pair_ipc``                            1.992          1.992          >= 1.9
``branch_taken_predicted_bubbles``          0              0              <= 1
``branch_mispredict_cycles``                4              4              <= 4
``icache_hit_fetch_ipc``                    1.933          1.933          >= 1.9
``icache_miss_first_instr_cycles``          16             16             none
``branch_taken_predicted_bubbles_icache``   0              0              <= 1
``dma_write_beats_per_cycle``               1.000          1.000          >= 0.9
``dtcm_core_wait_max_cycles``               2              2              <= 4
``nmi_latency_cycles``                      8              8              <= 20
``irq_latency_cycles``                      14             14             <= 20
``irq_preempt_latency_cycles``              13             13             <= 20
``debug_halt_latency_cycles``               1              1              none
``debug_abstract_read_dbg_cycles``          7              7              none
``dcache_load_hit_use_cycles``              3.00           3.00           == DTCM 3.00
``dcache_miss_first_use_cycles``            7.00           7.00           none
``dcache_stream_read_bytes_per_cycle``      1.523          1.523          none
``axi_timeout_nmi_cycles``                  not measured   not measured   <= 16
``fault_campaign_injected``                 120            120            none
``fault_campaign_logged``                   120            120            none
``fault_campaign_silent``                   0              0              0
``fault_campaign_hangs``                    0              0              0
=========================================== ============== ============== ==============

Every figure is the same before and after, and so are the cycle counts of ``calls`` and
``branches`` (``jalr`` returns and computed jumps; 540 and 1,197 cycles on ftl). A count of
the execute pairs with a ``jalr`` in slot 0, made once with a probe that is not part of the
tree, found 4 in ``calls``, 1 in ``branches``, 5 in ``forwarding`` and 2 in ``ftl_bench``, each
a mispredicted ``jalr`` whose partner was the wrong-path instruction after it, cancelled in
execute; none paired a correctly predicted ``jalr`` with its target, which comes from the next
fetch (a predicted-taken transfer ends its fetch group, ``doc/architecture.rst``, "Issue and
pairing"). ``axi_timeout_nmi_cycles`` is not
measured in either tree (its test fails, ``doc/known-issues.rst``). The figures "after" were
measured again on the committed tree (``make bench``), with the same values.
