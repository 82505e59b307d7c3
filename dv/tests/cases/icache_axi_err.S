// icache_axi_err: SLVERR and DECERR on I-cache refills. On the correct path: a function whose
// line answers an error takes a precise instruction access fault (mepc = mtval = its first
// instruction) and, once the memory answers OKAY again, runs. On a wrong path: a taken
// branch at the end of a line whose next line always answers SLVERR (the sequential fetch
// and the prefetch read it), and a return at the end of a line followed by a DECERR line:
// nothing traps, under short and long latency (redirects during refills). A 32-bit
// instruction whose second half lies in an error line faults with mtval = its address + 2.
// Code = check number.
#include "icache_mailbox.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  // Every error line answers its error from the start, before any line of Memory is fetched
  // (the prefetch may read a line before its first call)
  la s0, err_fn1
  AXI_INJECT(s0, 32, AXI_KIND_SLVERR, 0, 40)
  la s0, err_fn2
  AXI_INJECT(s0, 32, AXI_KIND_DECERR, 0, 41)
  la s1, strad_insn
  addi s1, s1, 2
  AXI_INJECT(s1, 4, AXI_KIND_SLVERR, 0, 42)
  la s0, wp_bad1
  AXI_INJECT(s0, 32, AXI_KIND_SLVERR, 0, 43)
  la s0, wp_bad2
  AXI_INJECT(s0, 32, AXI_KIND_DECERR, 0, 44)

  // 1-9: correct path, SLVERR: the fault, then the same call after the error is gone
  la s0, err_fn1
  POISON(s0, 32, 1, 1)
  TRAP_EXPECT(10f)
  call err_fn1
  li a0, 3
  j ib_fail
10:
  CHECK_TRAP(CAUSE_FETCH_ACCESS, s0, 4)
  la t0, trap_log
  lw t1, TRAP_EPC(t0)
  CHECK_REGS(t1, s0, 7)
  AXI_REMOVE(s0)
  beqz a0, 91f
  POISON(s0, 32, 0, 8)
  call err_fn1
  CHECK_EQ(a0, 11, 9)

  // 12-20: correct path, DECERR, long latency
  LATENCY(10, 40, 60, 12)
  la s0, err_fn2
  POISON(s0, 32, 1, 13)
  TRAP_EXPECT(20f)
  call err_fn2
  li a0, 15
  j ib_fail
20:
  CHECK_TRAP(CAUSE_FETCH_ACCESS, s0, 16)
  AXI_REMOVE(s0)
  POISON(s0, 32, 0, 19)
  call err_fn2
  CHECK_EQ(a0, 22, 20)

  // 21-30: the second half of a 32-bit instruction in an error line: mtval = address + 2
  LATENCY(1, 20, 70, 21)
  la s0, strad_insn
  POISON(s1, 4, 1, 22)
  TRAP_EXPECT(30f)
  call strad_fn
  li a0, 24
  j ib_fail
30:
  CHECK_TRAP(CAUSE_FETCH_ACCESS, s1, 25)
  la t0, trap_log
  lw t1, TRAP_EPC(t0)
  CHECK_REGS(t1, s0, 28)
  AXI_REMOVE(s1)
  POISON(s1, 4, 0, 29)
  li a0, 0
  call strad_fn
  CHECK_EQ(a0, 0x10, 30)

  // 33-37: wrong paths: the lines after the branch and after the return answer errors
  EVENTS()
  TRAP_EXPECT(92f)
  li s1, 0
  li s2, 12
40:
  // latency alternates between short and long
  andi t0, s2, 1
  beqz t0, 41f
  LATENCY(0, 2, 100, 33)
  j 42f
41:
  LATENCY(20, 50, 50, 34)
42:
  call wp_fn1
  add s1, s1, a0
  call wp_fn2
  add s1, s1, a0
  addi s2, s2, -1
  bnez s2, 40b
  CHECK_NO_TRAP(35)
  CHECK_EQ(s1, 12 * 12, 36)
  // the wrong-path lines were read, with errors, during the loop
  EVENTS()
  srli a0, a0, 16
  andi a0, a0, 0xff
  beqz a0, 94f
  AXI_CLEAR()

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS
91:
  li a0, 90
  j ib_fail
92:
  li a0, 91
  j ib_fail
94:
  li a0, 93
  j ib_fail

  MB_FUNCTIONS

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 32
err_fn1:
  li a0, 11
  ret
  .balign 32
  .skip 32
err_fn2:
  li a0, 22
  ret

  .balign 32
  .skip 64
strad_fn:
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
strad_insn:
  addi a0, a0, 0x10
  ret

  // a taken branch in the last word of its line; the next line answers SLVERR
  .balign 32
  .skip 64
wp_fn1:
  .rept 7
  nop
  .endr
  beq x0, x0, 50f
wp_bad1:
  .rept 8
  unimp
  .endr
50:
  li a0, 5
  ret

  // a return in the last word of its line; the next line answers DECERR
  .balign 32
  .skip 32
wp_fn2:
  li a0, 7
  .rept 6
  nop
  .endr
  ret
wp_bad2:
  .rept 8
  unimp
  .endr
  .option pop
