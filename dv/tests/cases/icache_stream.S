// icache_stream: fetch streams from the Memory region through the I-cache, with the memory
// agent's latency changed between the parts: hits after a first pass, conflict misses (five
// functions 8 KiB apart share one set, more than the four ways of ftl and the two of
// channel), capacity misses (a chain of 1,280 lines, 40 KiB, more than either cache), 32-bit
// instructions that straddle a line boundary (cold and warm, also into a way of another set),
// compressed code over lines, and the same code at zero-wait and at long latency.
// Code = check number.
#include "icache_mailbox.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)

  // 1-2: conflict: call the five functions round robin 6 times; each adds its index + 1
  li s0, 0
  li s1, 6
1:
  call conf0
  call conf1
  call conf2
  call conf3
  call conf4
  addi s1, s1, -1
  bnez s1, 1b
  CHECK_EQ(s0, 90, 1)

  // 3: capacity: two passes over the 40 KiB chain, long latency
  LATENCY(10, 30, 60, 30)
  li a0, 0
  call chain
  call chain
  li t6, 2560
  CHECK_REGS(a0, t6, 3)

  // 4: straddling instructions, cold, zero-wait memory
  LATENCY(0, 0, 100, 31)
  li a0, 0
  call straddle
  CHECK_EQ(a0, 0x333, 4)
  // 5: the same, warm
  li a0, 0
  call straddle
  CHECK_EQ(a0, 0x333, 5)

  // 6: compressed code over four lines, random latency
  LATENCY(1, 12, 70, 32)
  li a0, 0
  call rvc_run
  CHECK_EQ(a0, 64, 6)

  // 7: a loop over three lines, 50 passes (hits)
  li a0, 50
  call loop3
  CHECK_EQ(a0, 300, 7)

  // 8: the conflict set again after the capacity run, every one a miss or a hit
  li s0, 0
  call conf4
  call conf0
  call conf2
  CHECK_EQ(s0, 9, 8)

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  MB_FUNCTIONS

  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  // Five functions 8 KiB apart: the same set in ftl (8 KiB a way) and channel (2 KiB a way)
  .balign 32
conf0:
  addi s0, s0, 1
  ret
  .balign 8192
conf1:
  addi s0, s0, 2
  ret
  .balign 8192
conf2:
  addi s0, s0, 3
  ret
  .balign 8192
conf3:
  addi s0, s0, 4
  ret
  .balign 8192
conf4:
  addi s0, s0, 5
  ret

  // 1,280 lines: each adds 1 and jumps to the next line
  .balign 32
chain:
  .rept 1280
  addi a0, a0, 1
  j 2f
  .balign 32
2:
  .endr
  ret

  // 32-bit instructions at line offset 30 (over the boundary), after a compressed pad
  .balign 32
straddle:
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
  addi a0, a0, 0x003
  .rept 7
  nop
  .endr
  addi a0, a0, 0x030
  .rept 7
  nop
  .endr
  addi a0, a0, 0x300
  ret

  .balign 32
rvc_run:
  .option rvc
  .rept 64
  c.addi a0, 1
  .endr
  c.jr ra
  .option norvc

  .balign 32
loop3:
  mv t0, a0
  li a0, 0
3:
  addi a0, a0, 1
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  addi a0, a0, 1
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  addi a0, a0, 1
  nop
  nop
  nop
  nop
  nop
  nop
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, 3b
  ret
  .option pop
