// icache_miss: demand misses for make bench (icache_miss_first_instr_cycles). Inside the
// measurement window a chain of 16 jumps between lines 512 bytes apart, so that no next-line
// prefetch (at most three lines ahead) holds the next line: every line of the chain is a
// demand miss. The test bench measures, for each, the cycles from the I-cache request that
// missed to the first instruction of the line taken by decode. The chain's count is checked
// (code 1).
#include "ib_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li a0, 0
  call miss_chain
  CHECK_EQ(a0, 16, 1)
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 32
miss_chain:
  BENCH_START
  j 1f
  .rept 16
  .balign 512
1:
  addi a0, a0, 1
  j 1f
  .endr
  .balign 512
1:
  BENCH_STOP
  ret
  .option pop
