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
#include "dcache_test.h"
#include "irq_entry.h"

#define ROUNDS 64
#define LINES 0x80080000
#define LI_A0 0x513
#define NB_VALUE 0x77
#define MIN_ABANDONED 16
#define MIN_ITER 16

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

// Increments the word at label. Uses t0, t1.
#define BUMP(label) \
  la t0, label;     \
  lw t1, 0(t0);     \
  addi t1, t1, 1;   \
  sw t1, 0(t0)

// Fails with code when the word at label is zero. Uses t0, t1.
#define NONZERO(label, code) \
  la t0, label;              \
  lw t1, 0(t0);              \
  bnez t1, 6f;               \
  li a0, code;               \
  j ib_fail;                 \
6:

// Prints ", <text>0x<word at label>". Uses a0 and the caller-saved registers.
#define PRINT_COUNT(text, label) \
  la a0, text;                   \
  call ib_puts;                  \
  la t0, label;                  \
  lw a0, 0(t0);                  \
  call ib_puthex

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
  .globl main
main:
  la s3, smc_fn
  la s4, expected
  li s2, 0
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND_FENCEI, ROUNDS)
loop:
  call smc_fn
  lw t0, 0(s4)
  CHECK_REGS(a0, t0, 1)
  addi s2, s2, 1
  andi t0, s2, 0x3FF
  sw t0, 0(s4)
  slli t1, t0, 20
  ori t1, t1, LI_A0
  sw t1, 0(s3)
  .globl smc_fencei
smc_fencei:
  fence.i
  call smc_fn
  lw t0, 0(s4)
  CHECK_REGS(a0, t0, 2)
  la t0, n_iter
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  j loop

// The end: one more fence.i with interrupts off (a job a handler left running completes
// first), smc_fn checked once more, the counts printed and checked, the D-cache flushed
// (memory is compared with the model).
finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, 2 * ROUNDS, 3)
  fence.i
  call smc_fn
  lw t0, 0(s4)
  CHECK_REGS(a0, t0, 4)
  la a0, s_head
  call ib_puts
  la t0, n_iter
  lw a0, 0(t0)
  call ib_puthex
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
  la t0, n_abandoned
  lw t1, 0(t0)
  li t2, MIN_ABANDONED
  bgeu t1, t2, 1f
  li a0, 5
  j ib_fail
1:
  NONZERO(n_clean, 6)
  NONZERO(n_flush, 7)
  NONZERO(n_inval, 8)
  NONZERO(n_ic_wait, 9)
  NONZERO(n_ic_run, 10)
  NONZERO(n_rewrites, 11)
  NONZERO(n_calls, 12)
  NONZERO(n_stores, 13)
  la t0, n_iter
  lw t1, 0(t0)
  li t2, MIN_ITER
  bgeu t1, t2, 1f
  li a0, 14
  j ib_fail
1:
  DC_FLUSH_ALL
  TEST_PASS

// A quarter of the handler's rewrites: smc_fn returns 0x400 | n (never a constant of the
// loop's, 0 to 0x3FF), recorded in expected. Uses t0, t1.
#define REWRITE           \
  la t1, h_val;           \
  lw t0, 0(t1);           \
  addi t0, t0, 1;         \
  sw t0, 0(t1);           \
  andi t0, t0, 0x3FF;     \
  ori t0, t0, 0x400;      \
  la t1, expected;        \
  sw t0, 0(t1);           \
  slli t0, t0, 20;        \
  ori t0, t0, LI_A0;      \
  la t1, smc_fn;          \
  sw t0, 0(t1);           \
  BUMP(n_rewrites)

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i, the actions above. t3 holds the draw.
  .balign 4
handler:
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  sw t6, 16(sp)
  sw a0, 20(sp)
  sw ra, 24(sp)
  la t1, count
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  addi t0, t0, -(2 * ROUNDS)
  bnez t0, 1f
  la t0, finish
  csrw mepc, t0
  j 9f
1:
  csrr t0, mepc
  la t1, smc_fencei
  bne t0, t1, 9f
  BUMP(n_abandoned)
  // xorshift32 draw
  la t1, rnd
  lw t0, 0(t1)
  slli t2, t0, 13
  xor t0, t0, t2
  srli t2, t0, 17
  xor t0, t0, t2
  slli t2, t0, 5
  xor t0, t0, t2
  sw t0, 0(t1)
  mv t3, t0
  // Bits [5:4] = 3: rewrite smc_fn before the jobs
  andi t0, t3, 0x30
  li t1, 0x30
  bne t0, t1, 2f
  REWRITE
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
  REWRITE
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
  li t0, LINES
  sw t3, 0(t0)
  sw t3, 64(t0)
  sw t3, 128(t0)
  BUMP(n_stores)
9:
  lw ra, 24(sp)
  lw a0, 20(sp)
  lw t6, 16(sp)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 32
  mret

// smc_fn and its never-rewritten neighbour smc_nb share one 32-byte line of Memory, the first
// of .mem_text (0x8000_0000, the bench's +smc_line).
  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 32
  .globl smc_fn
smc_fn:
  li a0, 1
  ret
  .globl smc_nb
smc_nb:
  li a0, NB_VALUE
  ret
  .option pop
