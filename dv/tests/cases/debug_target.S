// debug_target.S: the program the debug tests halt, step and break into (test bench test
// debug_ops, dv/env/ib_test_debug_ops.sv). A loop of ITER rounds; each round stores a word, a
// halfword and a byte into buf and loads them back, stores the constant DATA_MARK, divides and
// multiplies (checked against each other), adds 1 to amo_word with four amoadd.w while
// ib_dbg_amo_on is not 0 (the test bench may clear it over the system bus; amo_word is checked
// against the rounds in which the AMO ran, counted in s7), and runs compressed and 32-bit ALU
// operations. Every eighth round it takes an ecall (the handler counts it and returns past
// it); every sixteenth round it arms the machine timer 200 ticks ahead and sleeps in wfi until
// the timer interrupt has been taken (the handler moves mtimecmp to all ones and counts). At
// the end the counts are checked. The labels ib_dbg_* name the instructions the test sets its
// triggers on.
#include "ib_test.h"

#define ITER 256
#define DATA_MARK 0x5A5A1234
#define TIMER_DELTA 200

  .data
  .balign 16
  .globl ib_dbg_buf
ib_dbg_buf: .space 16
  .globl ib_dbg_amo_word
ib_dbg_amo_word: .word 0
  .globl ib_dbg_amo_on
ib_dbg_amo_on: .word 1
timer_count: .word 0
ecall_count: .word 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 0(sp)
  la t0, dbg_trap
  csrw mtvec, t0
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  la s1, ib_dbg_buf
  li s2, 0
  li s3, ITER
  li s4, 0x01234567
  li s5, 0
  li s6, 0
  li s7, 0
  j ib_dbg_loop

  // Trap entry (direct mode), before the loop: the execute trigger "less than ib_dbg_loop"
  // fires here first.
  .balign 4
  .globl ib_dbg_handler
ib_dbg_handler:
dbg_trap:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  csrr t0, mcause
  li t1, IB_MCAUSE_INTERRUPT | IB_IRQ_M_TIMER
  beq t0, t1, on_timer
  li t1, IB_EXC_ECALL_M
  bne t0, t1, fail_trap
  la t0, ecall_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  j trap_out
on_timer:
  li t0, IB_MTIMER_BASE
  li t1, -1
  sw t1, 0x008(t0)
  sw t1, 0x00C(t0)
  la t0, timer_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
trap_out:
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 16
  mret

  .balign 4
  .globl ib_dbg_loop
ib_dbg_loop:
  sw s4, 0(s1)
  sh s4, 4(s1)
  sb s4, 6(s1)
  li t0, DATA_MARK
  sw t0, 8(s1)
  lw t0, 0(s1)
  lhu t1, 4(s1)
  lbu t2, 6(s1)
  bne t0, s4, fail_word
  add s4, s4, t1
  xor s4, s4, t2
  // A divide and a multiply that must agree
  addi t3, s2, 3
  .globl ib_dbg_div
ib_dbg_div:
  divu t4, s4, t3
  remu t5, s4, t3
  mul t6, t4, t3
  add t6, t6, t5
  bne t6, s4, fail_div
  // An AMO: amo_word counts the rounds in which it ran
  la t0, ib_dbg_amo_on
  lw t0, 0(t0)
  beqz t0, 4f
  la t0, ib_dbg_amo_word
  li t1, 1
  .globl ib_dbg_amo
ib_dbg_amo:
  amoadd.w t2, t1, (t0)
  bne t2, s7, fail_amo
  addi s7, s7, 1
  // Three more back to back, so that a halt request often meets an AMO in the memory stage
  .rept 3
  amoadd.w t2, t1, (t0)
  bne t2, s7, fail_amo
  addi s7, s7, 1
  .endr
4:
  // Compressed and 32-bit ALU operations
  c.li a2, 5
  c.addi a2, 1
  c.mv a3, s4
  c.slli a3, 3
  c.add a3, s4
  add a4, a3, s2
  sub a5, a4, s2
  bne a5, a3, fail_alu
  // Every eighth round an ecall
  andi t0, s2, 7
  bnez t0, 1f
  .globl ib_dbg_ecall
ib_dbg_ecall:
  ecall
  addi s5, s5, 1
1:
  // Every sixteenth round the timer interrupt, waited for in wfi
  andi t0, s2, 15
  bnez t0, 3f
  call timer_wait
  addi s6, s6, 1
3:
  addi s2, s2, 1
  blt s2, s3, ib_dbg_loop
  // The counts
  la t0, ecall_count
  lw t1, 0(t0)
  bne t1, s5, fail_count
  la t0, timer_count
  lw t1, 0(t0)
  bne t1, s6, fail_count
  la t0, ib_dbg_amo_word
  lw t1, 0(t0)
  bne t1, s7, fail_count
  lw ra, 0(sp)
  addi sp, sp, 16
  TEST_PASS

// Arms the timer TIMER_DELTA ticks ahead and enables its interrupt, then sleeps until the
// handler has counted it. The count is checked with mstatus.MIE clear, so that the interrupt
// cannot come between the check and the wfi; wfi ends on the pending interrupt (or on a debug
// halt), and MIE is set for three instructions to take it.
timer_wait:
  la t0, timer_count
  lw a6, 0(t0)
  li a7, IB_MTIMER_BASE
  lw t1, 0x000(a7)
  lw t2, 0x004(a7)
  addi t3, t1, TIMER_DELTA
  sltu t4, t3, t1
  add t2, t2, t4
  li t4, -1
  sw t4, 0x008(a7)
  sw t2, 0x00C(a7)
  sw t3, 0x008(a7)
  li t1, IB_MIE_MTIE
  csrw mie, t1
  li t3, 20000
1:
  addi t3, t3, -1
  beqz t3, fail_timeout
  lw t1, 0(t0)
  bne t1, a6, 2f
  .globl ib_dbg_wfi
ib_dbg_wfi:
  wfi
  csrsi mstatus, IB_MSTATUS_MIE
  nop
  nop
  nop
  csrci mstatus, IB_MSTATUS_MIE
  j 1b
2:
  csrw mie, zero
  ret

fail_trap:
  li a0, 1
  j ib_fail
fail_word:
  li a0, 2
  j ib_fail
fail_div:
  li a0, 3
  j ib_fail
fail_amo:
  li a0, 4
  j ib_fail
fail_alu:
  li a0, 5
  j ib_fail
fail_count:
  li a0, 6
  j ib_fail
fail_timeout:
  li a0, 7
  j ib_fail
