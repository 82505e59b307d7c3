// icache_smc: self-modifying code in the Memory region. A function in Memory runs from the
// I-cache; the program stores new instructions over it (through the D-cache), runs fence.i
// (the D-cache is cleaned and the I-cache invalidated) and calls it again: the new code must
// run. Also: the rewrite of a function whose line is in the I-cache and the next line is
// still being prefetched (fence.i during a refill), a rewrite of both halves of a 32-bit
// instruction that straddles a line boundary, and a rewrite under long memory latency.
// Code = check number.
#include "icache_mailbox.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)

  // 1: the original code
  call smc_fn
  CHECK_EQ(a0, 1, 1)
  call smc_fn
  CHECK_EQ(a0, 1, 2)

  // 3: rewrite "li a0, 1" into "li a0, 2"; fence.i; the new code runs
  la t0, smc_fn
  la t1, tmpl_li2
  lw t2, 0(t1)
  sw t2, 0(t0)
  fence.i
  call smc_fn
  CHECK_EQ(a0, 2, 3)

  // 4: rewrite again into "li a0, 3" right after a cold call (its prefetches in flight: the
  // latency is drawn up to 600 cycles, below the instruction master's AXI timeout of 1024)
  LATENCY(10, 600, 100, 40)
  call cold_fn
  la t0, smc_fn
  la t1, tmpl_li3
  lw t2, 0(t1)
  sw t2, 0(t0)
  fence.i
  call smc_fn
  CHECK_EQ(a0, 3, 4)
  LATENCY(1, 20, 70, 41)

  // 5: the straddling instruction: "addi a0, a0, 0x10" becomes "addi a0, a0, 0x20"; its
  // halves lie in two lines
  li a0, 0
  call strad_fn
  CHECK_EQ(a0, 0x10, 5)
  la t0, strad_insn
  la t1, tmpl_add20
  lhu t2, 0(t1)
  sh t2, 0(t0)
  lhu t2, 2(t1)
  sh t2, 2(t0)
  fence.i
  li a0, 0
  call strad_fn
  CHECK_EQ(a0, 0x20, 6)

  // 7: twenty rewrites in a loop: the function returns the loop count
  li s0, 1
  li s1, 21
7:
  la t0, smc_fn
  // li a0, s0 encoded: addi a0, x0, imm (imm in [31:20])
  slli t2, s0, 20
  li t3, 0x00000513
  or t2, t2, t3
  sw t2, 0(t0)
  fence.i
  call smc_fn
  CHECK_REGS(a0, s0, 7)
  addi s0, s0, 1
  bne s0, s1, 7b

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  MB_FUNCTIONS

  .option push
  .option norvc
tmpl_li2:
  li a0, 2
tmpl_li3:
  li a0, 3
tmpl_add20:
  addi a0, a0, 0x20
  .option pop

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 32
smc_fn:
  li a0, 1
  ret

  .balign 32
cold_fn:
  .rept 6
  nop
  .endr
  ret
  .rept 24
  nop
  .endr

  .balign 32
strad_fn:
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
strad_insn:
  addi a0, a0, 0x10
  ret
  .option pop
