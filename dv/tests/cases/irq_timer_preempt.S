// irq_timer_preempt.S: the machine timer and software interrupts take part in the priority
// order and preempt a controller handler of lower priority (run by ib_test_irq under the
// reference model). Source A (edge, priority 2) and source B (edge, priority 6); the software
// interrupt at priority 4 and the timer at priority 5.
//  1 A's handler sets MSIP and waits: the software interrupt (4 > 2) preempts it; its
//    handler clears MSIP. Then A's handler sets mtimecmp a few cycles ahead: the timer
//    (5 > 2) preempts it; its handler moves mtimecmp to the maximum.
//  2 B's handler sets MSIP: 4 < 6, so the software interrupt waits for B's mret (B's handler
//    checks that it has not been taken 60 cycles later), and is taken then.
// The timer and software interrupts take their levels from CPRIO (block 0, 0x060: [3:0] the
// timer's, [11:8] the software interrupt's; doc/irq.rst); their entries push the nesting
// stack like a controller entry and make their kind the handler in service (IVR), and their
// handlers' mret pops it. The source below them is still in service (ACT0).
#include "ib_test.h"

#define SRC_A 2
#define SRC_B 13
#define PRIO_A 2
#define PRIO_B 6
#define PRIO_SOFT 4
#define PRIO_TIMER 5
#define CPRIO 0x060
#define SPIN_LIMIT 3000

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_soft: .word 0
count_timer: .word 0
soft_in_a: .word 0                      // the software handler ran while A was in service
timer_in_a: .word 0
soft_in_b: .word 0

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  la t0, core_entry
  csrw mtvec, t0
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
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
  li t0, PRIO_TIMER | (PRIO_SOFT << 8)
  sw t0, CPRIO(s0)
  lw t1, CPRIO(s0)
  CHECK_REGS(t1, t0, 1)
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE | IB_MIE_MTIE | IB_MIE_MSIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE

  // (1) A, preempted by the software interrupt and the timer
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 4)
  sw t0, 0(s1)
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, timeout
  la t0, count_a
  lw t1, 0(t0)
  beqz t1, 1b
  la t0, soft_in_a
  lw t1, 0(t0)
  CHECK_EQ(t1, 1, 2)
  la t0, timer_in_a
  lw t1, 0(t0)
  CHECK_EQ(t1, 1, 3)
  // (2) B holds the software interrupt off
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_B, 4)
  sw t0, 0(s1)
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, timeout
  la t0, count_soft
  lw t1, 0(t0)
  li t3, 2
  bne t1, t3, 1b
  la t0, count_b
  lw t1, 0(t0)
  CHECK_EQ(t1, 1, 4)
  la t0, soft_in_b
  lw t1, 0(t0)
  CHECK_EQ(t1, 0, 5)                    // not taken inside B
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 6)
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// A: sets MSIP, waits for the software handler; sets mtimecmp ahead, waits for the timer.
  .balign 4
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  li t0, IB_MSIP
  li t1, 1
  sw t1, 0(t0)
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, a_timeout
  la t0, count_soft
  lw t1, 0(t0)
  beqz t1, 1b
  li t0, IB_MTIME
  lw t1, 0(t0)
  addi t1, t1, 24
  li t0, IB_MTIMECMPH
  sw zero, 0(t0)
  li t0, IB_MTIMECMP
  sw t1, 0(t0)
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, a_timeout
  la t0, count_timer
  lw t1, 0(t0)
  beqz t1, 1b
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret
a_timeout:
  li a0, 21                             // neither preempted A
  j ib_fail

// B: sets MSIP and checks 60 cycles later that the software interrupt has not come.
  .balign 4
handler_b:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  la t1, count_soft
  lw t2, 0(t1)
  li t0, IB_MSIP
  li t1, 1
  sw t1, 0(t0)
  NOPS(60)
  la t1, count_soft
  lw t0, 0(t1)
  beq t0, t2, 1f
  la t1, soft_in_b
  li t0, 1
  sw t0, 0(t1)
1:
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret

// The mtvec base: the software interrupt clears MSIP, the timer moves mtimecmp to the maximum;
// each checks that IVR gives its own kind (the handler in service: 0x200 software, 0x100
// timer; codes 31, 32) and records from ACT0 whether A (or B) was in service below it.
// Anything else fails (code 30).
  .balign 4
core_entry:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  li t1, 0x80000003
  beq t0, t1, soft
  li t1, 0x80000007
  beq t0, t1, timer
  li a0, 30
  j ib_fail
soft:
  li t0, IB_MSIP
  sw zero, 0(t0)
  la t1, count_soft
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  li t0, IB_IRQC_IVR
  lw t1, 0(t0)
  li t2, IB_IRQC_IVR_KIND_SOFT
  bne t1, t2, bad_ivr_soft
  li t0, IB_IRQC_ACT(0)
  lw t1, 0(t0)
  srli t2, t1, SRC_A
  andi t2, t2, 1
  beqz t2, 1f
  la t0, soft_in_a
  sw t2, 0(t0)
1:
  srli t2, t1, SRC_B
  andi t2, t2, 1
  beqz t2, core_done
  la t0, soft_in_b
  sw t2, 0(t0)
  j core_done
timer:
  li t0, IB_MTIMECMP
  li t1, -1
  sw t1, 0(t0)
  li t0, IB_MTIMECMPH
  sw t1, 0(t0)
  la t1, count_timer
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  li t0, IB_IRQC_IVR
  lw t1, 0(t0)
  li t2, IB_IRQC_IVR_KIND_TIMER
  bne t1, t2, bad_ivr_timer
  li t0, IB_IRQC_ACT(0)
  lw t1, 0(t0)
  srli t2, t1, SRC_A
  andi t2, t2, 1
  beqz t2, core_done
  la t0, timer_in_a
  sw t2, 0(t0)
core_done:
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret
bad_ivr_soft:
  li a0, 31
  j ib_fail
bad_ivr_timer:
  li a0, 32
  j ib_fail
