// irq_pop_mret.S: the nesting stack pops on the mret that ends a handler entered through the
// controller, and on no other mret, whatever mcause holds (run by ib_test_irq under the
// reference model). Source A (edge, priority 2) and source C (edge, priority 1).
//  1 A's handler takes an exception (ecall) and returns from it; it restores mepc but not
//    mcause (which is then 11), as it restores mstatus: A's own mret must still pop (LEVEL 0, IVR none, ACT 0
//    afterwards), and C, asked for next, must be entered (a level left at 2 would block it
//    for good).
//  2 A's handler takes an ecall whose handler writes mcause = 0x8000_000B before its mret, as
//    a handler that restores the interrupted context does: that mret ends the exception
//    handler and must not pop (A's handler checks LEVEL = 2, depth 1 and IVR = A after it);
//    A's own mret then pops.
// Each case runs four times.
#include "ib_test.h"

#define SRC_A 4
#define SRC_C 10
#define PRIO_A 2
#define PRIO_C 1
#define SPIN_LIMIT 3000
#define MODE_KEEP_CAUSE 1
#define MODE_SET_CAUSE 2

  .data
  .balign 4
count_a: .word 0
count_c: .word 0
count_exc: .word 0
mode: .word 0
a_level: .word 0
a_ivr: .word 0

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  SET_TRAP_HOOK(exc_hook)
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li t0, (1 << SRC_A) | (1 << SRC_C)
  sw t0, 0x038(s0)                      // TRIG0: both edge
  li t0, (PRIO_A << (4 * SRC_A))
  sw t0, 0x080(s0)
  li t0, (PRIO_C << (4 * (SRC_C - 8)))
  sw t0, 0x084(s0)
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_c
  sw t0, 0x100 + 4 * SRC_C(s0)
  li t0, (1 << SRC_A) | (1 << SRC_C)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE

  li s3, 0
round:
  andi t0, s3, 1
  addi t0, t0, MODE_KEEP_CAUSE          // even rounds case 1, odd rounds case 2
  la t1, mode
  sw t0, 0(t1)
  // A, from the main line
  la t2, count_a
  lw s4, 0(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 3)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  // After A's mret: popped
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 10)                   // LEVEL 0, depth 0
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 11)
  lw t0, 0x040(s0)
  CHECK_EQ(t0, 0, 12)                   // ACT0
  // In case 2, A's handler saw its own level after the exception's mret
  la t1, mode
  lw t0, 0(t1)
  li t1, MODE_SET_CAUSE
  bne t0, t1, 2f
  la t1, a_level
  lw t0, 0(t1)
  CHECK_EQ(t0, PRIO_A | (1 << 8), 13)
  la t1, a_ivr
  lw t0, 0(t1)
  CHECK_EQ(t0, SRC_A, 14)
2:
  // C, the lowest priority, is still entered
  la t2, count_c
  lw s4, 0(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_C, 2)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout_c
  la t2, count_c
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, 8
  blt s3, t0, round
  la t0, count_exc
  lw t0, 0(t0)
  CHECK_EQ(t0, 8, 15)
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail
timeout_c:
  li a0, 21                             // C never entered: the level was left raised
  j ib_fail

// A: saves mepc and mstatus, takes an ecall, restores them (not mcause), records LEVEL and
// IVR, counts and returns.
  .balign 4
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t2, mepc
  csrr t1, mstatus
  sw t1, 12(sp)
  csrci mstatus, IB_MSTATUS_MIE         // no nesting around the exception
  ecall
  csrw mepc, t2                         // mepc and mstatus restored; mcause is left as the
  lw t1, 12(sp)                         // exception wrote it
  csrw mstatus, t1
  li t0, IB_IRQC_LEVEL
  lw t1, 0(t0)
  la t0, a_level
  sw t1, 0(t0)
  li t0, IB_IRQC_IVR
  lw t1, 0(t0)
  la t0, a_ivr
  sw t1, 0(t0)
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret

  .balign 4
handler_c:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t1, count_c
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 8
  mret

// Trap hook (sw/ib_drv.h: a0 = mcause, a1 = mepc): only the ecall of A's handler is expected;
// it is counted, and in case 2 mcause is set to the controller's cause before the return.
exc_hook:
  li t0, IB_EXC_ECALL_M
  bne a0, t0, 1f
  la t1, count_exc
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  la t1, mode
  lw t0, 0(t1)
  li t1, MODE_SET_CAUSE
  bne t0, t1, 2f
  li t0, IB_MCAUSE_IRQC
  csrw mcause, t0
2:
  addi a0, a1, 4
  ret
1:
  li a0, 30
  j ib_fail
