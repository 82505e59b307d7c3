// ib_regs.h: what software sees of the Ibadan-CPU core complex.
//
// The memory map (doc/architecture.rst, "Memory map"), the CSR numbers and mcause values the
// core implements (doc/registers.rst), the end-of-test word, and the registers of the system's
// peripheral window that the test bench models (console, sequencer registers, a free-running
// counter, the measurement-window registers and the NMI request register read by the test
// bench).
// Usable from C and from assembly. IB_CFG_CHANNEL selects the channel configuration's sizes.
#ifndef IB_REGS_H
#define IB_REGS_H

// ------------------------------------------------------------------------------------------------
// Memory map
// ------------------------------------------------------------------------------------------------
#define IB_ITCM_BASE 0x10000000
#define IB_DTCM_BASE 0x20000000
#define IB_PERIPH_BASE 0x40000000
#define IB_PERIPH_BYTES 0x01000000
#define IB_SYSREG_BASE 0x50000000
#define IB_SYSREG_BYTES 0x00010000
#define IB_DEVICE_BASE 0x60000000
#define IB_DEVICE_BYTES 0x20000000
#define IB_MEM_BASE 0x80000000
#define IB_UNCACHED_BASE 0xC0000000

#ifdef IB_CFG_CHANNEL
#define IB_ITCM_BYTES 0x00002000
#define IB_DTCM_BYTES 0x00002000
#else
#define IB_ITCM_BYTES 0x00020000
#define IB_DTCM_BYTES 0x00020000
#endif

// Reset PC in every shipped system: the ITCM base (boot_addr_i).
#define IB_BOOT_ADDR IB_ITCM_BASE

// DMA buffer: the top 1 KiB of DTCM is kept free for host DMA (sw/link_common.ld).
#define IB_DMA_BUFFER_BYTES 0x400
#define IB_DMA_BUFFER_BASE (IB_DTCM_BASE + IB_DTCM_BYTES - IB_DMA_BUFFER_BYTES)

// ------------------------------------------------------------------------------------------------
// Peripheral window as the test bench models it (dv/env/ib_periph_agent.sv). Every word of the
// first 4 KiB reads back what was written, except the console and the counter.
// ------------------------------------------------------------------------------------------------
#define IB_CONSOLE (IB_PERIPH_BASE + 0x000)       // W: prints the low byte; R: 0
#define IB_SEQ_REG_BASE (IB_PERIPH_BASE + 0x100)  // 8 read-write sequencer registers, reset 0
#define IB_SEQ_REG_COUNT 8
#define IB_SEQ_REG(n) (IB_SEQ_REG_BASE + 4 * (n))
#define IB_SEQ_COUNTER (IB_PERIPH_BASE + 0x200)   // R: free-running core-cycle counter
#define IB_BENCH_CTRL (IB_PERIPH_BASE + 0xF00)    // W: IB_BENCH_START / IB_BENCH_STOP
#define IB_BENCH_CYCLES (IB_PERIPH_BASE + 0xF04)  // W: mcycle delta of the window
#define IB_BENCH_INSTRET (IB_PERIPH_BASE + 0xF08) // W: minstret delta of the window
#define IB_TB_NMI_ARM (IB_PERIPH_BASE + 0xF10)    // W: d; the NMI test bench pulses nmi_i
                                                  // d cycles after this store retires
#define IB_TB_IRQ_ARM (IB_PERIPH_BASE + 0xF14)    // W: IB_TB_IRQ_ARM_VALUE(...); the
                                                  // interrupt test bench raises irq_i[source]
                                                  // d cycles after this store retires
#define IB_TB_IRQ_CLR (IB_PERIPH_BASE + 0xF18)    // W: source; lowers a level source's line
#define IB_BENCH_START 1
#define IB_BENCH_STOP 2
// IB_TB_IRQ_ARM value: delay [15:0], source [21:16], level (held until IB_TB_IRQ_CLR) [24],
// measured as a preemption [25], measured as an entry from the main line [26], no entry
// expected [27], set by software through ISP [28]; an edge
// request is a pulse of two cycles. A value with [29] set is no request: it starts ([30] = 1)
// or stops ([30] = 0) continuous host DMA into the DMA buffer at the top of DTCM; with [31] set
// too it starts or stops random traffic on sources 0..15 instead, [15:0] naming the level
// sources (held high until IB_TB_IRQ_CLR).
#define IB_TB_IRQ_LEVEL (1 << 24)
#define IB_TB_IRQ_PREEMPT (1 << 25)
#define IB_TB_IRQ_MEASURE (1 << 26)
#define IB_TB_IRQ_NOENTRY (1 << 27)  // no entry is expected for this request
#define IB_TB_IRQ_SOFTWARE (1 << 28) // the program sets the pending bit itself (ISP): no line
#define IB_TB_IRQ_DMA_CTRL (1 << 29)
#define IB_TB_IRQ_DMA_ON (1 << 30)
#define IB_TB_IRQ_RANDOM_CTRL ((1 << 31) | (1 << 29))
#define IB_TB_IRQ_RANDOM_ON (1 << 30)
#define IB_TB_IRQ_ARM_VALUE(source, delay) (((source) << 16) | (delay))

// ------------------------------------------------------------------------------------------------
// End of test: write (code << 1) | 1 to the 64-bit word tohost (high word first, then low word).
// code 0 is a pass. The start-up code uses these codes for its own failures.
// ------------------------------------------------------------------------------------------------
// The trap codes are above 255 (apart from every code a test uses) and nonzero modulo 256, so
// that a simulator whose exit status is the code modulo 256 (Spike) fails too.
#define IB_EXIT_TRAP_BASE 0x180   // unhandled exception: 0x180 + (mcause & 0x3f)
#define IB_EXIT_IRQ_BASE 0x1C0    // unhandled interrupt: 0x1C0 + (mcause & 0x3f)
#define IB_EXIT_CAUSE_MASK 0x3f

// ------------------------------------------------------------------------------------------------
// CSR numbers
// ------------------------------------------------------------------------------------------------
#define IB_CSR_MSTATUS 0x300
#define IB_CSR_MISA 0x301
#define IB_CSR_MIE 0x304
#define IB_CSR_MTVEC 0x305
#define IB_CSR_MCOUNTEREN 0x306
#define IB_CSR_MSTATUSH 0x310
#define IB_CSR_MCOUNTINHIBIT 0x320
#define IB_CSR_MSCRATCH 0x340
#define IB_CSR_MEPC 0x341
#define IB_CSR_MCAUSE 0x342
#define IB_CSR_MTVAL 0x343
#define IB_CSR_MIP 0x344
#define IB_CSR_MNEVEC 0x7C8   // RNMI exception handler address (exceptions in M-mode, NMIE = 0)
#define IB_CSR_MCYCLE 0xB00
#define IB_CSR_MINSTRET 0xB02
#define IB_CSR_MCYCLEH 0xB80
#define IB_CSR_MINSTRETH 0xB82
#define IB_CSR_CYCLE 0xC00
#define IB_CSR_INSTRET 0xC02
#define IB_CSR_CYCLEH 0xC80
#define IB_CSR_INSTRETH 0xC82
#define IB_CSR_MVENDORID 0xF11
#define IB_CSR_MARCHID 0xF12
#define IB_CSR_MIMPID 0xF13
#define IB_CSR_MHARTID 0xF14

// Trigger CSRs (doc/debug.rst, "Triggers"): tselect, tdata1 (mcontrol6), tdata2, tinfo
#define IB_CSR_TSELECT 0x7A0
#define IB_CSR_TDATA1 0x7A1
#define IB_CSR_TDATA2 0x7A2
#define IB_CSR_TDATA3 0x7A3
#define IB_CSR_TINFO 0x7A4
#define IB_TDATA1_TYPE_MCONTROL6 (6u << 28)
#define IB_TDATA1_HIT0 (1u << 22)
#define IB_TDATA1_SELECT_DATA (1u << 21)   // store triggers: compare the store data
#define IB_TDATA1_CHAIN (1u << 11)
#define IB_TDATA1_MATCH_EQ (0u << 7)
#define IB_TDATA1_MATCH_NAPOT (1u << 7)
#define IB_TDATA1_MATCH_GE (2u << 7)
#define IB_TDATA1_MATCH_LT (3u << 7)
#define IB_TDATA1_M (1u << 6)
#define IB_TDATA1_U (1u << 3)
#define IB_TDATA1_EXECUTE (1u << 2)
#define IB_TDATA1_STORE (1u << 1)
#define IB_TDATA1_LOAD (1u << 0)

// mstatus fields
#define IB_MSTATUS_MIE (1 << 3)
#define IB_MSTATUS_MPIE (1 << 7)
#define IB_MSTATUS_MPP_M (3 << 11)

// ------------------------------------------------------------------------------------------------
// System-register window (doc/irq.rst): block 0 interrupt controller, block 1 machine timer
// ------------------------------------------------------------------------------------------------
#define IB_IRQC_BASE (IB_SYSREG_BASE + 0x0000)
#define IB_IRQC_ISR(w) (IB_IRQC_BASE + 0x000 + 4 * (w))   // RO status: registered irq_i
#define IB_IRQC_IPR(w) (IB_IRQC_BASE + 0x008 + 4 * (w))   // RO pending
#define IB_IRQC_IER(w) (IB_IRQC_BASE + 0x010 + 4 * (w))   // RW enable
#define IB_IRQC_IAR(w) (IB_IRQC_BASE + 0x018 + 4 * (w))   // W1C pending (acknowledge)
#define IB_IRQC_SIE(w) (IB_IRQC_BASE + 0x020 + 4 * (w))   // W1S enable
#define IB_IRQC_CIE(w) (IB_IRQC_BASE + 0x028 + 4 * (w))   // W1C enable
#define IB_IRQC_ISP(w) (IB_IRQC_BASE + 0x030 + 4 * (w))   // W1S pending (software request)
#define IB_IRQC_TRIG(w) (IB_IRQC_BASE + 0x038 + 4 * (w))  // RW 1 edge, 0 level
#define IB_IRQC_ACT(w) (IB_IRQC_BASE + 0x040 + 4 * (w))   // RO in service
#define IB_IRQC_IVR (IB_IRQC_BASE + 0x048)                // RO source in service, [31] none
#define IB_IRQC_MER (IB_IRQC_BASE + 0x04C)                // RW [0] ME, [1] HIE
#define IB_IRQC_LEVEL (IB_IRQC_BASE + 0x050)              // RO [3:0] level, [11:8] depth
#define IB_IRQC_THRESH (IB_IRQC_BASE + 0x054)             // RW threshold
#define IB_IRQC_WIN (IB_IRQC_BASE + 0x058)                // RO winner [5:0], prio [11:8], [31]
#define IB_IRQC_CPRIO (IB_IRQC_BASE + 0x060)   // RW levels: [3:0] machine timer, [11:8] software
#define IB_IRQC_UGUARD (IB_IRQC_BASE + 0x064)  // RW [3:0] handler instructions before nesting
                                               // after an entry from U-mode
#define IB_IRQC_PRIO(n) (IB_IRQC_BASE + 0x080 + 4 * ((n) / 8))  // 4-bit field per source
#define IB_IRQC_PRIO_SHIFT(n) (4 * ((n) % 8))
#define IB_IRQC_VEC(n) (IB_IRQC_BASE + 0x100 + 4 * (n))   // RW handler address
#define IB_IRQC_MER_ME (1 << 0)
#define IB_IRQC_MER_HIE (1 << 1)
#define IB_IRQC_IVR_NONE (1 << 31)
#define IB_IRQC_IVR_KIND_SHIFT 8    // IVR [9:8]: 0 a source, 1 machine timer, 2 software
#define IB_IRQC_IVR_KIND_TIMER (1 << 8)
#define IB_IRQC_IVR_KIND_SOFT (2 << 8)
#define IB_IRQC_CPRIO_TIMER_SHIFT 0
#define IB_IRQC_CPRIO_SOFT_SHIFT 8
#define IB_IRQC_WIN_VALID (1 << 31)
// Entries through the controller: mcause of the machine external interrupt.
#define IB_MCAUSE_IRQC 0x8000000B

#define IB_MTIMER_BASE (IB_SYSREG_BASE + 0x1000)
#define IB_MTIME (IB_MTIMER_BASE + 0x000)
#define IB_MTIMEH (IB_MTIMER_BASE + 0x004)
#define IB_MTIMECMP (IB_MTIMER_BASE + 0x008)
#define IB_MTIMECMPH (IB_MTIMER_BASE + 0x00C)
#define IB_MSIP (IB_MTIMER_BASE + 0x010)

// Block 3: cache control (doc/dcache.rst, "Cache-control registers"). Start a whole D-cache
// operation with IB_DC_CMD, then poll IB_CACHE_STATUS until bits [2:0] are 0.
#define IB_CACHE_BASE (IB_SYSREG_BASE + 0x3000)
#define IB_DC_CMD (IB_CACHE_BASE + 0x000)        // W: OP [1:0]
#define IB_IC_CMD (IB_CACHE_BASE + 0x004)        // W: [0] = 1 invalidates the I-cache
#define IB_CACHE_STATUS (IB_CACHE_BASE + 0x008)  // RO: [0] D-cache op, [1] I-cache op, [2] fence.i
#define IB_DC_OP_INVAL 0
#define IB_DC_OP_CLEAN 1
#define IB_DC_OP_FLUSH 2
#define IB_CACHE_STATUS_RUNNING 0x7

// mie and mip bits
#define IB_MIE_MSIE (1 << 3)
#define IB_MIE_MTIE (1 << 7)
#define IB_MIE_MEIE (1 << 11)

// ------------------------------------------------------------------------------------------------
// mcause values
// ------------------------------------------------------------------------------------------------
#define IB_MCAUSE_INTERRUPT 0x80000000
#define IB_MCAUSE_NMI 0x80000000        // the NMI: interrupt code 0, entry at the mtvec base
#define IB_EXC_INSTR_MISALIGNED 0
#define IB_EXC_INSTR_ACCESS 1
#define IB_EXC_ILLEGAL_INSTR 2
#define IB_EXC_BREAKPOINT 3
#define IB_EXC_LOAD_MISALIGNED 4
#define IB_EXC_LOAD_ACCESS 5
#define IB_EXC_STORE_MISALIGNED 6
#define IB_EXC_STORE_ACCESS 7
#define IB_EXC_ECALL_U 8
#define IB_EXC_ECALL_M 11
#define IB_IRQ_M_SOFT 3
#define IB_IRQ_M_TIMER 7
#define IB_IRQ_M_EXT 11

#endif  // IB_REGS_H
