// memev_ecc_use: loads of TCM words with a single-bit error, each followed by its consumer,
// under the reference model (test bench test ecc, dv/env/ib_test_ecc.sv). The corrected word
// must reach every consumer, whether it is the younger instruction of the load's fetch pair
// (which the issue stage then holds back for the intra-pair dependence) or an instruction of
// the next pair, one or two cycles behind it; a store of the loaded value writes the
// corrected word. Each case checks the values, one corrected event of the word's TCM port and
// no trap:
//  1 DTCM: the consumer right behind the load (same fetch pair)
//  2 DTCM: the consumer in the next pair, both slots of it reading the load's result
//  3 DTCM: a load-use pair whose consumer is an address (a second load through the corrected
//    pointer) and a store of the corrected word
//  4 ITCM data word: consumers in the same and the next pair
//  5 two single-bit words loaded back to back in one pair, each consumed in the next pair
#include "ecc_mailbox.h"

  .option norelax

#define PAT_A 0x5a5a1234
#define PAT_B 0x0badf00d
#define PAT_C 0x13579bdf
#define PAT_E 0x89abcdef

  .section .bss
  .p2align 3
pad_dtcm:
  .skip 0x800
d_words:
  .skip 256

  .section .itcm_data, "aw", @progbits
  .p2align 3
pad_itcm:
  .skip 0x800
i_words:
  .word PAT_A, PAT_B, PAT_C, PAT_E, 0, 0, 0, 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  la s0, d_words
  la s1, i_words

  // ------------------------------------------------------------- 1: same pair
  li t0, PAT_A
  sw t0, 0(s0)
  INJECT(s0, 1, 10)
  TRAP_EXPECT(fail_trap)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s0)
  addi t2, t1, 1
  .option pop
  CHECK_EQ(t1, PAT_A, 11)
  CHECK_EQ(t2, PAT_A + 1, 12)
  CHECK_EVENTS(s0, SRC_DTCM_CORE, 1, 0, 0, 13)
  CHECK_NO_TRAP(14)

  // ------------------------------------------------------------- 2: next pair, both slots
  addi s2, s0, 8
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 1, 20)
  TRAP_EXPECT(fail_trap)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s2)
  addi t4, zero, 3
  xor t2, t1, t4
  add t3, t1, t1
  .option pop
  CHECK_EQ(t2, PAT_B ^ 3, 21)
  CHECK_EQ(t3, (PAT_B + PAT_B) & 0xffffffff, 22)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 23)
  CHECK_NO_TRAP(24)

  // ------------------------------------------------------------- 3: pointer and store
  addi s2, s0, 16          // holds a pointer to s0 + 32, with a single-bit error
  addi s3, s0, 32
  li t0, PAT_C
  sw t0, 0(s3)
  sw s3, 0(s2)
  INJECT(s2, 1, 30)
  TRAP_EXPECT(fail_trap)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s2)             // the corrected pointer
  nop
  lw t2, 0(t1)             // its consumer: the address of the next load
  sw t1, 40(s0)            // and the corrected word stored
  .option pop
  CHECK_REGS(t1, s3, 31)
  CHECK_EQ(t2, PAT_C, 32)
  lw t3, 40(s0)
  CHECK_REGS(t3, s3, 33)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 34)
  CHECK_NO_TRAP(35)

  // ------------------------------------------------------------- 4: ITCM data word
  INJECT(s1, 1, 40)
  TRAP_EXPECT(fail_trap)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s1)
  addi t2, t1, -1
  sub t3, t1, t2
  and t4, t1, t2
  .option pop
  CHECK_EQ(t2, PAT_A - 1, 41)
  CHECK_EQ(t3, 1, 42)
  CHECK_EQ(t4, PAT_A & (PAT_A - 1), 43)
  CHECK_EVENTS(s1, SRC_ITCM_CORE, 1, 0, 0, 44)
  CHECK_NO_TRAP(45)

  // ------------------------------------------------------------- 5: two corrected loads
  addi s2, s0, 48
  addi s3, s0, 64          // another bank-row than s2
  li t0, PAT_E
  sw t0, 0(s2)
  li t0, PAT_A
  sw t0, 0(s3)
  INJECT(s2, 1, 50)
  INJECT(s3, 1, 51)
  TRAP_EXPECT(fail_trap)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s2)
  lw t2, 0(s3)             // a second memory operation: issued one cycle later
  add t3, t1, t2
  xor t4, t2, t1
  .option pop
  CHECK_EQ(t3, (PAT_E + PAT_A) & 0xffffffff, 52)
  CHECK_EQ(t4, PAT_E ^ PAT_A, 53)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 54)
  CHECK_EVENTS(s3, SRC_DTCM_CORE, 1, 0, 0, 55)
  CHECK_NO_TRAP(56)
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS
