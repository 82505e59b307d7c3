// tohost_loop: a program that keeps storing after its end-of-test store, as the riscv-tests
// environment's write_tohost loop does: a few stores into DTCM, then tohost = 1 (pass) and,
// forever, tohost and the word after it again, with a count stored into DTCM in between.
// The run ends at the first tohost store: the stores after it are not the run's.
#include "ib_test.h"

  .section .bss
  .align 3
loop_buf:
  .skip 64

  .text
  .globl main
main:
  la s0, loop_buf
  li t0, 0x11223344
  sw t0, 0(s0)
  sw t0, 4(s0)
  lw t1, 4(s0)
  CHECK_REGS(t0, t1, 1)
  la s1, tohost
  li gp, 1
write_tohost:
  sw gp, 0(s1)
  sw zero, 4(s1)
  addi t2, t2, 1
  sw t2, 8(s0)
  j write_tohost
