// ecall: environment calls and breakpoints from machine mode. ecall traps with cause 11 and
// mtval 0, ebreak and c.ebreak with cause 3; mepc is the instruction's address; the hook
// resumes after it (the start-up code's trap entry writes the resume address to mepc). An
// ecall right behind an ALU instruction lets the older instruction retire (ecall is
// serializing, so it issues alone and traps in slot 0, which the test bench checks through the
// symbol ib_trap_slot0_ecall); mcause and mepc are read back
// after the return; mscratch is read and written. The hook checks cause and mepc
// (codes 100, 101, 102); the test checks counts and values (code = check number).
#include "ib_test.h"

  .section .bss
  .align 2
ec_expect:
  .skip 12                  // cause, mepc, trap count

#define EXPECT_AT(cause, label) \
  la t0, ec_expect;             \
  li t1, cause;                 \
  sw t1, 0(t0);                 \
  la t1, label;                 \
  sw t1, 4(t0)

#define COUNT_IS(n, code) TRAP_COUNT_IS(ec_expect, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecall_hook)

  EXPECT_AT(IB_EXC_ECALL_M, at_ecall)
at_ecall:
  ecall
  COUNT_IS(1, 1)
  csrr a1, mcause
  CHECK_EQ(a1, IB_EXC_ECALL_M, 2)
  csrr a2, mepc             // the trap entry wrote the resume address
  la t2, at_ecall + 4
  CHECK_REGS(a2, t2, 3)

  EXPECT_AT(IB_EXC_BREAKPOINT, at_ebreak)
at_ebreak:
  ebreak
  COUNT_IS(2, 4)

  EXPECT_AT(IB_EXC_BREAKPOINT, at_cebreak)
at_cebreak:
  c.ebreak
  COUNT_IS(3, 5)

  // ecall behind an ALU instruction
  EXPECT_AT(IB_EXC_ECALL_M, at_ecall2)
  li a4, 0
  addi a4, zero, 3
ib_trap_slot0_ecall:
at_ecall2:
  ecall
  CHECK_EQ(a4, 3, 6)
  COUNT_IS(4, 7)

  // ecalls in a loop
  li s2, 6
1:
  EXPECT_AT(IB_EXC_ECALL_M, at_ecall3)
at_ecall3:
  ecall
  addi s2, s2, -1
  bnez s2, 1b
  COUNT_IS(10, 8)

  // mscratch
  li t0, 0x13579bdf
  csrw mscratch, t0
  csrr a1, mscratch
  CHECK_EQ(a1, 0x13579bdf, 9)
  csrrw a2, mscratch, zero
  csrr a3, mscratch
  CHECK_EQ(a2, 0x13579bdf, 10)
  CHECK_EQ(a3, 0, 11)
  TEST_PASS

// ecall has mtval 0 (code 102); then the common checks of cause and mepc.
ecall_hook:
  li t1, IB_EXC_ECALL_M
  bne a0, t1, 5f
  bnez a2, 6f
5:
  TRAP_HOOK(ec_expect, a1)
6:
  li a0, 102
  j ib_fail
