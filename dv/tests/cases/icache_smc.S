// icache_smc: self-modifying code in the Memory region. A function in Memory runs from the
// I-cache; the program stores new instructions over it (through the D-cache), runs fence.i
// (the D-cache is cleaned and the I-cache invalidated) and calls it again: the new code must
// run. Also: a rewrite under long memory latency, a rewrite of both halves of a 32-bit
// instruction that straddles a line boundary, twenty rewrites in a loop, and fence.i in
// Memory code whose following lines miss at long latency (the AXI timeout raised), so that
// the invalidation reaches the I-cache while their refills are outstanding.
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

  // 8: fence.i in Memory code while the fetch behind it misses: with the instruction master's
  // AXI timeout raised to 8000 cycles and latencies of 800 to 2500, the invalidation reaches
  // the I-cache while those refills are outstanding (their lines must never be used)
  li t0, FC_BASE
  li t1, 8000
  sw t1, FC_AXI_TMO_I(t0)
  LATENCY(800, 2500, 100, 80)
  li a0, 0
  call far_fn
  CHECK_EQ(a0, 7, 8)
  li a0, 0
  call far_fn
  CHECK_EQ(a0, 7, 9)
  LATENCY(1, 20, 70, 81)
  li t0, FC_BASE
  li t1, 0x400
  sw t1, FC_AXI_TMO_I(t0)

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

  .balign 4096
far_fn:
  fence.i
  .rept 40
  nop
  .endr
  li a0, 7
  ret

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
