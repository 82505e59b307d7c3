Interrupt controller, machine timer and system-register bus
============================================================

This page is the specification of three units and of the core's side of interrupt entry:

* ``ib_sysreg_bus`` (``rtl/sysreg``): the fabric of the core-local register window at
  0x5000_0000;
* ``ib_irq_ctrl`` (``rtl/irq``): ``Cfg.IrqSources`` prioritized, vectored interrupt sources
  with level or edge trigger and hardware nesting, and the levels of the machine timer and
  software interrupts (block 0 of the window);
* ``ib_mtimer`` (``rtl/irq``): the 64-bit machine timer ``mtime``/``mtimecmp`` and the
  machine software interrupt ``msip`` (block 1);
* the interrupt entry, ``mret``, the nesting stack and the NMI as the core sees them
  (``ib_wb_stage``, ``ib_csr``).

The controller's register model follows the interrupt controller of the reference document
*VSRV1 and VSRV2 RISC-V Cores: Architecture, Design and Implementation*, section "IRQ
Registers" (status, pending, enable, acknowledge, set and clear enable, vector and
master-enable registers), widened to 64 sources in two words and extended with trigger
modes, software set of pending, priorities, per-source handler addresses, a threshold, a
current level and a nesting stack. Every rule below is normative: the reference model and the
tests are written from it.

Notation: ``N`` = ``Cfg.IrqSources`` (64 in ftl, 16 in channel), ``P`` = ``Cfg.IrqPrioBits``
(3), ``L`` = 2^P - 1 (7), the highest priority level. Source ``i`` is bit ``i mod 32`` of word
``i / 32`` of a bitmap register pair. "Cycle" is a core clock cycle.

System-register bus
-------------------

The load-store unit reaches the window 0x5000_0000 .. 0x5000_FFFF over ``ib_sysreg_req_t`` /
``ib_sysreg_rsp_t`` (``doc/architecture.rst``, "System-register bus").

* A request is one cycle of ``valid`` with ``we``, ``addr`` (byte offset in the window, word
  aligned), ``be``, ``wdata`` and ``user`` (U-mode access). The response (``rdata``, ``err``)
  is valid in the next cycle, always: the bus never waits and has at most one access in flight.
* ``ib_sysreg_bus`` decodes ``addr[15:12]`` into blocks 0 (``SysRegBlkIrq``, controller), 1
  (``SysRegBlkTimer``, timer), 2 (``SysRegBlkFault``, fault collector) and 3
  (``SysRegBlkCache``, cache control) and 4 (``SysRegBlkTrace``, trace, ``doc/trace.rst``).
  It forwards the request to exactly one target port
  (``<blk>_sysreg_req_valid``, shared payload ``sysreg_blk_req``) and returns that target's
  response in the next cycle. Blocks 5 to 15 answer ``err`` = 1 and ``rdata`` = 0 from the
  fabric itself. A block whose unit is not built answers the same way.
* A target answers ``err`` = 1 for: a U-mode access (``user`` = 1); an offset with no register;
  a write to a read-only register; a write with ``be`` other than 1111 (blocks 0 to 2; block 3
  acts on a write with byte 0 enabled and ignores one without it, block 4 writes the enabled
  bytes). On ``err`` a write has
  no effect and ``rdata`` is 0. Reads have no side effect in blocks 0 and 1.
* The ``user`` bit is the load-store unit's ``lsu_user_i`` (the effective privilege of data
  accesses); see ``doc/known-issues.rst`` for its state.
* The load-store unit performs a system-register access in the memory stage only when
  ``lsu_nonspec`` is given and the store buffer is empty; loads and stores of any size are
  sent as a word request (a load extracts and extends its bytes from ``rdata``; a sub-word
  store sends its lane byte enables and therefore gets ``err`` from blocks 0 to 2). ``err`` is a precise load or
  store access fault (mcause 5 or 7, mtval = the address). Stores to the window do not enter
  the store buffer: a store is performed in the memory stage, before it retires, so that its
  error is precise. An LR, SC or AMO to the window is an access fault without a bus request
  (``doc/architecture.rst``, "Memory map").
* The access completes in the cycle after the request, so a system-register load costs two
  cycles in the memory stage after the store buffer has drained (request from a register in
  the cycle after the decision, response in the cycle after the request).
* An interrupt or NMI is not taken while such an access has started and not answered
  (``lsu_side_effect``): the access always completes and retires. An access that is only
  waiting for the store buffer or for ``lsu_nonspec`` does not hold interrupts off; it is
  flushed and executed again after the handler.

Interrupt controller registers (block 0, base 0x5000_0000)
-----------------------------------------------------------

All registers are 32 bits; reset values in the last column. Bitmap pairs hold sources 0..31
in the first word and 32..63 in the second; bits of sources ``>= N`` read 0 and ignore
writes (in channel the second word of every pair reads 0). ``W1S`` sets the bits written as 1,
``W1C`` clears them; bits written as 0 are unchanged. ``RO`` registers answer ``err`` to a
write. ``WO`` registers read 0.

============ ============ ====== ====== ===================================================
Offset       Name         Access Reset  Function
============ ============ ====== ====== ===================================================
0x000, 0x004 ``ISR0/1``   RO     0      status: the registered input ``irq_i`` of each
                                        source, unmasked (reference: ``IRQ_ISR``)
0x008, 0x00C ``IPR0/1``   RO     0      pending bits ``ip`` (reference: ``IRQ_IPR``); the
                                        masked view is ``IPR & IER``
0x010, 0x014 ``IER0/1``   RW     0      enable bits ``ie`` (reference: ``IRQ_IER``)
0x018, 0x01C ``IAR0/1``   W1C,WO -      acknowledge: clear pending (reference: ``IRQ_IAR``)
0x020, 0x024 ``SIE0/1``   W1S,WO -      set enable bits (reference: ``IRQ_SIE``)
0x028, 0x02C ``CIE0/1``   W1C,WO -      clear enable bits (reference: ``IRQ_CIE``)
0x030, 0x034 ``ISP0/1``   W1S,WO -      set pending (software interrupt request)
0x038, 0x03C ``TRIG0/1``  RW     0      trigger: 1 edge (rising), 0 level (high)
0x040, 0x044 ``ACT0/1``   RO     0      in-service bits ``act``: sources whose handler was
                                        entered and has not returned
0x048        ``IVR``      RO     see    vector register (reference: ``IRQ_IVR``): [5:0] the
                                        source being serviced (the top of the nesting),
                                        [9:8] its kind (0 a source, 1 the machine timer, 2
                                        the machine software interrupt; [5:0] = 0 for 1 and
                                        2), [31] 1 when no handler is in service (then the
                                        other bits are 0); reset 0x8000_0000
0x04C        ``MER``      RW     0      [0] ``ME`` master enable, [1] ``HIE`` hardware
                                        interrupt enable (reference: ``IRQ_MER``)
0x050        ``LEVEL``    RO     0      [3:0] current priority level (0: no handler in
                                        service), [11:8] nesting depth (0..L)
0x054        ``THRESH``   RW     0      [P-1:0] threshold: only priorities above it interrupt
0x058        ``WIN``      RO     0      registered winner of the priority tree: [5:0]
                                        source, [11:8] its priority, [31] valid
0x060        ``CPRIO``    RW     0x101  [P-1:0] level of the machine timer interrupt,
                                        [8+P-1:8] level of the machine software interrupt
                                        (0: never taken); other bits 0
0x064        ``UGUARD``   RW     1      [3:0] instructions that a handler entered from U-mode
                                        retires before any other interrupt may enter (0:
                                        none); other bits 0
0x080-0x09C  ``PRIO0-7``  RW     0      priority of source ``i`` in ``PRIO(i/8)``,
                                        bits [4*(i mod 8)+P-1 : 4*(i mod 8)]; the other bits
                                        read 0; channel has ``PRIO0-1`` only
0x100-0x1FC  ``VEC0-63``  RW     0      handler address of source ``i`` at 0x100 + 4*i,
                                        bits [31:1] (bit 0 reads 0); channel has
                                        ``VEC0-15`` only
============ ============ ====== ====== ===================================================

Every other offset of block 0, including ``PRIO`` and ``VEC`` words of sources ``>= N``,
answers ``err``. Field writes of ``MER``, ``THRESH`` and ``PRIO`` ignore the bits that read 0.

Sources: trigger, pending, in service
-------------------------------------

``line[i]`` is ``irq_i[i]`` registered once (``irq_i`` is in the core clock domain; a source
of another domain is synchronized outside the complex). Every update below happens at the
clock edge; when several apply to one bit in one cycle, the order of precedence is the order
of the list (the first one that applies wins).

Edge source (``TRIG`` bit 1), pending bit ``ip[i]``:

1. set by an ``ISP`` write of 1 to bit ``i``;
2. set when ``irq_i[i]`` = 1 and ``line[i]`` = 0 (a rising edge: an input that was low for at
   least one sampled cycle and is now high);
3. cleared by an ``IAR`` write of 1 to bit ``i``;
4. cleared when the controller applies the entry of source ``i`` (acknowledge, below: the
   cycle after the core's entry);
5. else unchanged.

A rising edge in the cycle of an ``IAR`` write to the same source, or in the cycle in which
the controller applies its acknowledge, keeps the pending bit set (the new edge is a new
request). A pulse of one cycle is enough. Edges that arrive while ``ip[i]`` is already set,
up to and including the cycle of the core's entry, are merged into the request entered.

Level source (``TRIG`` bit 0), pending bit ``ip[i]``:

1. cleared by an ``IAR`` write of 1 to bit ``i``;
2. set by an ``ISP`` write of 1 to bit ``i`` (a software request, held until step 1 or 3);
3. cleared when the controller applies the entry of source ``i`` (the cycle after the core's);
4. set when ``irq_i[i]`` = 1 and ``act[i]`` = 0;
5. cleared when ``irq_i[i]`` = 0 and the bit was not set by software (the pending bit of a
   level source follows the line while the source is not in service);
6. else unchanged.

The controller keeps one bit per source that records whether the pending bit was set by
``ISP``, in either trigger mode; it is not a register. An ``ISP`` write of 1 sets it; it is
cleared with the pending bit, and by an ``IAR`` write of 1 or the acknowledge of the source
even when a rising edge of the same cycle keeps an edge source's pending bit set (that bit is
then a new request of the line, not of software). While a level source is in
service (``act[i]`` = 1) its line does not set ``ip[i]``: a device that keeps its line high
does not re-enter its own handler. When the handler returns (``act[i]`` cleared, below) and the
line is still high, the source is pending again one cycle later and is taken again.

Changing ``TRIG[i]`` changes neither ``ip[i]`` nor that record; the new rules apply from the
next cycle. A request set by ``ISP`` while the source is edge-triggered therefore stays pending
with the line low after a switch to level.

In service, ``act[i]``: set when the controller applies the entry of source ``i``; cleared
when it applies the pop of that handler's stack entry (the cycle after the ``mret`` that
returns from it). Software cannot write it.

Selection
---------

``eligible[i]`` = ``ip[i]`` and ``ie[i]`` and ``prio[i]`` > ``THRESH`` and ``act[i]`` = 0.
A priority of 0 never interrupts (0 is never above the threshold).

The winner is the eligible source with the highest priority; among equal priorities, the
lowest source number. The search is a registered tree: groups of eight sources are reduced to
one candidate each in the first stage (register), the candidates to one winner in the second
stage (register ``WIN``). ``WIN`` in cycle ``c`` is the winner over the state (``ip``,
``ie``, ``prio``, ``THRESH``, ``act``) of cycle ``c - 2``.

Offer to the core (``irq_req_valid_o`` with ``irq_req_o`` = {id, level, vector}), a
register: valid in cycle ``c + 1`` when, in cycle ``c``,

* ``MER.ME`` = 1 and ``MER.HIE`` = 1;
* ``WIN`` is valid, and its source ``w`` is still eligible under the registers of cycle ``c``
  with the same priority: ``ip[w]``, ``ie[w]``, ``act[w]`` = 0, ``prio[w]`` = ``WIN``'s
  priority, ``prio[w]`` > ``THRESH``;
* that priority is above the current level ``LEVEL[3:0]`` of cycle ``c``;
* there is no write to block 0 in cycle ``c`` (a request with ``we``, answered or not), and
  the controller is not applying an entry or a pop in cycle ``c`` (the cycle after the core's
  entry or popping ``mret``, below).

The vector is ``VEC[w]`` of cycle ``c``. So a source that is disabled, cleared, given another
priority, masked by ``THRESH`` or entered is never offered after the cycle of that change, and
a write takes the offer away for one cycle only. A source that wins ``WIN`` but fails the
check is not replaced by another in that cycle: a state that holds from cycle ``x`` on (a
write in cycle ``x - 1``) reaches ``WIN`` in cycle ``x + 2`` and the offer in ``x + 3``.

Exact prediction (the source and the cycle window): the offer in cycle ``c`` is the winner over
the state of cycle ``c - 3``, checked against the state of cycle ``c - 1`` as above. From a
rising ``irq_i`` sampled at the edge that ends cycle ``t``: ``ip`` set in ``t + 1``, stage 1
in ``t + 2``, ``WIN`` in ``t + 3``, offer in ``t + 4``. The core enters in the first cycle
``e`` >= ``t + 4`` in which a request wins the ranking ("Ranking") and the core takes
interrupts ("Interrupt entry through the controller"); the source entered is the one offered
in cycle ``e``.

With ``MER.HIE`` = 0 (polled mode) the controller's sources never interrupt the core: software
reads ``WIN`` and ``IPR``, serves the source and clears its pending bit with ``IAR``; the
machine timer and software interrupts still enter by their levels and push. With ``MER.ME`` =
0 nothing is offered and ``WIN`` still shows the winner.

The offer appears in ``mip.MEIP`` (bit 11, read only). The core uses it as the machine
external interrupt, enabled by ``mie.MEIE``.

Interrupt entry through the controller
--------------------------------------

The core takes an interrupt in writeback between instructions, after the instructions retiring
in that cycle (``doc/architecture.rst``, "Commit point, traps and side effects"), in a cycle
``e`` in which:

* a request wins the ranking of cycle ``e`` ("Ranking" below) and is enabled in ``mie``;
* ``mstatus.MIE`` = 1 or the privilege is U, ``mnstatus.NMIE`` = 1, and no NMI is pending;
* no prioritized entry and no popping ``mret`` happened in cycle ``e - 1`` (the controller
  applies those in cycle ``e``, so nothing is taken under the level or offer from before
  them);
* the entry guard is clear (only after an entry from U-mode, below);
* the pipeline allows it: no CSR write or ``mret`` retiring in slot 0, not both slots
  retiring, no memory operation in the memory stage whose side effect has started (none
  starts once the request is there, ``doc/backend.rst``), no debug halt request, and no
  single step without ``dcsr.stepie``.

In that cycle the core pulses ``irq_ack_o`` with ``irq_ack_kind_o`` (0 a controller source,
1 the machine timer, 2 the machine software interrupt), ``irq_ack_ctx_o`` = {``mepc``,
``mcause``, ``mstatus.MPIE``, ``mstatus.MPP``} (the values of these CSRs before the entry)
and ``irq_ack_exc_o`` (the exceptions still open at the current level, "Return"). The
controller registers them and applies the entry in cycle ``e + 1``:

* pushes {context, open exceptions, current level, handler in service} onto its nesting
  stack;
* sets the current level to the entry's level (the offered priority, or the ``CPRIO`` level
  of the timer or software interrupt in cycle ``e``) and the handler in service (``IVR``) to
  the source or kind;
* for a source: sets ``act[id]`` and clears ``ip[id]`` (pending rules above).

``LEVEL``, ``IVR``, ``ACT`` and the stack hold the new values from cycle ``e + 2``; an offer
is valid again at the earliest in cycle ``e + 3``.

And the core (at the edge that ends cycle ``e``)

* ``mepc`` = the address of the oldest instruction that did not retire;
* ``mcause`` = 0x8000_000B for a source (machine external interrupt; the source is in
  ``IVR``), 0x8000_0007 for the timer, 0x8000_0003 for the software interrupt;
* ``mtval`` = 0;
* ``mstatus.MPIE`` = ``mstatus.MIE``, ``mstatus.MPP`` = the privilege, privilege = M;
* ``mstatus.MIE`` = 1: **every prioritized handler runs with interrupts enabled**, so that a
  request of a higher level preempts it with no instruction of the handler (except after an
  entry from U-mode, below). Same and lower levels are held off by the current level. A
  handler that needs a critical section clears ``mstatus.MIE`` as usual;
* a source's handler is fetched at ``irq_req_o.vector`` directly (``mtvec`` is not used,
  there is no table load); the timer and software interrupts go through ``mtvec`` (its base,
  or base + 4 x cause in vectored mode).

The stack has ``L`` entries: the current level rises with every entry, so at most ``L``
handlers are nested. An entry never happens with a full stack.

Entry from U-mode: stack pointer and entry guard
------------------------------------------------

There is no hardware stack switch: a handler entered from U-mode starts with the U-mode ``sp``.
The software contract: every handler that can be entered from U-mode switches to the machine
stack within its first ``UGUARD`` instructions, before any memory access through ``sp``,
normally with ``csrrw sp, mscratch, sp`` as its first instruction (``mscratch`` holds the
machine stack pointer while U-mode runs; the handler swaps back before its ``mret`` to U-mode,
with ``mstatus.MIE`` cleared from before the swap back to the ``mret``: an entry in between
would see ``mstatus.MPP`` = M and the U-mode ``sp``). A nested entry sees ``mstatus.MPP`` = M
and keeps ``sp``, so it must not come before that switch: after an entry from U-mode (the
privilege in cycle ``e`` is U) no other interrupt enters until the handler has retired
``UGUARD`` instructions (counted from cycle ``e + 1``, both slots) or has retired ``mret`` or
``mnret``. The NMI is not held off (its handler uses ``mnscratch`` and ``mnstatus.MNPP``).
``UGUARD`` resets to 1, which covers the one-instruction switch; a handler whose switch comes
later needs a larger value (at most 15). So a U-mode program cannot make M-mode code store
through a U-mode ``sp``, whatever the timing of its interrupts. The preemption latency of a
handler just entered from U-mode grows by the time its first ``UGUARD`` instructions take;
entries from M-mode are not guarded.

Return: ``mret``
----------------

The core counts the exceptions entered and not yet returned from at the current interrupt
level (0 to 7): an exception entry increments the count (it saturates at 7), an ``mret`` that
does not pop decrements it, a prioritized entry pushes it with the context and starts it at
0, and the pop restores it. An ``mret`` that retires while the stack is not empty
(``irq_ctx_top_valid_i``) and the count is 0 ends the handler on top of the stack: it pops.
So the ``mret`` of an exception handler inside a handler never pops, whatever ``mcause``
holds, and the handler's own ``mret`` pops whatever the exception handler left in
``mcause``. In the cycle a popping ``mret`` retires:

* the core does what every ``mret`` does (pc = ``mepc``, privilege = ``MPP``, ``MIE`` =
  ``MPIE``) and then restores ``mepc``, ``mcause``, ``mstatus.MPIE`` and ``mstatus.MPP`` from
  ``irq_ctx_top_i`` (instead of ``MPIE`` = 1 and ``MPP`` = U), and pulses ``irq_mret_o``;
* the controller applies the pop in the next cycle: ``act`` of the source in service is
  cleared, and the current level and the handler in service become the popped values.

Any other ``mret`` is the ordinary ``mret`` and leaves the stack alone. Consequences that
software relies on:

* An exception inside a handler overwrites ``mepc``, ``mcause``, ``mstatus.MPP`` and
  ``MPIE`` (as any trap does): a handler that can take an exception saves ``mepc`` and
  ``mstatus`` before it and restores them before its own ``mret``, as on any RISC-V hart;
  ``mcause`` need not be restored. The exception handler returns with ``mret``.
* The NMI leaves ``mepc``, ``mcause`` and the count alone.
* A handler leaves only through ``mret``; an exception handler that does not return with
  ``mret`` leaves the count raised, and the handler's ``mret`` then does not pop. More than 7
  nested exceptions inside one handler are not supported.
* A handler may switch context with its ``mret`` (it writes ``mepc`` and ``mstatus.MPP``
  first): that ``mret`` pops like any return.

Tail-chaining: when the pop lowers the level and a pending request above the new level wins,
the offer is valid at the earliest two cycles after the cycle in which the controller applies
the pop. Issue stops while an interrupt is offered, so the next handler is entered before any
instruction of the interrupted context retires; ``mepc`` of that entry is the restored
``mepc``, and the context pushed is the one just restored.

Ranking against the other interrupts and traps
----------------------------------------------

In order of precedence, at an instruction boundary in writeback:

1. the NMI (``mncause`` 0x8000_0000, "NMI" below; it neither pushes nor pops);
2. the prioritized interrupts, ranked by level in cycle ``e`` from registers: the
   controller's offer at its priority (valid only above the current level), the machine
   timer (``mip.MTIP`` and ``mie.MTIE``) at ``CPRIO``'s timer level and the machine software
   interrupt (``mip.MSIP`` and ``mie.MSIE``) at its level, each of the last two only when its
   level is above the current level of cycle ``e``. The highest level wins; among equal
   levels the privileged specification's order: external (the controller), software, timer.
   ``THRESH`` applies to the controller's sources only;
3. a synchronous exception of the oldest instruction in writeback.

An interrupt taken at a boundary has precedence over an exception in writeback: the
excepting instruction does not retire, ``mepc`` is its address, and it traps again when it is
executed after the handler. When the older instruction of a pair faults and the younger one
is a store, the store is flushed with it and never reaches memory.

The timer and software interrupts enter like a controller entry (push, current level,
``MIE`` = 1) but through ``mtvec``; their ``mret`` pops. ``mip.MTIP`` follows
``mtime >= mtimecmp`` three cycles late (two compare stages and the core's register), and
``mip.MSIP`` follows ``MSIP`` one cycle late: a handler that clears its request keeps at least
three cycles between that write's retirement and its ``mret``, else it is entered again. At
the reset levels (1 and 1) both are taken only while no handler is in service and rank below
every controller source; with higher levels they preempt handlers of lower levels and are
preempted by higher ones.

``wfi`` wakes when ``mip & mie`` is non-zero (``MEIP`` is the offer) or an NMI is pending,
whatever the levels.

NMI
---

The NMI is pending from a rising edge of ``nmi_i`` or of ``fault_nmi_i`` (a pending bit,
cleared by the NMI entry) and while ``fault_nmi_i`` (the fault collector's NMI, a level held
until software acknowledges the event, registered once in the core) is high; the edge keeps a
one-cycle request until it is taken. It is taken while ``mnstatus.NMIE`` = 1 (Smrnmi) at the
``mtvec`` base, in direct and vectored mode: ``mnepc`` = the interrupted PC, ``mncause`` =
0x8000_0000, ``mnstatus.MNPP`` = the privilege, ``NMIE`` = 0. ``mnret`` sets ``NMIE`` again, so
a fault NMI whose event software has not acknowledged in the fault collector is entered again
at once: the handler acknowledges the event (``IB_FAULT_NMI_ACK``) and lets the collector's
level fall before its ``mnret`` (the core sees the level one cycle late).

An exception in M-mode while ``NMIE`` = 0 (in the NMI handler, or after reset before software
has set ``NMIE``) is taken as every exception (``mepc``, ``mcause``, ``mtval``, ``mstatus``,
the open-exception count) except that the PC is the RNMI exception trap handler address
(Smrnmi), the custom CSR ``mnevec`` (0x7C8, ``doc/registers.rst``), not ``mtvec``. ``NMIE``
stays 0, so the NMI handler's state (``mnepc``, ``mncause``, ``MNPP``) survives: the exception
handler returns with ``mret`` into the NMI handler, which returns with ``mnret``. No interrupt
is taken while ``NMIE`` = 0, so the code at the ``mtvec`` base sees the NMI only with
``NMIE`` = 0 and exceptions only with ``NMIE`` = 1. Software writes ``mnevec`` before it sets
``NMIE``.

Core interface
--------------

============================ ==== =========================================================
Signal                       Dir  Meaning (ib_core port)
============================ ==== =========================================================
``irq_req_valid_i``          in   the controller's offer is valid (registered)
``irq_req_i``                in   ``ib_irq_req_t``: source, priority, handler address
``irq_ack_o``                out  pulse: a prioritized entry in this cycle
``irq_ack_kind_o``           out  its kind: 0 the offer, 1 the timer, 2 software
``irq_ack_ctx_o``            out  ``ib_irq_ctx_t``: ``mepc``, ``mcause``, ``MPIE``, ``MPP``
                                  before the entry
``irq_ack_exc_o``            out  [2:0] the exceptions open before the entry
``irq_mret_o``               out  pulse: an ``mret`` that pops retires in this cycle
``irq_ctx_top_valid_i``      in   the stack is not empty
``irq_ctx_top_i``            in   ``ib_irq_ctx_t`` of the top entry
``irq_ctx_top_exc_i``        in   [2:0] the open exceptions of the top entry
``irq_level_i``              in   current level (``LEVEL[3:0]``)
``irq_timer_level_i``        in   ``CPRIO`` level of the machine timer
``irq_soft_level_i``         in   ``CPRIO`` level of the machine software interrupt
``irq_uguard_i``             in   ``UGUARD``
``mtime_i``                  in   64-bit ``mtime`` for the ``time``/``timeh`` CSRs
``irq_m_timer_i``            in   ``mip.MTIP`` from the timer
``irq_m_soft_i``             in   ``mip.MSIP`` from the timer block
============================ ==== =========================================================

``irq_ack_o`` of kind 0 is only asserted with ``irq_req_valid_i``; ``irq_mret_o`` only with
``irq_ctx_top_valid_i``; never both in one cycle, and neither in the cycle after either. All
inputs of the core's interrupt decision come from registers; the controller registers
``irq_ack_o``, ``irq_ack_kind_o``, ``irq_ack_ctx_o``, ``irq_ack_exc_o`` and ``irq_mret_o``
before using them.

Machine timer and software interrupt (block 1, base 0x5000_1000)
-----------------------------------------------------------------

============ ============= ====== ============ ===========================================
Offset       Name          Access Reset        Function
============ ============= ====== ============ ===========================================
0x000        ``MTIME``     RW     0            ``mtime[31:0]``
0x004        ``MTIMEH``    RW     0            ``mtime[63:32]``
0x008        ``MTIMECMP``  RW     0xFFFF_FFFF  ``mtimecmp[31:0]``
0x00C        ``MTIMECMPH`` RW     0xFFFF_FFFF  ``mtimecmp[63:32]``
0x010        ``MSIP``      RW     0            [0] machine software interrupt pending
============ ============= ====== ============ ===========================================

Other offsets of block 1 answer ``err``.

* ``mtime`` is a wall-clock counter: it increments by one every core cycle from reset, also
  while the core sleeps in ``wfi``; ``mcountinhibit`` does not stop it (it stops ``mcycle``
  and ``minstret`` only, as before). A write to one half replaces that half in
  that cycle (the increment of that half in that cycle is lost); the other half counts on,
  with the carry of the low half applied in the same cycle.
* ``mip.MTIP`` = ``mtime >= mtimecmp`` (unsigned 64-bit), evaluated in two registered steps:
  it follows a change of either register two cycles later. A 64-bit compare value is written
  high half first with the low half at 0xFFFF_FFFF, as on other RISC-V timers, to avoid a
  spurious interrupt.
* ``mip.MSIP`` = ``MSIP[0]``.
* The ``time``/``timeh`` CSRs (0xC01, 0xC81) read ``mtime`` as the core sees it one cycle
  late; in U-mode they need ``mcounteren.TM`` (bit 1).

Software
--------

``sw/include/ib_regs.h`` has every offset and field of both blocks; ``sw/ib_drv.h`` declares
the calls (``sw/ib_irq_drv.c``): ``ib_irq_setup`` (trigger, priority and handler address of
one source, not its enable), ``ib_irq_enable``, ``ib_irq_disable``, ``ib_irq_set_pending``,
``ib_irq_clear_pending``, ``ib_irq_set_threshold``, ``ib_irq_master_enable``,
``ib_irq_current`` (``IVR``: the source, -1 none, -2 the timer, -3 the software interrupt),
``ib_irq_set_core_levels`` (``CPRIO``), ``ib_irq_set_user_guard`` (``UGUARD``),
``ib_timer_read``, ``ib_timer_set_compare`` and ``ib_timer_set_soft``. A write of ``IER``
or ``TRIG`` replaces the bits of the addressed word only.

Latency
-------

From a rising ``irq_i`` sampled at a clock edge to the offer: the input register and pending
bit (1), tree stage 1 (2), ``WIN`` (3), the offer (4). The core takes it in writeback in the
cycle the offer is valid unless an instruction there blocks it (a CSR write, ``mret``, both
slots retiring, a memory operation that has started a side effect) or the entry guard holds
it; then the handler's first instruction passes fetch, decode, issue, execute and memory. The
figures measured by ``make bench`` are ``irq_latency_cycles`` (source assertion to the
retirement of the handler's first instruction, handler in ITCM) and
``irq_preempt_latency_cycles`` (the same for a higher-priority source asserted while a handler
runs), each the worst over the program ``irq_work`` (a random workload from TCM at random
request delays, without and with host DMA); both targets are 20 cycles (use case 3 of the
specification).
