// icache_hit_ipc: the independent ALU stream of alu_pair_ipc (512 instructions, every pair can
// issue together) in the Memory region, for make bench (icache_hit_fetch_ipc). The function
// is called twice: the first call brings its lines into the I-cache, the measurement window
// (the markers inside the function) of the second call runs from hits only. The final
// register values are checked (codes 1, 2).
#include "ib_test.h"

#define GROUP                \
  add a0, s8, s9;            \
  sub a1, s9, s10;           \
  xor a2, s10, s11;          \
  or a3, s11, s8;            \
  and a4, s8, s10;           \
  sh1add a5, s9, s11;        \
  addi a6, s8, 17;           \
  xori a7, s9, 0x3c;         \
  slli t0, s10, 3;           \
  srli t1, s11, 2;           \
  andn t2, s8, s9;           \
  max t3, s10, s11;          \
  add a0, s9, s10;           \
  sub a1, s10, s11;          \
  xor a2, s11, s8;           \
  or a3, s8, s9

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s8, 0x1234
  li s9, 0x0f0f0f0f
  li s10, 0x55aa
  li s11, -3
  call alu_stream
  call alu_stream
  CHECK_EQ(a0, 0x0f0f0f0f + 0x55aa, 1)
  CHECK_EQ(a3, 0x0f0f1f3f, 2)
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  .section .mem_text, "ax", @progbits
  .balign 32
alu_stream:
  BENCH_START
  .rept 32
  GROUP
  .endr
  BENCH_STOP
  ret
