// nmi_irq_entry.S: an NMI around the entry of a machine software interrupt (run by
// ib_test_nmi). Each trial asks the test bench for an NMI pulse d cycles after the request
// store retires (IB_TB_NMI_ARM, d = 0..OFFSETS-1), then raises MSIP:
// 1. in M-mode with mstatus.MIE and mie.MSIE set, after a dependent chain of SPACER
//    instructions, so that the offsets reach from before the interrupt's entry, through its
//    first instructions, to its mret;
// 2. from U-mode: MSIP is raised while MIE = 0 in M-mode and the NMI requested just before
//    the mret into U-mode, where the interrupt is taken at once; the interrupt's mret returns
//    to U-mode, and an NMI taken in U-mode returns there with mnret.
// Whatever the NMI's timing, the interrupt handler must find mcause 0x8000_0003 both at its
// entry and at its end and the same mepc at both (the NMI keeps its own state in mnepc and
// mncause); exactly one interrupt and exactly one NMI are taken per trial. Exceptions,
// interrupts and the NMI share the mtvec base; the entry tells the NMI apart by
// mnstatus.NMIE = 0. Register use: s0 offset d, s1 MSIP address, s3 NMI count at the trial's
// start, s6 = 1, s8 NMI count, s9 interrupts taken, s10/s11/a4 handler scratch, tp entry
// scratch (the NMI path uses tp only and returns with tp = NMIE, the value an interrupted
// entry read).
#include "ib_test.h"

#define OFFSETS 24
#define WAIT_LOOPS 500
#define SPACER 8
#define MNSTATUS_NMIE 0x8
#define MSTATUS_MIE 0x8
#define MSTATUS_MPIE 0x80
#define MSTATUS_MPP 0x1800
#define MIE_MSIE 0x8
#define MIP_MSIP 0x8
#define MCAUSE_MSI 0x80000003
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073

// The end of a trial: one interrupt and one NMI (waited for).
  .macro TRIAL_END
  li t2, WAIT_LOOPS
1:
  bnez s9, 2f
  addi t2, t2, -1
  bnez t2, 1b
  j fail_no_irq
2:
  li t2, WAIT_LOOPS
3:
  bne s8, s3, 4f
  addi t2, t2, -1
  bnez t2, 3b
  j fail_no_nmi
4:
  .endm

  .text
  .globl main
main:
  la t0, trap_entry
  csrw mtvec, t0
  csrsi mnstatus, MNSTATUS_NMIE
  li s1, IB_MSIP
  li s6, 1
  li s8, 0
  li t0, MIE_MSIE
  csrs mie, t0

  // 1. M-mode
  li s0, 0
m_trial:
  li s9, 0
  mv s3, s8
  li t0, IB_TB_NMI_ARM
  sw s0, 0(t0)
  csrsi mstatus, MSTATUS_MIE
  li t2, 0
  .rept SPACER
  addi t2, t2, 1
  .endr
  sw s6, 0(s1)
  TRIAL_END
  csrci mstatus, MSTATUS_MIE
  CHECK_EQ(s9, 1, 10)
  addi t3, s3, 1
  bne s8, t3, fail_nmi_count
  addi s0, s0, 1
  li t1, OFFSETS
  blt s0, t1, m_trial

  // 2. From U-mode (MIE = 0 in M-mode: the interrupt waits for the mret into U-mode)
  li s0, 0
u_trial:
  li s9, 0
  mv s3, s8
  sw s6, 0(s1)
1:
  csrr t0, mip
  andi t0, t0, MIP_MSIP
  beqz t0, 1b
  li t0, MSTATUS_MPP | MSTATUS_MPIE
  csrc mstatus, t0          // MIE stays 0 in M-mode after the ecall that ends the trial
  la t0, u_part
  csrw mepc, t0
  li t0, IB_TB_NMI_ARM
  sw s0, 0(t0)
  mret
u_part:
  TRIAL_END
  ecall                     // back to M-mode
  CHECK_EQ(s9, 1, 11)
  addi t3, s3, 1
  bne s8, t3, fail_nmi_count
  addi s0, s0, 1
  li t1, OFFSETS
  blt s0, t1, u_trial
  TEST_PASS

  // Trap entry for the interrupt, the ecall from U-mode and the NMI (direct mode).
  .balign 4
trap_entry:
  csrr tp, mnstatus
  andi tp, tp, MNSTATUS_NMIE
  beqz tp, .Lnmi
  csrr s11, mcause
  li s10, IB_EXC_ECALL_U
  beq s11, s10, .Lecall
  li s10, MCAUSE_MSI
  bne s11, s10, fail_cause
  csrr a4, mepc
  sw zero, 0(s1)
1:
  csrr s11, mip
  andi s11, s11, MIP_MSIP
  bnez s11, 1b
  csrr s11, mcause
  bne s11, s10, fail_cause_kept
  csrr s11, mepc
  bne s11, a4, fail_epc_kept
  addi s9, s9, 1
  mret
.Lecall:
  li s10, MSTATUS_MPP
  csrs mstatus, s10
  csrr s10, mepc
  addi s10, s10, 4
  csrw mepc, s10
  mret
.Lnmi:
  addi s8, s8, 1
  csrr tp, mncause
  bgez tp, fail_nmi_cause
  slli tp, tp, 1
  bnez tp, fail_nmi_cause
  li tp, MNSTATUS_NMIE       // the value that an interrupted entry read
  MNRET

fail_cause:
  li a0, 1
  j ib_fail
fail_cause_kept:
  li a0, 2
  j ib_fail
fail_epc_kept:
  li a0, 3
  j ib_fail
fail_no_irq:
  li a0, 4
  j ib_fail
fail_no_nmi:
  li a0, 5
  j ib_fail
fail_nmi_count:
  li a0, 6
  j ib_fail
fail_nmi_cause:
  li a0, 7
  j ib_fail
