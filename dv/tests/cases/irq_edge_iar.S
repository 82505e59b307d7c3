// irq_edge_iar.S: a rising edge of a source in the same cycle as an IAR write of that source
// is kept: the pending bit stays set, the new edge being a new request (doc/irq.rst, "Sources:
// trigger, pending, in service"). Run by ib_test_irq in polled mode (MER.HIE = 0: no entry):
// each trial asks for an IAR race of source S (edge) at a delay of 0..31 cycles, writes IAR of
// S a fixed number of instructions after the request and reads IPR0 right after; the test
// bench takes the cycle of the IAR write at the controller's port and of the sampled edge, and
// judges the IPR value (an edge in the write's cycle must be pending, an edge before it must
// be cleared). A second IAR write ends each trial once the line is low again.
#include "ib_test.h"

// Request bit of ib_test_irq: an IAR race (with IB_TB_IRQ_NOENTRY)
#define IB_TB_IRQ_IAR_RACE (1 << 23)
#define SRC_S 7
#define PRIO_S 3
#define TRIALS 64

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li t0, 1 << SRC_S
  sw t0, 0x038(s0)                      // TRIG0: edge
  li t0, PRIO_S << (4 * SRC_S)
  sw t0, 0x080(s0)
  li t0, 1 << SRC_S
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME                 // polled mode: HIE = 0
  sw t0, 0x04C(s0)
  li s2, 1 << SRC_S
  li s3, 0
trial:
  andi t0, s3, 31
  li t1, IB_TB_IRQ_IAR_RACE | IB_TB_IRQ_NOENTRY | IB_TB_IRQ_ARM_VALUE(SRC_S, 0)
  or t0, t0, t1
  sw t0, 0(s1)
  NOPS(12)
  sw s2, 0x018(s0)                      // IAR0: the race
  lw t1, 0x008(s0)                      // IPR0: judged by the test bench
  NOPS(96)                              // the line has fallen (delay 31, two cycles high)
  sw s2, 0x018(s0)                      // IAR0: clear for the next trial
  NOPS(4)
  addi s3, s3, 1
  li t0, TRIALS
  blt s3, t0, trial
  lw t0, 0x008(s0)
  CHECK_EQ(t0, 0, 1)
  TEST_PASS
