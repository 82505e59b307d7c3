// scrub_intvl_raise: the scrubber's interval raised while a scrub read waits for its bank
// (test bench test dma with +dma_one_bank: the host writes DTCM bank 0 at full rate). The
// program sets the fault collector's SCRUB_INTVL to 2 cycles, runs loads on bank 0 so that
// scrub reads of that bank wait behind the host and the core, then raises the interval to
// 1024 and lowers it to 2 again, 64 times. A new interval applies to the count in progress
// (doc/tcm.rst, Scrubber); a scrub read that is already requested stays requested until
// granted (ib_tcm_scrub's handshake, assertion a_req_held). The loads' sum is checked (code
// 1); every retirement is checked by the reference model.
#include "ib_test.h"

#define SCRUB_INTVL_ADDR 0x50002084   // fault collector, SCRUB_INTVL (sw/include/ib_fault.h)
#define STRIDE 16
#define ROUNDS 64

  .section .bss
  .align 4
sr_buf:
  .skip STRIDE * 8

  .text
  .globl main
main:
  la s0, sr_buf
  li s1, SCRUB_INTVL_ADDR
  li s2, 0                  // round
  // Words 0..7 of bank 0 hold 1..8 (sum 36)
  li t0, 1
  mv t1, s0
1:
  sw t0, 0(t1)
  addi t1, t1, STRIDE
  addi t0, t0, 1
  li t2, 9
  blt t0, t2, 1b
2:
  li t0, 2
  sw t0, 0(s1)
  lw a1, 0 * STRIDE(s0)
  lw a2, 1 * STRIDE(s0)
  lw a3, 2 * STRIDE(s0)
  lw a4, 3 * STRIDE(s0)
  lw a5, 4 * STRIDE(s0)
  lw a6, 5 * STRIDE(s0)
  lw a7, 6 * STRIDE(s0)
  lw t2, 7 * STRIDE(s0)
  li t0, 1024
  sw t0, 0(s1)
  add a1, a1, a2
  add a3, a3, a4
  add a5, a5, a6
  add a7, a7, t2
  add a1, a1, a3
  add a5, a5, a7
  add a1, a1, a5
  CHECK_EQ(a1, 36, 1)
  addi s2, s2, 1
  li t0, ROUNDS
  blt s2, t0, 2b
  TEST_PASS
