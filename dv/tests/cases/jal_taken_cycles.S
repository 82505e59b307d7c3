// jal_taken_cycles.S: a predicted jal costs at most one bubble, as a predicted-taken branch does
// (the requirements' branch costs; doc/frontend.rst, prediction). A loop of four jal hops, each
// at the start of its own fetch block, and the loop branch: five predicted control transfers
// and one addi an iteration. After two warm-up rounds that fill the BTB, a round of 50
// iterations is timed with mcycle; with at most one bubble after each transfer an iteration
// takes at most 12 cycles (6 instructions and 5 bubbles, plus one cycle of margin), while a jal
// that redirects from execute costs several cycles more each. The round's cycles are checked
// (code 1) and so is the iteration count (code 2).
#include "ib_test.h"

#define ITERS 50
#define ROUNDS 3
#define MAX_CYCLES (12 * ITERS)

  .text
  .globl main
main:
  li s0, ROUNDS
  li s2, 0
round:
  li t0, ITERS
  csrr s3, mcycle
  .balign 8
hop0:
  jal x0, hop1
  .balign 8
hop1:
  jal x0, hop2
  .balign 8
hop2:
  jal x0, hop3
  .balign 8
hop3:
  jal x0, hop4
  .balign 8
hop4:
  addi t0, t0, -1
  addi s2, s2, 1
  bnez t0, hop0
  csrr s4, mcycle
  addi s0, s0, -1
  bnez s0, round
  sub s4, s4, s3
  li t1, MAX_CYCLES
  bleu s4, t1, 1f
  li a0, 1
  j ib_fail
1:
  CHECK_EQ(s2, ROUNDS * ITERS, 2)
  TEST_PASS
