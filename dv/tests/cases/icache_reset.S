// icache_reset.S: code from Memory that keeps the I-cache refilling, for a core reset during a
// refill (run by ib_test_icache_reset, which resets the core while an instruction-master burst
// is in flight and then runs the program again from its start). Each round calls a chain of
// LINKS functions in Memory, one per 64-byte block (a line of its own, every other line left
// to the prefetch), which add 1..LINKS to a0, checks the sum and ends with fence.i, so that
// the next round misses again. Code = check number.
#include "ib_test.h"

#define ROUNDS 10
#define LINKS 16

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s0, 0
1:
  li a0, 0
  call mem_f1
  CHECK_EQ(a0, LINKS * (LINKS + 1) / 2, 1)
  fence.i
  addi s0, s0, 1
  li t0, ROUNDS
  blt s0, t0, 1b
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

// ------------------------------------------------------------------------------------------------
// The chain in Memory
// ------------------------------------------------------------------------------------------------
  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .balign 64
mem_f1:
  addi a0, a0, 1
  j mem_f2
  .balign 64
mem_f2:
  addi a0, a0, 2
  j mem_f3
  .balign 64
mem_f3:
  addi a0, a0, 3
  j mem_f4
  .balign 64
mem_f4:
  addi a0, a0, 4
  j mem_f5
  .balign 64
mem_f5:
  addi a0, a0, 5
  j mem_f6
  .balign 64
mem_f6:
  addi a0, a0, 6
  j mem_f7
  .balign 64
mem_f7:
  addi a0, a0, 7
  j mem_f8
  .balign 64
mem_f8:
  addi a0, a0, 8
  j mem_f9
  .balign 64
mem_f9:
  addi a0, a0, 9
  j mem_f10
  .balign 64
mem_f10:
  addi a0, a0, 10
  j mem_f11
  .balign 64
mem_f11:
  addi a0, a0, 11
  j mem_f12
  .balign 64
mem_f12:
  addi a0, a0, 12
  j mem_f13
  .balign 64
mem_f13:
  addi a0, a0, 13
  j mem_f14
  .balign 64
mem_f14:
  addi a0, a0, 14
  j mem_f15
  .balign 64
mem_f15:
  addi a0, a0, 15
  j mem_f16
  .balign 64
mem_f16:
  addi a0, a0, 16
  ret
  .option pop
