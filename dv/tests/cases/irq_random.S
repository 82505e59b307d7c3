// irq_random.S: random source traffic against the reference model's interrupt controller
// (doc/irq.rst), run by ib_test_irq. Sources 0..15 get random priorities (1..7) and their own
// handlers; LEVEL_MASK names the level sources, the others are edge sources. The test bench
// raises random bursts of sources at random gaps (40 to 440 cycles) (IB_TB_IRQ_RANDOM_CTRL) while the main line
// runs divides, store bursts, LR/SC and branches and, every eighth round, changes the priority
// of a random source, the threshold (0..2) and the enable of a random source. Handlers run
// with interrupts enabled and nest as the priorities allow; a level source's handler lowers
// its line first; each busy-waits a random time. The model checks every entry (source, its
// priority against the threshold and the current level, the winner, mepc, handler address)
// and every pop. At the end every source is enabled with the threshold at 0, and the program
// waits until nothing is pending or in service.
#include "ib_test.h"

#define NSRC_RND 16
#define LEVEL_MASK 0x4C21
#define ROUNDS 1600
#define SPIN_LIMIT 20000

  .data
  .balign 4
counts: .space 4 * NSRC_RND
scratch: .space 64

  .text
  .globl main
main:
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  la s5, scratch
  li s11, 0x2468ACE1
  li t0, 0xffff & ~LEVEL_MASK
  sw t0, 0x038(s0)                      // TRIG0
  // Random priorities 1..7, two PRIO words of eight 4-bit fields
  li s2, 0
1:
  call rand7
  mv s3, a0
  li s4, 1
2:
  call rand7
  slli t0, s4, 2
  sll t1, a0, t0
  or s3, s3, t1
  addi s4, s4, 1
  li t0, 8
  blt s4, t0, 2b
  slli t0, s2, 2
  add t0, t0, s0
  sw s3, 0x080(t0)
  addi s2, s2, 1
  li t0, 2
  blt s2, t0, 1b
  // Handlers: VEC[i] = r<i>, 16 bytes apart
  la t1, r0
  li s2, 0
1:
  slli t0, s2, 2
  add t0, t0, s0
  slli t2, s2, 4
  add t2, t2, t1
  sw t2, 0x100(t0)
  addi s2, s2, 1
  li t0, NSRC_RND
  blt s2, t0, 1b
  li t0, 0xffff
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE
  li t0, IB_TB_IRQ_RANDOM_CTRL | IB_TB_IRQ_RANDOM_ON | LEVEL_MASK
  sw t0, 0(s1)

  li s3, 0
round:
  mv a1, s3
  mv a2, s5
  call work
  andi t0, s3, 7
  bnez t0, 3f
  // Reconfiguration: the priority of a random source, the threshold, an enable
  call rand7
  mv s4, a0                             // new priority
  call rand16
  mv s6, a0                             // source
  srli t0, s6, 3
  slli t0, t0, 2
  add s7, t0, s0                        // its PRIO word
  lw t1, 0x080(s7)
  andi t2, s6, 7
  slli t2, t2, 2
  li t3, 15
  sll t3, t3, t2
  not t3, t3
  and t1, t1, t3
  sll t0, s4, t2
  or t1, t1, t0
  sw t1, 0x080(s7)
  call rand16
  andi t0, a0, 3
  li t1, 3
  bne t0, t1, 4f
  li t0, 2
4:
  sw t0, 0x054(s0)                      // THRESH 0..2
  call rand16
  li t1, 1
  sll t1, t1, a0
  andi t0, s3, 8
  beqz t0, 5f
  sw t1, 0x028(s0)                      // CIE
  j 3f
5:
  sw t1, 0x020(s0)                      // SIE
3:
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, round

  li t0, IB_TB_IRQ_RANDOM_CTRL
  sw t0, 0(s1)
  sw zero, 0x054(s0)
  li t0, 0xffff
  sw t0, 0x020(s0)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  lw t0, 0x008(s0)                      // IPR0
  bnez t0, 1b
  lw t0, 0x040(s0)                      // ACT0
  bnez t0, 1b
  NOPS(40)
  lw t0, 0x008(s0)
  bnez t0, 1b
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 1)
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 2)
  // Some source was entered
  la t1, counts
  li t2, 0
  li s2, 0
1:
  lw t0, 0(t1)
  add t2, t2, t0
  addi t1, t1, 4
  addi s2, s2, 1
  li t0, NSRC_RND
  blt s2, t0, 1b
  bnez t2, 1f
  li a0, 3
  j ib_fail
1:
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// LFSR in s11: rand16 gives 0..15, rand7 1..7 (uses t0, t1).
rand16:
  srli t0, s11, 1
  andi a0, s11, 1
  neg a0, a0
  li t1, 0xA3000000
  and a0, a0, t1
  xor s11, t0, a0
  andi a0, s11, 15
  ret
rand7:
  mv t2, ra
1:
  call rand16
  andi a0, a0, 7
  beqz a0, 1b
  mv ra, t2
  ret

// One piece of work of kind a1 mod 4 on the buffer at a2 (uses t0-t3).
work:
  andi t0, a1, 3
  beqz t0, work_div
  addi t0, t0, -1
  beqz t0, work_stores
  addi t0, t0, -1
  beqz t0, work_lrsc
  lw t1, 0(a2)
  addi t1, t1, 1
  sw t1, 0(a2)
  andi t2, t1, 1
  beqz t2, 2f
  xor t3, t1, a1
2:
  ret
work_div:
  lw t1, 8(a2)
  addi t1, t1, 1237
  sw t1, 8(a2)
  li t2, 7
  div t3, t1, t2
  rem t0, t3, t2
  sw t0, 12(a2)
  ret
work_stores:
  sw a1, 16(a2)
  sb a1, 20(a2)
  sh a1, 22(a2)
  sw a1, 24(a2)
  fence
  ret
work_lrsc:
  addi t1, a2, 40
  lr.w t2, (t1)
  add t2, t2, a1
  sc.w t3, t2, (t1)
  ret

// Handlers r0..r15, 16 bytes each: save t0, load the source number, go to rnd_common.
.macro RSTUB i
  .balign 16
r\i:
  addi sp, sp, -32
  sw t0, 0(sp)
  li t0, \i
  j rnd_common
.endm
  .balign 16
  RSTUB 0
  RSTUB 1
  RSTUB 2
  RSTUB 3
  RSTUB 4
  RSTUB 5
  RSTUB 6
  RSTUB 7
  RSTUB 8
  RSTUB 9
  RSTUB 10
  RSTUB 11
  RSTUB 12
  RSTUB 13
  RSTUB 14
  RSTUB 15

rnd_common:
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  li t1, IB_IRQC_IVR
  lw t2, 0(t1)
  CHECK_REGS(t2, t0, 100)
  li t1, LEVEL_MASK
  srl t1, t1, t0
  andi t1, t1, 1
  beqz t1, 1f
  li t1, IB_TB_IRQ_CLR
  sw t0, 0(t1)                          // the device lowers its line
  lw t2, 0(t1)                          // read back: the store has reached the device
1:
  la t1, counts
  slli t2, t0, 2
  add t1, t1, t2
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  csrr t1, mcycle
  andi t1, t1, 15
2:
  addi t1, t1, -1
  bgez t1, 2b
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 32
  mret
