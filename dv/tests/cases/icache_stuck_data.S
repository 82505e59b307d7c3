// icache_stuck_data: a data bit that fails on every read of its entry, shown by arming the
// fault collector's read injection again for the same word of the same way before any clean
// read of it (doc/icache.rst "Parity and recovery"). The first error is corrected; the second,
// on the entry refetched after the first, takes the way out of use (one uncorrected event)
// and is corrected too: no trap, and the program runs on with the line in another way, where
// a later error is corrected as usual.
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
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for the uncorrected
  // event of the disabled way: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  TRAP_EXPECT(96f)

  call sd_fn
  CHECK_EQ(a0, 606, 1)
  call sd_other
  CHECK_EQ(a0, 707, 2)
  DELAY
  EVENTS()
  FC_READ(s2, FC_CNT_CORR)
  FC_READ(s3, FC_CNT_UNC)

  // 3-5: first error on the second word of sd_fn: corrected
  la s0, sd_fn
  addi s0, s0, 4
  FC_INJECT(FC_TARGET_IC_DATA, s0, 9, 0)
  FC_CHECK_ARMED(3)
  DELAY
  call sd_fn
  CHECK_EQ(a0, 606, 4)
  FC_CHECK_DONE(5)
  DELAY

  // 6-12: the same bit fails again on the refetched entry: the way is taken out of use
  FC_INJECT(FC_TARGET_IC_DATA, s0, 9, 0)
  FC_CHECK_ARMED(6)
  DELAY
  call sd_fn
  CHECK_EQ(a0, 606, 7)
  FC_CHECK_DONE(8)
  CHECK_NO_TRAP(9)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 10)
  FC_READ(t1, FC_CNT_UNC)
  sub t1, t1, s3
  CHECK_EQ(t1, 1, 11)
  EVENTS()
  CHECK_EQ(a0, 0x101, 12)

  // 13-17: the program runs on; an error in the line's new way is corrected
  li s5, 8
13:
  call sd_fn
  CHECK_EQ(a0, 606, 13)
  call sd_other
  CHECK_EQ(a0, 707, 14)
  addi s5, s5, -1
  bnez s5, 13b
  DELAY
  FC_INJECT(FC_TARGET_IC_DATA, s0, 9, 0)
  FC_CHECK_ARMED(15)
  DELAY
  call sd_fn
  CHECK_EQ(a0, 606, 16)
  FC_CHECK_DONE(17)
  DELAY
  call sd_fn
  CHECK_EQ(a0, 606, 18)
  CHECK_NO_TRAP(19)
  EVENTS()
  CHECK_EQ(a0, 1, 20)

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
  .skip 128
sd_fn:
  li a0, 600
  addi a0, a0, 6
  ret
  .balign 32
  .skip 256
sd_other:
  li a0, 700
  addi a0, a0, 7
  ret
  .option pop
