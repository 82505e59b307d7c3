// irq_entry_smc_sets: self-modifying code in lines of many cache sets across fence.i attempts
// abandoned by interrupts (test bench test irq_entry, dv/env/ib_test_irq_entry.sv, kind 5: two
// requests of irq_i[0] a round at random phases; 60-cycle data memory). FNS functions in Memory,
// one per 32-byte line, function j in the line of set STRIDE * j + j % STRIDE of both caches
// (they have the same set count and line size): one in every STRIDE sets, the first, the
// middle and the last set among them, spread so that walks stopped anywhere have rewritten
// lines just before and after the set they stopped at. Each returns a constant (one
// "li a0, k" at the line's start); the line also holds nb_j ("li a0, NB_VALUE", never
// rewritten). Round n of the loop stores a new constant into every GROUPS-th function (through
// the D-cache: new code in dirty lines spread over the sets), runs fence.i and calls every
// function: each must return its constant (Zifencei; the model fetches what was stored, so a
// stale fetch is also a model mismatch). The handler (ITCM), when it interrupted the fence.i
// (mepc at it): calls nb_0 and nb_j1 (I-cache refills between attempts, into sets the
// invalidate may have passed), then rewrites f_j1 (a D-cache hit: the line was written before
// or refilled by a handler); on a quarter of them it also stores to WAYS other lines of Memory
// in the set of f_j2 (dirty lines in a set the clean may have passed; they evict f_j2's line)
// and then rewrites f_j2 (a miss: the refill installs the line with the merged store); j1 and
// j2 drawn with a xorshift. So a resumed clean that misses a dirtied set, or a resumed
// invalidate that misses a refilled set or skips one, leaves a stale fetch. No fetch of a
// rewritten word happens between its store and the fence.i's retirement. The end prints the
// counts and fails unless 16 or more entries came at the fence.i, the eviction ran and 16 or
// more rounds of the loop ran their fence.i to the end. Code = check number.
#include "irq_entry_smc.h"

#ifdef IB_CFG_CHANNEL
#define SETS 64
#define WAYS 2
#else
#define SETS 256
#define WAYS 4
#endif
#define FNS 32
#define GROUPS 4
#define STRIDE (SETS / FNS)
#define WAY_BYTES (SETS * 32)
#define ROUNDS 256

  .data
  .balign 4
count: .word 0
rnd: .word 0x2545F491
h_val: .word 0
n_abandoned: .word 0
n_evicts: .word 0
n_iter: .word 0
// The constant each function returns now
expected:
  .set fj, 0
  .rept FNS
  .word fj
  .set fj, fj + 1
  .endr

  .section .rodata
  .balign 4
// The address of each function
fn_tab:
  .set fj, 0
  .rept FNS
  .word sets_fn_base + (STRIDE * fj + (fj % STRIDE)) * 32
  .set fj, fj + 1
  .endr
s_head: .string "irq_entry_smc_sets: loop rounds 0x"
s_ab: .string ", entries at the fence.i 0x"
s_ev: .string ", evictions 0x"
s_nl: .string "\n"

  .text
  .globl main
main:
  la s3, fn_tab
  la s4, expected
  li s2, 0
  call check_all
  ENTRY_IRQ_SETUP(handler)
  ENTRY_START(ENTRY_KIND_FENCEI, ROUNDS)
// Round n rewrites the functions j = n % GROUPS + GROUPS * k (k = 0 to FNS / GROUPS - 1): every
// GROUPS-th function, spread over the cache, all of them every GROUPS rounds.
loop:
  addi s2, s2, 1
  andi s5, s2, GROUPS - 1
1:
  // expected[j] = ((n & 0x1F) << 5) | j, never the previous one nor a handler's (0x400 set)
  andi t0, s2, 0x1F
  slli t0, t0, 5
  or t0, t0, s5
  slli t1, s5, 2
  add t2, s4, t1
  sw t0, 0(t2)
  add t2, s3, t1
  lw t2, 0(t2)
  LI_A0_CODE(t0, t0)
  sw t0, 0(t2)
  addi s5, s5, GROUPS
  li t0, FNS
  bltu s5, t0, 1b
  .globl sets_fencei
sets_fencei:
  fence.i
  call check_all
  BUMP(n_iter)
  j loop

// Calls every function and checks its constant (code 2). Uses t0-t2, t6, a0.
check_all:
  addi sp, sp, -8
  sw ra, 0(sp)
  sw s5, 4(sp)
  li s5, 0
1:
  slli t1, s5, 2
  add t2, s3, t1
  lw t2, 0(t2)
  jalr t2
  slli t1, s5, 2
  add t2, s4, t1
  lw t0, 0(t2)
  CHECK_REGS(a0, t0, 2)
  addi s5, s5, 1
  li t0, FNS
  bne s5, t0, 1b
  lw s5, 4(sp)
  lw ra, 0(sp)
  addi sp, sp, 8
  ret

// A fence.i abandoned in its D-cache clean leaves the walk stopped until a fence.i resumes it:
// the end runs one more fence.i, with interrupts off, checks every function once more, prints
// the counts, checks them and flushes the D-cache (memory is compared with the model). The
// last entry may have come between the loop's store of a record and its store of the code:
// the end stores every recorded constant's code again before that fence.i.
finish:
  SMC_END_ENTRIES(3)
  li s5, 0
1:
  slli t1, s5, 2
  add t2, s4, t1
  lw t0, 0(t2)
  add t2, s3, t1
  lw t2, 0(t2)
  LI_A0_CODE(t0, t0)
  sw t0, 0(t2)
  addi s5, s5, 1
  li t0, FNS
  bne s5, t0, 1b
  fence.i
  call check_all
  PRINT_COUNT(s_head, n_iter)
  PRINT_COUNT(s_ab, n_abandoned)
  PRINT_COUNT(s_ev, n_evicts)
  la a0, s_nl
  call ib_puts
  AT_LEAST(n_abandoned, MIN_ABANDONED, 5)
  NONZERO(n_evicts, 7)
  AT_LEAST(n_iter, MIN_ITER, 9)
  DC_FLUSH_ALL
  TEST_PASS

// Rewrites the function at t1 (index * 4 in a1) with the next handler constant 0x400 | n and
// records it. Uses t0, t2.
#define HANDLER_REWRITE   \
  NEXT_H_CONST(t2, t0);   \
  la t0, expected;        \
  add t0, t0, a1;         \
  sw t2, 0(t0);           \
  LI_A0_CODE(t2, t2);     \
  sw t2, 0(t1)

// The controller handler of source 0 (ITCM): counts the entry (the last one returns to
// finish); at the fence.i, the actions above.
  .balign 4
handler:
  SMC_SAVE
  sw a1, 24(sp)
  sw ra, 28(sp)
  SMC_ENTRY(sets_fencei)
  BUMP(n_abandoned)
  SMC_DRAW
  // Refill set 0's line: nb_0
  la t0, sets_fn_base + 8
  jalr t0
  CHECK_EQ(a0, NB_VALUE, 10)
  // f_j1: refill its line through nb_j1, then rewrite it (a hit)
  srli a1, t3, 8
  andi a1, a1, FNS - 1
  slli a1, a1, 2
  la t0, fn_tab
  add t0, t0, a1
  lw t1, 0(t0)
  addi t0, t1, 8
  jalr t0
  CHECK_EQ(a0, NB_VALUE, 11)
  HANDLER_REWRITE
  // A quarter: WAYS stores to other lines of f_j2's set, then rewrite f_j2 (a miss)
  andi t0, t3, 0x30
  bnez t0, 9f
  srli a1, t3, 16
  andi a1, a1, FNS - 1
  slli a1, a1, 2
  la t0, fn_tab
  add t0, t0, a1
  lw t1, 0(t0)
  li t0, WAY_BYTES - 1
  and t0, t1, t0
  li t2, LINES
  add t0, t0, t2
  li t2, WAY_BYTES
  .rept WAYS
  sw t3, 0(t0)
  add t0, t0, t2
  .endr
  HANDLER_REWRITE
  BUMP(n_evicts)
9:
  lw ra, 28(sp)
  lw a1, 24(sp)
  SMC_RETURN

// The functions, at the Memory base (way-aligned: the line of function j is in set
// STRIDE * j + j % STRIDE); the bench's +smc_line names the first.
  SMC_MEM_TEXT
  .globl sets_fn_base
sets_fn_base:
  .set fj, 0
  .rept FNS
  .org (STRIDE * fj + (fj % STRIDE)) * 32
  li a0, fj
  ret
  li a0, NB_VALUE
  ret
  .set fj, fj + 1
  .endr
  .option pop
