// icache_basic: code fetched from the Memory region through the I-cache. main (ITCM) calls
// functions in .mem_text (Memory at 0x8000_0000): a straight run over several lines, a loop
// that hits after its first pass, a call from Memory back into ITCM and a return, a
// compressed stream, and calls to entries at byte offsets 4 to 28 of cold lines (the refill
// starts at the entry's beat). Code = check number.
#include "ib_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)

  // 1: a straight run of 24 instructions over three lines
  li a0, 0
  call mem_straight
  CHECK_EQ(a0, 276, 1)

  // 2: a loop of 64 passes (misses once, then hits)
  li a0, 64
  call mem_loop
  CHECK_EQ(a0, 192, 2)

  // 3: Memory calls ITCM and returns
  li a0, 5
  call mem_calls_itcm
  CHECK_EQ(a0, 15, 3)

  // 4: compressed instructions over lines
  li a0, 0
  call mem_rvc
  CHECK_EQ(a0, 40, 4)

  // 5: the same functions again (all hits)
  li a0, 0
  call mem_straight
  CHECK_EQ(a0, 276, 5)

  // 6: entries in the middle of cold lines (critical word first: the refill starts at the
  // beat of the entry), each line 256 bytes from the last, beyond the prefetch
  li a0, 0
  call mid4
  call mid8
  call mid12
  call mid16
  call mid20
  call mid24
  call mid28
  CHECK_EQ(a0, 7, 6)

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

itcm_add_ten:
  addi a0, a0, 10
  ret

  .section .mem_text, "ax", @progbits
  .balign 32
mem_straight:
  .irp n, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  addi a0, a0, \n
  .endr
  ret

  .balign 32
mem_loop:
  mv t0, a0
  li a0, 0
1:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, 1b
  ret

  .balign 32
mem_calls_itcm:
  addi sp, sp, -16
  sw ra, 12(sp)
  call itcm_add_ten
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

  .balign 32
  .option push
  .option rvc
mem_rvc:
  .rept 20
  c.addi a0, 2
  .endr
  c.jr ra
  .option pop

  // Functions that start at byte offset 4 to 28 of their line
  .option push
  .option norvc
  .irp off, 4, 8, 12, 16, 20, 24, 28
  .balign 256
  .rept \off / 4
  nop
  .endr
mid\off:
  addi a0, a0, 1
  ret
  .endr
  .option pop
