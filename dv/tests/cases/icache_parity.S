// icache_parity: parity errors injected into the I-cache through the fault collector's
// injection registers (doc/fault.rst, doc/icache.rst "Parity and recovery"). A data error
// on a hit and a tag error on a lookup are corrected (the line is invalidated and refetched,
// one corrected event each, the code runs); a data error injected into a refill write shows
// at the next hit of the line and is corrected the same way; a second data error in the line
// after a clean call is corrected again (parity never answers an access fault). A data error
// on a wrong path (the predicted target of a branch trained taken that turns not taken) gives
// its corrected event and traps nothing.
// Code = check number.
#include "icache_mailbox.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay). The 12 bytes are padded to 32, so that the code after
  // them keeps its fetch alignment: the checks below depend on the I-cache's prefetch timing.
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  .option push
  .option norvc
  nop
  nop
  nop
  nop
  nop
  .option pop

  // warm two functions
  call par_fn1
  CHECK_EQ(a0, 101, 1)
  call par_fn2
  CHECK_EQ(a0, 202, 2)
  EVENTS()

  // 3-6: data parity error on a hit of par_fn1: corrected, the code runs
  la s0, par_fn1
  FC_READ(s2, FC_CNT_CORR)
  FC_INJECT(FC_TARGET_IC_DATA, s0, 3, 0)
  call par_fn1
  CHECK_EQ(a0, 101, 3)
  FC_CHECK_DONE(4)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 5)
  EVENTS()
  CHECK_EQ(a0, 1, 6)

  // 7-10: tag parity error in the lookup of par_fn2: corrected
  la s0, par_fn2
  FC_READ(s2, FC_CNT_CORR)
  FC_INJECT(FC_TARGET_IC_TAG, s0, 0, 0)
  call par_fn2
  CHECK_EQ(a0, 202, 7)
  FC_CHECK_DONE(8)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 9)
  EVENTS()
  CHECK_EQ(a0, 1, 10)

  // 11-15: data error in the refill write of the cold par_fn3: the first call is answered
  // from the fill buffer, the second hits the flipped word and is corrected
  la s0, par_fn3
  FC_READ(s2, FC_CNT_CORR)
  FC_INJECT(FC_TARGET_IC_DATA, s0, 17, FC_INJ_ON_WRITE)
  call par_fn3
  CHECK_EQ(a0, 303, 11)
  call par_fn3
  CHECK_EQ(a0, 303, 12)
  FC_CHECK_DONE(13)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 14)
  EVENTS()
  CHECK_EQ(a0, 1, 15)

  // 16-26: after a clean call, a second data error in par_fn3: corrected again, no trap
  li t2, 400
17:
  addi t2, t2, -1
  bnez t2, 17b
  call par_fn3
  CHECK_EQ(a0, 303, 16)
  la s0, par_fn3
  FC_READ(s2, FC_CNT_CORR)
  FC_READ(s3, FC_CNT_UNC)
  FC_INJECT(FC_TARGET_IC_DATA, s0, 5, 0)
  TRAP_EXPECT(96f)
  call par_fn3
  CHECK_EQ(a0, 303, 18)
  CHECK_NO_TRAP(19)
  FC_CHECK_DONE(22)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 23)
  FC_READ(t1, FC_CNT_UNC)
  sub t1, t1, s3
  CHECK_EQ(t1, 0, 24)
  EVENTS()
  CHECK_EQ(a0, 1, 25)
  call par_fn3
  CHECK_EQ(a0, 303, 26)

  // 27-28: a tag error injected into the refill's tag write of the cold par_fn4
  la s0, par_fn4
  FC_READ(s2, FC_CNT_CORR)
  FC_INJECT(FC_TARGET_IC_TAG, s0, 2, FC_INJ_ON_WRITE)
  call par_fn4
  CHECK_EQ(a0, 404, 27)
  call par_fn4
  CHECK_EQ(a0, 404, 28)
  FC_CHECK_DONE(29)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 30)

  // 31-39: a data error on a wrong path: the taken target of a branch trained taken is
  // fetched once more after the branch turns not taken: the error is corrected (refetched)
  // and reaches no instruction that retires, so nothing traps
  TRAP_EXPECT(96f)
  EVENTS()
  li t1, 1
  li s3, 40
  li s4, 0
31:
  call wp_branch
  addi s3, s3, -1
  bnez s3, 31b
  CHECK_EQ(s4, 40, 31)
  la s0, wp_target
  FC_INJECT(FC_TARGET_IC_DATA, s0, 7, 0)
  li t1, 1
  call wp_branch
  FC_CHECK_DONE(32)
  EVENTS()
  CHECK_EQ(a0, 1, 33)
  // train again, then arm an error on the wrong path
  li t1, 1
  li s3, 8
34:
  call wp_branch
  addi s3, s3, -1
  bnez s3, 34b
  FC_READ(s2, FC_CNT_CORR)
  la s0, wp_target
  FC_INJECT(FC_TARGET_IC_DATA, s0, 9, 0)
  FC_CHECK_ARMED(40)
  li t1, 0
  li s4, 0
  call wp_branch
  CHECK_EQ(s4, 0, 35)
  FC_CHECK_DONE(36)
  FC_READ(t1, FC_CNT_CORR)
  sub t1, t1, s2
  CHECK_EQ(t1, 1, 37)
  CHECK_NO_TRAP(38)
  // the target runs again, refilled
  li t1, 1
  call wp_branch
  CHECK_EQ(s4, 1, 39)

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
par_fn1:
  li a0, 101
  ret
  .balign 32
  .skip 96
par_fn2:
  li a0, 202
  ret
  .balign 32
  .skip 96
par_fn3:
  li a0, 303
  ret
  .balign 32
  .skip 96
par_fn4:
  li a0, 404
  ret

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
