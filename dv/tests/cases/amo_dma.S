// amo_dma: AMOs on a DTCM word that the host writes at full rate (test bench test dma with
// +dma_amo: single 32-bit beats of DMA_DATA into the word at offset 0x80 of the DMA window,
// which the reference model treats as volatile). Each AMO is a locked read-modify-write
// (doc/lsu.rst, LR/SC and AMOs): no host write comes between its read and its write, and it
// never retries, so it finishes under any host traffic (the run's cycle watchdog). Each AMO
// must find either DMA_DATA or the word its previous AMO wrote (code 1 for amoadd.w, 2 for
// amoswap.w, 3 for amoxor.w), and at least one of them must have found a host write (code 4).
// s4 counts the AMOs that found the previous AMO's word (no host write between them).
#include "ib_test.h"

#define DMA_DATA 0xD0D00D0D           // ib_test_dma.sv: FixedData
#define WORD_OFFSET 0x80              // ib_test_dma.sv: NoiseOffset
#define ROUNDS 200

  .text
  .globl main
main:
  la s0, __dma_buffer
  addi s0, s0, WORD_OFFSET
  li s1, DMA_DATA
  li s2, 0                  // the word the previous AMO wrote (none yet: never matches)
  li s3, 0                  // AMOs that found DMA_DATA
  li s4, 0                  // AMOs that found the previous AMO's word
  li s5, 0                  // round
1:
  li t1, 3
  amoadd.w t0, t1, (s0)
  add t2, t0, t1
  li a0, 1
  call classify
  mv s2, t2
  li t1, 0x12345678
  add t1, t1, s5
  amoswap.w t0, t1, (s0)
  mv t2, t1
  li a0, 2
  call classify
  mv s2, t2
  li t1, 0x00ff00ff
  amoxor.w t0, t1, (s0)
  xor t2, t0, t1
  li a0, 3
  call classify
  mv s2, t2
  addi s5, s5, 1
  li t3, ROUNDS
  blt s5, t3, 1b
  bnez s3, 2f
  li a0, 4
  j ib_fail
2:
  TEST_PASS

// t0: the old word an AMO found; a0: the failure code. Counts the case in s3 or s4.
classify:
  bne t0, s1, 4f
  addi s3, s3, 1
  ret
4:
  bne t0, s2, 5f
  addi s4, s4, 1
  ret
5:
  j ib_fail
