// pmp_trap_slots.S: PMP faults in each retire slot, in U-mode. The symbols ib_trap_slot<s>_*
// make the test bench check that each of these instructions trapped in the slot it names (a
// fence before each pair issues alone, so that the two instructions after it form a pair).
// Regions: 0 NA4 over no_word (no permission), 1 NA4 over ro_word (R), 2 NA4 over the word
// at nox_a (no X), 3 NAPOT R, W, X over the whole address space.
// A denied load in the younger slot (the older instruction retires, the destination keeps its
// value) and in the older slot (the younger runs after the return); a denied store in the
// younger and the older slot (memory unchanged); an instruction that starts in a denied word
// (mtval = its PC) and, after region 1 moves to the word at nox_b without X (ecall service),
// a 32-bit instruction whose upper half lies in the denied word (mepc its PC, mtval PC + 2),
// each fetched as the younger of two, and a 32-bit instruction that starts in the upper half
// of the denied word at nox_c (mtval = its PC): a fetch-faulting instruction issues alone
// (doc/frontend.rst, "Fetch faults and ECC"), so both trap in slot 0 after the older retired.
// The hook checks cause (code 100), mepc (101) and mtval (102) and resumes at the address the
// test gives.
#include "ib_test.h"

#define PMP_R 0x01
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18
#define MSTATUS_MPP 0x1800

  .data
  .balign 16
no_word:
  .word 0x0badf00d
ro_word:
  .word 0x12345678
pt_expect:
  .word 0, 0, 0, 0, 0       // cause, mepc, mtval, resume address, trap count

#define EXPECT(cause, epc_label, tval_reg, resume) \
  la t0, pt_expect;                                \
  li t1, cause;                                    \
  sw t1, 0(t0);                                    \
  la t1, epc_label;                                \
  sw t1, 4(t0);                                    \
  sw tval_reg, 8(t0);                              \
  la t1, resume;                                   \
  sw t1, 12(t0)

#define COUNT_IS(n, code) \
  la t0, pt_expect;       \
  lw t1, 16(t0);          \
  CHECK_EQ(t1, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(pt_hook)
  csrsi mnstatus, 8         // traps from U-mode with mnstatus.NMIE set (Smrnmi)
  .option push
  .option norvc
  la t0, no_word
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la t0, ro_word
  srli t0, t0, 2
  csrw pmpaddr1, t0
  la t0, nox_a
  srli t0, t0, 2
  csrw pmpaddr2, t0
  li t0, -1
  csrw pmpaddr3, t0
  li t0, ((PMP_NAPOT | 7) << 24) | (PMP_NA4 << 16) | ((PMP_NA4 | PMP_R) << 8) | PMP_NA4
  csrw pmpcfg0, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_main
  csrw mepc, t0
  mret

  .balign 4
user_main:
  la s1, no_word
  la s2, ro_word
  // Denied load in the younger slot
  EXPECT(IB_EXC_LOAD_ACCESS, ib_trap_slot1_pmp_load, s1, 1f)
  li a4, 0
  li a6, 77
  fence
  addi a4, zero, 5
ib_trap_slot1_pmp_load:
  lw a6, 0(s1)
1:
  CHECK_EQ(a4, 5, 1)
  CHECK_EQ(a6, 77, 2)
  // Denied load in the older slot
  EXPECT(IB_EXC_LOAD_ACCESS, ib_trap_slot0_pmp_load, s1, 1f)
  li a4, 0
  fence
ib_trap_slot0_pmp_load:
  lw a6, 0(s1)
1:
  addi a4, zero, 6
  CHECK_EQ(a4, 6, 3)
  CHECK_EQ(a6, 77, 4)
  // Denied store in the younger slot
  EXPECT(IB_EXC_STORE_ACCESS, ib_trap_slot1_pmp_store, s2, 1f)
  li a4, 0
  li a5, -1
  fence
  addi a4, zero, 7
ib_trap_slot1_pmp_store:
  sw a5, 0(s2)
1:
  lw a6, 0(s2)
  CHECK_EQ(a4, 7, 5)
  CHECK_EQ(a6, 0x12345678, 6)
  // Denied store in the older slot
  EXPECT(IB_EXC_STORE_ACCESS, ib_trap_slot0_pmp_store, s2, 1f)
  li a4, 0
  fence
ib_trap_slot0_pmp_store:
  sw a5, 0(s2)
1:
  addi a4, zero, 8
  lw a6, 0(s2)
  CHECK_EQ(a4, 8, 7)
  CHECK_EQ(a6, 0x12345678, 8)
  COUNT_IS(4, 9)

  // An instruction that starts in a denied word, behind an older one of its fetch block
  la s3, nox_a
  EXPECT(IB_EXC_INSTR_ACCESS, nox_a, s3, fetch_a_done)
  li a4, 0
  li a6, 0
  j fetch_a
  .balign 8
fetch_a:
  fence
  addi a4, zero, 9
nox_a:
ib_trap_slot0_pmp_fetch:
  addi a6, zero, 1
  addi a6, zero, 2
fetch_a_done:
  CHECK_EQ(a4, 9, 10)
  CHECK_EQ(a6, 0, 11)
  COUNT_IS(5, 12)

  // The upper half of a 32-bit instruction in a denied word, behind an older one
  la a0, nox_b
  srli a0, a0, 2
  ecall                     // region 1: NA4 over nox_b, no permission
  la s3, nox_b
  EXPECT(IB_EXC_INSTR_ACCESS, ib_trap_slot0_pmp_fetch_upper, s3, fetch_b_done)
  li a4, 0
  li a6, 0
  j fetch_b
  .balign 8
fetch_b:
  fence
  .option rvc
  c.li a4, 10
  .option norvc
ib_trap_slot0_pmp_fetch_upper:
  addi a6, zero, 3          // bytes 6-9 of the block: its upper half is in nox_b
  .equ nox_b, ib_trap_slot0_pmp_fetch_upper + 2
  addi a6, zero, 4
  .balign 4
fetch_b_done:
  CHECK_EQ(a4, 10, 13)
  CHECK_EQ(a6, 0, 14)
  COUNT_IS(6, 15)

  // A 32-bit instruction that starts in the upper half of a denied word (mtval = its PC)
  la a0, nox_c
  srli a0, a0, 2
  ecall                     // region 1: NA4 over nox_c, no permission
  la s3, ib_trap_slot0_pmp_fetch_lower
  EXPECT(IB_EXC_INSTR_ACCESS, ib_trap_slot0_pmp_fetch_lower, s3, fetch_c_done)
  li a4, 0
  li a6, 0
  j ib_trap_slot0_pmp_fetch_lower  // a jump into the middle of the denied word
  .balign 8
fetch_c:
  fence
nox_c:
  .option rvc
  c.li a4, 11               // in the denied word: never runs
  .option norvc
ib_trap_slot0_pmp_fetch_lower:
  addi a6, zero, 5          // bytes 6-9 of the block: its lower half is in nox_c
  addi a6, zero, 6
  .balign 4
fetch_c_done:
  CHECK_EQ(a4, 0, 16)
  CHECK_EQ(a6, 0, 17)
  COUNT_IS(7, 18)
  .option pop
  TEST_PASS

// ecall from U: region 1 becomes NA4 at pmpaddr a0 without permission; else the checked trap.
  .balign 4
pt_hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 5f
  lw t1, 16(sp)             // the caller's a0
  csrw pmpaddr1, t1
  li t1, 0xff00
  csrc pmpcfg0, t1
  li t1, PMP_NA4 << 8
  csrs pmpcfg0, t1
  addi a0, a1, 4
  ret
5:
  la t0, pt_expect
  lw t1, 0(t0)
  bne a0, t1, 1f
  lw t1, 4(t0)
  bne a1, t1, 2f
  lw t1, 8(t0)
  bne a2, t1, 3f
  lw t1, 16(t0)
  addi t1, t1, 1
  sw t1, 16(t0)
  lw a0, 12(t0)
  ret
1:
  li a0, 100
  j ib_fail
2:
  li a0, 101
  j ib_fail
3:
  li a0, 102
  j ib_fail
