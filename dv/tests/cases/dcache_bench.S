// dcache_bench: the D-cache figures of make bench (doc/dcache.rst, "Figures"), run with a
// zero-wait data memory (+daxi_latency=0 +no_backpressure). In the measurement window:
// SAMPLES rounds of three samples, each a word load followed at once by its use after a run
// of no-operations that lets the previous sample drain: a DTCM load (base s1), a D-cache hit
// (base s2, the line loaded before the window) and a D-cache miss (base s3, a line never
// touched, a new set each round). The test bench's use gap of a sample is the cycles from
// the last retirement before the load's cycle to the retirement of the use
// (ib_test_prog::report_dcache). Then a sequential stream of word loads (base a2) over twice
// the cache's size, eight loads a line.
#include "dcache_test.h"

#define HIT_LINE (IB_MEM_BASE + 0x5000)
#define MISS_BASE (IB_MEM_BASE + 0x6000)
#define STREAM_BASE (IB_MEM_BASE + 0x20000)
#ifdef IB_CFG_CHANNEL
#define STREAM_BYTES 0x2000
#else
#define STREAM_BYTES 0x10000
#endif
#define SAMPLES 8

  .section .bss
  .align 2
dtcm_word:
  .skip 4

  .text
  .globl main
main:
  la s1, dtcm_word
  li s2, HIT_LINE
  li s3, MISS_BASE
  li a2, STREAM_BASE
  li a3, STREAM_BASE + STREAM_BYTES
  lw t0, 0(s2)
  lw t0, 0(s1)
  BENCH_START
  .option push
  .option norvc
  .rept SAMPLES
  NOPS(24)
  lw a0, 0(s1)
  addi a1, a0, 1
  NOPS(24)
  lw a0, 0(s2)
  addi a1, a0, 1
  NOPS(24)
  lw a0, 0(s3)
  addi a1, a0, 1
  addi s3, s3, 96
  .endr
  NOPS(24)
1:
  lw t0, 0(a2)
  lw t1, 4(a2)
  lw t0, 8(a2)
  lw t1, 12(a2)
  lw t0, 16(a2)
  lw t1, 20(a2)
  lw t0, 24(a2)
  lw t1, 28(a2)
  addi a2, a2, 32
  bltu a2, a3, 1b
  .option pop
  BENCH_STOP
  DC_FLUSH_ALL
  TEST_PASS
