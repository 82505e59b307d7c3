// nmi_wfi.S: wfi woken by the NMI (run by ib_test_nmi, which pulses nmi_i a random number of
// cycles after the core starts to sleep). mnstatus.NMIE is set first (it resets to 0). Eight
// rounds; in each the program sleeps in wfi with mie = 0, so only the NMI can wake it, and
// with mstatus.MIE = bit 1 of the round number (the NMI is not maskable). Odd rounds use
// vectored mode: the NMI still enters at the mtvec base. The handler checks mncause =
// 0x8000_0000, mnepc = the instruction after the wfi, mnstatus.NMIE = 0 and MNPP = M, and
// that mstatus is untouched (MIE still the round's value), counts, and returns with mnret;
// the main line checks the count and that mnret set NMIE again.
#include "ib_test.h"

#define ROUNDS 8
#define MNSTATUS_NMIE 0x8
#define MNSTATUS_MNPP_M 0x1800
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073

  .text
  .globl main
main:
  csrw mie, zero
  csrsi mnstatus, MNSTATUS_NMIE
  li s0, 0                  // round
  li s1, 0                  // NMI entries, counted by the handler
  li s2, ROUNDS
round:
  la t0, nmi_handler
  andi t1, s0, 1
  or t0, t0, t1             // odd rounds: vectored mode
  csrw mtvec, t0
  srli t1, s0, 1
  andi t1, t1, 1
  slli s3, t1, 3            // the round's mstatus.MIE
  csrci mstatus, IB_MSTATUS_MIE
  csrs mstatus, s3
  wfi
after_wfi:
  csrr t2, mstatus
  csrci mstatus, IB_MSTATUS_MIE
  andi t2, t2, IB_MSTATUS_MIE
  CHECK_REGS(t2, s3, 1)     // the NMI left mstatus.MIE alone
  csrr t2, mnstatus
  andi t2, t2, MNSTATUS_NMIE
  CHECK_EQ(t2, MNSTATUS_NMIE, 6)  // mnret set NMIE
  addi s0, s0, 1
  CHECK_REGS(s1, s0, 2)     // one NMI entry per round
  blt s0, s2, round
  TEST_PASS

  // The handler: 64-byte aligned, as vectored mode needs.
  .balign 64
nmi_handler:
  csrr t3, mncause
  li t4, IB_MCAUSE_NMI
  bne t3, t4, bad_cause
  csrr t3, mnepc
  la t4, after_wfi
  bne t3, t4, bad_epc
  csrr t3, mnstatus
  li t4, MNSTATUS_MNPP_M
  bne t3, t4, bad_status    // NMIE = 0, MNPP = M
  csrr t3, mstatus
  andi t3, t3, IB_MSTATUS_MIE
  bne t3, s3, bad_status
  addi s1, s1, 1
  MNRET
bad_cause:
  li a0, 3
  j ib_fail
bad_epc:
  li a0, 4
  j ib_fail
bad_status:
  li a0, 5
  j ib_fail
