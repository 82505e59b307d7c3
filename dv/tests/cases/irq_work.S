// irq_work.S: the interrupt controller's entry and preemption latency over a random workload
// from TCM (doc/irq.rst, Latency), run by ib_test_irq, first without and then with continuous
// host DMA into DTCM. Source A (edge, priority 2) is asked for from the main line at a random
// delay of 0..31 cycles while the main line runs one of four kinds of work: a divide chain,
// a store burst drained by a fence or a peripheral load, LR/SC with a multiply (AMOs when
// IRQ_WORK_AMO is defined), and loads with data-dependent branches that mispredict; these
// entries are measured. Then A's handler asks for B (edge, priority 6) at a random delay and
// runs the same work until B has preempted it; these are measured as preemptions. Handlers
// have their own VEC and rely on the hardware's mstatus.MIE = 1 and nesting stack.
// With IRQ_WORK_NMI defined (irq_work_nmi.S) the test bench also pulses nmi_i at random times
// over the whole run; the NMI handler at the mtvec base counts and returns with mnret, and the
// main line checks at the end that it ran. With IRQ_WORK_AMO_MIX every other atomic piece of
// work is an AMO pair instead of LR/SC.
#include "ib_test.h"

#ifdef IRQ_WORK_NMI
#include "nmi_entry.h"
// Control word of ib_test_irq: NMI traffic on (with IRQ_TB_NMI_ON) or off
#define IRQ_TB_NMI_CTRL ((1 << 29) | (1 << 28))
#define IRQ_TB_NMI_ON (1 << 30)
#endif

#define SRC_A 5
#define SRC_B 12
#define PRIO_A 2
#define PRIO_B 6
#define ROUNDS 48
#define PREEMPT_ROUNDS 32
#define SPIN_LIMIT 4000

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_nmi: .word 0
preempt_val: .word 0
scratch: .space 64
hscratch: .space 64

  .text
  .globl main
main:
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
#ifdef IRQ_WORK_NMI
  la t0, nmi_entry
  csrw mtvec, t0
  li t0, IRQ_TB_NMI_CTRL | IRQ_TB_NMI_ON
  sw t0, 0(s1)
#endif
  la s5, scratch
  li s11, 0x5EED1234
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x038(s0)                      // TRIG0: both edge
  li t0, PRIO_A << (4 * SRC_A)
  sw t0, 0x080(s0)
  li t0, PRIO_B << (4 * (SRC_B - 8))
  sw t0, 0x084(s0)
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_b
  sw t0, 0x100 + 4 * SRC_B(s0)
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE
  li s9, 0                              // half: 0 without DMA, 1 with DMA

half:
  // Entries from the main line
  li s3, 0
main_round:
  la t2, count_a
  lw s4, 0(t2)
  call rand32
  li t0, IB_TB_IRQ_MEASURE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  mv a1, s3
  mv a2, s5
  call work
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, main_round

  // Preemption of A's handler by B
  li s3, 0
preempt_round:
  call rand32
  li t0, IB_TB_IRQ_PREEMPT | IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  or t0, t0, a0
  la t1, preempt_val
  sw t0, 0(t1)
  la t2, count_a
  lw s4, 0(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, PREEMPT_ROUNDS
  blt s3, t0, preempt_round

  bnez s9, end
  li s9, 1
  li t0, IB_TB_IRQ_DMA_CTRL | IB_TB_IRQ_DMA_ON
  sw t0, 0(s1)
  j half
end:
  li t0, IB_TB_IRQ_DMA_CTRL
  sw t0, 0(s1)
#ifdef IRQ_WORK_NMI
  li t0, IRQ_TB_NMI_CTRL
  sw t0, 0(s1)
  li t0, 200                            // a pulse driven before the stop is taken meanwhile
1:
  addi t0, t0, -1
  bnez t0, 1b
  la t2, count_nmi
  lw t3, 0(t2)
  bnez t3, 9f                           // the NMI handler ran
  li a0, 4
  j ib_fail
9:
#endif
  la t2, count_a
  lw t3, 0(t2)
  CHECK_EQ(t3, 2 * (ROUNDS + PREEMPT_ROUNDS), 1)
  la t2, count_b
  lw t3, 0(t2)
  CHECK_EQ(t3, 2 * PREEMPT_ROUNDS, 2)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 3)
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// A random delay 0..31 in a0 from the LFSR in s11 (uses t0, t1).
rand32:
  srli t0, s11, 1
  andi a0, s11, 1
  neg a0, a0
  li t1, 0xA3000000
  and a0, a0, t1
  xor s11, t0, a0
  andi a0, s11, 31
  ret

// One piece of work of kind a1 mod 4 on the 64-byte buffer at a2 (uses t0-t3, a3).
work:
  andi t0, a1, 3
  beqz t0, work_div
  addi t0, t0, -1
  beqz t0, work_stores
  addi t0, t0, -1
  beqz t0, work_atomic
  // Loads and data-dependent branches
  lw t1, 0(a2)
  addi t1, t1, 1
  sw t1, 0(a2)
  andi t2, t1, 1
  beqz t2, 2f
  addi t3, t1, 5
  andi t2, t1, 2
  bnez t2, 2f
  xor t3, t3, t1
2:
  lw t2, 4(a2)
  add t2, t2, t1
  sw t2, 4(a2)
  ret
work_div:
  lw t1, 8(a2)
  addi t1, t1, 1237
  sw t1, 8(a2)
  li t2, 7
  div t3, t1, t2
  rem t0, t3, t2
  divu t3, t1, t0
  mul t0, t3, t1
  sw t0, 12(a2)
  ret
work_stores:
  sw a1, 16(a2)
  sw a2, 20(a2)
  sb a1, 24(a2)
  sh a1, 26(a2)
  sw a1, 28(a2)
  sw a2, 32(a2)
  andi t0, a1, 4
  beqz t0, 3f
  fence                                 // waits for the store buffer to drain
  ret
3:
  li t0, IB_TB_IRQ_CLR
  lw t0, 4(t0)                          // a peripheral load waits for the drain too
  ret
work_atomic:
  addi t1, a2, 40
#ifdef IRQ_WORK_AMO
  amoadd.w t2, a1, (t1)
  amoswap.w t3, t2, (t1)
#else
#ifdef IRQ_WORK_AMO_MIX
  andi t0, a1, 4
  beqz t0, 4f
  amoadd.w t2, a1, (t1)
  amoswap.w t3, t2, (t1)
  j 5f
4:
#endif
  lr.w t2, (t1)
  add t2, t2, a1
  sc.w t3, t2, (t1)
5:
#endif
  mul t0, t2, a1
  sw t0, 44(a2)
  ret

// A: counts; with a preemption request pending, asks for B and works until B has run.
  .balign 4
handler_a:
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  sw a1, 16(sp)
  sw a2, 20(sp)
  sw ra, 24(sp)
  sw a3, 28(sp)
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  la t1, preempt_val
  lw t0, 0(t1)
  beqz t0, a_done
  sw zero, 0(t1)
  la t1, count_b
  lw a3, 0(t1)
  li t2, IB_TB_IRQ_ARM
  sw t0, 0(t2)
  li a1, 0
  la a2, hscratch
1:
  call work
  addi a1, a1, 1
  la t1, count_b
  lw t0, 0(t1)
  beq t0, a3, 1b
a_done:
  lw a3, 28(sp)
  lw ra, 24(sp)
  lw a2, 20(sp)
  lw a1, 16(sp)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 32
  mret

  .balign 4
handler_b:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 8
  mret

#ifdef IRQ_WORK_NMI
// The mtvec base: an NMI is counted and returns with mnret; an exception, which no part of
// the program expects, ends the test through the start-up code's entry.
NMI_ENTRY(nmi_entry, count_nmi)
#endif
