// irq_pop_exc.S: the nesting stack pops on the mret that ends a controller handler, whatever
// mcause holds, and never on the mret of an exception taken inside it (doc/irq.rst, "Return:
// mret"); run by ib_test_irq. Source A (priority 3) is entered while source B (priority 1) is
// pending too. A's handler saves mepc and mstatus, takes an ecall, restores them and returns.
// The ecall's handler returns with mret after it has set mcause to MCAUSE_SET (variant 0: the
// ecall's own cause, 11, as any exception handler leaves it; variant 1: 0x8000_000B, the
// cause of a controller entry, as a handler that restored an older mcause would). After the
// ecall returns, A checks that the level is still 3 and A still in service; after A's mret,
// B is entered (the level went back to 0), and at the end LEVEL, IVR and ACT are idle. Every
// entry, mret and pop is also checked by the reference model.
#include "ib_test.h"

#define SRC_A 5
#define SRC_B 6
#define SPIN_LIMIT 2000

  .data
  .balign 4
variant:                                // mcause the ecall handler leaves
  .word 0
a_level:                                // LEVEL read by A after its ecall returned
  .word 0
a_ivr:                                  // IVR read by A after its ecall returned
  .word 0
count_a:
  .word 0
count_b:
  .word 0
count_ecall:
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
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_b
  sw t0, 0x100 + 4 * SRC_B(s0)
  li t0, (3 << (4 * SRC_A)) | (1 << (4 * SRC_B))
  sw t0, 0x080(s0)                      // PRIO0
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, 1 << 11
  csrs mie, t0                          // MEIE
  li s2, 0                              // variant
next_variant:
  la t0, variant
  li t1, IB_EXC_ECALL_M
  beqz s2, 1f
  li t1, IB_MCAUSE_IRQC
1:
  sw t1, 0(t0)
  la t0, count_b
  lw s3, 0(t0)
  // Both pending with MIE = 0, then MIE = 1: A (priority 3) first, B after A's mret.
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  sw t0, 0(s1)
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x030(s0)                      // ISP0
  csrsi mstatus, 8
  li t3, SPIN_LIMIT
2:
  addi t3, t3, -1
  beqz t3, timeout
  la t0, count_b
  lw t1, 0(t0)
  beq t1, s3, 2b                        // until B has been entered
  csrci mstatus, 8
  la t0, a_level
  lw t1, 0(t0)
  CHECK_EQ(t1, 3 | (1 << 8), 1)         // level 3, depth 1 inside A after the ecall
  la t0, a_ivr
  lw t1, 0(t0)
  CHECK_EQ(t1, SRC_A, 2)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 3)                    // LEVEL idle after both returned
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 4)
  lw t0, 0x040(s0)
  CHECK_EQ(t0, 0, 5)
  addi s2, s2, 1
  li t0, 2
  blt s2, t0, next_variant
  la t0, count_a
  lw t1, 0(t0)
  CHECK_EQ(t1, 2, 6)
  la t0, count_ecall
  lw t1, 0(t0)
  CHECK_EQ(t1, 2, 7)
  lw ra, 0(sp)
  addi sp, sp, 16
  TEST_PASS
timeout:
  li a0, 8
  j ib_fail

// Source A: takes an ecall (saving and restoring mepc and mstatus around it), then reads LEVEL
// and IVR.
  .balign 4
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mepc
  csrr t1, mstatus
  ecall
  csrw mstatus, t1
  csrw mepc, t0
  li t2, IB_IRQC_BASE
  lw t0, 0x050(t2)
  la t1, a_level
  sw t0, 0(t1)
  lw t0, 0x048(t2)
  la t1, a_ivr
  sw t0, 0(t1)
  la t0, count_a
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

  .balign 4
handler_b:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t0, count_b
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 8
  mret

// Trap entry: only the ecall of A's handler; returns after it with mcause set to the variant.
  .balign 4
trap_entry:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  csrr t0, mcause
  li t1, IB_EXC_ECALL_M
  bne t0, t1, bad_trap
  la t0, count_ecall
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  la t0, variant
  lw t1, 0(t0)
  csrw mcause, t1
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 8
  mret
bad_trap:
  li a0, 9
  j ib_fail
