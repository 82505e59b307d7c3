// irq_tiebreak.S: the controller's tie-break among sources of equal priority (doc/irq.rst,
// "Selection": the lowest source number wins), run by ib_test_irq under the reference model.
// Each case makes two sources of the same priority (3) pending in the same cycle with one ISP
// write while mstatus.MIE = 0 (for a pair across the two words, two ISP writes), waits for the
// priority tree, and sets MIE: the lower source must be entered first and the higher one
// tail-chained on its mret (same priority: the first handler's level holds it off). Pairs: in
// one group of eight, across groups, and (ftl) across the words and in the second word. The
// handler logs IVR; the program checks the order. Every source is an edge source so that the
// software request is cleared by the entry.
#include "ib_test.h"

#define PRIO 3
#define SPIN_LIMIT 2000

  .data
  .balign 4
log_n: .word 0
log: .space 16

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  // Every source: edge, priority PRIO, handler irq_entry, enabled
  li t0, -1
  sw t0, 0x038(s0)                      // TRIG0
  sw t0, 0x020(s0)                      // SIE0
#ifndef IB_CFG_CHANNEL
  sw t0, 0x03C(s0)                      // TRIG1
  sw t0, 0x024(s0)                      // SIE1
#endif
  li t0, PRIO * 0x11111111
  li t1, IB_IRQC_PRIO(0)
#ifdef IB_CFG_CHANNEL
  li t2, 2
#else
  li t2, 8
#endif
1:
  sw t0, 0(t1)
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_entry
  li t1, IB_IRQC_VEC(0)
#ifdef IB_CFG_CHANNEL
  li t2, 16
#else
  li t2, 64
#endif
1:
  sw t0, 0(t1)
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0

  // One case: sources lo < hi, their ISP values in word 0 (w0) and word 1 (w1), codes
  // code .. code + 2.
#define CASE(lo, hi, w0, w1, code)                                            \
  la t0, log_n;                                                               \
  sw zero, 0(t0);                                                             \
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(lo, 0);                     \
  sw t0, 0(s1);                                                               \
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(hi, 0);                     \
  sw t0, 0(s1);                                                               \
  li t0, w0;                                                                  \
  li t1, w1;                                                                  \
  call pend_pair;                                                             \
  la t0, log_n;                                                               \
  lw t1, 0(t0);                                                               \
  CHECK_EQ(t1, 2, code);                                                      \
  la t0, log;                                                                 \
  lw t1, 0(t0);                                                               \
  CHECK_EQ(t1, lo, code + 1);                                                 \
  lw t1, 4(t0);                                                               \
  CHECK_EQ(t1, hi, code + 2)

  CASE(2, 5, (1 << 2) | (1 << 5), 0, 10)
  CASE(0, 7, (1 << 0) | (1 << 7), 0, 20)
  CASE(3, 12, (1 << 3) | (1 << 12), 0, 30)
  CASE(9, 15, (1 << 9) | (1 << 15), 0, 40)
  CASE(6, 8, (1 << 6) | (1 << 8), 0, 50)
#ifndef IB_CFG_CHANNEL
  CASE(7, 40, 1 << 7, 1 << 8, 60)
  CASE(33, 60, 0, (1 << 1) | (1 << 28), 70)
  CASE(31, 32, 1 << 31, 1 << 0, 80)
#endif
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 90)
  TEST_PASS

// Sets the pending bits t0 (word 0) and t1 (word 1) with mstatus.MIE = 0, lets the tree settle,
// sets MIE and waits for two entries (uses t0-t3).
pend_pair:
  csrci mstatus, IB_MSTATUS_MIE
  beqz t1, 1f
  sw t1, 0x034(s0)                      // ISP1
1:
  beqz t0, 2f
  sw t0, 0x030(s0)                      // ISP0
2:
  NOPS(12)
  csrsi mstatus, IB_MSTATUS_MIE
  li t3, SPIN_LIMIT
3:
  addi t3, t3, -1
  beqz t3, timeout
  la t0, log_n
  lw t1, 0(t0)
  li t2, 2
  bne t1, t2, 3b
  ret

timeout:
  li a0, 99
  j ib_fail

// Every source: logs IVR (the source being serviced) and returns.
  .balign 4
irq_entry:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  li t0, IB_IRQC_IVR
  lw t1, 0(t0)
  la t0, log_n
  lw t2, 0(t0)
  addi t2, t2, 1
  sw t2, 0(t0)
  slli t2, t2, 2
  add t2, t2, t0                        // log = log_n + 4
  sw t1, 0(t2)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret
