// irq_latency.S: bring-up of the interrupt controller (doc/irq.rst), run by ib_test_irq, which
// raises irq_i when the program stores a request to IB_TB_IRQ_ARM and measures the cycles from
// the sampled line to the handler's first instruction.
// Sources: A (edge, priority 2), B (edge, priority 5), L (level, priority 3); every handler
// address is irq_entry, which is also mtvec (direct), so that the existing reference model,
// which enters every trap at mtvec, follows the same path. irq_entry reads IVR and dispatches.
// Phases: (1) entry latency from the main line at delays 0..23 while the main line runs
// loads, stores, a multiply and branches; (2) the level source, cleared by its handler;
// (3) preemption: A's handler asks for B and waits for it, B preempts A (delays 0..15);
// (4) the older instruction of a pair faults (illegal) and the younger one is a store while A
// arrives; (5) tail-chaining: A and B pending together with mstatus.MIE = 0, B first, then A
// on B's mret; (6) the threshold holds A off; IAR clears it; (7) polled mode: A pends and
// wins in WIN without an entry; (8) software requests (ISP) of L with its line low and of B.
// The end checks every count, LEVEL = 0 and IVR = none.
// The handler's prologue saves mepc and mstatus and sets mstatus.MIE (the controller's entry
// already did), and its epilogue restores mepc and mstatus, which the controller's stack
// restores anyway: the reference model does not model the controller's entry and nesting yet,
// and these keep it on the same path. The exception path keeps mstatus.MIE clear, so no
// interrupt nests in it (the model would not restore its mepc). Phase 4 is not measured: an
// interrupt that arrives while the exception path runs waits for its mret.
#include "ib_test.h"

#define SRC_A 3
#define SRC_B 9
#define SRC_L 12
#define PRIO_A 2
#define PRIO_B 5
#define PRIO_L 3
#define SWEEP_MAIN 24
#define SWEEP_LEVEL 8
#define SWEEP_PREEMPT 16
#define SWEEP_FAULT 12
#define SPIN_LIMIT 2000
#define ILLEGAL_CUSTOM0 0x0000000b

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_l: .word 0
count_exc: .word 0
preempt_req: .word 0        // nonzero: A's handler arms B with this value and waits for B
order_log: .word 0          // tail-chain: sources in entry order, 8 bits each
scratch: .space 64

  .text
  .globl main
main:
  la t0, irq_entry
  csrw mtvec, t0
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  // Controller set-up: trigger, priority, handler, enable
  li s0, IB_IRQC_BASE
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x038(s0)                      // TRIG0: A and B edge, L level
  li t0, (PRIO_A << 12) | (PRIO_B << 4) // PRIO0: sources 0..7 (A = 3), PRIO1: 8..15
  sw t0, 0x080(s0)
  li t0, (PRIO_B << 4) | (PRIO_L << 16)
  sw t0, 0x084(s0)
  la t1, irq_entry
  sw t1, 0x100 + 4 * SRC_A(s0)
  sw t1, 0x100 + 4 * SRC_B(s0)
  sw t1, 0x100 + 4 * SRC_L(s0)
  li t0, (1 << SRC_A) | (1 << SRC_B) | (1 << SRC_L)
  sw t0, 0x020(s0)                      // SIE0
  sw zero, 0x014(s0)                    // IER1 = 0 leaves IER0 alone
  sw zero, 0x03C(s0)                    // TRIG1 = 0 leaves TRIG0 alone
  lw t1, 0x010(s0)
  CHECK_REGS(t1, t0, 14)
  lw t1, 0x038(s0)
  CHECK_EQ(t1, (1 << SRC_A) | (1 << SRC_B), 15)
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  lw t0, 0x04C(s0)
  CHECK_EQ(t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE, 1)
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 2)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE
  li s1, IB_TB_IRQ_ARM
  la s5, scratch

  // (1) Entry latency from the main line
  li s2, 0                              // delay
  li s3, 0                              // expected count_a
sweep_main:
  li t0, IB_TB_IRQ_MEASURE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, s2
  sw t0, 0(s1)
  addi s3, s3, 1
  li s4, SPIN_LIMIT
1:
  lw t1, 0(s5)                          // work while the request travels
  addi t1, t1, 3
  sw t1, 4(s5)
  mul t2, t1, s2
  sw t2, 8(s5)
  addi s4, s4, -1
  beqz s4, timeout
  la t3, count_a
  lw t3, 0(t3)
  bne t3, s3, 1b
  addi s2, s2, 1
  li t0, SWEEP_MAIN
  blt s2, t0, sweep_main

  // (2) Level source: the handler lowers the line through IB_TB_IRQ_CLR
  li s2, 0
  li s3, 0
sweep_level:
  li t0, IB_TB_IRQ_MEASURE | IB_TB_IRQ_LEVEL | IB_TB_IRQ_ARM_VALUE(SRC_L, 0)
  or t0, t0, s2
  sw t0, 0(s1)
  addi s3, s3, 1
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  la t3, count_l
  lw t3, 0(t3)
  bne t3, s3, 1b
  addi s2, s2, 2
  li t0, 2 * SWEEP_LEVEL
  blt s2, t0, sweep_level

  // (3) Preemption: A's handler arms B (with the delay) and waits for B's handler
  li s2, 0
  la s6, count_a
  lw s3, 0(s6)                          // expected count_a
  la s7, count_b
  lw s8, 0(s7)                          // expected count_b
sweep_preempt:
  li t0, IB_TB_IRQ_PREEMPT | IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  or t0, t0, s2
  la t1, preempt_req
  sw t0, 0(t1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  addi s3, s3, 1
  addi s8, s8, 1
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t3, 0(s6)
  bne t3, s3, 1b
  lw t3, 0(s7)
  CHECK_REGS(t3, s8, 3)                 // B ran inside A's handler
  addi s2, s2, 1
  li t0, SWEEP_PREEMPT
  blt s2, t0, sweep_preempt
  la t1, preempt_req
  sw zero, 0(t1)

  // (4) Interrupt while the older instruction of a pair faults and the younger one stores
  li s2, 0
  la s9, count_exc
sweep_fault:
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, s2
  sw t0, 0(s1)
  addi s3, s3, 1
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  .balign 8
  .word ILLEGAL_CUSTOM0                 // skipped by the exception path of irq_entry
  sw s4, 12(s5)
  lw t3, 0(s6)
  bne t3, s3, 1b
  lw t3, 12(s5)
  CHECK_REGS(t3, s4, 4)                 // the store after the faulting instruction happened
  addi s2, s2, 1
  li t0, SWEEP_FAULT
  blt s2, t0, sweep_fault

  // (5) Tail-chaining: both pending while MIE = 0; B is entered first, A on B's mret
  csrci mstatus, IB_MSTATUS_MIE
  la t1, order_log
  sw zero, 0(t1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  sw t0, 0(s1)
  li s4, SPIN_LIMIT
  li t2, (1 << SRC_A) | (1 << SRC_B)
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t0, 0x008(s0)                      // IPR0
  and t0, t0, t2
  bne t0, t2, 1b
  addi s3, s3, 1
  addi s8, s8, 1
  csrsi mstatus, IB_MSTATUS_MIE
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t3, 0(s6)
  bne t3, s3, 1b
  lw t3, 0(s7)
  CHECK_REGS(t3, s8, 5)
  la t1, order_log
  lw t0, 0(t1)
  CHECK_EQ(t0, (SRC_B << 8) | SRC_A, 6)

  // (6) Threshold: A (priority 2) is held off by THRESH = 2 and cleared by IAR
  li t0, PRIO_A
  sw t0, 0x054(s0)
  li t0, IB_TB_IRQ_NOENTRY | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t0, 0x008(s0)
  andi t0, t0, 1 << SRC_A
  beqz t0, 1b
  li t1, 60
2:
  addi t1, t1, -1
  bnez t1, 2b
  lw t3, 0(s6)
  CHECK_REGS(t3, s3, 7)                 // not entered
  lw t0, 0x058(s0)
  CHECK_EQ(t0, 0, 8)                    // no winner above the threshold
  li t0, 1 << SRC_A
  sw t0, 0x018(s0)                      // IAR0
  lw t0, 0x008(s0)
  CHECK_EQ(t0, 0, 9)
  sw zero, 0x054(s0)

  // (7) Polled mode (MER.HIE = 0): A pends and wins in WIN but is not entered; IAR clears it
  li t0, IB_IRQC_MER_ME
  sw t0, 0x04C(s0)
  li t0, IB_TB_IRQ_NOENTRY | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t0, 0x008(s0)
  andi t0, t0, 1 << SRC_A
  beqz t0, 1b
  li t1, 60
2:
  addi t1, t1, -1
  bnez t1, 2b
  lw t0, 0x058(s0)
  CHECK_EQ(t0, IB_IRQC_WIN_VALID | (PRIO_A << 8) | SRC_A, 16)
  lw t3, 0(s6)
  CHECK_REGS(t3, s3, 17)                // not entered
  li t0, 1 << SRC_A
  sw t0, 0x018(s0)
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)

  // (8) Software requests through ISP: the level source L with its line low, then B (edge)
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_L, 0)
  sw t0, 0(s1)
  li t0, 1 << SRC_L
  sw t0, 0x030(s0)                      // ISP0
  li s4, SPIN_LIMIT
  la t2, count_l
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t3, 0(t2)
  li t0, SWEEP_LEVEL + 1
  bne t3, t0, 1b
  lw t0, 0x008(s0)
  CHECK_EQ(t0, 0, 18)                   // the entry cleared the software request
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  sw t0, 0(s1)
  li t0, 1 << SRC_B
  sw t0, 0x030(s0)
  addi s8, s8, 1
  li s4, SPIN_LIMIT
1:
  addi s4, s4, -1
  beqz s4, timeout
  lw t3, 0(s7)
  bne t3, s8, 1b

  // End: counts, nothing in service
  la t3, count_l
  lw t3, 0(t3)
  CHECK_EQ(t3, SWEEP_LEVEL + 1, 10)
  lw t3, 0(s9)
  li t0, SWEEP_FAULT
  bge t3, t0, 1f                        // at least one illegal-instruction trap per round
  li a0, 11
  j ib_fail
1:
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 12)
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 13)
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

  // -------------------------------------------------------------------------------------------
  // Trap entry of every source and of exceptions
  // -------------------------------------------------------------------------------------------
  .balign 4
irq_entry:
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  csrr t0, mepc
  sw t0, 16(sp)
  csrr t0, mcause
  li t1, IB_MCAUSE_IRQC
  bne t0, t1, exception
  csrsi mstatus, IB_MSTATUS_MIE         // the controller's entry already set it
  csrr t0, mstatus
  sw t0, 20(sp)
  li t1, IB_IRQC_IVR
  lw t2, 0(t1)
  la t3, order_log
  lw t0, 0(t3)
  slli t0, t0, 8
  or t0, t0, t2
  sw t0, 0(t3)
  li t1, SRC_A
  beq t2, t1, handle_a
  li t1, SRC_B
  beq t2, t1, handle_b
  li t1, SRC_L
  beq t2, t1, handle_l
  li a0, 30                             // unknown source in service
  j ib_fail

handle_a:
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  la t1, preempt_req
  lw t0, 0(t1)
  beqz t0, irq_return
  la t1, count_b
  lw t2, 0(t1)
  li t3, IB_TB_IRQ_ARM
  sw t0, 0(t3)                          // ask for B and wait for its handler
  li t3, SPIN_LIMIT
1:
  addi t3, t3, -1
  beqz t3, timeout
  lw t0, 0(t1)
  beq t0, t2, 1b
  j irq_return

handle_b:
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  j irq_return

handle_l:
  li t1, IB_TB_IRQ_CLR
  li t0, SRC_L
  sw t0, 0(t1)                          // the device lowers its line
  lw t0, 0(t1)                          // read back: the store has reached the device
  la t1, count_l
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  j irq_return

  // An exception: only the illegal instruction of phase 4, skipped (4 bytes)
exception:
  csrr t1, mstatus
  sw t1, 20(sp)
  li t1, IB_EXC_ILLEGAL_INSTR
  bne t0, t1, bad_trap
  la t1, count_exc
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t0, 16(sp)
  addi t0, t0, 4
  sw t0, 16(sp)

irq_return:
  csrci mstatus, IB_MSTATUS_MIE
  lw t0, 20(sp)
  andi t0, t0, ~IB_MSTATUS_MIE
  csrw mstatus, t0
  lw t0, 16(sp)
  csrw mepc, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 32
  mret

bad_trap:
  li a0, 31
  j ib_fail
