// branch_mispredict_align: four data-dependent branches for make bench
// (branch_mispredict_cycles, the worst over target alignments). Each branch site bench_mp_<k>
// takes its direction from a different bit of a linear congruential generator (x =
// 1103515245 x + 12345), which no branch history predicts well; its taken target lies at
// byte offset 2k of an 8-byte fetch block (k = 0..3), so that a mispredict is resolved to
// each position of a fetch block. 300 iterations inside the measurement window. The taken
// counts' sum and the generator's final state are checked (codes 1, 2) against values
// computed by the program itself from the same generator (an independent loop before the
// window).
#include "ib_test.h"

// One branch site: direction from bit (bit) of s0; taken adds 1 to s3; target at offset
// (pad) bytes of an 8-byte block.
#define SITE(k, bit, pad)    \
  srli t1, s0, bit;          \
  andi t1, t1, 1;            \
  nop;                       \
  nop;                       \
bench_mp_##k:                \
  bnez t1, 2f;               \
  addi a1, a1, 1;            \
  addi a2, a2, 2;            \
  j 3f;                      \
  .balign 8;                 \
  .rept (pad) / 2;           \
  c.nop;                     \
  .endr;                     \
2:                           \
  addi s3, s3, 1;            \
  addi a4, a4, 4;            \
3:

  .text
  .globl main
  .globl bench_mp_0
  .globl bench_mp_1
  .globl bench_mp_2
  .globl bench_mp_3
main:
  // reference: the taken count of the four sites and the final state, by a plain loop
  li s0, 1
  li s1, 1103515245
  li s2, 300
  li s4, 0
  li t2, 12345
4:
  mul s0, s0, s1
  add s0, s0, t2
  srli t1, s0, 30
  andi t1, t1, 1
  add s4, s4, t1
  srli t1, s0, 29
  andi t1, t1, 1
  add s4, s4, t1
  srli t1, s0, 28
  andi t1, t1, 1
  add s4, s4, t1
  srli t1, s0, 27
  andi t1, t1, 1
  add s4, s4, t1
  addi s2, s2, -1
  bnez s2, 4b
  mv s5, s0
  // measured kernel
  li s0, 1
  li s2, 300
  li s3, 0
  .option push
  .option norelax
  BENCH_START
1:
  mul s0, s0, s1
  add s0, s0, t2
  SITE(0, 30, 0)
  SITE(1, 29, 2)
  SITE(2, 28, 4)
  SITE(3, 27, 6)
  addi s2, s2, -1
  bnez s2, 1b
  BENCH_STOP
  .option pop
  CHECK_REGS(s3, s4, 1)
  CHECK_REGS(s0, s5, 2)
  TEST_PASS
