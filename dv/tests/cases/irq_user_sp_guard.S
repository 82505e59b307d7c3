// irq_user_sp_guard.S: a U-mode program with a hostile stack pointer cannot make M-mode code store
// through it (doc/irq.rst, "Entry from U-mode: stack pointer and entry guard"); run by
// ib_test_irq. U-mode points sp just above four victim words in DTCM, asks for source A
// (priority 1) and then for source B (priority 2) B_AFTER + k cycles later (k = 0..ROUNDS-1),
// and spins, so that over the rounds B comes before A's entry, with it, inside A's prologue
// and later. A's handler switches to the machine stack with csrrw sp, mscratch, sp as its
// first instruction (UGUARD = 1 at reset) and clears mstatus.MIE before it swaps back. B's
// handler switches only when it finds MPP = U; entered from M-mode (nested in A) it pushes
// four words through sp as it finds it: were B entered between A's entry and A's first
// instruction, its pushes would land on the victim words. Each round checks the victims and
// one entry of A and one of B; tp is B's scratch (no other code uses it). An ecall brings
// U-mode back to M-mode through the test's own trap entry, which switches sp the same way.
#include "ib_test.h"

#define SRC_A 1
#define SRC_B 2
#define ROUNDS 24
#define DELAY_A 20
#define B_AFTER 0
#define USER_SPIN 300
#define A_SPIN 24
#define MAGIC 0x5a5a5a5a

  .data
  .balign 16
victim:
  .word 0, 0, 0, 0
hostile_top:
  .word 0
count_a:
  .word 0
count_b:
  .word 0
b_nested:                               // B entries that found mstatus.MPP = M
  .word 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 0(sp)
  la t0, trap_entry
  csrw mtvec, t0
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  lw t0, 0x064(s0)                      // UGUARD resets to 1
  CHECK_EQ(t0, 1, 1)
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_b
  sw t0, 0x100 + 4 * SRC_B(s0)
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x038(s0)                      // TRIG0: both edge
  li t0, (1 << (4 * SRC_A)) | (2 << (4 * SRC_B))
  sw t0, 0x080(s0)                      // PRIO0
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, 1 << 11
  csrs mie, t0                          // MEIE
  li s2, 0                              // k
round:
  la t0, victim
  li t1, MAGIC
  sw t1, 0(t0)
  sw t1, 4(t0)
  sw t1, 8(t0)
  sw t1, 12(t0)
  csrw mscratch, sp                     // the machine stack pointer while U-mode runs
  li s3, IB_TB_IRQ_ARM_VALUE(SRC_A, DELAY_A)
  li s4, IB_TB_IRQ_ARM_VALUE(SRC_B, DELAY_A + B_AFTER)
  add s4, s4, s2
  li t0, IB_MSTATUS_MPP_M
  csrc mstatus, t0                      // MPP = U
  la t0, user_code
  csrw mepc, t0
  mret
user_code:
  la sp, hostile_top                    // hostile: pushes below it hit the victim words
  sw s3, 0(s1)                          // request A, then B
  sw s4, 0(s1)
  li t3, USER_SPIN
1:
  addi t3, t3, -1
  bnez t3, 1b
  ecall                                 // back to M-mode at user_back, sp switched
user_back:
  la t0, victim
  lw t1, 0(t0)
  CHECK_EQ(t1, MAGIC, 10)
  lw t1, 4(t0)
  CHECK_EQ(t1, MAGIC, 11)
  lw t1, 8(t0)
  CHECK_EQ(t1, MAGIC, 12)
  lw t1, 12(t0)
  CHECK_EQ(t1, MAGIC, 13)
  addi t2, s2, 1
  la t0, count_a
  lw t1, 0(t0)
  CHECK_REGS(t1, t2, 14)
  la t0, count_b
  lw t1, 0(t0)
  CHECK_REGS(t1, t2, 15)
  addi s2, s2, 1
  li t0, ROUNDS
  blt s2, t0, round
  la t0, b_nested
  lw t1, 0(t0)
  bnez t1, 1f                           // some rounds nest B in A
  li a0, 16
  j ib_fail
1:
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 17)                   // LEVEL 0, depth 0
  lw ra, 0(sp)
  addi sp, sp, 16
  TEST_PASS

// Source A: entered from U-mode; its first instruction switches to the machine stack.
  .balign 4
handler_a:
  csrrw sp, mscratch, sp
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t0, count_a
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  li t1, A_SPIN
1:
  addi t1, t1, -1
  bnez t1, 1b
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 16
  csrci mstatus, IB_MSTATUS_MIE         // no entry between the swap and mret (MPP would be M)
  csrrw sp, mscratch, sp                // back to the U-mode stack pointer
  mret

// Source B: from U-mode it switches to the machine stack (tp: MPP); from M-mode (nested in
// A) it pushes through sp as it finds it.
  .balign 4
handler_b:
  csrr tp, mstatus
  srli tp, tp, 11
  andi tp, tp, 3                        // MPP: 3 = M, 0 = U
  bnez tp, 1f
  csrrw sp, mscratch, sp
1:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  la t0, count_b
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  beqz tp, 2f
  la t0, b_nested
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
2:
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 16
  bnez tp, 3f
  csrrw sp, mscratch, sp                // back to the U-mode stack pointer
3:
  mret

// Trap entry: only the ecall from U-mode; switches to the machine stack and returns to M-mode
// at user_back.
  .balign 4
trap_entry:
  csrrw sp, mscratch, sp
  csrr t0, mcause
  li t1, IB_EXC_ECALL_U
  bne t0, t1, bad_trap
  li t0, IB_MSTATUS_MPP_M
  csrs mstatus, t0
  la t0, user_back
  csrw mepc, t0
  mret
bad_trap:
  li a0, 20
  j ib_fail
