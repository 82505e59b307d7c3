Registers
=========

Control and status registers
----------------------------

The CSRs of the core (``rtl/csr/ib_csr.sv``), machine and user mode. Access: RW read-write,
RO read-only (a write raises an illegal-instruction exception), WARL fields as noted; "U"
marks the CSRs readable in U-mode. Every other CSR address, and every CSR above the current
privilege, raises an illegal-instruction exception (cause 2, ``mtval`` = the instruction
bits); so does any write to an address with bits [11:10] = 11. A CSR instruction reads in
execute and writes when it retires (``doc/backend.rst``, "CSR timing").

========= ===================== ====== ========== =================================================
Address   Name                  Access Reset      Fields
========= ===================== ====== ========== =================================================
0xF11     ``mvendorid``         RO     0          0 (non-commercial)
0xF12     ``marchid``           RO     0          0
0xF13     ``mimpid``            RO     0          0
0xF14     ``mhartid``           RO     hart_id_i  the ``hart_id_i`` input
0xF15     ``mconfigptr``        RO     0          0 (no configuration structure)
0x300     ``mstatus``           RW     0          MIE [3], MPIE [7], MPP [12:11] (WARL: 11 = M, any
                                                  other value written reads 00 = U), MPRV [17], TW
                                                  [21]; every other bit reads 0
0x301     ``misa``              RW     MISA_VALUE ``ib_riscv_pkg::MISA_VALUE``: MXL = 1 (32-bit),
                                                  A, B (Zba, Zbb and Zbs), C, I, M, U; writes are
                                                  ignored
0x304     ``mie``               RW     0          MSIE [3], MTIE [7], MEIE [11] (enables the
                                                  interrupt controller's entries); other bits 0
0x305     ``mtvec``             RW     0          MODE [1:0] (WARL: bit 1 reads 0; 0 direct, 1
                                                  vectored: interrupts to BASE + 4 * cause), BASE
                                                  [31:2]
0x306     ``mcounteren``        RW     0          CY [0], TM [1], IR [2]: U-mode access to
                                                  ``cycle[h]``, ``time[h]``, ``instret[h]``; other
                                                  bits 0
0x30A     ``menvcfg``           RW     0          CBIE [5:4] (WARL: 10 is written as 00) and
                                                  CBCFE [6] (Zicbom): in U-mode CBCFE = 0 makes
                                                  ``cbo.clean`` and ``cbo.flush`` illegal, CBIE
                                                  = 00 makes ``cbo.inval`` illegal and 01 a
                                                  flush (applied at decode); every other bit 0
0x310     ``mstatush``          RW     0          reads 0, writes ignored (little-endian only)
0x31A     ``menvcfgh``          RW     0          reads 0, writes ignored
0x320     ``mcountinhibit``     RW     0          CY [0], IR [2]: stop ``mcycle``, ``minstret``
                                                  (the writing instruction's cycle and
                                                  retirement already count under the new value)
0x323-33F ``mhpmevent3-31``     RW     0          read 0, writes ignored
0x340     ``mscratch``          RW     0          32-bit scratch
0x341     ``mepc``              RW     0          [31:1]; bit 0 reads 0
0x342     ``mcause``            RW     0          32 bits as written; traps write bit 31
                                                  (interrupt) and the cause
0x343     ``mtval``             RW     0          32 bits as written; traps write the value
0x344     ``mip``               RW     0          MSIP [3], MTIP [7], MEIP [11]: the
                                                  ``irq_m_soft_i``, ``irq_m_timer_i``,
                                                  ``irq_m_ext_i`` inputs, registered (one cycle
                                                  late); writes ignored
0x3A0-3AF ``pmpcfg0-15``        RW     0          one byte per region (``doc/pmp.rst``):
                                                  ``pmpcfg0-3`` in ftl, ``pmpcfg0`` in channel; the
                                                  bytes of absent regions read 0, writes ignored
0x3B0-3EF ``pmpaddr0-63``       RW     0          address bits [33:2] of ``pmpaddr0`` up to
                                                  ``PmpRegions`` - 1; the others read 0
0x740     ``mnscratch``         RW     0          32-bit scratch of the NMI handler
0x741     ``mnepc``             RW     0          [31:1]; bit 0 reads 0; NMI entry writes the
                                                  interrupted PC
0x742     ``mncause``           RW     0          32 bits as written; NMI entry writes 0x8000_0000
0x744     ``mnstatus``          RW     0          NMIE [3] (writes can set it, not clear it; NMI
                                                  entry clears it, ``mnret`` sets it), MNPV [7]
                                                  reads 0 (no hypervisor), MNPP [12:11] (WARL: 11 =
                                                  M, any other value reads 00 = U); other bits 0
0x747     ``mseccfg``           RW     0          reads 0, writes ignored (no enhanced PMP)
0x757     ``mseccfgh``          RW     0          reads 0, writes ignored
0x7C8     ``mnevec``            RW     0          [31:2] RNMI exception trap handler address
                                                  (Smrnmi: an exception in M-mode while
                                                  ``mnstatus.NMIE`` = 0 goes here instead of
                                                  the ``mtvec`` base); [1:0] read 0. Custom
                                                  machine CSR
0xB00     ``mcycle``            RW     0          cycle counter, low word
0xB02     ``minstret``          RW     0          retired instructions (both slots), low word
0xB03-B1F ``mhpmcounter3-31``   RW     0          read 0, writes ignored
0xB80     ``mcycleh``           RW     0          cycle counter, high word
0xB82     ``minstreth``         RW     0          retired instructions, high word
0xB83-B9F ``mhpmcounter3h-31h`` RW     0          read 0, writes ignored
0xC00     ``cycle``             RO, U  0          ``mcycle``; in U-mode needs ``mcounteren.CY``
0xC02     ``instret``           RO, U  0          ``minstret``; in U-mode needs ``mcounteren.IR``
0xC01     ``time``              RO, U  0          ``mtime[31:0]`` of the machine timer
                                                  (``doc/irq.rst``); in U-mode needs
                                                  ``mcounteren.TM``
0xC80     ``cycleh``            RO, U  0          ``mcycleh``; in U-mode needs ``mcounteren.CY``
0xC81     ``timeh``             RO, U  0          ``mtime_i`` [63:32]; in U-mode needs
                                                  ``mcounteren.TM``
0xC82     ``instreth``          RO, U  0          ``minstreth``; in U-mode needs ``mcounteren.IR``
========= ===================== ====== ========== =================================================

Not implemented (illegal-instruction exception in both modes): ``hpmcounter3-31``/
``hpmcounter3h-31h`` (0xC03-0xC1F, 0xC83-0xC9F: the ISA has Zicntr but not Zihpm; the
machine-mode ``mhpmcounter`` and ``mhpmevent`` CSRs exist and read 0), the debug CSRs
``dcsr``, ``dpc``, ``dscratch0/1`` outside debug mode and the other numbers of 0x7A0-0x7BF;
``tselect``, ``tdata1-3``, ``tinfo`` and ``tcontrol`` (0x7A0-0x7A5) are M-mode CSRs
(``doc/debug.rst``, "Triggers").

User-mode access
~~~~~~~~~~~~~~~~

The privileged specification's rule, checked in execute by ``ib_csr``: a CSR is accessible
when the current privilege is at least the level in address bits [9:8] (00 user, 11 machine
here); a write needs bits [11:10] != 11. In U-mode that leaves, of the implemented CSRs, only
the user counters, each also gated by its ``mcounteren`` bit:

============================= ========== ===========================================
CSR                           U-mode     Condition
============================= ========== ===========================================
``cycle``, ``cycleh``         read       ``mcounteren.CY``
``time``, ``timeh``           read       ``mcounteren.TM``
``instret``, ``instreth``     read       ``mcounteren.IR``
every user counter            no write   read-only address (bits [11:10] = 11)
every machine CSR (0x3xx,     none       level 11 in bits [9:8]; this includes the
0x7xx, 0xBxx, 0xFxx)                     Smrnmi CSRs 0x740-0x744 (``mnret`` is
                                         illegal in U-mode as well)
============================= ========== ===========================================

An access that is not allowed is an illegal instruction (cause 2, ``mtval`` = the
instruction), including ``csrr zero, ...`` forms. ``mret`` in U-mode is illegal; ``wfi`` in
U-mode is illegal while ``mstatus.TW`` is set and otherwise waits as in M-mode (no S-mode:
the specification allows it to wait).

Behaviour
~~~~~~~~~

* Counters. ``mcycle`` increments every cycle, ``minstret`` by the number of instructions
  retired in the cycle (0, 1 or 2; traps, interrupts and ``wfi`` waiting do not count, ``wfi``
  itself does). A write to either half replaces that counter's increment in that cycle; the
  other half keeps its value.
* Trap entry: ``mepc`` = the trapping or interrupted PC, ``mcause``, ``mtval`` (0 for
  interrupts, ``ecall`` and the NMI), ``mstatus.MPIE`` = ``MIE``, ``MIE`` = 0, ``MPP`` = the
  privilege, privilege = M. An exception in M-mode while ``mnstatus.NMIE`` = 0 goes to
  ``mnevec``, every other trap to ``mtvec``. An interrupt entry (cause 11 through the
  controller, 7 or 3) sets ``MIE`` = 1 instead and pushes the previous ``mepc``, ``mcause``,
  ``MPIE`` and ``MPP`` onto the controller's nesting stack (``doc/irq.rst``).
* ``mret``: privilege = ``MPP``, ``MIE`` = ``MPIE``, ``MPIE`` = 1, ``MPP`` = U, ``MPRV`` = 0 when
  the new privilege is U; the ``mret`` that ends a pushed handler restores ``mepc``,
  ``mcause``, ``MPIE`` and ``MPP`` from the nesting stack (``doc/irq.rst``, "Return"). A resume
  from debug mode to U also clears ``MPRV``; in debug mode ``MPRV`` does not apply. While
  ``MPRV`` is set, loads and stores are checked by the PMP at the privilege in ``MPP``
  (``doc/pmp.rst``); fetches are not affected.
* ``mstatus.TW`` = 1 makes ``wfi`` in U-mode an illegal instruction; with TW = 0 ``wfi`` is
  allowed in both modes.
* Interrupt causes (``mcause`` with bit 31 set): 3 software, 7 timer, 11 external, ranked by
  level (the controller's offer, and the ``CPRIO`` levels of 7 and 3), among equal levels 11,
  3, 7 (``doc/irq.rst``, "Ranking"); interrupts also need ``mnstatus.NMIE``. The NMI
  (``nmi_i`` rising edge, ``fault_nmi_i`` rising edge or high, Smrnmi) waits while
  ``mnstatus.NMIE`` is 0 (its reset value), has priority over the three, is masked by neither
  ``mstatus.MIE`` nor ``mie``, and goes to the ``mtvec`` base in both modes, in vectored mode
  too; it writes ``mnepc`` (the next instruction), ``mncause`` (0x8000_0000)
  and ``mnstatus`` (``MNPP`` = the privilege, ``NMIE`` = 0) and leaves ``mepc``, ``mcause``,
  ``mtval`` and ``mstatus`` alone (``doc/backend.rst``, "Interrupts" and "NMI").
* ``mnret``: privilege = ``MNPP``, ``NMIE`` = 1, ``MPRV`` = 0 when the new privilege is U;
  the PC becomes ``mnepc``.
* ``wfi`` waits until ``mip & mie`` is non-zero or an NMI is pending with ``mnstatus.NMIE``
  set, whatever ``mstatus.MIE``; then it retires, and an enabled interrupt is taken after it.
* Exception causes: 0 instruction address misaligned, 1 instruction access fault, 2 illegal
  instruction, 3 breakpoint (``mtval`` = pc), 4/6 load/store address misaligned, 5/7
  load/store access fault (``mtval`` = the address), 8 ``ecall`` from U-mode, 11 ``ecall``
  from M-mode.

Core-local registers
--------------------

The registers of the system-register window at 0x5000_0000 are given with their units; the
fault collector's (block 2) are listed below, its rules in ``doc/fault.rst``.

Fault-collector registers
~~~~~~~~~~~~~~~~~~~~~~~~~

Block 2, at 0x5000_2000 (``ib_fault_regs``; C names in ``sw/include/ib_fault.h``). Every
access is a 32-bit word access in M-mode. ``err`` (a precise load or store access fault) for a
U-mode access, an offset not listed, a write with byte enables other than 1111, a write to an
RO register, a write to a lockable register (L) while ``CTRL.LOCK`` is set, and a write to a
windowed-watchdog register (W) while ``WDT_LOCK`` is set. Reads have no side effect; WO
registers read 0. Fields not listed read 0 and ignore writes. The domain column gives the reset
that sets the register to its reset value: core (the core reset, ``rst_ni``, ndmreset or the
power-on reset) or POR (the power-on reset ``por_rst_ni`` only: a core reset or ndmreset keeps
it). Offsets 0x0C0 to 0x0DF belong to the AXI master adapters (``doc/integration.rst``).

====== ================== ====== ===== ====== ============ ========================================
Offset Name               Access Lock  Domain Reset        Fields
====== ================== ====== ===== ====== ============ ========================================
0x000  ``STATUS``         RO           --     0            [0] FAULT (``fault_o``: the log holds an
                                                           entry), [1] FATAL (``fault_fatal_o``),
                                                           [2] SAFE (``safe_state_o``), [3] LOCKED,
                                                           [4] NMI (``fault_nmi``), [5] RST_REQ
                                                           (``rst_req_o``), [6] ESC_RUN (the
                                                           escalation timer runs), [7]
                                                           FIRST_VALID, [15:8] LOG_COUNT
0x004  ``CTRL``           RW           core   0            [0] LOCK: write 1 sets, stays until the
                                                           core reset; [1] SAFE_FORCE: write 1
                                                           sets ``safe_state_o``. Reads 0; allowed
                                                           while locked
0x008  ``NMI_EN``         RW     L     core   0x0000_000E  [0] CORR, [1] UNC, [2] FATAL, [3] WDT
                                                           (the windowed watchdog's uncorrected
                                                           events). UNC and FATAL: a write of 0
                                                           clears (masks), a write of 1 does not
                                                           set them again before the core reset
0x00C  ``SAFE_EN``        RW     L     core   0x0000_0004  [0] CORR, [1] UNC, [2] FATAL
0x010  ``CNT_CORR``       RW           POR    0            corrected events arrived, saturating;
                                                           any write clears
0x014  ``CNT_UNC``        RW           POR    0            uncorrected events, as ``CNT_CORR``
0x018  ``CNT_FATAL``      RW           POR    0            fatal events, as ``CNT_CORR``
0x01C  ``CNT_OVF``        RW           POR    0            [15:0] LOG_OVF: events not stored or
                                                           evicted at a full log; [31:16]
                                                           QUEUE_DROP: events lost in the event
                                                           queue; saturating; any write clears
0x020  ``LOG_INFO``       RO           POR    0            oldest entry: [31] VALID, [29:28] CLASS
                                                           (1 corrected, 2 uncorrected, 3 fatal),
                                                           [27:24] SRC, [22:16] SYNDROME, [15:12]
                                                           ID, [11:8] BE, [5:4] WAY, [0] MASTER;
                                                           all 0 when empty
0x024  ``LOG_ADDR``       RO           POR    0            oldest entry's address
0x028  ``LOG_TIME``       RO           POR    0            oldest entry's arrival time (``TIME``)
0x02C  ``LOG_CTRL``       WO           --     --           [0] POP the oldest entry, [1] CLEAR
0x030  ``TIME``           RO           POR    0            cycles since the power-on reset, wrapping
0x040  ``AXI_TMO_I``      RW     L     core   0x0000_0400  [15:0] instruction-master limit, 0 off
0x044  ``AXI_TMO_D``      RW     L     core   0x0000_0400  [15:0] data-master limit, 0 off
0x048  ``PP_TMO``         RW     L     core   0x0000_0100  [15:0] peripheral limit, cycles, 0 off
0x04C  ``RWDT_LIMIT``     RW     L     core   0            [23:0] retire-watchdog limit, 0 off
0x050  ``WDT_CTRL``       RW     L, W  core   0            [0] EN
0x054  ``WDT_TIMEOUT``    RW     L, W  core   0x0000_C350  [23:0] bite threshold, ``wdt_clk_i``
                                                           cycles
0x058  ``WDT_WINDOW``     RW     L, W  core   0            [23:0] window opens, ``wdt_clk_i`` cycles
0x05C  ``WDT_REFRESH``    WO           core   --           keys 0x5555_AAAA then 0xAAAA_5555
0x060  ``WDT_STATUS``     RO           core   0            [0] ENABLED, [1] BARKED, [2] CFG_BUSY,
                                                           [3] BITTEN, [4] LOCKED (``WDT_LOCK``)
0x070  ``INJ_AXI``        RW     L     core   0            [1:0] instruction, [5:4] data master: 0
                                                           none, 1 SLVERR, 2 DECERR, 3 missing
                                                           response; clears when taken
0x074  ``INJ_PP``         RW     L     core   0            [1:0] 0 none, 1 error, 2 timeout
0x078  ``INJ_MEM_CTRL``   RW     L     core   0            [31] ARM, [8] TWO, [4] ON_WRITE, [2:0]
                                                           TARGET
0x07C  ``INJ_MEM_ADDR``   RW     L     core   0            byte address of the word
0x080  ``INJ_MEM_BITS``   RW     L     core   0            [13:8] BIT1, [5:0] BIT0
0x084  ``SCRUB_INTVL``    RW     L     core   1024         [15:0] cycles between scrub reads, 0 off
0x090  ``FIRST_INFO``     RO           POR    0            the first uncorrected or fatal event
                                                           since power-on, as ``LOG_INFO``, never
                                                           overwritten; [31] VALID
0x094  ``FIRST_ADDR``     RO           POR    0            its address
0x098  ``FIRST_TIME``     RO           POR    0            its arrival time (``TIME``)
0x09C  ``NMI_ACK``        RW           core   0            write [0] = 1: acknowledge, ``fault_nmi``
                                                           falls and the escalation timer stops
                                                           (an NMI request in the same cycle keeps
                                                           it high); reads [0] = ``fault_nmi``
0x0A0  ``ESC_CTRL``       RW     L     core   0x0000_0002  [0] TMR_EN: escalation timer on; [1]
                                                           RST_EN: an escalation also raises
                                                           ``rst_req_o``
0x0A4  ``ESC_TIMEOUT``    RW     L     core   0x0001_0000  [23:0] cycles ``fault_nmi`` may stay high
                                                           unacknowledged (not counting cycles
                                                           halted by debug) before it escalates
0x0A8  ``CLASS_THRESH``   RW     L     core   0            [7:0] CORR, [15:8] UNC, [23:16] FATAL:
                                                           escalate when ``CNT_<class>`` is at or
                                                           above the threshold; 0 off
0x0AC  ``DROP_CNT``       RW           POR    0            events arrived but not in the log, per
                                                           class, saturating: [15:0] CORR, [23:16]
                                                           UNC, [31:24] FATAL; any write clears
0x0B0  ``RST_REQ``        RW           POR    0            [0] REQ (``rst_req_o``, RO: falls one
                                                           cycle into the core reset); [13:8]
                                                           CAUSE,
                                                           write 1 clears: [8] ESC_TIMEOUT, [9]
                                                           THRESH_CORR, [10] THRESH_UNC, [11]
                                                           THRESH_FATAL, [12] WDT_BITE, [13]
                                                           SOFTWARE; write [31] = 1: request a
                                                           reset (cause SOFTWARE)
0x0B4  ``WDT_BARK``       RW     L, W  core   0            [23:0] bark threshold, ``wdt_clk_i``
                                                           cycles; 0 no bark
0x0B8  ``WDT_LOCK``       RW           core   0            [0] LOCK: write 1 sets until the core
                                                           reset; reads the lock
====== ================== ====== ===== ====== ============ ========================================

Escalation (an ``NMI_ACK`` missing for ``ESC_TIMEOUT`` cycles with ``ESC_CTRL.TMR_EN``, a class
threshold reached, a windowed-watchdog bite, or a software request) sets ``safe_state_o`` and,
with ``ESC_CTRL.RST_EN``, ``rst_req_o``; its cause is added to ``RST_REQ.CAUSE``.
``safe_state_o``, ``fault_fatal_o``, the log, the counters, ``FIRST_*`` and ``RST_REQ.CAUSE``
are cleared by the power-on reset only.

AXI master registers
--------------------

Offsets 0x0C0 to 0x0DF of the fault collector's block (0x5000_2000 + offset), decoded by
``ib_fault_regs`` with the collector's access rules (32-bit word accesses in M-mode; others
answer ``err``). The state they show lives in the AXI master adapters (``ib_axi_timeout``,
``doc/fault.rst``, "AXI master adapters"), which run on the power-on reset: a core reset
clears ``AXI_HS_TMO`` to its reset value and none of the others. Offsets 0x0D4 to 0x0DC are
reserved and answer ``err``.

====== ================ ====== ==== ============ ===============================================
Offset Name             Access Lock Reset        Fields
====== ================ ====== ==== ============ ===============================================
0x0C0  ``AXI_ISO``      RW          0            [0] ISO_I, [1] ISO_D: the instruction (data)
                                                 master is isolated: every new request is
                                                 answered at once with SLVERR; a write of 1
                                                 releases it. [8] HELD_I, [9] HELD_D (RO): an
                                                 address or a W beat of that master is still
                                                 presented at its pins and not yet accepted
0x0C4  ``AXI_QUAR_I``   RW          0            [15:0] bit *n*: pin ID *n* of the instruction
                                                 master is quarantined (its transaction was
                                                 completed with an error and the port's
                                                 response has not come); a write of 1 to bit
                                                 *n* releases the ID; [31:16] 0
0x0C8  ``AXI_QUAR_D``   RW          0            as ``AXI_QUAR_I``, data master
0x0CC  ``AXI_LATE``     RW          0            [15:0] instruction master, [31:16] data master:
                                                 late responses dropped (a response that came
                                                 after its transaction was completed with an
                                                 error), one per transaction, saturating; any
                                                 write clears both
0x0D0  ``AXI_HS_TMO``   RW     L    0x0000_0400  [15:0] handshake limit, cycles, both masters:
                                                 an AR, AW or W beat presented at the pins and
                                                 not accepted within it times out; 0 off
====== ================ ====== ==== ============ ===============================================

Software releases an isolated master only after the slave behind it has been reset (an
address that the adapter still presents, ``HELD``, stays presented: if the slave accepts it
later, its response is dropped and counted in ``AXI_LATE``), and releases a quarantined ID
only when no response of it can still come. The C header ``sw/include/ib_fault.h`` gives the
offsets, the fields and ``ib_fault_axi_release()``.

Cache-control registers
-----------------------

System-register block 3, at 0x5000_3000 (``ib_cache_ctrl``, ``doc/dcache.rst``). Responses
come in the cycle after the request; ``err`` is a precise load or store access fault.

====== ========== ====== ===== ===========================================================
Offset Name       Access Reset Fields
====== ========== ====== ===== ===========================================================
0x000  DC_CMD     W      0     a write with byte 0 enabled starts a whole D-cache
                               operation, OP [1:0]: 0 invalidate (dirty data dropped),
                               1 clean, 2 flush; OP = 3 answers err. Reads 0.
0x004  IC_CMD     W      0     a write with byte 0 enabled and bit 0 = 1 invalidates the
                               whole I-cache. Reads 0.
0x008  STATUS     RO     0     [0] D-cache operation running (also while a walk stopped
                               by an interrupt waits to resume), [1] I-cache invalidate
                               running, [2] ``fence.i`` sequence running, [3] D-cache busy
                               (tag initialization after reset, or maintenance)
====== ========== ====== ===== ===========================================================

A command written while an operation or a ``fence.i`` sequence runs, a write to STATUS, any
other offset and any U-mode access answer ``err``. Software writes a command and polls STATUS
until bits [2:0] read 0.

Trace registers
---------------

System-register block 4, at 0x5000_4000 (``ib_trace_regs``, ``doc/trace.rst``; C header
``sw/include/ib_trace.h``). The layout is that of the RISC-V trace control interface: the
trace encoder's registers at offset 0x000 of the block, the RAM sink's at offset 0x800, each
at its component offset of that specification (the two components share one 4 KiB block).
Writes take the byte enables; read-only fields and WARL fields keep their legal value. An
offset not listed and any U-mode access answer ``err`` (a precise access fault). Responses come
in the cycle after the request.

====== ======================== ====== =========== ================================================
Offset Name                     Access Reset       Fields
====== ======================== ====== =========== ================================================
0x000  ``trTeControl``          RW     0x0041_0038 [0] ``trTeActive``, [1] ``trTeEnable``, [2]
                                                   ``trTeInstTracing``: the encoder traces while
                                                   all three are 1; [3] ``trTeEmpty`` (RO): no
                                                   instruction held, no packet in the FIFO, the
                                                   packer and its word buffer empty; [6:4]
                                                   ``trTeInstMode`` (WARL, 3: branch trace);
                                                   [12] ``trTeInstStallOrOverflow``: set when a
                                                   packet is dropped, write 1 to clear; [17:16]
                                                   ``trTeInstSyncMode`` (WARL: 0 off, 1 count
                                                   te_inst packets); [23:20]
                                                   ``trTeInstSyncMax``: a sync packet after
                                                   2**(n+4) packets. Other fields read 0
                                                   (``trTeInstStallEna`` 0: the core never
                                                   stalls; ``trTeFormat`` 0: Efficient Trace).
                                                   ``trTeInstMode`` always reads 3;
                                                   ``trTeInstSyncMode`` written 2 or 3 reads 1
0x004  ``trTeImpl``             RO     0x0000_0101 [3:0] version 1, [8] a RAM sink is present
0x008  ``trTeInstFeatures``     RO     0           every optional mode off: differential
                                                   addresses, trap addresses sent, no sequential
                                                   jumps, no implicit return, no branch
                                                   prediction, no jump target cache
0x00C  ``trTeInstFilters``      RW     0           [0]: filter 0 applies to instruction trace;
                                                   any nonzero write reads 1
0x0F0  drop counter             RW     0           packets dropped since the last write (any
                                                   write clears it), saturating
0x400  filter 0 control         RW     0           [0] enable; [1] match privilege; [2] match
                                                   the address range; [11:8] privilege mask (bit
                                                   p admits privilege p: 0 U, 3 M). An
                                                   instruction is traced when every enabled match
                                                   holds
0x408  filter 0 address low     RW     0           lowest address traced ([0] reads 0)
0x410  filter 0 address high    RW     0xFFFF_FFFE highest address traced ([0] reads 0)
0x800  ``trRamControl``         RW     0           [0] ``trRamActive``, [1] ``trRamEnable``: the
                                                   sink writes while both are 1, else the packer
                                                   waits and the encoder drops packets once its
                                                   FIFO is full; [3] ``trRamEmpty`` (RO): write
                                                   pointer at the start, no wrap; [8]
                                                   ``trRamStopOnWrap``: stop at the limit instead
                                                   of wrapping. ``trRamMode`` [4] reads 0 (SRAM)
0x804  ``trRamImpl``            RO     0x0000_0101 [3:0] version 1, [8] SRAM mode
0x810  ``trRamStartLow``        RW     0           first byte offset of the buffer (word aligned)
0x814  ``trRamStartHigh``       RO     0
0x818  ``trRamLimitLow``        RW     size        byte offset after the last word used (word
                                                   aligned, at most ``Cfg.TraceBufBytes``)
0x81C  ``trRamLimitHigh``       RO     0
0x820  ``trRamWPLow``           RW     0           [k:2] write pointer (byte offset of the next
                                                   word), [0] ``trRamWrap``: the pointer passed
                                                   the limit. A write sets both (and leaves stop
                                                   mode)
0x824  ``trRamWPHigh``          RO     0
0x828  ``trRamRPLow``           RW     0           [k:2] read pointer of ``trRamData``
0x82C  ``trRamRPHigh``          RO     0
0x840  ``trRamData``            RO     --          the word at the read pointer; the pointer
                                                   advances by 4 and wraps at the limit
====== ======================== ====== =========== ================================================

The buffer holds encapsulation packets back to back, byte 0 of a word in bits [7:0]. Software
dumps it oldest word first: from the start to the write pointer, or, when ``trRamWrap`` is
set, from the write pointer to the limit and on from the start (``ib_trace_dump``).
