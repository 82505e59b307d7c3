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
#include "dcache_test.h"
#include "irq_entry.h"

#define ROUNDS 64
#define LINES 0x80080000
#define LI_A0 0x513
#define NB_VALUE 0x77
#define MIN_ABANDONED 16
#define MIN_ITER 16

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

// A fence.i abandoned in its D-cache clean leaves the walk stopped until a fence.i resumes it:
// the end runs one more fence.i, with interrupts off, checks smc_fn once more, prints the
// counts, checks them and flushes the D-cache (memory is compared with the model). The last
// entry may have come between the loop's store of the record and its store of the code: the
// end stores the recorded constant's code again before that fence.i.
finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, 2 * ROUNDS, 3)
  lw t0, 0(s4)
  slli t1, t0, 20
  ori t1, t1, LI_A0
  sw t1, 0(s3)
  fence.i
  call smc_fn
  lw t0, 0(s4)
  CHECK_REGS(a0, t0, 4)
  la a0, s_head
  call ib_puts
  la t0, n_iter
  lw a0, 0(t0)
  call ib_puthex
  la a0, s_ab
  call ib_puts
  la t0, n_abandoned
  lw a0, 0(t0)
  call ib_puthex
  la a0, s_rw
  call ib_puts
  la t0, n_rewrites
  lw a0, 0(t0)
  call ib_puthex
  la a0, s_ca
  call ib_puts
  la t0, n_calls
  lw a0, 0(t0)
  call ib_puthex
  la a0, s_st
  call ib_puts
  la t0, n_stores
  lw a0, 0(t0)
  call ib_puthex
  la a0, s_nl
  call ib_puts
  // The premise: enough fence.i attempts interrupted, each handler action run at least once,
  // enough rewrites of the loop through to the end of their fence.i
  la t0, n_abandoned
  lw t1, 0(t0)
  li t2, MIN_ABANDONED
  bgeu t1, t2, 1f
  li a0, 5
  j ib_fail
1:
  la t0, n_rewrites
  lw t1, 0(t0)
  bnez t1, 1f
  li a0, 6
  j ib_fail
1:
  la t0, n_calls
  lw t1, 0(t0)
  bnez t1, 1f
  li a0, 7
  j ib_fail
1:
  la t0, n_stores
  lw t1, 0(t0)
  bnez t1, 1f
  li a0, 8
  j ib_fail
1:
  la t0, n_iter
  lw t1, 0(t0)
  li t2, MIN_ITER
  bgeu t1, t2, 1f
  li a0, 9
  j ib_fail
1:
  DC_FLUSH_ALL
  TEST_PASS

// Increments the word at label. Uses t0, t1.
#define BUMP(label) \
  la t0, label;     \
  lw t1, 0(t0);     \
  addi t1, t1, 1;   \
  sw t1, 0(t0)

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i, the actions above.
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
  // A quarter: rewrite smc_fn with 0x400 | n (never a constant of the loop's, 0 to 0x3FF)
  andi t0, t3, 3
  bnez t0, 4f
  la t1, h_val
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  andi t0, t0, 0x3FF
  ori t0, t0, 0x400
  la t1, expected
  sw t0, 0(t1)
  slli t0, t0, 20
  ori t0, t0, LI_A0
  la t1, smc_fn
  sw t0, 0(t1)
  BUMP(n_rewrites)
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
