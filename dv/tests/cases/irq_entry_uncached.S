// irq_entry_uncached: a second interrupt after one that abandoned an Uncached load on its bus
// (test bench test irq_entry, dv/env/ib_test_irq_entry.sv, 60-cycle data memory): the loop
// loads the word at 0xC010_0000 (Uncached memory) and adds it up; the first request of a round
// comes at a random phase of the read on the bus, the second 20 to 70 cycles after the first
// handler's mret. Both are entered within the specification's 20 cycles. The end checks the
// count of entries.
#include "irq_entry.h"

#define ROUNDS 32
#define UC_WORD 0xC0100000

  .data
  .balign 4
count: .word 0

  .text
  .globl main
main:
  li s1, UC_WORD
  li t0, 0x00010203
  sw t0, 0(s1)
  fence
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND_UNCACHED, ROUNDS)
  li a1, 0
loop:
  lw a0, 0(s1)
  add a1, a1, a0
  j loop

finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, 2 * ROUNDS, 1)
  TEST_PASS

ENTRY_HANDLER(handler, count, 2 * ROUNDS, finish)
