// irq_entry_smc_cmd: self-modifying code in Memory across fence.i attempts abandoned by
// interrupts whose handlers run cache-control register jobs between the attempts (test bench
// test irq_entry, dv/env/ib_test_irq_entry.sv, kind 5: two requests of irq_i[0] a round at
// random phases; 60-cycle data memory). The loop is irq_entry_smc's: it calls smc_fn (one
// "li a0, k" in Memory), checks k against its record, stores a new "li a0, k" over it (a dirty
// D-cache line), runs fence.i and calls smc_fn again: the new k must come back (a stale fetch
// is also a model mismatch). The handler (ITCM), when it interrupted the fence.i (mepc at it),
// draws with a xorshift, each draw from its own bits: a D-cache job (none; a whole clean,
// waited for; a whole flush, left running, so that the fence.i executed next waits behind it
// and the next request may stop it with the load-store unit's abort; a whole clean then a
// whole invalidate, both waited for), an I-cache invalidate (none, waited for, or left
// running), a rewrite of smc_fn with a constant of its own (before or after the jobs), a call
// of smc_nb (smc_fn's line, never rewritten: the I-cache refills that line between two
// attempts) and stores to three other lines of Memory. Before it writes a command it waits
// until no cache job runs (STATUS), so no command answers err. The end prints the counts and
// fails unless 16 or more entries came at the fence.i, each action ran and 16 or more
// rewrites by the loop ran their fence.i to the end. Code = check number.
#include "irq_entry_smc.h"

#define ROUNDS 64

// Waits until no cache job runs (STATUS bits [2:0]). Uses t0, t1.
#define CACHE_IDLE                        \
  li t0, IB_CACHE_BASE;                   \
7:                                        \
  lw t1, 8(t0);                           \
  andi t1, t1, IB_CACHE_STATUS_RUNNING;   \
  bnez t1, 7b

// Starts the whole D-cache operation op and returns at once. Uses t0, t1.
#define DC_START(op)                      \
  li t0, IB_CACHE_BASE;                   \
  li t1, op;                              \
  sw t1, 0(t0)

// Starts the I-cache invalidate and returns at once. Uses t0, t1.
#define IC_START                          \
  li t0, IB_CACHE_BASE;                   \
  li t1, 1;                               \
  sw t1, 4(t0)

  .data
  .balign 4
count: .word 0
expected: .word 1
rnd: .word 0x2545F491
h_val: .word 0
n_abandoned: .word 0
n_clean: .word 0
n_flush: .word 0
n_inval: .word 0
n_ic_wait: .word 0
n_ic_run: .word 0
n_rewrites: .word 0
n_calls: .word 0
n_stores: .word 0
n_iter: .word 0

  .section .rodata
s_head: .string "irq_entry_smc_cmd: loop rounds 0x"
s_ab: .string ", entries at the fence.i 0x"
s_cl: .string ", clean 0x"
s_fl: .string ", flush left running 0x"
s_in: .string ", clean and invalidate 0x"
s_iw: .string ", I-cache invalidate 0x"
s_ir: .string ", I-cache invalidate left running 0x"
s_rw: .string ", rewrites 0x"
s_ca: .string ", calls 0x"
s_st: .string ", stores 0x"
s_nl: .string "\n"

  .text
  SMC_FN_MAIN

// The end: one more fence.i with interrupts off (a job a handler left running completes
// first), smc_fn checked once more, the counts printed and checked, the D-cache flushed
// (memory is compared with the model). The last entry may have come between the loop's store
// of the record and its store of the code: the end stores the recorded constant's code again
// before that fence.i.
finish:
  SMC_END_ENTRIES(3)
  lw t0, 0(s4)
  LI_A0_CODE(t1, t0)
  sw t1, 0(s3)
  fence.i
  CALL_CHECK(smc_fn, s4, 4)
  PRINT_COUNT(s_head, n_iter)
  PRINT_COUNT(s_ab, n_abandoned)
  PRINT_COUNT(s_cl, n_clean)
  PRINT_COUNT(s_fl, n_flush)
  PRINT_COUNT(s_in, n_inval)
  PRINT_COUNT(s_iw, n_ic_wait)
  PRINT_COUNT(s_ir, n_ic_run)
  PRINT_COUNT(s_rw, n_rewrites)
  PRINT_COUNT(s_ca, n_calls)
  PRINT_COUNT(s_st, n_stores)
  la a0, s_nl
  call ib_puts
  // The premise: enough fence.i attempts interrupted, each action run at least once, enough
  // rewrites of the loop through to the end of their fence.i
  AT_LEAST(n_abandoned, MIN_ABANDONED, 5)
  NONZERO(n_clean, 6)
  NONZERO(n_flush, 7)
  NONZERO(n_inval, 8)
  NONZERO(n_ic_wait, 9)
  NONZERO(n_ic_run, 10)
  NONZERO(n_rewrites, 11)
  NONZERO(n_calls, 12)
  NONZERO(n_stores, 13)
  AT_LEAST(n_iter, MIN_ITER, 14)
  DC_FLUSH_ALL
  TEST_PASS

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i, the actions above. t3 holds the draw; a rewrite makes smc_fn
// return 0x400 | n (never a constant of the loop's, 0 to 0x3FF).
  .balign 4
handler:
  SMC_SAVE
  sw ra, 24(sp)
  SMC_ENTRY(smc_fencei)
  BUMP(n_abandoned)
  SMC_DRAW
  // Bits [5:4] = 3: rewrite smc_fn before the jobs
  andi t0, t3, 0x30
  li t1, 0x30
  bne t0, t1, 2f
  H_REWRITE(t0, smc_fn, expected, n_rewrites)
2:
  // Bits [1:0]: the D-cache job
  andi t0, t3, 3
  beqz t0, 4f
  li t1, 1
  bne t0, t1, 3f
  CACHE_IDLE
  DC_WHOLE(IB_DC_OP_CLEAN)
  BUMP(n_clean)
  j 4f
3:
  li t1, 2
  bne t0, t1, 3f
  CACHE_IDLE
  DC_START(IB_DC_OP_FLUSH)
  BUMP(n_flush)
  j 4f
3:
  CACHE_IDLE
  DC_WHOLE(IB_DC_OP_CLEAN)
  DC_WHOLE(IB_DC_OP_INVAL)
  BUMP(n_inval)
4:
  // Bits [3:2]: the I-cache invalidate (2: waited for, 3: left running)
  srli t0, t3, 2
  andi t0, t0, 3
  li t1, 2
  bltu t0, t1, 5f
  bne t0, t1, 3f
  CACHE_IDLE
  IC_START
  CACHE_IDLE
  BUMP(n_ic_wait)
  j 5f
3:
  CACHE_IDLE
  IC_START
  BUMP(n_ic_run)
5:
  // Bits [5:4] = 1: rewrite smc_fn after the jobs
  andi t0, t3, 0x30
  li t1, 0x10
  bne t0, t1, 2f
  H_REWRITE(t0, smc_fn, expected, n_rewrites)
2:
  // Bit 6: call the neighbour in smc_fn's line
  andi t0, t3, 0x40
  beqz t0, 2f
  call smc_nb
  CHECK_EQ(a0, NB_VALUE, 15)
  BUMP(n_calls)
2:
  // Bit 7: stores to three other lines of Memory
  andi t0, t3, 0x80
  beqz t0, 9f
  SMC_STORE_LINES
9:
  lw ra, 24(sp)
  SMC_RETURN

// smc_fn and its never-rewritten neighbour smc_nb share one 32-byte line of Memory, the first
// of .mem_text (0x8000_0000, the bench's +smc_line).
  SMC_FN_LINE
  .option pop
