// icache_stuck_tag: a tag bit that fails on every read of its entry, shown by arming the
// fault collector's tag read injection again for the line before any clean read of its way's
// tag (doc/icache.rst "Parity and recovery"). Each error invalidates the way and refetches
// the line; an error again on the way whose tag entry failed last takes that way out of use
// (one uncorrected event) instead of missing on every fetch. No trap; the program runs on.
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

  call st_fn
  CHECK_EQ(a0, 808, 1)
  DELAY
  EVENTS()
  FC_READ(s3, FC_CNT_UNC)

  // 2-5: at most four rounds of a tag error on the line of st_fn and a call, until one
  // uncorrected event says that a way is out of use
  la s0, st_fn
  li s5, 4
2:
  FC_INJECT(FC_TARGET_IC_TAG, s0, 1, 0)
  FC_CHECK_ARMED(2)
  DELAY
  call st_fn
  CHECK_EQ(a0, 808, 3)
  FC_CHECK_DONE(4)
  DELAY
  FC_READ(t1, FC_CNT_UNC)
  bne t1, s3, 5f
  addi s5, s5, -1
  bnez s5, 2b
  li a0, 5
  j ib_fail
5:
  sub t1, t1, s3
  CHECK_EQ(t1, 1, 6)
  CHECK_NO_TRAP(7)
  EVENTS()
  srli a0, a0, 8
  andi a0, a0, 0xff
  CHECK_EQ(a0, 1, 8)

  // 9-12: the program runs on; the line is cached again and hits
  li s5, 8
9:
  call st_fn
  CHECK_EQ(a0, 808, 9)
  addi s5, s5, -1
  bnez s5, 9b
  CHECK_NO_TRAP(10)
  EVENTS()
  CHECK_EQ(a0, 0, 11)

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
  .skip 192
st_fn:
  li a0, 800
  addi a0, a0, 8
  ret
  .option pop
