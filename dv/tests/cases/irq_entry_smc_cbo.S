// irq_entry_smc_cbo: self-modifying code in two lines of Memory across fence.i attempts
// abandoned by interrupts whose handlers run from cacheable Memory and run cbo.* on the
// rewritten lines (test bench test irq_entry, dv/env/ib_test_irq_entry.sv, kind 5: two
// requests of irq_i[0] a round at random phases; 60-cycle data memory). smc_fn (with smc_nb,
// never rewritten, in the first line of .mem_text, the bench's +smc_line) and smc_fn2 (in a
// line of another set) each return a constant (one "li a0, k"). The loop calls both and checks
// them against its records, stores a new "li a0, k" over each (dirty D-cache lines), runs
// fence.i and calls both again: the new constants must come back (a stale fetch is also a
// model mismatch). The handler's first instructions are in ITCM; when it interrupted the
// fence.i (mepc at it) it calls h_body, which is in Memory: the I-cache refills its lines
// between the attempts. h_body draws with a xorshift, each draw from its own bits: a cbo on
// smc_fn's line (none, cbo.clean, cbo.flush, or cbo.clean then cbo.inval), a rewrite of
// smc_fn (before or after that cbo) and of smc_fn2 with constants of its own, cbo.flush of
// smc_fn2's line, a call of smc_nb, and calls of eight functions in lines of eight other sets
// (more refills between the attempts). cbo.inval only follows a cbo.clean of the same line, so
// no store is dropped. The end prints the counts and fails unless 16 or more entries came at
// the fence.i, each action ran and 16 or more rewrites by the loop ran their fence.i to the
// end. Code = check number.
#include "irq_entry_smc.h"

#define ROUNDS 64

// CHECK_EQ for code in Memory, out of a jal's reach of ib_fail (ITCM). Uses t6.
#define FAR_CHECK_EQ(reg, value, code) \
  li t6, value;                        \
  beq reg, t6, 8f;                     \
  li a0, code;                         \
  la t6, ib_fail;                      \
  jr t6;                               \
8:

  .data
  .balign 4
count: .word 0
expected: .word 1
expected2: .word 2
rnd: .word 0x2545F491
h_val: .word 0
n_abandoned: .word 0
n_clean: .word 0
n_flush: .word 0
n_inval: .word 0
n_rewrites: .word 0
n_rewrites2: .word 0
n_flush2: .word 0
n_calls: .word 0
n_ladder: .word 0
n_iter: .word 0

  .section .rodata
s_head: .string "irq_entry_smc_cbo: loop rounds 0x"
s_ab: .string ", entries at the fence.i 0x"
s_cl: .string ", cbo.clean 0x"
s_fl: .string ", cbo.flush 0x"
s_in: .string ", cbo.clean and cbo.inval 0x"
s_rw: .string ", rewrites 0x"
s_r2: .string ", rewrites of smc_fn2 0x"
s_f2: .string ", cbo.flush of smc_fn2 0x"
s_ca: .string ", calls 0x"
s_la: .string ", calls of the eight 0x"
s_nl: .string "\n"

  .text
  .globl main
main:
  la s3, smc_fn
  la s4, expected
  la s5, expected2
  li s2, 0
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND_FENCEI, ROUNDS)
loop:
  CALL_CHECK(smc_fn, s4, 1)
  CALL_CHECK(smc_fn2, s5, 2)
  addi s2, s2, 1
  andi t2, s2, 0x1FF
  WRITE_LI(t2, smc_fn, expected)
  ori t2, t2, 0x200
  WRITE_LI(t2, smc_fn2, expected2)
  .globl smc_fencei
smc_fencei:
  fence.i
  CALL_CHECK(smc_fn, s4, 3)
  CALL_CHECK(smc_fn2, s5, 4)
  BUMP(n_iter)
  j loop

// The end: one more fence.i with interrupts off, both functions checked once more, the counts
// printed and checked, the D-cache flushed (memory is compared with the model). The last entry
// may have come between the loop's store of a record and its store of the code: the end
// stores both recorded constants' code again before that fence.i.
finish:
  SMC_END_ENTRIES(5)
  lw t0, 0(s4)
  LI_A0_CODE(t1, t0)
  sw t1, 0(s3)
  lw t0, 0(s5)
  LI_A0_CODE(t1, t0)
  la t2, smc_fn2
  sw t1, 0(t2)
  fence.i
  CALL_CHECK(smc_fn, s4, 6)
  CALL_CHECK(smc_fn2, s5, 7)
  PRINT_COUNT(s_head, n_iter)
  PRINT_COUNT(s_ab, n_abandoned)
  PRINT_COUNT(s_cl, n_clean)
  PRINT_COUNT(s_fl, n_flush)
  PRINT_COUNT(s_in, n_inval)
  PRINT_COUNT(s_rw, n_rewrites)
  PRINT_COUNT(s_r2, n_rewrites2)
  PRINT_COUNT(s_f2, n_flush2)
  PRINT_COUNT(s_ca, n_calls)
  PRINT_COUNT(s_la, n_ladder)
  la a0, s_nl
  call ib_puts
  // The premise: enough fence.i attempts interrupted, each action run at least once, enough
  // rewrites of the loop through to the end of their fence.i
  AT_LEAST(n_abandoned, MIN_ABANDONED, 8)
  NONZERO(n_clean, 9)
  NONZERO(n_flush, 10)
  NONZERO(n_inval, 11)
  NONZERO(n_rewrites, 12)
  NONZERO(n_rewrites2, 13)
  NONZERO(n_flush2, 14)
  NONZERO(n_calls, 15)
  NONZERO(n_ladder, 16)
  AT_LEAST(n_iter, MIN_ITER, 17)
  DC_FLUSH_ALL
  TEST_PASS

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i it calls h_body (Memory).
  .balign 4
handler:
  SMC_SAVE
  sw ra, 24(sp)
  SMC_ENTRY(smc_fencei)
  call h_body
9:
  lw ra, 24(sp)
  SMC_RETURN

// smc_fn and its never-rewritten neighbour smc_nb share one 32-byte line of Memory, the first
// of .mem_text (0x8000_0000, the bench's +smc_line). smc_fn2 and the eight functions each have
// a line of their own, 256 bytes apart (eight sets apart); h_body follows them.
  SMC_FN_LINE
  .balign 256
  .globl smc_fn2
smc_fn2:
  li a0, 2
  ret
  .balign 256
ladder_0:
  li a0, 0
  ret
  .balign 256
ladder_1:
  li a0, 1
  ret
  .balign 256
ladder_2:
  li a0, 2
  ret
  .balign 256
ladder_3:
  li a0, 3
  ret
  .balign 256
ladder_4:
  li a0, 4
  ret
  .balign 256
ladder_5:
  li a0, 5
  ret
  .balign 256
ladder_6:
  li a0, 6
  ret
  .balign 256
ladder_7:
  li a0, 7
  ret
  .option pop

// The body of the handler at the fence.i, in cacheable Memory (its lines are refilled between
// the attempts). Uses t0 to t3, t6, a0; saves ra. t3 holds the draw; a rewrite makes its
// function return 0x400 | n (never a constant of the loop's: 0 to 0x1FF for smc_fn, 0x200 to
// 0x3FF for smc_fn2).
  .balign 256
h_body:
  addi sp, sp, -16
  sw ra, 0(sp)
  BUMP(n_abandoned)
  SMC_DRAW
  // Bits [3:2] = 3: rewrite smc_fn before the cbo
  andi t0, t3, 0xC
  li t1, 0xC
  bne t0, t1, 2f
  H_REWRITE(t2, smc_fn, expected, n_rewrites)
2:
  // Bits [1:0]: the cbo on smc_fn's line
  la t2, smc_fn
  andi t0, t3, 3
  beqz t0, 4f
  li t1, 1
  bne t0, t1, 3f
  cbo.clean (t2)
  BUMP(n_clean)
  j 4f
3:
  li t1, 2
  bne t0, t1, 3f
  cbo.flush (t2)
  BUMP(n_flush)
  j 4f
3:
  cbo.clean (t2)
  cbo.inval (t2)
  BUMP(n_inval)
4:
  // Bits [3:2] = 1: rewrite smc_fn after the cbo
  andi t0, t3, 0xC
  li t1, 0x4
  bne t0, t1, 2f
  H_REWRITE(t2, smc_fn, expected, n_rewrites)
2:
  // Bit 4: rewrite smc_fn2
  andi t0, t3, 0x10
  beqz t0, 2f
  H_REWRITE(t2, smc_fn2, expected2, n_rewrites2)
2:
  // Bit 5: cbo.flush of smc_fn2's line
  andi t0, t3, 0x20
  beqz t0, 2f
  la t2, smc_fn2
  cbo.flush (t2)
  BUMP(n_flush2)
2:
  // Bit 6: call the neighbour in smc_fn's line
  andi t0, t3, 0x40
  beqz t0, 2f
  call smc_nb
  FAR_CHECK_EQ(a0, NB_VALUE, 18)
  BUMP(n_calls)
2:
  // Bit 7: call the eight functions of other sets
  andi t0, t3, 0x80
  beqz t0, 2f
  call ladder_0
  call ladder_1
  call ladder_2
  call ladder_3
  call ladder_4
  call ladder_5
  call ladder_6
  call ladder_7
  FAR_CHECK_EQ(a0, 7, 19)
  BUMP(n_ladder)
2:
  lw ra, 0(sp)
  addi sp, sp, 16
  ret
