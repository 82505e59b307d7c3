// ecc_axi: TCM errors met by AXI slave reads, and errors found in the same cycle by two ports
// (test bench test ecc, dv/env/ib_test_ecc.sv), driven through the mailbox (ecc_mailbox.h):
//  1 DTCM single-bit error read by the slave port: OKAY with the corrected word, one
//    corrected event from the DTCM's AXI side, the word clean; a core load then gives the
//    word without a further event
//  2 DTCM double-bit error read by the slave port: SLVERR on that beat, an uncorrected event
//    from the AXI side
//  3 ITCM single-bit and double-bit errors read by the slave port: as 1 and 2 (ITCM AXI side)
//  4 a single-bit error on a core load and a double-bit error on a slave read in the same
//    cycle: the host reads the double-bit word D back to back (each read SLVERR) while the
//    program loads a fresh single-bit word S in another bank (D + 12 + 16 i: bank 3 of four
//    in ftl, bank 1 of two in channel); each load is checked (corrected data, one corrected
//    event from the core port), and the test bench tells whether the corrected event came in
//    a cycle with an uncorrected AXI-side event. Up to eight words are tried; none in the
//    same cycle fails the test (code 90).
//  5 a one-byte slave write into a DTCM single-bit word: OKAY, the read-modify-write corrects,
//    merges and reports once (AXI side); a core load gives the merged word
//  6 a two-byte slave write into a DTCM double-bit word: SLVERR, nothing written, reported;
//    a core load of the word still takes a load access fault
//  7 a four-byte slave write into that word: OKAY, the word is replaced; a core load gives it
//  8 a single-bit and a double-bit error in the two words of one 8-byte block, read by the
//    slave port: in ftl one 64-bit beat reads both (SLVERR; the single-bit word corrected and
//    reported once, the double-bit word reported); in channel each 32-bit beat reads one
//    word (OKAY with the corrected word, SLVERR)
//  9 a 4-beat INCR slave write with two byte enables in every word, over words of which one
//    has a double-bit and one a single-bit error: BRESP SLVERR; the double-bit word keeps its
//    old content and error (a core load faults), every other word is merged, the single-bit
//    one corrected first; both errors reported once by the AXI side. The model is told of
//    every word of the burst and checks the loads of all of them.
// The target words lie 2 KiB into the DTCM data and ITCM data (beyond the scrubber's reach).
#include "ecc_mailbox.h"

  // No linker relaxation: the 2 KiB pads put the targets near the gp-relative limit, where
  // relaxing their addresses fails.
  .option norelax

#define PAT_A 0x5a5a1234
#define PAT_B 0x0badf00d
#define PAT_C 0x2468ace0
#define PAIR_TRIES 8

  .section .bss
  .p2align 4
pad_dtcm:
  .skip 0x800
d_words:
  .skip 512

  .section .itcm_data, "aw", @progbits
  .p2align 3
pad_itcm:
  .skip 0x800
i_words:
  .word PAT_A, 0, PAT_B, 0, 0, 0, 0, 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  TRAP_EXPECT(fail_trap)
  la s0, d_words
  la s1, i_words

  // ------------------------------------------------------------- 1: DTCM single, slave read
  li t0, PAT_A
  sw t0, 0(s0)
  INJECT(s0, 1, 10)
  AXI_READ(s0, RESP_OKAY, PAT_A, 11)
  CHECK_EVENTS(s0, SRC_DTCM_AXI, 1, 0, 0, 12)
  lw t1, 0(s0)
  CHECK_EQ(t1, PAT_A, 13)
  CHECK_EVENTS(s0, SRC_DTCM_CORE, 0, 0, 0, 14)

  // ------------------------------------------------------------- 2: DTCM double, slave read
  addi s2, s0, 8
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 2, 20)
  AXI_READ(s2, RESP_SLVERR, 0, 21)
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 0, 1, 0, 22)

  // ------------------------------------------------------------- 3: ITCM, slave reads
  INJECT(s1, 1, 30)
  AXI_READ(s1, RESP_OKAY, PAT_A, 31)
  CHECK_EVENTS(s1, SRC_ITCM_AXI, 1, 0, 0, 32)
  AXI_READ(s1, RESP_OKAY, PAT_A, 33)
  CHECK_EVENTS(s1, SRC_ITCM_AXI, 1, 0, 0, 34)
  addi s2, s1, 8
  INJECT(s2, 2, 35)
  AXI_READ(s2, RESP_SLVERR, 0, 36)
  CHECK_EVENTS(s2, SRC_ITCM_AXI, 0, 1, 0, 37)

  // ------------------------------------------------------------- 4: same cycle, two ports
  addi s2, s0, 64          // D: 16-byte aligned, double-bit error
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 2, 40)
  // Fill the candidate words S before the stream starts
  li s3, 0
  addi s4, s2, 12
1:
  li t0, PAT_C
  add t0, t0, s3
  sw t0, 0(s4)
  addi s4, s4, 16
  addi s3, s3, 1
  li t1, PAIR_TRIES
  blt s3, t1, 1b
  mv a1, s2
  li a2, RESP_SLVERR
  li a3, 0
  MB_DO(MB_OP_STREAM_ON, 41)
  li s3, 0                 // try
  li s5, 0                 // pairs seen
  addi s4, s2, 12
2:
  INJECT(s4, 1, 42)
  NOPS(3)
  lw t1, 0(s4)
  li t0, PAT_C
  add t0, t0, s3
  CHECK_REGS(t1, t0, 43)
  CHECK_EVENTS(s4, SRC_DTCM_CORE, 1, 0, 0, 44)
  mv a1, s4
  li a2, SRC_DTCM_AXI
  li a3, 0
  li a0, MB_OP_PAIR
  call mb_call
  add s5, s5, a0
  bnez s5, 3f
  addi s4, s4, 16
  addi s3, s3, 1
  li t1, PAIR_TRIES
  blt s3, t1, 2b
3:
  mv a1, s2
  li a2, 0
  li a3, 0
  li a0, MB_OP_STREAM_OFF
  call mb_call
  bnez a0, 4f
  li a0, 45                // no stream read completed
  j ib_fail
4:
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 0, 1, 1, 46)
  bnez s5, 5f
  li a0, 90                // no single and double error found in the same cycle
  j ib_fail
5:
  CHECK_NO_TRAP(47)

  // ------------------------------------------------------------- 5: partial write, single
  addi s2, s0, 256
  li t0, PAT_A
  sw t0, 0(s2)
  INJECT(s2, 1, 50)
  DMA_WRITE(s2, 0x000000c3, 0x1, 51)
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 1, 0, 0, 52)
  lw t1, 0(s2)
  CHECK_EQ(t1, 0x5a5a12c3, 53)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 0, 0, 54)

  // ------------------------------------------------------------- 6, 7: partial and full
  // writes into a double-bit word
  addi s2, s0, 264
  li t0, PAT_B
  sw t0, 0(s2)
  INJECT(s2, 2, 60)
  WRITE_ERR(s2, 0x0000beef, 0x3, 61)
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 0, 1, 0, 62)
  TRAP_EXPECT(resume_6)
  li t2, 0x66
  .option push
  .option norvc
  lw t2, 0(s2)
  .option pop
resume_6:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s2, 63)
  CHECK_EQ(t2, 0x66, 66)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 67)
  DMA_WRITE(s2, 0x7e57da7a, 0xf, 70)
  TRAP_EXPECT(fail_trap)
  lw t1, 0(s2)
  CHECK_EQ(t1, 0x7e57da7a, 71)
  CHECK_NO_TRAP(72)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 1, 0, 73)
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 0, 1, 0, 74)

  // ------------------------------------------------------------- 8: both words of a block
  addi s2, s0, 272         // 8-byte aligned
  addi s3, s2, 4
  li t0, PAT_A
  sw t0, 0(s2)
  li t0, PAT_C
  sw t0, 0(s3)
  INJECT(s2, 1, 80)
  INJECT(s3, 2, 81)
#ifdef IB_CFG_CHANNEL
  AXI_READ(s2, RESP_OKAY, PAT_A, 82)
#else
  AXI_READ(s2, RESP_SLVERR, 0, 82)
#endif
  AXI_READ(s3, RESP_SLVERR, 0, 83)
  CHECK_EVENTS(s2, SRC_DTCM_AXI, 1, 0, 0, 84)
#ifdef IB_CFG_CHANNEL
  CHECK_EVENTS(s3, SRC_DTCM_AXI, 0, 1, 0, 85)
#else
  CHECK_EVENTS(s3, SRC_DTCM_AXI, 0, 2, 0, 85)
#endif
  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_A, 86)

  // ------------------------------------------------------------- 9: burst with partial writes
#ifdef IB_CFG_CHANNEL
#define BURST_WORDS 4
#else
#define BURST_WORDS 8
#endif
  addi s2, s0, 320         // 16-byte aligned
  li s3, 0
76:
  slli t0, s3, 2
  add t0, s2, t0
  li t1, PAT_C
  add t1, t1, s3
  sw t1, 0(t0)
  addi s3, s3, 1
  li t1, BURST_WORDS
  blt s3, t1, 76b
  addi s3, s2, 4           // double-bit word
  addi s4, s2, 8           // single-bit word
  INJECT(s3, 2, 90)
  INJECT(s4, 1, 91)
  mv a1, s2
  li a2, 4
  li a3, 0x3 | (RESP_SLVERR << 8)
  MB_DO(MB_OP_BURST_WRITE, 92)
  CHECK_EVENTS(s3, SRC_DTCM_AXI, 0, 1, 0, 93)
  CHECK_EVENTS(s4, SRC_DTCM_AXI, 1, 0, 0, 94)
  // Every word but the double-bit one: old high half, written low half
  li s5, 0
77:
  slli t0, s5, 2
  add s6, s2, t0
  beq s6, s3, 78f
  lw t1, 0(s6)
  li t2, PAT_C
  add t2, t2, s5
  li t3, 0xffff0000
  and t2, t2, t3
  li t3, BURST_DATA_XOR
  xor t3, t3, s6
  slli t3, t3, 16
  srli t3, t3, 16
  or t2, t2, t3
  CHECK_REGS(t1, t2, 95)
78:
  addi s5, s5, 1
  li t1, BURST_WORDS
  blt s5, t1, 77b
  TRAP_EXPECT(resume_9)
  li t2, 0x99
  .option push
  .option norvc
  lw t2, 0(s3)
  .option pop
resume_9:
  CHECK_TRAP(IB_EXC_LOAD_ACCESS, s3, 96)
  CHECK_EQ(t2, 0x99, 99)
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS
