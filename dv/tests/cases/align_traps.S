// align_traps: misaligned loads and stores trap precisely (load 4, store 6, mtval = address)
// and the trap hook skips the instruction. Word loads at +1, +2, +3, halfword loads at +1, +3,
// word and halfword stores at every misaligned offset, a compressed misaligned load (the hook
// skips 2 bytes), a misaligned load in the younger slot (the older instruction retires) and in
// the older slot (the younger runs after the return), and a misaligned store in the younger
// slot. A fence before each younger-slot pair issues alone, so that the two instructions
// after it form a pair; the symbols ib_trap_slot<s>_* make the test bench check that each of
// these instructions trapped in the slot it names. A trapping load leaves its destination
// unchanged and a trapping store leaves memory unchanged. The hook checks cause and address
// (codes 100, 101); the test checks the trap count and the values (code = check number).
#include "ib_test.h"

  .section .bss
  .align 3
al_buf:
  .skip 16
al_expect:
  .skip 12                  // cause, address, trap count

// The next access must trap with cause at address base + off.
#define EXPECT(cause, base, off) \
  la t0, al_expect;             \
  li t1, cause;                 \
  sw t1, 0(t0);                 \
  addi t1, base, off;           \
  sw t1, 4(t0)

#define COUNT_IS(n, code) TRAP_COUNT_IS(al_expect, n, code)

#define LOAD_TRAP(op, off, n, code)           \
  EXPECT(IB_EXC_LOAD_MISALIGNED, s1, off);    \
  li a3, 0x5e5e5e5e;                          \
  op a3, off(s1);                             \
  CHECK_EQ(a3, 0x5e5e5e5e, code)              \
  COUNT_IS(n, code + 1)

#define STORE_TRAP(op, off, n, code)          \
  EXPECT(IB_EXC_STORE_MISALIGNED, s1, off);   \
  li a3, -1;                                  \
  op a3, off(s1);                             \
  lw a4, 0(s1);                               \
  lw a5, 4(s1);                               \
  CHECK_EQ(a4, 0x03020100, code)              \
  CHECK_EQ(a5, 0x07060504, code + 1)          \
  COUNT_IS(n, code + 2)

  .text
  .globl main
main:
  SET_TRAP_HOOK(align_hook)
  la s1, al_buf
  li t0, 0x03020100
  sw t0, 0(s1)
  li t0, 0x07060504
  sw t0, 4(s1)

  LOAD_TRAP(lw, 1, 1, 1)
  LOAD_TRAP(lw, 2, 2, 3)
  LOAD_TRAP(lw, 3, 3, 5)
  LOAD_TRAP(lh, 1, 4, 7)
  LOAD_TRAP(lh, 3, 5, 9)
  LOAD_TRAP(lhu, 1, 6, 11)
  LOAD_TRAP(lhu, 5, 7, 13)
  STORE_TRAP(sw, 1, 8, 15)
  STORE_TRAP(sw, 2, 9, 18)
  STORE_TRAP(sw, 3, 10, 21)
  STORE_TRAP(sh, 1, 11, 24)
  STORE_TRAP(sh, 3, 12, 27)

  // Aligned halfword and byte accesses do not trap
  lh a3, 2(s1)
  lbu a4, 3(s1)
  CHECK_EQ(a3, 0x0302, 30)
  CHECK_EQ(a4, 0x03, 31)
  COUNT_IS(12, 32)

  // Compressed misaligned load: the hook skips 2 bytes
  addi a5, s1, 2
  EXPECT(IB_EXC_LOAD_MISALIGNED, a5, 0)
  li a4, 77
  c.lw a4, 0(a5)
  CHECK_EQ(a4, 77, 33)
  COUNT_IS(13, 34)

  // Misaligned load in the younger slot: the older instruction retires
  EXPECT(IB_EXC_LOAD_MISALIGNED, s1, 1)
  li a4, 0
  li a6, 0
  fence                     // issues alone: the next two instructions form a pair
  addi a4, zero, 5
ib_trap_slot1_align_load:
  lw a6, 1(s1)
  CHECK_EQ(a4, 5, 35)
  CHECK_EQ(a6, 0, 36)
  // Misaligned load in the older slot: the younger runs after the return
  EXPECT(IB_EXC_LOAD_MISALIGNED, s1, 3)
  li a4, 0
  fence
ib_trap_slot0_align_load:
  lw a6, 3(s1)
  addi a4, zero, 6
  CHECK_EQ(a4, 6, 37)
  COUNT_IS(15, 38)

  // Misaligned store in the younger slot: the older instruction retires, memory is unchanged
  EXPECT(IB_EXC_STORE_MISALIGNED, s1, 2)
  li a4, 0
  li a5, -1
  fence                     // issues alone: the next two instructions form a pair
  addi a4, zero, 7
ib_trap_slot1_align_store:
  sw a5, 2(s1)
  lw a6, 0(s1)
  CHECK_EQ(a4, 7, 40)
  CHECK_EQ(a6, 0x03020100, 41)
  COUNT_IS(16, 42)

  // Misaligned store in a loop
  li s2, 5
1:
  EXPECT(IB_EXC_STORE_MISALIGNED, s1, 6)
  sw s2, 6(s1)
  addi s2, s2, -1
  bnez s2, 1b
  COUNT_IS(21, 39)
  TEST_PASS

// Trap hook: checks cause and address, counts, resumes after the instruction (its length read
// through the ITCM data port).
align_hook:
  TRAP_HOOK(al_expect, a2)
