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

Exceptions known at decode travel with the entry, in this priority: a fetch fault
(``FE_FAULT_ACCESS``: cause 1, ``FE_FAULT_ALIGN``: cause 0, tval the faulting address), then a
reserved encoding (``rvc_illegal`` or ``uop.illegal``: cause 2, tval the instruction bits, the
16 bits zero-extended for a compressed one). An entry with an exception claims no register.

Pairing classes computed at decode:

============= =====================================================================
Class         Instructions
============= =====================================================================
serial        CSR instructions, ``fence``, ``fence.i``, ``ecall``, ``ebreak``, ``mret``,
              ``wfi``, and every instruction with a decode exception
solo          ``jalr``; an instruction predicted taken that is no control transfer
              (a BTB alias)
memory        ``FU_LSU`` (loads, stores, LR, SC, AMOs, fences)
mul/div       ``FU_MUL``, ``FU_DIV``
control       ``FU_BRANCH``, or predicted taken
late          writes rd with a value known at the end of MEM: loads, LR, SC, AMOs,
              multiplies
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
older. A conditional branch or ``jal`` in slot 0 may pair with the instruction after it (the
fall-through or, when the frontend predicted it taken, the target), unless that is a memory
operation; ``jalr`` issues alone
because its target needs an add in execute, and its mispredict would otherwise have to cancel
the younger slot late in the cycle (see "Stage budgets").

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

Resolution. The control transfer of the pair resolves in its first cycle in execute:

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

Divider. Started once when its instruction is in execute and the divider is idle; execute
holds until ``done_o``, then acknowledges as the pair moves to memory. A flush from writeback,
an interrupt, or a slot-0 mispredict that cancels the divide in slot 1 kills it.

Multiplier. The partial products are registered as the pair moves to memory; the sum and word
select are in memory.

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

``ib_mem_stage`` holds the pair while its memory operation has no response; it takes
``lsu_rsp_valid_i`` (registered inside the load-store unit) in the cycle it is valid, the load
data, SC result or AMO old value becoming the slot's value and ``exc``/``exc_cause``/
``exc_tval`` becoming its exception. The multiplier's result is selected here for a multiply.
A mispredict never flushes memory: every instruction in memory is older than the branch in
execute, and the younger slot of a mispredicting slot-0 branch was cancelled in execute before
it could reach the load-store unit. Only a writeback flush (trap, interrupt) empties memory,
with ``lsu_flush_o``.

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
* while memory holds an operation whose side effect has started (``lsu_side_effect``: a
  peripheral or system-register access issued, an SC/AMO write granted; such an operation
  always retires). An operation that only waits in memory (for a TCM grant, store-buffer room
  or an empty store buffer) is flushed and executed again after the handler;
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
lsu_rsp_valid  MEM takes the response in this cycle
lsu_nonspec    WB holds no instruction with an exception and no trap or interrupt is taken in
               this cycle; while it has been given to the operation waiting in MEM, no
               interrupt is taken until that operation retires
lsu_commit     the memory operation in WB retires (any memory operation: load, store, LR, SC,
               AMO, fence); in a cycle with ``lsu_flush`` it applies first
lsu_flush      a trap or interrupt is taken in WB; never for a mispredict
============== ===============================================================================

Redirects
---------

``redirect_o`` carries the writeback redirect (trap, interrupt, NMI, ``mret``: ``REDIRECT_TRAP``;
``fence.i``: ``REDIRECT_FENCE_I``) when there is one, else the execute mispredict. With a
correct prediction nothing is redirected. From a mispredict in execute in cycle t the frontend
fetches the correct path in t+1 and its first instruction reaches execute in t+5: four bubble
cycles, the bound of the requirements.

Retire port
-----------

One ``ib_retire_t`` record per retired instruction, per instruction that trapped, and per
interrupt, in program order, slot 0 first (a record in slot 1 implies one in slot 0):

* retired: ``pc``, ``raw``, ``rvc``, ``rd_we``/``rd``/``rd_wdata`` (the value written), and for a
  memory access ``mem_valid``, ``mem_we``, ``mem_addr`` (the request address), ``mem_be`` (byte
  enables of the access, shifted to its byte lanes) and ``mem_wdata`` (for a write: the store
  data shifted to its lanes, zero outside ``mem_be``). Loads and LR have ``mem_we`` = 0; an SC
  has ``mem_we`` = 1 when it succeeded (rd = 0); an AMO has ``mem_we`` = 1 with ``rd_wdata``
  the old memory value and ``mem_wdata`` the word it stored (the AMO of the old value and
  rs2, recomputed for the record by an ``ib_lsu_amo`` in writeback from the old value and the
  operand; the stored word itself comes from the load-store unit). Fences have no memory
  fields.
* trapped: ``trap`` = 1, ``cause`` and ``tval`` as written to ``mcause``/``mtval``; no register
  or memory fields.
* interrupt: ``irq`` = 1, ``pc`` = ``mepc``, ``cause`` with bit 31 set (0x8000_0000 for the
  NMI), in the slot after the instructions retiring in that cycle.

Stall and flush rules
---------------------

======= ========================================== ==========================================
Stage   Holds while                                Flushed by
======= ========================================== ==========================================
D       issue takes fewer entries than it holds    mispredict in EX, redirect from WB
IS      EX cannot take the pair, scoreboard busy,  mispredict in EX, redirect from WB
        serializing instruction ahead, waiting
        interrupt, serial instruction not drained
EX      divider not done, MEM cannot take the pair redirect from WB; slot 1 by a slot-0
                                                   mispredict
MEM     memory operation without response, WB      trap or interrupt in WB
        holding
WB      ``wfi`` waiting                            (the trapping slot and every younger one)
======= ========================================== ==========================================

All hold conditions come from registered state: the load-store response valid is registered
in the load-store unit, the divider's ``done_o`` is a register, the interrupt decision uses
registered pending and enable bits.

Stage budgets
-------------

At 425 MHz a stage has 2.353 ns; a 32-bit add takes about 1.1 ns at the ASAP7 slow corner.

===== =============================================================== =====================
Stage Longest path                                                    Carry chains in series
===== =============================================================== =====================
D     queue head to decoder tables to the decode register              none
IS    decode register to register-file read (31:1 mux) and bypass;    one (pc + imm, then
      in parallel pc + imm and its 32-bit compare with the predicted  the compare)
      target; pairing and scoreboard compares to the issue decision
      and ``de_ready_o``; forwarding-select compares
EX    operand register, 5:1 one-hot forwarding mux, pc/imm mux, ALU   one
      adder or branch comparator, result mux; branch comparator to
      mispredict to redirect and to the slot-1 cancel (never a
      memory operation); AGU (steering mux, one add; the region
      nibble from a 12-bit carry) to the load-store unit; ``jalr``
      target add and compare (no younger slot to cancel)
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
* Load-use and multiply-use: one bubble. Divide: the divider's latency, then forwarding from
  memory.
* Mispredict: four bubble cycles with the frontend's one-cycle redirect; a correct prediction
  costs execute nothing.
* A pair holds at most one memory operation, one multiply/divide and one control transfer,
  and no memory operation behind a slot-0 control transfer; ``jalr`` and serializing
  instructions issue alone. The last pairing rule cost ``ftl_ipc`` 1.336 -> 1.322 in ``make
  bench`` (target 1.25). Pairing a memory operation behind a slot-0 control transfer was
  built and measured: with the request withdrawn on a mispredict (and no TCM read from
  execute for such a load) ``make bench`` gave ``ftl_ipc`` 1.330 against 1.329 with the rule,
  and ``make synth`` (ftl, floorplan stage) failed at the slow corner with -179 ps worst setup
  slack and 2204 failing endpoints, on the path from the forwarding select through the branch
  compare and the withdrawal into the load-store unit's TCM request and into the frontend's
  redirect. The withdrawal crosses the kept hierarchy into ``ib_lsu``, where synthesis cannot
  use the fact that such a load never requests from execute. The rule stays; ``jalr`` stays
  alone for the same reason (its target add and compare).
