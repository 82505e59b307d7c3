// ecc_fetch: ITCM errors met by instruction fetches (test bench test ecc,
// dv/env/ib_test_ecc.sv), injected through the mailbox (ecc_mailbox.h):
//  1 single-bit error in the first word of a function that is called: the corrected
//    instructions execute, one corrected event from the fetch port, the word clean again
//  2 double-bit error in the first word of a function that is called: instruction access
//    fault, mcause 1, mtval = mepc = the function's address; uncorrected event(s) from the
//    fetch port (every fetch of the block reports it)
//  3 double-bit error in the block after a taken branch that the predictor does not know yet
//    (the branch is met for the first time, so nothing predicts it taken and the frontend
//    fetches the fall-through block on the wrong path): no trap, the block's error reported
//  4 single-bit error on the same kind of wrong path: no trap, corrected, reported once
//  5 a block whose first word is a taken jump with a single-bit error and whose second word
//    has a double-bit error: the jump executes (corrected), the second word never does, so
//    no trap; called twice (the second time the jump may be predicted), the double-bit word
//    is reported by every fetch of the block, the single-bit word once
//  6 a 32-bit instruction at block offset 6, whose second half lies in a double-bit word of
//    the next block: instruction access fault with mepc = the instruction, mtval = the
//    address of its second half (the word's address)
//  7 (ftl only) a single-bit error on a fetch and a double-bit error on a slave read in the
//    same cycle: the host reads a double-bit ITCM data word D (banks 0 and 1) back to back
//    while the program calls functions whose first block (banks 2 and 3) has a fresh
//    single-bit error; each is corrected, executes and is reported once, and the test bench
//    tells whether the corrected fetch event came in a cycle with an uncorrected AXI-side
//    event. Up to eight functions are tried; none in the same cycle fails (code 79). In
//    channel a 64-bit fetch uses both banks and excludes every other access of its cycle
//    (doc/tcm.rst, "Banks and address mapping"), so the case cannot happen there.
// The functions and branches lie 2 KiB into the code, beyond what the background scrubber
// reads while the program runs and far from the code that the program executes otherwise.
#include "ecc_mailbox.h"

  // No linker relaxation: the 2 KiB pads put the targets near the gp-relative limit, where
  // relaxing their addresses fails.
  .option norelax

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)

  // ------------------------------------------------------------- 1: single, retired fetch
  la s0, fn_single
  INJECT(s0, 1, 10)
  TRAP_EXPECT(fail_trap)
  li a0, 0
  call fn_single
  CHECK_EQ(a0, 0x1234, 11)
  CHECK_NO_TRAP(12)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 1, 0, 0, 13)

  // ------------------------------------------------------------- 2: double, retired fetch
  la s0, fn_double
  INJECT(s0, 2, 20)
  TRAP_EXPECT(resume_2)
  li a0, 0
  call fn_double
  li a0, 21                // the function must not return
  j ib_fail
resume_2:
  CHECK_TRAP(IB_EXC_INSTR_ACCESS, s0, 22)
  la t0, trap_log
  lw t1, TRAP_EPC(t0)
  CHECK_REGS(t1, s0, 25)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 0, 1, 1, 26)

  // ------------------------------------------------------------- 3: double, wrong path
  la s0, wp_double_block
  INJECT(s0, 2, 30)
  addi s1, s0, 4
  TRAP_EXPECT(fail_trap)
  li t0, 1
  call wp_double
  CHECK_EQ(a0, 0x3333, 31)
  CHECK_NO_TRAP(32)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 0, 1, 1, 33)

  // ------------------------------------------------------------- 4: single, wrong path
  la s0, wp_single_block
  INJECT(s0, 1, 40)
  TRAP_EXPECT(fail_trap)
  li t0, 1
  call wp_single
  CHECK_EQ(a0, 0x4444, 41)
  CHECK_NO_TRAP(42)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 1, 0, 0, 43)

  // ------------------------------------------------------------- 5: jump over a bad word
  la s0, jo_block
  addi s1, s0, 4
  INJECT(s0, 1, 50)
  INJECT(s1, 2, 51)
  TRAP_EXPECT(fail_trap)
  call jump_over
  CHECK_EQ(a0, 0x5555, 52)
  call jump_over
  CHECK_EQ(a0, 0x5555, 53)
  CHECK_NO_TRAP(54)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 1, 0, 0, 55)
  CHECK_EVENTS(s1, SRC_ITCM_FETCH, 0, 2, 1, 56)

  // ------------------------------------------------------------- 6: second half bad
  la s0, span_instr
  addi s1, s0, 2           // the instruction's second half, first word of the next block
  INJECT(s1, 2, 60)
  TRAP_EXPECT(resume_6)
  call span_fn
  li a0, 61                // span_fn must not return
  j ib_fail
resume_6:
  CHECK_TRAP(IB_EXC_INSTR_ACCESS, s1, 62)
  la t0, trap_log
  lw t1, TRAP_EPC(t0)
  CHECK_REGS(t1, s0, 65)
  CHECK_EVENTS(s1, SRC_ITCM_FETCH, 0, 1, 1, 66)

#ifndef IB_CFG_CHANNEL
  // ------------------------------------------------------------- 7: fetch and slave read
  la s2, i_double          // D: 16-byte aligned
  INJECT(s2, 2, 70)
  mv a1, s2
  li a2, RESP_SLVERR
  li a3, 0
  MB_DO(MB_OP_STREAM_ON, 71)
  TRAP_EXPECT(fail_trap)
  la s0, pair_fns
  li s3, 0                 // try
  li s5, 0                 // pairs seen
1:
  INJECT(s0, 1, 72)
  jalr s0
  CHECK_EQ(a0, 0x7777, 73)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 1, 0, 0, 74)
  mv a1, s0
  li a2, SRC_ITCM_AXI
  li a3, 0
  li a0, MB_OP_PAIR
  call mb_call
  add s5, s5, a0
  bnez s5, 2f
  addi s0, s0, 64
  addi s3, s3, 1
  li t1, 8
  blt s3, t1, 1b
2:
  li a0, MB_OP_STREAM_OFF
  call mb_call
  bnez a0, 3f
  li a0, 75                // no stream read completed
  j ib_fail
3:
  CHECK_EVENTS(s2, SRC_ITCM_AXI, 0, 1, 1, 76)
  CHECK_NO_TRAP(77)
  bnez s5, 4f
  li a0, 79                // no single and double error found in the same cycle
  j ib_fail
4:
#endif
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS

  // ------------------------------------------------------------- targets, 2 KiB further
  .p2align 11
  .option push
  .option norvc
fn_single:
  li a0, 0x1234
  ret
  .p2align 6
fn_double:
  li a0, 0x2222
  ret

  // The taken branch is the second word of an 8-byte block; the next block is fetched only
  // on the wrong path.
  .p2align 6
wp_double:
  nop
  bnez t0, wp_double_taken
wp_double_block:
  li a0, 0x0bad
  li a0, 0x0bad
  li a0, 0x0bad
  li a0, 0x0bad
  ret
  .p2align 6
wp_double_taken:
  li a0, 0x3333
  ret

  .p2align 6
wp_single:
  nop
  bnez t0, wp_single_taken
wp_single_block:
  li a0, 0x0bad
  li a0, 0x0bad
  li a0, 0x0bad
  li a0, 0x0bad
  ret
  .p2align 6
wp_single_taken:
  li a0, 0x4444
  ret

  .p2align 6
jump_over:
  nop
  nop
jo_block:
  j jo_target              // single-bit error; the next word has a double-bit error
  li a0, 0x0bad
  ret
  .p2align 6
jo_target:
  li a0, 0x5555
  ret
  .option pop

  // Three compressed instructions put span_instr at block offset 6.
  .p2align 6
span_fn:
  c.nop
  c.nop
  c.nop
span_instr:
  .option push
  .option norvc
  addi a0, zero, 0x66
  .option pop
  ret

  // Eight functions, each starting 8 bytes into a 16-byte block (banks 2 and 3 of four).
  .option push
  .option norvc
  .p2align 6
  .skip 8
pair_fns:
  .rept 8
  li a0, 0x7777
  ret
  .skip 52
  .endr
  .option pop

  .section .itcm_data, "aw", @progbits
  .p2align 4
i_double:
  .word 0x1dd0b1e5, 0, 0, 0
