// nmi_fault_store.S: an NMI around a faulting instruction followed by a store (run by
// ib_test_nmi). Each trial clears a DTCM flag, asks the test bench for an NMI pulse d cycles
// after the request store retires (IB_TB_NMI_ARM, d = 0..15), runs a dependent chain of
// SPACER instructions, then a faulting instruction followed at once by a store of 1 to the
// flag. The pairing rules issue a
// faulting instruction alone or one cycle ahead of a store (a load or store does not pair
// with a store; decode exceptions, ecall are serial), so the store is always in the pipeline
// behind the fault; the last variant puts an (ALU, store) pair behind a faulting load.
// Variants: load access fault (5), misaligned load (4), store access fault (7), illegal
// instruction (2), ecall (11), and the load access fault with an ALU instruction paired with
// the store. Whatever the NMI's timing (before the fault: mepc is the faulting instruction,
// which faults after mnret; at or after it), the exception handler must find the flag still 0,
// then resumes at the store; afterwards the flag must be 1, and exactly one NMI must have been
// taken in the trial. The NMI (Smrnmi) keeps its state in mnepc and mncause, so an NMI taken
// anywhere in the exception path, its first instruction included, returns there with mnret
// and the exception handler finishes with its own mcause and mepc. Exceptions and the NMI
// share the mtvec base: the entry tells them apart by mnstatus.NMIE (0 inside the NMI). The
// NMI path uses tp only and returns with tp = NMIE, the value an interrupted entry read.
// Register use: s0 offset d, s3 NMI count at the trial's start, s4 flag address, s5 an
// unmapped address, s6 = 1, s7 the expected cause, s8 NMI count, s9 exception seen,
// s10/s11 exception-handler scratch, tp entry scratch, a5 the trial's resume address.
#include "ib_test.h"

#define UNMAPPED 0x30000000
#define OFFSETS 16
#define WAIT_LOOPS 500
#define SPACER 12
#define MNSTATUS_NMIE 0x8
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073

// One variant over the offsets 0 .. OFFSETS-1.
  .macro SWEEP variant, cause
  li s7, \cause
  li s0, 0
.Ltrial\@:
  sw zero, 0(s4)
  li s9, 0
  mv s3, s8
  la a5, .Lresume\@
  li t0, IB_TB_NMI_ARM
  sw s0, 0(t0)
  // A dependent chain (one instruction a cycle) puts the fault about SPACER cycles behind the
  // request, so that the offsets reach from before the fault to after the handler.
  li t2, 0
  .rept SPACER
  addi t2, t2, 1
  .endr
  .option push
  .option norvc
  .if \variant == 0
  lw t1, 0(s5)
  .elseif \variant == 1
  lw t1, 1(s4)
  .elseif \variant == 2
  sw s6, 0(s5)
  .elseif \variant == 3
  .word 0x0000000b          // custom-0 opcode: illegal here
  .elseif \variant == 4
  ecall
  .else
  lw t1, 0(s5)
  addi t2, s0, 1
  .endif
.Lresume\@:
  sw s6, 0(s4)
  .option pop
  lw t1, 0(s4)
  bne t1, s6, fail_flag
  beqz s9, fail_no_exception
  li t2, WAIT_LOOPS
.Lwait\@:
  bne s8, s3, .Lgot\@
  addi t2, t2, -1
  bnez t2, .Lwait\@
  j fail_no_nmi
.Lgot\@:
  addi t3, s3, 1
  bne s8, t3, fail_nmi_count
  addi s0, s0, 1
  li t1, OFFSETS
  blt s0, t1, .Ltrial\@
  .endm

  .data
  .balign 4
flag:
  .word 0

  .text
  .globl main
main:
  la t0, trap_entry
  csrw mtvec, t0
  csrsi mnstatus, MNSTATUS_NMIE
  la s4, flag
  li s5, UNMAPPED
  li s6, 1
  li s8, 0
  SWEEP 0, IB_EXC_LOAD_ACCESS
  SWEEP 1, IB_EXC_LOAD_MISALIGNED
  SWEEP 2, IB_EXC_STORE_ACCESS
  SWEEP 3, IB_EXC_ILLEGAL_INSTR
  SWEEP 4, IB_EXC_ECALL_M
  SWEEP 5, IB_EXC_LOAD_ACCESS
  TEST_PASS

  // Trap entry for the exceptions and the NMI (direct mode).
  .balign 4
trap_entry:
  csrr tp, mnstatus
  andi tp, tp, MNSTATUS_NMIE
  beqz tp, .Lnmi
.Lexception:
  csrr s11, mcause
  bne s11, s7, fail_cause
  lw s10, 0(s4)
  bnez s10, fail_store_early
  li s9, 1
  csrw mepc, a5
  mret
.Lnmi:
  addi s8, s8, 1
  csrr tp, mncause
  bgez tp, fail_nmi_cause
  slli tp, tp, 1
  bnez tp, fail_nmi_cause
  li tp, MNSTATUS_NMIE
  MNRET

fail_cause:
  li a0, 1
  j ib_fail
fail_store_early:
  li a0, 2
  j ib_fail
fail_flag:
  li a0, 3
  j ib_fail
fail_no_exception:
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
