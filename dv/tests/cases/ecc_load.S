// ecc_load: TCM errors met by core loads and stores (test bench test ecc, dv/env/ib_test_ecc.sv).
// Each case injects through the mailbox (ecc_mailbox.h) and then checks the program's view
// (data, trap cause and mtval) and the error events that the TCM reported (source, count; a
// single-bit word must be clean in the SRAM afterwards):
//  1 DTCM single-bit error on a load: corrected data, one corrected event (DTCM core port);
//    a second load gives the data again and no further event (the word was written back)
//  2 DTCM double-bit error on lw and on lh: precise load access fault, mcause 5, mtval = the
//    access address, the destination unchanged; one uncorrected event per load
//  3 ITCM single-bit and double-bit errors on data loads (ITCM core port): as 1 and 2
//  4 a load in the shadow of an older trap (a misaligned load just before it, whose trap
//    kills it): single-bit word corrected and reported once, double-bit word reported, no
//    trap of the killed load
//  5 a byte store into a single-bit word: the read-modify-write corrects, merges and reports
//    once; a byte store into a double-bit word is dropped (doc/lsu.rst, Known limitations)
//    and reported, and a full-word store then replaces the word
//  6 atomics: LR of a double-bit word takes a load access fault (cause 5); amoadd.w of a
//    double-bit word a store/AMO access fault (cause 7) and writes nothing (doc/lsu.rst,
//    "Address decode and exceptions"); amoadd.w of a single-bit word reads the corrected
//    word, writes old + rs2 and reports the error once
// The target words lie 2 KiB into the program's DTCM data and ITCM data, where the
// background scrubber does not arrive while the program runs.
#include "ecc_mailbox.h"

  // No linker relaxation: the 2 KiB pads put the targets near the gp-relative limit, where
  // relaxing their addresses fails.
  .option norelax

#define FAULT_NMI_EN 0x50002008  // the fault collector's NMI_EN (doc/fault.rst)
#define PAT_A 0x5a5a1234
#define PAT_B 0x0badf00d
#define PAT_C 0x13579bdf
#define PAT_D 0xc001d00d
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
  .word PAT_A, PAT_B, PAT_C, PAT_D, 0, 0, 0, 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  la s0, d_words
  la s1, i_words

  // ------------------------------------------------------------- 1: DTCM single, core load
  li t0, PAT_A
  sw t0, 0(s0)
  INJECT(s0, 1, 10)
  TRAP_EXPECT(fail_trap)
  lw t1, 0(s0)
  CHECK_EQ(t1, PAT_A, 11)
  CHECK_EVENTS(s0, SRC_DTCM_CORE, 1, 0, 0, 12)
  lw t1, 0(s0)
  CHECK_EQ(t1, PAT_A, 13)
  CHECK_EVENTS(s0, SRC_DTCM_CORE, 1, 0, 0, 14)
  CHECK_NO_TRAP(15)

  // ------------------------------------------------------------- 2: DTCM double, lw and lh
  addi s2, s0, 8
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 2, 20)
  li t2, 0x77
  TRAP_EXPECT(resume_2a)
  .option push
  .option norvc
  lw t2, 0(s2)
  .option pop
resume_2a:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 21)
  CHECK_EQ(t2, 0x77, 24)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 25)
  addi s3, s2, 2
  TRAP_EXPECT(resume_2b)
  .option push
  .option norvc
  lh t2, 2(s2)
  .option pop
resume_2b:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s3, 26)
  CHECK_EQ(t2, 0x77, 29)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 2, 0, 30)

  // ------------------------------------------------------------- 3: ITCM data loads
  INJECT(s1, 1, 40)
  TRAP_EXPECT(fail_trap)
  lw t1, 0(s1)
  CHECK_EQ(t1, PAT_A, 41)
  lw t1, 0(s1)
  CHECK_EQ(t1, PAT_A, 42)
  CHECK_EVENTS(s1, SRC_ITCM_CORE, 1, 0, 0, 43)
  CHECK_NO_TRAP(44)
  addi s2, s1, 8
  INJECT(s2, 2, 45)
  TRAP_EXPECT(resume_3)
  .option push
  .option norvc
  lw t1, 0(s2)
  .option pop
resume_3:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 46)
  CHECK_EVENTS(s2, SRC_ITCM_CORE, 0, 1, 0, 49)
  // The other word of the block is untouched
  lw t1, 4(s1)
  CHECK_EQ(t1, PAT_B, 50)

  // ------------------------------------------------------------- 4: loads killed by a trap
  addi s2, s0, 16          // single-bit word
  li t0, PAT_C
  sw t0, 0(s2)
  INJECT(s2, 1, 60)
  addi s4, s0, 1           // misaligned
  TRAP_EXPECT(resume_4a)
  NOPS(4)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s4)             // traps in writeback
  lw t2, 0(s2)             // read in the memory stage, then killed
  .option pop
resume_4a:
  CHECK_TRAP(IB_EXC_LOAD_MISALIGNED, s4, 61)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 64)
  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_C, 65)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 66)
  addi s2, s0, 24          // double-bit word
  li t0, PAT_D
  sw t0, 0(s2)
  INJECT(s2, 2, 70)
  TRAP_EXPECT(resume_4b)
  NOPS(4)
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s4)             // traps in writeback
  lw t2, 0(s2)             // reads the double-bit word, then killed: no trap of its own
  .option pop
resume_4b:
  CHECK_TRAP(IB_EXC_LOAD_MISALIGNED, s4, 71)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 74)

  // ------------------------------------------------------------- 5: byte stores (RMW)
  addi s2, s0, 32          // single-bit word, then a byte store
  li t0, PAT_E
  sw t0, 0(s2)
  INJECT(s2, 1, 80)
  li t0, 0x5c
  sb t0, 1(s2)
  fence
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 81)
  lw t1, 0(s2)
  CHECK_EQ(t1, 0x89ab5cef, 82)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 83)
  // The dropped byte store is a fatal event (ERR_SRC_TCM_RMW), which requests the NMI at
  // reset (the fault collector's NMI_EN, doc/fault.rst); this program checks the TCM's event
  // only, so NMI_EN keeps WDT alone around it (fault_rmw_lost checks the NMI).
  li t1, FAULT_NMI_EN
  li t0, 0x8
  sw t0, 0(t1)
  addi s2, s0, 40          // double-bit word, then a byte store (dropped)
  li t0, PAT_A
  sw t0, 0(s2)
  INJECT(s2, 2, 84)
  li t0, 0x5c
  sb t0, 1(s2)
  fence
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 85)
  li t1, FAULT_NMI_EN
  li t0, 0xC
  sw t0, 0(t1)
  li t0, PAT_B             // a full word replaces it
  sw t0, 0(s2)
  fence
  TRAP_EXPECT(fail_trap)
  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_B, 86)
  CHECK_NO_TRAP(87)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 88)

  // ------------------------------------------------------------- 6: atomics
  addi s2, s0, 48          // double-bit word: LR
  li t0, PAT_C
  sw t0, 0(s2)
  INJECT(s2, 2, 90)
  li t2, 0x55
  TRAP_EXPECT(resume_6a)
  .option push
  .option norvc
  lr.w t2, (s2)
  .option pop
resume_6a:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 91)
  CHECK_EQ(t2, 0x55, 94)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 95)
  li t3, 0x10              // double-bit word: AMO
  TRAP_EXPECT(resume_6b)
  .option push
  .option norvc
  amoadd.w t2, t3, (s2)
  .option pop
resume_6b:
  CHECK_TRAP(IB_EXC_STORE_ACCESS, s2, 100)
  CHECK_EQ(t2, 0x55, 103)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 2, 0, 104)
  li t0, PAT_D             // a full word replaces it
  sw t0, 0(s2)
  fence
  TRAP_EXPECT(fail_trap)
  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_D, 105)
  addi s2, s0, 56          // single-bit word: AMO
  li t0, PAT_E
  sw t0, 0(s2)
  INJECT(s2, 1, 110)
  li t3, 0x10
  amoadd.w t2, t3, (s2)
  CHECK_EQ(t2, PAT_E, 111)
  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_E + 0x10, 112)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 1, 0, 0, 113)
  CHECK_NO_TRAP(114)
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS
