// icache_par_transient: transient data parity errors, injected through the fault collector's
// injection registers (doc/icache.rst "Parity and recovery"), on a line that had an earlier
// error: each one is corrected (the line is invalidated, refetched and answered from its fill
// buffer, one corrected event), none traps and none takes a way out of use, however often the
// line failed before. A clean call between two errors is a clean read of the entry.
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

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  SET_TRAP_HOOK(ecc_hook)
  TRAP_EXPECT(96f)

  call tr_fn
  CHECK_EQ(a0, 505, 1)
  DELAY
  EVENTS()
  FC_READ(s2, FC_CNT_CORR)
  FC_READ(s3, FC_CNT_UNC)

  // 2-6, four rounds: an error on the first word of tr_fn, a call (corrected), a clean call
  la s0, tr_fn
  li s5, 4
2:
  FC_INJECT(FC_TARGET_IC_DATA, s0, 3, 0)
  FC_CHECK_ARMED(2)
  DELAY
  call tr_fn
  CHECK_EQ(a0, 505, 3)
  FC_CHECK_DONE(4)
  DELAY
  call tr_fn
  CHECK_EQ(a0, 505, 5)
  DELAY
  addi s5, s5, -1
  bnez s5, 2b
  CHECK_NO_TRAP(6)

  // 7-9: four corrected events, no uncorrected one (no way taken out of use)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 4, 7)
  FC_READ(t1, FC_CNT_UNC)
  sub t1, t1, s3
  CHECK_EQ(t1, 0, 8)
  EVENTS()
  CHECK_EQ(a0, 4, 9)

  // 10-11: the same on the second word of the next block, after an error on the first
  addi s0, s0, 12
  FC_INJECT(FC_TARGET_IC_DATA, s0, 20, 0)
  call tr_fn
  CHECK_EQ(a0, 505, 10)
  FC_CHECK_DONE(11)
  CHECK_NO_TRAP(12)
  EVENTS()
  CHECK_EQ(a0, 1, 13)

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
  .balign 32
  .skip 64
tr_fn:
  li a0, 500
  addi a0, a0, 1
  addi a0, a0, 4
  addi a0, a0, 0
  ret
  .option pop
