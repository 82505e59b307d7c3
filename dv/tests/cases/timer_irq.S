// timer_irq.S: the machine timer and software interrupt of system-register block 1
// (doc/irq.rst, "Machine timer and software interrupt"), under the reference model.
// (1) mtime counts: two reads of MTIME differ; mtimecmp resets to all ones (no MTIP).
// (2) Timer interrupt: mtimecmp = mtime + 300 with mie.MTIE and mstatus.MIE, the main line
//     sleeps in wfi; the handler checks mcause 0x8000_0007 and mtime >= the compare value,
//     moves mtimecmp to all ones (MTIP falls) and counts. Four rounds.
// (3) Software interrupt: MSIP = 1 with mie.MSIE; the handler checks mcause 0x8000_0003,
//     clears MSIP and counts.
// (4) Register port: MTIMECMPH reads back what was written; a store to block 5 (no target)
//     is a precise store access fault with mtval = its address.
#include "ib_test.h"

#define ROUNDS 4
#define TIMER_DELTA 300

  .data
  .balign 4
timer_count: .word 0
soft_count: .word 0
compare_lo: .word 0
fault_count: .word 0

  .text
  .globl main
main:
  la t0, timer_entry
  csrw mtvec, t0
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  li s0, IB_MTIMER_BASE
  // (1)
  lw t0, 0x000(s0)
  nop
  nop
  lw t1, 0x000(s0)
  beq t0, t1, fail_count
  csrr t2, mip
  andi t2, t2, IB_MIE_MTIE
  CHECK_EQ(t2, 0, 2)
  // (2)
  li s1, 0
  li t0, IB_MIE_MTIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE
timer_round:
  lw t0, 0x000(s0)
  addi t0, t0, TIMER_DELTA
  la t1, compare_lo
  sw t0, 0(t1)
  li t1, -1
  sw t1, 0x008(s0)                      // low half first at all ones, then high, then low
  lw t2, 0x004(s0)
  sw t2, 0x00C(s0)
  sw t0, 0x008(s0)
  wfi
  addi s1, s1, 1
  li t3, 4000
1:
  addi t3, t3, -1
  beqz t3, fail_timeout
  la t1, timer_count
  lw t1, 0(t1)
  bne t1, s1, 1b
  li t0, ROUNDS
  blt s1, t0, timer_round
  // (3)
soft:
  li t0, IB_MIE_MSIE
  csrw mie, t0
  li t0, 1
  sw t0, 0x010(s0)
  li t3, 400
1:
  addi t3, t3, -1
  beqz t3, fail_timeout
  la t1, soft_count
  lw t1, 0(t1)
  beqz t1, 1b
  lw t0, 0x010(s0)
  CHECK_EQ(t0, 0, 3)
  csrw mie, zero
  // (4)
  li t0, 0x12345678
  sw t0, 0x00C(s0)
  lw t1, 0x00C(s0)
  CHECK_REGS(t0, t1, 4)
  li t0, -1
  sw t0, 0x00C(s0)
  li s2, IB_SYSREG_BASE + 0x5000
  sw t0, 0(s2)                          // block 5 answers err: store access fault
  la t1, fault_count
  lw t1, 0(t1)
  CHECK_EQ(t1, 1, 5)
  TEST_PASS

fail_count:
  li a0, 1
  j ib_fail
fail_timeout:
  li a0, 20
  j ib_fail

  // Timer, software and exception entry (direct mtvec)
  .balign 4
timer_entry:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  li t1, IB_MCAUSE_INTERRUPT | IB_IRQ_M_TIMER
  beq t0, t1, on_timer
  li t1, IB_MCAUSE_INTERRUPT | IB_IRQ_M_SOFT
  beq t0, t1, on_soft
  li t1, IB_EXC_STORE_ACCESS
  beq t0, t1, on_fault
  li a0, 30
  j ib_fail
on_timer:
  li t1, IB_MTIMER_BASE
  lw t0, 0x000(t1)                      // mtime (low half) has reached the compare value
  la t2, compare_lo
  lw t2, 0(t2)
  sub t0, t0, t2
  bltz t0, bad_timer
  li t0, -1
  sw t0, 0x00C(t1)                      // mtimecmp to all ones: MTIP falls
  sw t0, 0x008(t1)
  la t1, timer_count
  j count
on_soft:
  li t1, IB_MTIMER_BASE
  sw zero, 0x010(t1)
  la t1, soft_count
  j count
on_fault:
  csrr t0, mtval
  li t1, IB_SYSREG_BASE + 0x5000
  bne t0, t1, bad_timer
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  la t1, fault_count
count:
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret
bad_timer:
  li a0, 31
  j ib_fail
