// memev_ecc_precise: a load of a TCM word with a double-bit error is a precise load access
// fault (test bench test ecc, dv/env/ib_test_ecc.sv, under the reference model): mcause 5,
// mepc the load, mtval its address, the destination unchanged, every older store performed
// and no younger instruction retired; a younger store (in the slot behind the load, and in
// the pair behind it) never reaches memory, whether to DTCM, ITCM or a peripheral register.
//  1 DTCM lw with an older store in the store buffer, a younger store behind it and a
//    younger pair (an ALU operation and a store)
//  2 DTCM lh (offset 2) with younger stores to DTCM and to a sequencer register
//  3 ITCM data lw with younger stores to DTCM and ITCM data
//  4 the load as the younger instruction of its fetch pair, behind an ALU operation that
//    retires, and two younger pairs of stores
#include "ecc_mailbox.h"

  .option norelax

#define PAT_A 0x5a5a1234
#define PAT_B 0x0badf00d
#define OLD_0 0x11111111
#define OLD_1 0x22222222
#define NEW_0 0x99999999
#define NEW_1 0x88888888

// Checks the mepc that ecc_hook logged against reg (uses t0, t1, t6).
#define CHECK_EPC(reg, code) \
  la t0, trap_log;           \
  lw t1, TRAP_EPC(t0);       \
  CHECK_REGS(t1, reg, code)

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
  .word PAT_A, PAT_B, 0, 0, 0, 0, 0, 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events (their loads fault precisely): mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  la s0, d_words
  la s1, i_words
  li s4, OLD_0
  li s5, OLD_1
  li s6, NEW_0
  li s7, NEW_1

  // ------------------------------------------------------------- 1: DTCM lw
  addi s2, s0, 8
  li t0, PAT_A
  sw t0, 0(s2)
  INJECT(s2, 2, 10)
  sw s4, 64(s0)
  sw s5, 68(s0)
  fence
  TRAP_EXPECT(resume_1)
  li t1, 0x77
  li t2, 0x66
  .option push
  .option norvc
  .p2align 3
  sw s7, 72(s0)            // older store: performed
  nop
ib_memev_load_1:
  lw t1, 0(s2)             // faults
  sw s6, 64(s0)            // younger store, slot behind the load
  addi t2, zero, 5         // younger pair
  sw s6, 68(s0)
  .option pop
resume_1:
  mv s8, t1                // the destinations, before the checks use t1 and t2
  mv s9, t2
  la t3, ib_memev_load_1
  CHECK_EPC(t3, 11)
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 12)
  CHECK_EQ(s8, 0x77, 15)
  CHECK_EQ(s9, 0x66, 16)
  lw t3, 64(s0)
  CHECK_REGS(t3, s4, 17)
  lw t3, 68(s0)
  CHECK_REGS(t3, s5, 18)
  lw t3, 72(s0)
  CHECK_REGS(t3, s7, 19)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 20)

  // ------------------------------------------------------------- 2: DTCM lh, peripheral store
  li a4, IB_SEQ_REG(3)
  sw s4, 0(a4)
  sw s5, 76(s0)
  fence
  addi s3, s2, 2
  TRAP_EXPECT(resume_2)
  .option push
  .option norvc
  .p2align 3
ib_memev_load_2:
  lh t1, 2(s2)
  sw s6, 0(a4)             // younger peripheral store
  sw s6, 76(s0)            // younger DTCM store
  .option pop
resume_2:
  mv s8, t1                // the destinations, before the checks use t1 and t2
  mv s9, t2
  la t3, ib_memev_load_2
  CHECK_EPC(t3, 21)
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s3, 22)
  lw t3, 0(a4)
  CHECK_REGS(t3, s4, 25)
  lw t3, 76(s0)
  CHECK_REGS(t3, s5, 26)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 2, 0, 27)

  // ------------------------------------------------------------- 3: ITCM data lw
  addi s2, s1, 8
  sw s4, 16(s1)
  sw s5, 80(s0)
  fence
  INJECT(s1, 2, 30)
  TRAP_EXPECT(resume_3)
  .option push
  .option norvc
  .p2align 3
ib_memev_load_3:
  lw t1, 0(s1)
  sw s6, 80(s0)            // younger DTCM store
  sw s6, 16(s1)            // younger ITCM data store
  .option pop
resume_3:
  mv s8, t1                // the destinations, before the checks use t1 and t2
  mv s9, t2
  la t3, ib_memev_load_3
  CHECK_EPC(t3, 31)
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s1, 32)
  lw t3, 80(s0)
  CHECK_REGS(t3, s5, 35)
  lw t3, 16(s1)
  CHECK_REGS(t3, s4, 36)
  CHECK_EVENTS(s1, SRC_ITCM_CORE, 0, 1, 0, 37)

  // ------------------------------------------------------------- 4: load in the second slot
  addi s2, s0, 24
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 2, 40)
  sw s4, 84(s0)
  sw s5, 88(s0)
  sw s4, 92(s0)
  fence
  TRAP_EXPECT(resume_4)
  li t2, 0
  .option push
  .option norvc
  .p2align 3
  addi t2, zero, 9         // older, same pair: retires
ib_memev_load_4:
  lw t1, 0(s2)
  sw s6, 84(s0)
  addi t4, zero, 1
  sw s6, 88(s0)
  addi t5, zero, 2
  sw s7, 92(s0)
  nop
  .option pop
resume_4:
  mv s8, t1                // the destinations, before the checks use t1 and t2
  mv s9, t2
  la t3, ib_memev_load_4
  CHECK_EPC(t3, 41)
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 42)
  CHECK_EQ(s9, 9, 45)
  lw t3, 84(s0)
  CHECK_REGS(t3, s4, 46)
  lw t3, 88(s0)
  CHECK_REGS(t3, s5, 47)
  lw t3, 92(s0)
  CHECK_REGS(t3, s4, 48)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 49)
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS
