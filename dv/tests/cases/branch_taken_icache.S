// branch_taken_icache: a predicted-taken loop branch in the Memory region for make bench
// (branch_taken_predicted_bubbles_icache), on a loop whose fetch exactly matches issue: one
// 32-byte line of eight 32-bit instructions, seven independent ALU instructions and the
// backward branch at bench_branch, i.e. four fetch blocks and four issue pairs an iteration,
// so that the instruction queue never runs ahead and a bubble after the branch shows in the
// retire stream. 200 iterations inside the measurement window, from I-cache hits after the
// first. The iteration count is checked (code 1).
#include "ib_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  call taken_loop
  CHECK_EQ(a1, 200, 1)
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .globl bench_branch
  .balign 32
taken_loop:
  li t0, 200
  li a1, 0
  li a2, 0
  li a3, 0
  BENCH_START
  .balign 32
1:
  addi t0, t0, -1
  addi a1, a1, 1
  addi a2, a2, 2
  addi a3, a3, 3
  xori a4, a1, 5
  ori a5, a2, 6
  andi a6, a3, 7
bench_branch:
  bnez t0, 1b
  BENCH_STOP
  ret
  .option pop
