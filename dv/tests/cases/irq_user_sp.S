// irq_user_sp.S: a U-mode program with a hostile sp (pointing into data that M-mode owns)
// interrupted by source A (edge, priority 2) and A's entry preempted by source B (edge,
// priority 6) at delays that sweep B's arrival across A's entry and the first instructions
// of A's handler (run by ib_test_irq under the reference model). M-mode must never store
// through the U-mode sp: the 64-byte block around it holds a pattern that the program checks
// after every round, and U-mode itself stores nothing.
// The software contract (doc/irq.rst, "Entry from U-mode: stack pointer and entry guard"):
// mscratch holds the machine stack pointer while U-mode runs, and a handler that can be
// entered from U-mode switches to it within its first UGUARD instructions (1 at reset) before
// any access through sp. A is entered from U-mode only (M-mode runs with MIE = 0 outside the
// handlers, and A ranks below B) and switches with its first instruction; B, the highest, is
// never preempted and switches only when it finds MPP = U (tp is its scratch register, which
// no other code uses). A clears mstatus.MIE before it swaps back to the U-mode sp: an entry
// between that swap and its mret would see MPP = M and the U-mode sp (the swap back and the
// mret are a critical section of the contract). The trap entry (the round's ecall) switches
// the same way.
#include "ib_test.h"

#define SRC_A 3
#define SRC_B 11
#define PRIO_A 2
#define PRIO_B 6
#define ROUNDS 48
#define SPIN_LIMIT 4000
#define MSTATUS_MPP (3 << 11)
#define PMP_RWX_TOR 0x0F
#define PATTERN 0xC0DE0000

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
m_sp_save: .word 0
  .balign 16
victim: .space 64                       // M-mode's data, where U-mode points sp
m_stack: .space 512
m_stack_top:

  .text
  .globl main
main:
  csrsi mnstatus, 8                     // Smrnmi: NMIE holds off every interrupt until set
  la t0, exc_entry
  csrw mtvec, t0
  li t0, 0xffffffff
  csrw pmpaddr0, t0
  li t0, PMP_RWX_TOR
  csrw pmpcfg0, t0
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x038(s0)                      // TRIG0: both edge
  li t0, PRIO_A << (4 * SRC_A)
  sw t0, 0x080(s0)
  li t0, PRIO_B << (4 * (SRC_B - 8))
  sw t0, 0x084(s0)
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_b
  sw t0, 0x100 + 4 * SRC_B(s0)
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  // The pattern
  la t1, victim
  li t2, 16
  li t0, PATTERN
1:
  sw t0, 0(t1)
  addi t0, t0, 1
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b

  li s3, 0
round:
  // M-mode runs with MIE = 0 outside the handlers: the ecall's mret back to M-mode restored
  // MIE from the U-mode's MIE (1), and an entry here would find mscratch still holding the
  // U-mode sp that the trap entry swapped in.
  csrci mstatus, IB_MSTATUS_MIE
  // A at delay 2 + (round mod 4); B 0..11 cycles after it
  andi t0, s3, 3
  addi s4, t0, 2
  srli t1, s3, 2
  add s5, s4, t1
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, s4
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  or t0, t0, s5
  sw t0, 0(s1)
  la t0, m_sp_save
  sw sp, 0(t0)
  la t0, m_stack_top
  csrw mscratch, t0                     // M-mode's stack while U-mode runs
  li t0, MSTATUS_MPP
  csrc mstatus, t0                      // MPP = U
  la t0, user_body
  csrw mepc, t0
  addi s6, s3, 1                        // entries of each source expected by the end
  la sp, victim + 32                    // the hostile sp
  mret
back_in_m:
  la t0, m_sp_save
  lw sp, 0(t0)
  // M-mode stored nothing through the U-mode sp
  la t1, victim
  li t2, 16
  li t0, PATTERN
1:
  lw t3, 0(t1)
  bne t3, t0, corrupted
  addi t0, t0, 1
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, round
  TEST_PASS

corrupted:
  li a0, 40
  j ib_fail

// U-mode: waits (loads only) until both handlers of the round have run, then ecall.
  .balign 4
user_body:
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, 2f
  la t0, count_a
  lw t1, 0(t0)
  bne t1, s6, 1b
  la t0, count_b
  lw t1, 0(t0)
  bne t1, s6, 1b
2:
  ecall

// The frame of a handler: t0, t1 on the machine stack.
#define HANDLER_PUSH \
  addi sp, sp, -8;   \
  sw t0, 0(sp);      \
  sw t1, 4(sp)
#define HANDLER_POP  \
  lw t1, 4(sp);      \
  lw t0, 0(sp);      \
  addi sp, sp, 8

  .balign 4
handler_a:
  csrrw sp, mscratch, sp                // to the machine stack (entered from U-mode)
  HANDLER_PUSH
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  HANDLER_POP
  csrci mstatus, IB_MSTATUS_MIE         // no entry between the swap and mret (MPP would be M)
  csrrw sp, mscratch, sp                // back to the U-mode stack pointer
  mret

  .balign 4
handler_b:
  csrr tp, mstatus
  srli tp, tp, 11
  andi tp, tp, 3                        // MPP: 3 = M (nested in A), 0 = U
  bnez tp, 1f
  csrrw sp, mscratch, sp                // entered from U-mode: to the machine stack
1:
  HANDLER_PUSH
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  HANDLER_POP
  bnez tp, 2f
  csrrw sp, mscratch, sp                // back to the U-mode stack pointer
2:
  mret

// The mtvec base: the round's ecall from U-mode returns to M-mode at back_in_m; anything
// else fails (code 41).
  .balign 4
exc_entry:
  csrrw sp, mscratch, sp                // to the machine stack (the ecall comes from U-mode)
  HANDLER_PUSH
  csrr t0, mcause
  li t1, IB_EXC_ECALL_U
  bne t0, t1, 1f
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  la t0, back_in_m
  csrw mepc, t0
  HANDLER_POP
  mret
1:
  li a0, 41
  j ib_fail
