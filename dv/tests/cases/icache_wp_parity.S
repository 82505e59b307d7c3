// icache_wp_parity: a data parity error found by a wrong-path lookup (the predicted target of
// a branch trained taken that turns not taken, dropped by the redirect), then the correct-path
// fetch of that line, then a transient error on it: every error is corrected, none traps and
// the wrong-path error leaves nothing that turns a later error into a fault
// (doc/icache.rst "Parity and recovery").
// Code = check number.
#include "icache_mailbox.h"

// Long enough for a refill to complete and be written into the arrays (uses t2). After an
// injection is armed, it also keeps the frontend from fetching the next call's target (its
// prediction trained) before the arming store has reached the fault collector.
#define DELAY      \
  li t2, 400;      \
  1:;              \
  addi t2, t2, -1; \
  bnez t2, 1b

// Trains wp_branch taken, writes the data injection of wp_target with arm (FC_INJ_ARM or
// 0), checks that it reads back so, and calls wp_branch with t1 = taken (uses t0, t1, t6).
#define WP_ROUND(arm, taken, code)         \
  li t1, 1;                                \
  li s3, 8;                                \
  6:;                                      \
  call wp_branch;                          \
  addi s3, s3, -1;                         \
  bnez s3, 6b;                             \
  la s0, wp_target;                        \
  li t0, FC_BASE;                          \
  sw s0, FC_INJ_MEM_ADDR(t0);              \
  li t1, 7;                                \
  sw t1, FC_INJ_MEM_BITS(t0);              \
  li t1, (arm) | FC_TARGET_IC_DATA;        \
  sw t1, FC_INJ_MEM_CTRL(t0);              \
  lw t1, FC_INJ_MEM_CTRL(t0);              \
  srli t1, t1, 31;                         \
  CHECK_EQ(t1, ((arm) >> 31), code);       \
  li t1, taken;                            \
  call wp_branch

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  SET_TRAP_HOOK(ecc_hook)
  TRAP_EXPECT(96f)

  // 1: train the branch taken
  li t1, 1
  li s3, 40
  li s4, 0
1:
  call wp_branch
  addi s3, s3, -1
  bnez s3, 1b
  CHECK_EQ(s4, 40, 1)
  DELAY
  EVENTS()
  FC_READ(s2, FC_CNT_CORR)
  FC_READ(s6, FC_CNT_UNC)

  // 2-4: rounds of the same code and branch history before the call of wp_branch: three
  // taken (the injection written but not armed), then one armed and not taken, whose
  // wrong-path fetch of wp_target finds the error
  li s7, 3
2:
  WP_ROUND(0, 1, 2)
  addi s7, s7, -1
  bnez s7, 2b
  li s4, 0
  WP_ROUND(FC_INJ_ARM, 0, 2)
  CHECK_EQ(s4, 8, 3)
  FC_CHECK_DONE(4)
  DELAY

  // 5-6: the correct-path fetch of the line, then clean calls
  li t1, 1
  li s3, 4
  li s4, 0
5:
  call wp_branch
  DELAY
  addi s3, s3, -1
  bnez s3, 5b
  CHECK_EQ(s4, 4, 5)

  // 7-12: a transient error on the line: corrected, no trap
  FC_INJECT(FC_TARGET_IC_DATA, s0, 9, 0)
  FC_CHECK_ARMED(7)
  DELAY
  li t1, 1
  call wp_branch
  CHECK_EQ(s4, 5, 8)
  FC_CHECK_DONE(9)
  CHECK_NO_TRAP(10)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 2, 11)
  FC_READ(t1, FC_CNT_UNC)
  sub t1, t1, s6
  CHECK_EQ(t1, 0, 12)
  EVENTS()
  CHECK_EQ(a0, 2, 13)

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS
96:
  li a0, 95
  j ib_fail

  MB_FUNCTIONS

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  // t1 != 0: taken to wp_target (adds 1 to s4); else falls through and returns
  .balign 32
  .skip 96
wp_branch:
  nop
  nop
  bnez t1, wp_target
  ret
  .balign 32
  .skip 32
wp_target:
  addi s4, s4, 1
  ret
  .option pop
