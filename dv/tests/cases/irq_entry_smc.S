// irq_entry_smc: self-modifying code in Memory across fence.i attempts abandoned by interrupts
// (test bench test irq_entry, dv/env/ib_test_irq_entry.sv, kind 5: two requests of irq_i[0] a
// round at random phases; 60-cycle data memory). The function smc_fn in Memory returns a
// constant (one "li a0, k"). The loop calls it and checks k against its record, stores a new
// "li a0, k" over it (through the D-cache: the new code sits in a dirty line), runs fence.i
// and calls it again: the new k must come back (Zifencei: fence.i makes the hart's earlier
// stores visible to its later fetches; the model fetches what was stored, so a stale fetch is
// also a model mismatch). The handler (ITCM), when it interrupted the fence.i (mepc at it),
// draws with a xorshift: on a quarter of them it rewrites smc_fn itself with a constant of its
// own (and the record), on half it calls smc_nb, a function in smc_fn's line that is never
// rewritten (the I-cache refills that line between two attempts when the walk had cleared its
// set), on a quarter it stores to three other lines of Memory (so that the next attempt's
// clean writes back). No fetch of smc_fn's rewritten word happens between its store and the
// fence.i's retirement. The end prints the counts and fails unless 16 or more entries came at
// the fence.i, each action ran and 16 or more rewrites by the loop ran their fence.i to the
// end. The test bench (+smc_line) tells the entries in the clean from those in the invalidate
// and counts the handlers' refills of smc_fn's line. Code = check number.
#include "irq_entry_smc.h"

#define ROUNDS 64

  .data
  .balign 4
count: .word 0
expected: .word 1
rnd: .word 0x2545F491
h_val: .word 0
n_abandoned: .word 0
n_rewrites: .word 0
n_calls: .word 0
n_stores: .word 0
n_iter: .word 0

  .section .rodata
s_head: .string "irq_entry_smc: loop rounds 0x"
s_ab: .string ", entries at the fence.i 0x"
s_rw: .string ", handler rewrites 0x"
s_ca: .string ", handler calls 0x"
s_st: .string ", handler stores 0x"
s_nl: .string "\n"

  .text
  SMC_FN_MAIN

// A fence.i abandoned in its D-cache clean leaves the walk stopped until a fence.i resumes it:
// the end runs one more fence.i, with interrupts off, checks smc_fn once more, prints the
// counts, checks them and flushes the D-cache (memory is compared with the model). The last
// entry may have come between the loop's store of the record and its store of the code: the
// end stores the recorded constant's code again before that fence.i.
finish:
  SMC_END_ENTRIES(3)
  lw t0, 0(s4)
  LI_A0_CODE(t1, t0)
  sw t1, 0(s3)
  fence.i
  CALL_CHECK(smc_fn, s4, 4)
  PRINT_COUNT(s_head, n_iter)
  PRINT_COUNT(s_ab, n_abandoned)
  PRINT_COUNT(s_rw, n_rewrites)
  PRINT_COUNT(s_ca, n_calls)
  PRINT_COUNT(s_st, n_stores)
  la a0, s_nl
  call ib_puts
  // The premise: enough fence.i attempts interrupted, each handler action run at least once,
  // enough rewrites of the loop through to the end of their fence.i
  AT_LEAST(n_abandoned, MIN_ABANDONED, 5)
  NONZERO(n_rewrites, 6)
  NONZERO(n_calls, 7)
  NONZERO(n_stores, 8)
  AT_LEAST(n_iter, MIN_ITER, 9)
  DC_FLUSH_ALL
  TEST_PASS

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i, the actions above.
  .balign 4
handler:
  SMC_SAVE
  sw ra, 24(sp)
  SMC_ENTRY(smc_fencei)
  BUMP(n_abandoned)
  SMC_DRAW
  // A quarter: rewrite smc_fn with 0x400 | n (never a constant of the loop's, 0 to 0x3FF)
  andi t0, t3, 3
  bnez t0, 4f
  H_REWRITE(t0, smc_fn, expected, n_rewrites)
4:
  // Half: call the neighbour in smc_fn's line
  andi t0, t3, 4
  beqz t0, 5f
  call smc_nb
  CHECK_EQ(a0, NB_VALUE, 10)
  BUMP(n_calls)
5:
  // A quarter: stores to three other lines of Memory
  andi t0, t3, 0x18
  bnez t0, 9f
  SMC_STORE_LINES
9:
  lw ra, 24(sp)
  SMC_RETURN

// smc_fn and its never-rewritten neighbour smc_nb share one 32-byte line of Memory, the first
// of .mem_text (0x8000_0000, the bench's +smc_line).
  SMC_FN_LINE
  .option pop
