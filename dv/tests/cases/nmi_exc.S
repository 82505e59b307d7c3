// nmi_exc.S: exceptions inside the NMI handler (Smrnmi, mnstatus.NMIE = 0), run by
// ib_test_nmi, which pulses nmi_i a programmed delay after each store to IB_TB_NMI_ARM. The
// handler takes an ecall and then a load access fault (a load of a system-register offset
// with no register, which answers err); each is an exception, not a new NMI: it writes mepc,
// mcause and mtval, leaves mnepc, mncause and mnstatus alone (NMIE stays 0, MNPP the
// interrupted privilege), and its handler returns with mret into the NMI handler, which then
// checks mnepc, mncause and mnstatus against the values it read on entry and returns with
// mnret to the interrupted main line. Eight rounds at delays 0..7 behind the arm store.
// An exception in M-mode while NMIE = 0 is taken at the RNMI exception trap handler address,
// the custom CSR mnevec (0x7C8; doc/irq.rst, "NMI"), with mstatus.MPP = M: the program points
// mnevec at exc_vec before it sets NMIE. The mtvec base sees the NMI only with NMIE = 0; an
// exception of the NMI handler that reaches it (the flag in_nmi set) fails (code 35).
#include "ib_test.h"

#define ROUNDS 8
#define MNSTATUS_NMIE 0x8
#define MNRET .word 0x70200073
#define NO_REG (IB_IRQC_BASE + 0x05C)   // block 0 offset without a register: err
#define SPIN_LIMIT 2000

  .data
  .balign 4
in_nmi: .word 0
count_nmi: .word 0
exc_n: .word 0
exc_log: .space 4 * 8                   // per exception: mcause, mepc, mtval, mnstatus
saved_mnepc: .word 0

  .text
  .globl main
main:
  la t0, entry
  csrw mtvec, t0
  la t0, exc_vec
  csrw 0x7C8, t0                        // mnevec: exceptions while NMIE = 0
  csrr t1, 0x7C8
  CHECK_REGS(t1, t0, 4)
  csrsi mnstatus, MNSTATUS_NMIE
  li s0, 0
round:
  la t0, count_nmi
  lw s1, 0(t0)
  li t0, IB_TB_NMI_ARM
  sw s0, 0(t0)                          // an NMI s0 cycles after this store
  li s2, SPIN_LIMIT
1:
  addi s2, s2, -1
  beqz s2, timeout
  la t0, count_nmi
  lw t1, 0(t0)
  beq t1, s1, 1b
  csrr t2, mnstatus
  andi t2, t2, MNSTATUS_NMIE
  CHECK_EQ(t2, MNSTATUS_NMIE, 1)        // mnret set NMIE again
  addi s0, s0, 1
  li t0, ROUNDS
  blt s0, t0, round
  la t0, count_nmi
  lw t1, 0(t0)
  CHECK_EQ(t1, ROUNDS, 2)
  la t0, exc_n
  lw t1, 0(t0)
  CHECK_EQ(t1, 2 * ROUNDS, 3)
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// The mtvec base: an exception with NMIE = 1 goes to the start-up code's entry (none is
// expected); with NMIE = 0 it is the NMI, and it is not one while the NMI handler runs.
  .balign 4
entry:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  csrr t0, mnstatus
  andi t0, t0, MNSTATUS_NMIE
  bnez t0, not_nmi
  la t1, in_nmi
  lw t0, 0(t1)
  bnez t0, exc_at_mtvec
  // The NMI handler
  li t0, 1
  sw t0, 0(t1)
  csrr t2, mnepc
  la t1, saved_mnepc
  sw t2, 0(t1)
  la t1, count_nmi
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  ecall                                 // exception 1 inside the NMI handler
  li t0, NO_REG
  lw t1, 0(t0)                          // exception 2: load access fault
  csrr t0, mnepc
  la t1, saved_mnepc
  lw t1, 0(t1)
  bne t0, t1, bad_mnepc
  csrr t0, mncause
  li t1, IB_MCAUSE_NMI
  bne t0, t1, bad_mncause
  csrr t0, mnstatus
  andi t0, t0, MNSTATUS_NMIE
  bnez t0, bad_nmie
  la t1, in_nmi
  sw zero, 0(t1)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  MNRET

// mnevec: an exception inside the NMI handler, logged, checked, resumed after it with mret.
  .balign 4
exc_vec:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  la t1, in_nmi
  lw t0, 0(t1)
  beqz t0, bad_exc_vec                  // only the NMI handler runs with NMIE = 0
  la t1, exc_n
  lw t0, 0(t1)
  addi t2, t0, 1
  sw t2, 0(t1)
  andi t0, t0, 1                        // 0: the ecall, 1: the load
  slli t0, t0, 4
  la t1, exc_log
  add t1, t1, t0
  csrr t2, mcause
  sw t2, 0(t1)
  csrr t3, mepc
  sw t3, 4(t1)
  csrr t2, mtval
  sw t2, 8(t1)
  csrr t2, mnstatus
  sw t2, 12(t1)
  andi t2, t2, MNSTATUS_NMIE
  bnez t2, bad_nmie                     // NMIE stays 0
  csrr t2, mcause
  li t0, IB_EXC_ECALL_M
  beq t2, t0, 1f
  li t0, IB_EXC_LOAD_ACCESS
  bne t2, t0, bad_cause
  csrr t2, mtval
  li t0, NO_REG
  bne t2, t0, bad_tval
1:
  addi t3, t3, 4                        // both are 4-byte instructions
  csrw mepc, t3
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret

not_nmi:
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  j ib_trap_entry

bad_mnepc:
  li a0, 30
  j ib_fail
bad_mncause:
  li a0, 31
  j ib_fail
bad_nmie:
  li a0, 32
  j ib_fail
bad_cause:
  li a0, 33
  j ib_fail
bad_tval:
  li a0, 34
  j ib_fail
exc_at_mtvec:
  li a0, 35
  j ib_fail
bad_exc_vec:
  li a0, 36
  j ib_fail
