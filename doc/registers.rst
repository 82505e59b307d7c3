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
machine-mode ``mhpmcounter`` and ``mhpmevent`` CSRs exist and read 0), the debug and trigger
CSRs (0x7A0-0x7BF).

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
  privilege, privilege = M. An entry through the interrupt controller (``mcause``
  0x8000_000B) sets ``MIE`` = 1 instead and pushes the previous ``mepc``, ``mcause``,
  ``MPIE`` and ``MPP`` onto the controller's nesting stack (``doc/irq.rst``).
* ``mret``: privilege = ``MPP``, ``MIE`` = ``MPIE``, ``MPIE`` = 1, ``MPP`` = U, ``MPRV`` = 0 when
  the new privilege is U. While ``MPRV`` is set, loads and stores are checked by the PMP at the
  privilege in ``MPP`` (``doc/pmp.rst``); fetches are not affected.
* ``mstatus.TW`` = 1 makes ``wfi`` in U-mode an illegal instruction; with TW = 0 ``wfi`` is
  allowed in both modes.
* Interrupt causes (``mcause`` with bit 31 set): 3 software, 7 timer, 11 external, priority
  11, 3, 7; interrupts also need ``mnstatus.NMIE``. The NMI (``nmi_i`` rising edge, Smrnmi)
  waits while ``mnstatus.NMIE`` is 0 (its reset value), has priority over the three, is masked
  by neither ``mstatus.MIE`` nor ``mie``, and goes to the ``mtvec`` base in both modes, in
  vectored mode too; it writes ``mnepc`` (the next instruction), ``mncause`` (0x8000_0000)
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

Offset Name       Access Reset Fields
====== ========== ====== ===== ===========================================================
0x000  DC_CMD     W      0     a write with byte 0 enabled starts a whole D-cache
                               operation, OP [1:0]: 0 invalidate (dirty data dropped),
                               1 clean, 2 flush; OP = 3 answers err. Reads 0.
0x004  IC_CMD     W      0     a write with byte 0 enabled and bit 0 = 1 invalidates the
                               whole I-cache. Reads 0.
0x008  STATUS     RO     0     [0] D-cache operation running, [1] I-cache invalidate
                               running, [2] ``fence.i`` sequence running, [3] D-cache busy
                               (tag initialization after reset, or maintenance)
====== ========== ====== ===== ===========================================================

A command written while an operation or a ``fence.i`` sequence runs, a write to STATUS, any
other offset and any U-mode access answer ``err``. Software writes a command and polls STATUS
until bits [2:0] read 0.
=======
Core-local registers
--------------------

The registers of the system-register window at 0x5000_0000 are given with their units: the
fault collector's (block 2) in ``doc/fault.rst``, "Register map".

Cache-control registers
-----------------------

System-register block 3, at 0x5000_3000 (``ib_cache_ctrl``, ``doc/dcache.rst``). Responses
come in the cycle after the request; ``err`` is a precise load or store access fault.

====== ========== ====== ===== ====================================================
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
                                                   stalls; ``trTeFormat`` 0: Efficient Trace)
0x004  ``trTeImpl``             RO     0x0000_0101 [3:0] version 1, [8] a RAM sink is present
0x008  ``trTeInstFeatures``     RO     0           every optional mode off: differential
                                                   addresses, trap addresses sent, no sequential
                                                   jumps, no implicit return, no branch
                                                   prediction, no jump target cache
0x00C  ``trTeInstFilters``      RW     0           [0]: filter 0 applies to instruction trace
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
