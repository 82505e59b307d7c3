// irq_exc_nest.S: an interrupt taken inside an exception handler that runs inside a controller
// handler restores, on its mret, the exception the stack recorded as open (doc/irq.rst, the
// nesting stack's entry holds the exceptions open before the entry); run by ib_test_irq.
// Source A (priority 3) takes an ecall; the ecall's handler saves mepc, mcause and mstatus,
// sets MIE and pends source C (priority 5), which preempts it. After C's mret the exception is
// open again, so the ecall's mret returns to A without a pop: A reads LEVEL 3 at depth 1 and
// IVR A. At the end LEVEL, IVR and ACT are idle. Every entry, mret and pop is also checked by
// the reference model.
#include "ib_test.h"

#define SRC_A 5
#define SRC_C 7
#define SPIN_LIMIT 2000

  .data
  .balign 4
a_level:                                // LEVEL read by A after its ecall returned
  .word 0
a_ivr:                                  // IVR read by A after its ecall returned
  .word 0
count_a:
  .word 0
count_c:
  .word 0
count_ecall:
  .word 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 0(sp)
  la t0, trap_entry
  csrw mtvec, t0
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_c
  sw t0, 0x100 + 4 * SRC_C(s0)
  li t0, (3 << (4 * SRC_A)) | (5 << (4 * SRC_C))
  sw t0, 0x080(s0)                      // PRIO0
  li t0, (1 << SRC_A) | (1 << SRC_C)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, 1 << 11
  csrs mie, t0                          // MEIE
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li t0, 1 << SRC_A
  sw t0, 0x030(s0)                      // ISP0
  csrsi mstatus, 8
  li t3, SPIN_LIMIT
1:
  addi t3, t3, -1
  beqz t3, timeout
  la t0, count_a
  lw t1, 0(t0)
  beqz t1, 1b                           // until A has returned
  csrci mstatus, 8
  la t0, count_c
  lw t1, 0(t0)
  CHECK_EQ(t1, 1, 1)
  la t0, a_level
  lw t1, 0(t0)
  CHECK_EQ(t1, 3 | (1 << 8), 2)         // level 3, depth 1 inside A after the ecall
  la t0, a_ivr
  lw t1, 0(t0)
  CHECK_EQ(t1, SRC_A, 3)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 4)                    // LEVEL idle after both returned
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 5)
  lw t0, 0x040(s0)
  CHECK_EQ(t0, 0, 6)
  la t0, count_ecall
  lw t1, 0(t0)
  CHECK_EQ(t1, 1, 7)
  lw ra, 0(sp)
  addi sp, sp, 16
  TEST_PASS
timeout:
  li a0, 8
  j ib_fail

// Source A: takes an ecall (saving and restoring mepc and mstatus around it), then reads LEVEL
// and IVR.
  .balign 4
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mepc
  csrr t1, mstatus
  ecall
  csrw mstatus, t1
  csrw mepc, t0
  li t2, IB_IRQC_BASE
  lw t0, 0x050(t2)
  la t1, a_level
  sw t0, 0(t1)
  lw t0, 0x048(t2)
  la t1, a_ivr
  sw t0, 0(t1)
  la t0, count_a
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

// Source C: counts its entry.
  .balign 4
handler_c:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t0, count_c
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 8
  mret

// Trap entry: only the ecall of A's handler. With mepc, mcause and mstatus saved it sets MIE
// and pends C, waits for C's return, restores them and returns after the ecall.
  .balign 4
trap_entry:
  addi sp, sp, -24
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  csrr t0, mcause
  li t1, IB_EXC_ECALL_M
  bne t0, t1, bad_trap
  la t0, count_ecall
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t0, mepc
  sw t0, 16(sp)
  csrr t0, mstatus
  sw t0, 20(sp)
  li t0, IB_TB_IRQ_ARM
  li t1, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_C, 0)
  sw t1, 0(t0)
  li t0, IB_IRQC_BASE
  li t1, 1 << SRC_C
  sw t1, 0x030(t0)                      // ISP0
  csrsi mstatus, 8
  li t3, SPIN_LIMIT
1:
  addi t3, t3, -1
  beqz t3, trap_timeout
  la t0, count_c
  lw t1, 0(t0)
  beqz t1, 1b                           // until C has returned
  csrci mstatus, 8
  lw t0, 20(sp)
  csrw mstatus, t0
  lw t0, 16(sp)
  addi t0, t0, 4
  csrw mepc, t0
  li t0, IB_EXC_ECALL_M
  csrw mcause, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 24
  mret
trap_timeout:
  li a0, 10
  j ib_fail
bad_trap:
  li a0, 9
  j ib_fail
