// nmi_nest.S: resumable NMIs (Smrnmi) nested with other traps (run by ib_test_nmi; every NMI
// is asked for with a store of 0 to IB_TB_NMI_ARM, a pulse right after the store retires).
// 1. In M-mode the first NMI enters with mnstatus.NMIE = 0 and MNPP = M and asks for a second
//    NMI, which stays pending while NMIE = 0 (the handler spins and sees no second entry); an
//    ecall inside the NMI handler is an ordinary exception (mcause 11, mepc the ecall, NMIE
//    still 0 in its handler) whose mret returns into the NMI handler; after mnret the pending
//    NMI is taken at once, with the same mnepc as the first.
// 2. In U-mode an NMI enters with MNPP = U and mnret returns to U-mode; an ecall brings the
//    program back to M-mode.
// Exceptions and the NMI share one entry (mtvec and mnevec): mnstatus.NMIE = 1 means an
// exception; NMIE = 0 with s9 set (inside the NMI handler) an exception there; else an NMI.
// Registers: s8 NMI entries, s9 inside the NMI handler, s10/s11/tp NMI-handler scratch and the
// first mnepc, a6 exceptions taken, a3/a4 exception-handler scratch.
#include "ib_test.h"

#define MNSTATUS_NMIE 0x8
#define MNSTATUS_MNPP 0x1800
#define MSTATUS_MPP 0x1800
#define WAIT_LOOPS 500
#define SPIN_LOOPS 100
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073

  .text
  .globl main
main:
  la t0, trap_entry
  csrw mtvec, t0
  // Exceptions in M-mode while NMIE = 0 go to mnevec (0x7C8, the RNMI exception handler):
  // the same entry, which tells them apart by s9.
  csrw 0x7C8, t0
  li s8, 0
  li s9, 0
  li a6, 0
  csrr t1, mnstatus
  andi t1, t1, MNSTATUS_NMIE
  CHECK_EQ(t1, MNSTATUS_NMIE, 1)  // set by crt0 (its reset value 0 is checked there)
  csrsi mnstatus, MNSTATUS_NMIE

  // 1. Nested NMI and an exception inside the NMI handler
  li t0, IB_TB_NMI_ARM
  sw zero, 0(t0)
  li t1, WAIT_LOOPS
1:
  li t2, 2
  beq s8, t2, 2f
  addi t1, t1, -1
  bnez t1, 1b
  li a0, 2
  j ib_fail
2:
  CHECK_EQ(a6, 1, 3)

  // 2. An NMI in U-mode
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_round
  csrw mepc, t0
  mret
user_round:
  li t0, IB_TB_NMI_ARM
  sw zero, 0(t0)
  li t1, WAIT_LOOPS
1:
  li t2, 3
  beq s8, t2, 2f
  addi t1, t1, -1
  bnez t1, 1b
  li a0, 4
  j ib_fail
2:
  ecall                     // back to M-mode
  CHECK_EQ(a6, 2, 5)
  csrr t1, mnstatus
  andi t1, t1, MNSTATUS_NMIE
  CHECK_EQ(t1, MNSTATUS_NMIE, 6)
  TEST_PASS

  .balign 4
trap_entry:
  csrr tp, mnstatus
  andi tp, tp, MNSTATUS_NMIE
  bnez tp, exception
  bnez s9, exception
nmi:
  li s9, 1
  addi s8, s8, 1
  csrr tp, mncause
  bgez tp, fail_nmi_cause
  slli tp, tp, 1
  bnez tp, fail_nmi_cause
  csrr s10, mnstatus
  li tp, 1
  beq s8, tp, nmi_first
  li tp, 2
  beq s8, tp, nmi_second
  // Third entry: from U-mode
  bnez s10, fail_nmi_status // NMIE = 0, MNPP = U
  j nmi_return
nmi_first:
  li tp, MNSTATUS_MNPP
  bne s10, tp, fail_nmi_status
  csrr s11, mnepc
  li tp, IB_TB_NMI_ARM
  sw zero, 0(tp)            // a second NMI, pending until mnret
  li tp, SPIN_LOOPS
1:
  addi tp, tp, -1
  bnez tp, 1b
  li tp, 1
  bne s8, tp, fail_nested
nmi_ecall:
  ecall
  csrr tp, mnstatus          // the exception left mnstatus alone: NMIE = 0, MNPP = M
  li s10, MNSTATUS_MNPP
  bne tp, s10, fail_nmi_status
  j nmi_return
nmi_second:
  li tp, MNSTATUS_MNPP
  bne s10, tp, fail_nmi_status
  csrr tp, mnepc
  bne tp, s11, fail_nmi_epc
nmi_return:
  li s9, 0
  MNRET

exception:
  addi a6, a6, 1
  csrr a3, mcause
  beqz s9, 1f
  // Inside the NMI handler: the ecall at nmi_ecall, with NMIE still 0
  li a4, IB_EXC_ECALL_M
  bne a3, a4, fail_exc
  csrr a3, mepc
  la a4, nmi_ecall
  bne a3, a4, fail_exc
  csrr a3, mnstatus
  andi a3, a3, MNSTATUS_NMIE
  bnez a3, fail_exc
  j 2f
1:
  // From U-mode: return in M-mode
  li a4, IB_EXC_ECALL_U
  bne a3, a4, fail_exc
  li a3, MSTATUS_MPP
  csrs mstatus, a3
2:
  csrr a3, mepc
  addi a3, a3, 4
  csrw mepc, a3
  mret

fail_nmi_cause:
  li a0, 10
  j ib_fail
fail_nmi_status:
  li a0, 11
  j ib_fail
fail_nested:
  li a0, 12
  j ib_fail
fail_nmi_epc:
  li a0, 13
  j ib_fail
fail_exc:
  li a0, 14
  j ib_fail
