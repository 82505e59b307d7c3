// jump_decode: direct jumps that miss the BTB every time, redirected from decode
// (doc/frontend.rst, "Decode redirect"). One pass of the loop at jd_top runs WAYS + 2
// regions, each with one direct jump (jal, c.j, jal ra and c.jal calls) at an address of the
// same BTB set
// (PC[3 +: log2(sets)]: 16 sets of 4 ways in ftl, 4 sets of 2 ways in channel), so that every
// jump is evicted before it is used again. The other control transfers (the calls' returns,
// the jumps behind the calls, the loop branch) lie in two other sets within their ways.
// Inside the measurement window, after warm-up, the test bench (ib_test_icache) requires
// every jump at a symbol pred_decode_* to cost at most the decode redirect's three bubbles, and
// the returns at pred_taken_* to be predicted (the decode redirect pushed the return stack).
// bench_branch names the first jump for make run with +bench=branch_taken_predicted_bubbles.
// Counts are checked (codes 1, 2).
#include "ib_test.h"

#ifdef IB_CFG_CHANNEL
#define WAYS 2
#define SET_STRIDE 32
#else
#define WAYS 4
#define SET_STRIDE 128
#endif
#define PASSES 64

  .option norelax
  .text
  .globl main
  .globl bench_branch
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s2, PASSES
  li s3, 0
  li s4, 0
  BENCH_START
  j jd_top
jd_done:
  BENCH_STOP
  CHECK_EQ(s3, PASSES * (WAYS + 3), 1)
  CHECK_EQ(s4, PASSES * 2, 2)
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  // Region k: addi at offset 0, the jump at offset 4 (block 0 of the region: set S). A call
  // returns to offset 6 or 8, where a jump in block 1 (set S+1) leaves the region.
  .option push
  .option norvc
  .balign 256
jd_top:
  addi s3, s3, 1
bench_branch:
pred_decode_jal:
  jal x0, 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
  .option rvc
pred_decode_cj:
  c.j 1f
  .option norvc
  .balign SET_STRIDE
1:
  addi s3, s3, 1
pred_decode_call:
  jal ra, jd_leaf
  j 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
  .option rvc
pred_decode_cjal:
  c.jal jd_leaf
  c.nop
  .option norvc
  j 1f
#if WAYS > 2
  .balign SET_STRIDE
1:
  addi s3, s3, 1
pred_decode_jal2:
  jal x0, 1f
  .balign SET_STRIDE
1:
  addi s3, s3, 1
  .option rvc
pred_decode_cj2:
  c.j 1f
  .option norvc
#endif
  // Loop control: the branch at offset 16 (block 2: set S+2), beside the leaf's return.
  .balign SET_STRIDE
1:
  addi s3, s3, 1
  addi s2, s2, -1
  nop
  nop
  bnez s2, jd_top
  j jd_done
  .balign SET_STRIDE
  nop
  nop
  nop
  nop
jd_leaf:
  addi s4, s4, 1
pred_taken_jd_leaf_ret:
  ret
  .option pop
