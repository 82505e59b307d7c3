// dtcm_drain_force: the core side of the forced store-buffer drain under DMA (test bench test
// dma with +dma_one_bank: the host writes DTCM bank 0 at full rate, partly by RMW writes).
// The stores go to bank 0 (a 16-byte stride is bank 0 with four banks and with two). Each
// round stores a full word and a byte into two words, then loads 20 other words back to back,
// of bank 0 in even rounds and of bank 1 in odd rounds: the loads take the DTCM port before
// the store-buffer drain, so the committed stores wait until their drain is forced
// (doc/lsu.rst, TCM port selection). With the loads on bank 1 the host's read-modify-writes
// on bank 0 can refuse the forced drain, which then keeps the port (the locked drain). The
// scrubber runs at an interval of 2 cycles (the fault collector's SCRUB_INTVL), so that it
// competes for the bank too; the interval is left there at the end (raising it while a scrub
// read waits is the case of scrub_intvl_raise). The round then reloads both stored words
// (code 1 and 2: the values the stores make) and checks the sum of the 20 loads against the
// sum of the values the previous round stored there (code 3).
#include "ib_test.h"

#define SCRUB_INTVL_ADDR 0x50002084   // fault collector, SCRUB_INTVL (sw/include/ib_fault.h)
#define STRIDE 16
#define RUN 20                        // loads back to back
#define ROUNDS 160

  .section .bss
  .align 4
df_buf:
  .skip STRIDE * (RUN + 2)

  .text
  .globl main
main:
  li t0, SCRUB_INTVL_ADDR
  li t1, 2
  sw t1, 0(t0)
  la s0, df_buf
  li s2, 1                  // round
  li s3, 0                  // sum the run of loads must give
1:
  // Word 0: a full store; word 1: a byte store into byte 2 (read-modify-write in the TCM)
  li t1, 0x01010101
  mul t1, t1, s2
  sw t1, 0(s0)
  sb s2, STRIDE + 2(s0)
  // The run of loads: words 2 .. RUN + 1 of bank 0 in even rounds, of bank 1 (4 bytes
  // above) in odd rounds, no load using the result of another
  andi s11, s2, 1
  slli s11, s11, 2
  add s11, s11, s0
  lw a1, 2 * STRIDE(s11)
  lw a2, 3 * STRIDE(s11)
  lw a3, 4 * STRIDE(s11)
  lw a4, 5 * STRIDE(s11)
  lw a5, 6 * STRIDE(s11)
  lw a6, 7 * STRIDE(s11)
  lw a7, 8 * STRIDE(s11)
  lw t2, 9 * STRIDE(s11)
  lw t3, 10 * STRIDE(s11)
  lw t4, 11 * STRIDE(s11)
  lw t5, 12 * STRIDE(s11)
  lw s4, 13 * STRIDE(s11)
  lw s5, 14 * STRIDE(s11)
  lw s6, 15 * STRIDE(s11)
  lw s7, 16 * STRIDE(s11)
  lw s8, 17 * STRIDE(s11)
  lw s9, 18 * STRIDE(s11)
  lw s10, 19 * STRIDE(s11)
  lw a0, 20 * STRIDE(s11)
  lw t0, 21 * STRIDE(s11)
  add a1, a1, a2
  add a3, a3, a4
  add a5, a5, a6
  add a7, a7, t2
  add t3, t3, t4
  add t5, t5, s4
  add s5, s5, s6
  add s7, s7, s8
  add s9, s9, s10
  add a0, a0, t0
  add a1, a1, a3
  add a5, a5, a7
  add t3, t3, t5
  add s5, s5, s7
  add s9, s9, a0
  add a1, a1, a5
  add t3, t3, s5
  add a1, a1, t3
  add a1, a1, s9
  beq a1, s3, 2f
  li a0, 3
  j ib_fail
2:
  // Reload the two stored words
  lw t2, 0(s0)
  CHECK_REGS(t2, t1, 1)
  lw t2, STRIDE(s0)
  srli t2, t2, 16
  andi t2, t2, 0xff
  andi t3, s2, 0xff
  CHECK_REGS(t2, t3, 2)
  // Rewrite the run's words with the round number for the next round: word k holds s2 + k,
  // so the next run sums to RUN * s2 + (2 + ... + RUN + 1)
  li t0, 2
  addi t4, s0, 2 * STRIDE
3:
  add t5, s2, t0
  sw t5, 0(t4)
  sw t5, 4(t4)
  addi t4, t4, STRIDE
  addi t0, t0, 1
  li t6, RUN + 2
  blt t0, t6, 3b
  li t5, RUN
  mul s3, s2, t5
  addi s3, s3, (RUN + 3) * RUN / 2 + 0
  addi s2, s2, 1
  li t0, ROUNDS
  ble s2, t0, 1b
  TEST_PASS
