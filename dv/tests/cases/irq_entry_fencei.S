// irq_entry_fencei: interrupts over a loop of six stores to lines of Memory and fence.i (test
// bench test irq_entry, dv/env/ib_test_irq_entry.sv, 60-cycle data memory): the first request
// of a round at a random cycle, the second 20 to 300 cycles after the first handler's mret, so
// that it meets the fence.i executed again after one that the first abandoned. Every entry is
// within the specification's 20 cycles. The end checks the count of entries and cleans and
// flushes the D-cache, so that memory is compared with the model.
#include "dcache_test.h"
#include "irq_entry.h"

#define ROUNDS 32
#define LINES 0x80080000

  .data
  .balign 4
count: .word 0

  .text
  .globl main
main:
  li s1, LINES
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND_FENCEI, ROUNDS)
  li a1, 0
loop:
  addi a1, a1, 1
  sw a1, 0(s1)
  sw a1, 32(s1)
  sw a1, 64(s1)
  sw a1, 96(s1)
  sw a1, 128(s1)
  sw a1, 160(s1)
  fence.i
  j loop

// A fence.i abandoned in its D-cache clean leaves the walk stopped until a fence.i resumes it
// (cache-control commands answer err meanwhile, doc/registers.rst): the end runs one more
// fence.i, with interrupts off, before the flush.
finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, 2 * ROUNDS, 1)
  fence.i
  DC_FLUSH_ALL
  TEST_PASS

ENTRY_HANDLER(handler, count, 2 * ROUNDS, finish)
