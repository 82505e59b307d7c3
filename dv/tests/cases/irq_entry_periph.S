// irq_entry_periph: interrupt entry behind a peripheral load in progress (test bench test
// irq_entry, dv/env/ib_test_irq_entry.sv: 27 wait states on every access of the eight words,
// the line of source 0 raised at a random phase of a load on the port). The loop of eight
// loads of the sequencer registers, each followed by an addi, runs until the last of ROUNDS
// entries; the end checks the count of entries.
#include "irq_entry.h"

#ifndef ENTRY_BASE
#define ENTRY_BASE IB_SEQ_REG(0)
#define ENTRY_KIND ENTRY_KIND_PERIPH
#endif
#define ROUNDS 32

  .data
  .balign 4
count: .word 0

  .text
  .globl main
main:
  li s1, ENTRY_BASE
  ENTRY_FILL_WORDS
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND, ROUNDS)
  li a1, 0
  ENTRY_LOAD_LOOP(loop)

finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, ROUNDS, 1)
  TEST_PASS

ENTRY_HANDLER(handler, count, ROUNDS, finish)
