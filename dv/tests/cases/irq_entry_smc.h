// irq_entry_smc.h: the code that the self-modifying-code entry programs (irq_entry_smc*.S)
// share, run by the test bench test irq_entry (dv/env/ib_test_irq_entry.sv, kind 5). Each
// program stores new code ("li a0, k") over functions in Memory in a loop around fence.i; its
// controller handler of source 0 (ITCM) counts its entries in the word count (entry number
// 2 * ROUNDS returns to the program's finish) and, when it interrupted the loop's fence.i,
// draws with a xorshift which actions it takes before the next attempt. The program defines
// ROUNDS, the labels handler and finish, and the words that the macros it uses name (count,
// rnd, h_val, n_iter, the records and counters); SMC_FN_LINE defines smc_fn and smc_nb.
#ifndef IRQ_ENTRY_SMC_H
#define IRQ_ENTRY_SMC_H

#include "dcache_test.h"
#include "irq_entry.h"

// "li a0, k" is this word with k in bits [31:20]
#define LI_A0 0x513
// The constant of the functions that are never rewritten
#define NB_VALUE 0x77
// Lines of Memory away from the functions that handlers store to (way-aligned: an offset in a
// way names a set)
#define LINES 0x80080000
// The end's premises: entries at the fence.i, and rounds of the loop through their fence.i
#define MIN_ABANDONED 16
#define MIN_ITER 16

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

// Fails with code when the word at label is below min (unsigned). Uses t0 to t2.
#define AT_LEAST(label, min, code) \
  la t0, label;                    \
  lw t1, 0(t0);                    \
  li t2, min;                      \
  bgeu t1, t2, 6f;                 \
  li a0, code;                     \
  j ib_fail;                       \
6:

// Prints the string at text, then the word at label in hex. Uses a0 and the caller-saved
// registers.
#define PRINT_COUNT(text, label) \
  la a0, text;                   \
  call ib_puts;                  \
  la t0, label;                  \
  lw a0, 0(t0);                  \
  call ib_puthex

// The word of "li a0, k" for k (0 to 0x7FF) in src, into dst.
#define LI_A0_CODE(dst, src) \
  slli dst, src, 20;         \
  ori dst, dst, LI_A0

// Records the constant in value_reg at rec, then stores its "li a0" over the function at fn
// (an entry between the two stores finds the new record with the old code). Uses t0, t1
// (value_reg may be t0).
#define WRITE_LI(value_reg, fn, rec) \
  la t1, rec;                        \
  sw value_reg, 0(t1);               \
  LI_A0_CODE(t0, value_reg);         \
  la t1, fn;                         \
  sw t0, 0(t1)

// The next handler constant into reg: 0x400 | n, n counted in h_val (10 bits), never one of
// the loops' constants (0 to 0x3FF). Uses tmp.
#define NEXT_H_CONST(reg, tmp) \
  la tmp, h_val;               \
  lw reg, 0(tmp);              \
  addi reg, reg, 1;            \
  sw reg, 0(tmp);              \
  andi reg, reg, 0x3FF;        \
  ori reg, reg, 0x400

// A handler's rewrite: the function at fn returns the next handler constant (made in reg),
// recorded at rec; counted in the word at counter. Uses t0, t1 and reg.
#define H_REWRITE(reg, fn, rec, counter) \
  NEXT_H_CONST(reg, t1);                 \
  WRITE_LI(reg, fn, rec);                \
  BUMP(counter)

// Calls fn and fails with code unless it returns the word at rec_reg. Uses t0.
#define CALL_CHECK(fn, rec_reg, code) \
  call fn;                            \
  lw t0, 0(rec_reg);                  \
  CHECK_REGS(a0, t0, code)

// The handler's xorshift32 draw: the next state of the word rnd, stored back and left in t3.
// Uses t0 to t2.
#define SMC_DRAW     \
  la t1, rnd;        \
  lw t0, 0(t1);      \
  slli t2, t0, 13;   \
  xor t0, t0, t2;    \
  srli t2, t0, 17;   \
  xor t0, t0, t2;    \
  slli t2, t0, 5;    \
  xor t0, t0, t2;    \
  sw t0, 0(t1);      \
  mv t3, t0

// Opens the handler's 32-byte frame with the registers that its actions and the CHECK macros
// use: t0 to t3, t6 and a0 at 0 to 20 (sp); the handler saves ra (and a1) above them.
#define SMC_SAVE      \
  addi sp, sp, -32;   \
  sw t0, 0(sp);       \
  sw t1, 4(sp);       \
  sw t2, 8(sp);       \
  sw t3, 12(sp);      \
  sw t6, 16(sp);      \
  sw a0, 20(sp)

// Restores what SMC_SAVE saved, closes the frame and returns from the handler.
#define SMC_RETURN    \
  lw a0, 20(sp);      \
  lw t6, 16(sp);      \
  lw t3, 12(sp);      \
  lw t2, 8(sp);       \
  lw t1, 4(sp);       \
  lw t0, 0(sp);       \
  addi sp, sp, 32;    \
  mret

// Counts the entry in count. Entry number 2 * ROUNDS (the last: two requests a round) returns
// to finish; it and an entry whose mepc is not fencei go on at the handler's label 9 (its
// return); an entry at fencei falls through. Uses t0, t1.
#define SMC_ENTRY(fencei)         \
  la t1, count;                   \
  lw t0, 0(t1);                   \
  addi t0, t0, 1;                 \
  sw t0, 0(t1);                   \
  addi t0, t0, -(2 * ROUNDS);     \
  bnez t0, 1f;                    \
  la t0, finish;                  \
  csrw mepc, t0;                  \
  j 9f;                           \
1:                                \
  csrr t0, mepc;                  \
  la t1, fencei;                  \
  bne t0, t1, 9f

// The end's first check, with interrupts off: the handler counted 2 * ROUNDS entries. Uses
// t0, t1, t6.
#define SMC_END_ENTRIES(code)        \
  csrci mstatus, IB_MSTATUS_MIE;     \
  la t0, count;                      \
  lw t1, 0(t0);                      \
  CHECK_EQ(t1, 2 * ROUNDS, code)

// main and the loop of the programs with one rewritten function (s2 counts the rounds, s3 =
// smc_fn, s4 = expected): call smc_fn and check its constant (code 1), record the round's
// constant (0 to 0x3FF) and store its code over smc_fn (through the D-cache: the new code sits
// in a dirty line), run fence.i at smc_fencei, call smc_fn again (code 2: the new constant
// must come back), count the round in n_iter.
#define SMC_FN_MAIN                        \
  .globl main;                             \
main:                                      \
  la s3, smc_fn;                           \
  la s4, expected;                         \
  li s2, 0;                                \
  ENTRY_IRQ_SETUP(handler);                \
  ENTRY_START(ENTRY_KIND_FENCEI, ROUNDS);  \
loop:                                      \
  CALL_CHECK(smc_fn, s4, 1);               \
  addi s2, s2, 1;                          \
  andi t0, s2, 0x3FF;                      \
  sw t0, 0(s4);                            \
  LI_A0_CODE(t1, t0);                      \
  sw t1, 0(s3);                            \
  .globl smc_fencei;                       \
smc_fencei:                                \
  fence.i;                                 \
  CALL_CHECK(smc_fn, s4, 2);               \
  BUMP(n_iter);                            \
  j loop

// Stores the draw (t3) to three lines of Memory at LINES (dirty lines that the next attempt's
// clean writes back), counted in n_stores. Uses t0, t1.
#define SMC_STORE_LINES \
  li t0, LINES;         \
  sw t3, 0(t0);         \
  sw t3, 64(t0);        \
  sw t3, 128(t0);       \
  BUMP(n_stores)

// Opens .mem_text, which starts at the Memory base (0x8000_0000), for functions whose words
// stores rewrite: no compressed code, no relaxation, from a line boundary. The program closes
// it with .option pop.
#define SMC_MEM_TEXT                   \
  .section .mem_text, "ax", @progbits; \
  .option push;                        \
  .option norvc;                       \
  .option norelax;                     \
  .balign 32

// smc_fn (the constant 1 until the first rewrite) and its never-rewritten neighbour smc_nb in
// one 32-byte line, the first of .mem_text (0x8000_0000, the bench's +smc_line).
#define SMC_FN_LINE    \
  SMC_MEM_TEXT;        \
  .globl smc_fn;       \
smc_fn:                \
  li a0, 1;            \
  ret;                 \
  .globl smc_nb;       \
smc_nb:                \
  li a0, NB_VALUE;     \
  ret

#endif  // IRQ_ENTRY_SMC_H
