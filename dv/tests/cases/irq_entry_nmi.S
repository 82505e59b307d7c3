// irq_entry_nmi: NMI entry behind a peripheral load in progress: irq_entry_periph's loop (27
// wait states on every access), nmi_i raised at a random phase of a load on the port
// (dv/env/ib_test_irq_entry.sv); the NMI handler at the mtvec base counts the entries.
#include "irq_entry.h"

#define ROUNDS 32

  .data
  .balign 4
count: .word 0

  .text
  .globl main
main:
  la t0, nmi_handler
  csrw mtvec, t0
  li s1, IB_SEQ_REG(0)
  ENTRY_FILL_WORDS
  ENTRY_START(ENTRY_KIND_NMI, ROUNDS)
  li a1, 0
  ENTRY_LOAD_LOOP(loop)

finish:
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, ROUNDS, 1)
  TEST_PASS

ENTRY_NMI_HANDLER(nmi_handler, count, ROUNDS, finish)
