// irq_disabled_entry.S: a register write that makes the winning source ineligible stops its
// entry at once (doc/irq.rst, Selection and Offer), run by ib_test_irq under the reference
// model. Source D (edge, priority 5). One write takes D out: CIE of D, its PRIO field to 0,
// THRESH to 7 or MER.ME to 0 (and, in part 1, IAR of D).
//  1 D is made pending by ISP while mstatus.MIE = 0, so that it wins and is offered; after the
//    write mstatus.MIE is set 0 to 3 instructions later. D must not be entered in the next
//    40 cycles: the offer computed before the write is stale.
//  2 With mstatus.MIE = 1 throughout, D's line rises at a delay of 0..15 cycles behind the
//    request, and the write comes a fixed 8 instructions after the request, so that D's offer
//    is built across the write. D may be entered before the write is performed (its handler
//    then finds the register as it was: the write is executed again after the handler), never
//    after: the handler reads the register the write changes and fails when it already holds
//    the new value.
// Each case then undoes the write (SIE, PRIO, THRESH, MER, ISP again) and D must have been
// entered exactly once by the end of the case (the premise: D was pending and offered). The
// model rejects an entry of a disabled source, one below the threshold or with priority 0,
// and one with ME clear.
#include "ib_test.h"

#define SRC_D 6
#define PRIO_D 5
#define SPIN_LIMIT 2000

  .data
  .balign 4
count_d: .word 0
chk_off: .word 0                        // part 2: the register the write changes (offset),
chk_mask: .word 0                       // the bits it changes and their value after it
chk_new: .word 0

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li t0, 1 << SRC_D
  sw t0, 0x038(s0)                      // TRIG0: edge
  li t0, PRIO_D << (4 * SRC_D)
  sw t0, 0x080(s0)
  la t0, handler_d
  sw t0, 0x100 + 4 * SRC_D(s0)
  li t0, 1 << SRC_D
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  li s2, 1 << SRC_D
  li s3, PRIO_D << (4 * SRC_D)
  li s4, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  li s5, 7
  li s6, 0                              // entries expected so far

// About 2 x n cycles of waiting (uses t2).
#define WAIT(n)   \
  li t2, n;       \
9:                \
  addi t2, t2, -1; \
  bnez t2, 9b

// The writes that take D out and their undo (function-like, so that they pass through the
// macros below unexpanded).
#define OFF_CIE() sw s2, 0x028(s0)
#define ON_CIE() sw s2, 0x020(s0)
#define OFF_PRIO() sw zero, 0x080(s0)
#define ON_PRIO() sw s3, 0x080(s0)
#define OFF_THRESH() sw s5, 0x054(s0)
#define ON_THRESH() sw zero, 0x054(s0)
#define OFF_MER() sw zero, 0x04C(s0)
#define ON_MER() sw s4, 0x04C(s0)
#define OFF_IAR() sw s2, 0x018(s0)
#define ON_IAR() sw s2, 0x030(s0)

// One case: the write off(), d instructions between it and the set of MIE, the undo write
// undo(), codes code and code + 1.
#define CASE(off, undo, d, code)                             \
  csrci mstatus, IB_MSTATUS_MIE;                             \
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_D, 0); \
  sw t0, 0(s1);                                              \
  sw s2, 0x030(s0);                                          \
  NOPS(16);                                                  \
  off();                                                     \
  NOPS(d);                                                   \
  csrsi mstatus, IB_MSTATUS_MIE;                             \
  WAIT(20);                                                  \
  la t0, count_d;                                            \
  lw t1, 0(t0);                                              \
  CHECK_REGS(t1, s6, code);                                  \
  addi s6, s6, 1;                                            \
  undo();                                                    \
  call wait_d;                                               \
  CHECK_REGS(a0, s6, code + 1)

#define SWEEP(off, undo, code) \
  CASE(off, undo, 0, code)     \
  CASE(off, undo, 1, code + 2) \
  CASE(off, undo, 2, code + 4) \
  CASE(off, undo, 3, code + 6)

  SWEEP(OFF_CIE, ON_CIE, 10)
  SWEEP(OFF_PRIO, ON_PRIO, 20)
  SWEEP(OFF_THRESH, ON_THRESH, 30)
  SWEEP(OFF_MER, ON_MER, 40)
  SWEEP(OFF_IAR, ON_IAR, 50)
  // Part 2: the offer built across the write, mstatus.MIE = 1
  csrsi mstatus, IB_MSTATUS_MIE

// One sweep: the register at offset off changes the bits mask to new with the write off();
// D's line rises d = 0..15 cycles behind the request (d in s7). Code code.
#define RACE_SWEEP(off_fn, undo_fn, off, mask, new, code)    \
  li s7, 0;                                                  \
8:                                                           \
  li t0, off;                                                \
  la t1, chk_off;                                            \
  sw t0, 0(t1);                                              \
  li t0, mask;                                               \
  sw t0, 4(t1);                                              \
  li t0, new;                                                \
  sw t0, 8(t1);                                              \
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_D, 0);                      \
  or t0, t0, s7;                                             \
  sw t0, 0(s1);                                              \
  NOPS(6);                                                   \
  off_fn();                                                  \
  WAIT(20);                                                  \
  la t1, chk_off;                                            \
  sw zero, 4(t1);                                            \
  undo_fn();                                                 \
  addi s6, s6, 1;                                            \
  call wait_d;                                               \
  bne a0, s6, 7f;                                            \
  addi s7, s7, 1;                                            \
  li t0, 16;                                                 \
  blt s7, t0, 8b;                                            \
  j 6f;                                                      \
7:                                                           \
  li a0, code;                                               \
  j ib_fail;                                                 \
6:

  RACE_SWEEP(OFF_CIE, ON_CIE, 0x010, 1 << SRC_D, 0, 60)
  RACE_SWEEP(OFF_PRIO, ON_PRIO, 0x080, 7 << (4 * SRC_D), 0, 62)
  RACE_SWEEP(OFF_THRESH, ON_THRESH, 0x054, 7, 7, 64)
  RACE_SWEEP(OFF_MER, ON_MER, 0x04C, IB_IRQC_MER_ME, 0, 66)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 90)
  TEST_PASS

// Waits until count_d reaches s6 (or the spin limit); returns the count in a0.
wait_d:
  li t2, SPIN_LIMIT
1:
  la t0, count_d
  lw a0, 0(t0)
  beq a0, s6, 2f
  addi t2, t2, -1
  bnez t2, 1b
2:
  ret

// D: in part 2, fails (code 70) when the register the case's write changes already holds
// the new value (D entered after the write); counts.
  .balign 4
handler_d:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  la t1, chk_off
  lw t2, 4(t1)                          // mask 0: no check
  beqz t2, 1f
  lw t0, 0(t1)
  li t1, IB_IRQC_BASE
  add t0, t0, t1
  lw t0, 0(t0)                          // the register
  and t0, t0, t2
  la t1, chk_new
  lw t1, 0(t1)
  beq t0, t1, late_entry
1:
  la t1, count_d
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret
late_entry:
  li a0, 70
  j ib_fail
