// predictor: checks of the branch predictor that fail when a prediction that the
// configuration's geometry allows is missing (doc/frontend.rst: BTB set = PC[3 +: log2(sets)],
// 16 sets of 4 ways in ftl, 4 sets of 2 ways in channel; return stack of 4 and 2 entries;
// gshare). Inside the measurement window, after warm-up, the test bench (ib_test_icache)
// requires every branch at a symbol pred_taken_* to be predicted taken (at most one bubble)
// and every branch at pred_dir_* to be mispredicted in at most 5 % of its instances:
//   * BTB: as many jumps in one set as it has ways, in a loop: all predicted; then two jumps
//     more than the ways in one set (a conflict set whose entries are evicted before they are
//     used again): correctness only;
//   * return stack: a call whose branch before it is data dependent, so that the wrong path
//     of a mispredict holds a call or a return, then the function's return, predicted from
//     the repaired stack;
//   * gshare: a branch that alternates taken and not taken, which only the history predicts.
// Counts are checked (codes 1, 2, 4).
#include "ib_test.h"

#ifdef IB_CFG_CHANNEL
#define WAYS 2
#define SET_STRIDE 32
#else
#define WAYS 4
#define SET_STRIDE 128
#endif

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s1, 1103515245
  li s0, 1
  BENCH_START

  // BTB: WAYS jumps in one set, 64 passes
  li s2, 64
  li s3, 0
  call btb_fit
  CHECK_EQ(s3, 64 * WAYS, 1)
  // BTB: WAYS + 2 jumps in one set, 64 passes (conflict)
  li s2, 64
  li s3, 0
  call btb_over
  CHECK_EQ(s3, 64 * (WAYS + 2), 2)

  // Return stack repair: 200 calls with a data-dependent branch before an inner call
  li s2, 200
  li s4, 0
  li t2, 12345
5:
  mul s0, s0, s1
  add s0, s0, t2
  srli t1, s0, 29
  andi t1, t1, 1
  call ras_outer
  addi s2, s2, -1
  bnez s2, 5b

  // gshare: an alternating branch, 200 passes
  li s2, 200
  li s5, 0
  li s6, 0
6:
  xori s6, s6, 1
  nop
  nop
pred_dir_alt:
  bnez s6, 7f
  addi s5, s5, 1
7:
  addi s2, s2, -1
  bnez s2, 6b
  CHECK_EQ(s5, 100, 4)

  BENCH_STOP
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  .option push
  .option norvc
  .option norelax
ras_outer:
  addi sp, sp, -16
  sw ra, 12(sp)
  beqz t1, 1f
  call ras_leaf
1:
  lw ra, 12(sp)
  addi sp, sp, 16
pred_taken_ras_outer:
  ret
ras_leaf:
  addi s4, s4, 1
pred_taken_ras_leaf:
  ret

  // WAYS jumps at the same set, SET_STRIDE bytes apart; the loop branch in another set
  .balign 256
btb_fit:
pred_taken_fit0:
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
pred_taken_fit1:
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
#if WAYS > 2
pred_taken_fit2:
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
pred_taken_fit3:
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
#endif
  nop
  nop
  addi s2, s2, -1
  bnez s2, btb_fit
  ret

  .balign 256
btb_over:
  .rept WAYS + 2
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
  .endr
  nop
  nop
  addi s2, s2, -1
  bnez s2, btb_over
  ret
  .option pop
