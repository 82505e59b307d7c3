// irq_nest.S: the interrupt controller and the machine timer against the reference model's
// controller (doc/irq.rst), run by ib_test_irq, which raises irq_i when the program stores a
// request to IB_TB_IRQ_ARM. Every source has a handler of its own (VEC); no handler saves
// mepc, mcause or mstatus: the entry sets mstatus.MIE and the nesting stack restores them on
// mret. Every register read below is compared with the model, which also checks the handler
// address, mepc, mcause and mstatus of every entry and the pops.
// (1) Register port: read-back of IER, TRIG, PRIO, VEC, THRESH, MER and the write-only
//     registers; err answers (no register, a write to a read-only register, a byte store,
//     PRIO and VEC words past the sources, block 1 past MSIP) as precise access faults.
// (2) Nesting to every level: the handler of priority k asks for the source of priority k + 1
//     and waits for it, up to priority 7 (depth 7); each checks IVR, LEVEL and mstatus.MIE,
//     before and after the nested handler. Random delays, several rounds.
// (3) Tail-chaining: three edge sources pend while mstatus.MIE = 0; they are entered in
//     priority order, each on the previous one's mret.
// (4) Hold-off: a lower source asked for inside a handler waits for its mret.
// (5) Level source: its handler returns with the line high once (entered again), then lowers
//     it. Disabled sources (CIE) pend without an entry; ISP and SIE enter them.
// (6) Sources 32 and up (ftl), in the second word of every pair.
// (7) Main-line workload while requests arrive at random delays: divides, LR/SC (AMOs when
//     IRQ_NEST_AMO is defined: irq_amo), store bursts that fill the store buffer, and wfi.
// (8) Timer and software interrupts: they wait while a controller handler is in service;
//     software ranks above timer; MTIME writes while it runs, the carry into MTIMEH, time and
//     timeh.
// (9) U-mode: a controller source interrupts U-mode with mstatus.MIE = 0.
// The end checks LEVEL = 0, IVR = none and ACT = 0.
#include "ib_test.h"

#ifdef IB_CFG_CHANNEL
#define NSRC 16
#else
#define NSRC 64
#endif
// Handler index k: 1..7 the sources of priority k, 8 the level source, 9 and 10 sources of
// the second word (ftl).
#define S1 1
#define S2 2
#define S3 4
#define S4 6
#define S5 9
#define S6 13
#define S7 15
#define SLV 11
#define PRIO_LV 3
#define SHI1 40
#define SHI2 63
#define PRIO_HI1 5
#define PRIO_HI2 6
#define NEST_ROUNDS 6
#define WORK_ROUNDS 24
#define SPIN_LIMIT 4000
#define MODE_PLAIN 0
#define MODE_NEST 1
#define MODE_HOLD 2
#define MODE_TIMER 3
#define MODE_LEVEL 4
#define LOG_SOFT 0x83
#define LOG_TIMER 0x87

  .data
  .balign 4
counts: .space 4 * 12        // entries per handler index
src_of: .word 0, S1, S2, S3, S4, S5, S6, S7, SLV, SHI1, SHI2
prio_of: .word 0, 1, 2, 3, 4, 5, 6, 7, PRIO_LV, PRIO_HI1, PRIO_HI2
mode: .word 0
nest_delay: .word 0
order_log: .word 0
exc_count: .word 0
exc_cause: .word 0
timer_count: .word 0
soft_count: .word 0
lv_again: .word 0
scratch: .space 64

  .text
  .globl main
main:
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  SET_TRAP_HOOK(trap_hook)
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  la s5, scratch
  li s11, 0x1D872B41                    // LFSR state of the random delays

  // (1) Register port ---------------------------------------------------------------------------
  li t0, (1 << S1) | (1 << S2) | (1 << S3) | (1 << S4) | (1 << S5) | (1 << S6) | (1 << S7)
  sw t0, 0x038(s0)                      // TRIG0: the nest sources edge, SLV level
  lw t1, 0x038(s0)
  CHECK_REGS(t1, t0, 1)
  // PRIO0: S1 = 1 (field 1), S2 = 2 (field 2), S3 = 3 (field 4), S4 = 4 (field 6); bit 3 of
  // each field reads 0
  li t0, (1 << 4) | (2 << 8) | (3 << 16) | (4 << 24) | 0x88888888
  sw t0, 0x080(s0)
  lw t1, 0x080(s0)
  CHECK_EQ(t1, (1 << 4) | (2 << 8) | (3 << 16) | (4 << 24), 2)
  // PRIO1: S5 = 9 (field 1) 5, SLV = 11 (field 3) 3, S6 = 13 (field 5) 6, S7 = 15 (field 7) 7
  li t0, (5 << 4) | (PRIO_LV << 12) | (6 << 20) | (7 << 28)
  sw t0, 0x084(s0)
  lw t1, 0x084(s0)
  CHECK_REGS(t1, t0, 3)
  la t0, h1
  ori t0, t0, 1                         // bit 0 reads 0
  sw t0, 0x100 + 4 * S1(s0)
  lw t1, 0x100 + 4 * S1(s0)
  la t2, h1
  CHECK_REGS(t1, t2, 4)
  la t0, h2
  sw t0, 0x100 + 4 * S2(s0)
  la t0, h3
  sw t0, 0x100 + 4 * S3(s0)
  la t0, h4
  sw t0, 0x100 + 4 * S4(s0)
  la t0, h5
  sw t0, 0x100 + 4 * S5(s0)
  la t0, h6
  sw t0, 0x100 + 4 * S6(s0)
  la t0, h7
  sw t0, 0x100 + 4 * S7(s0)
  la t0, h8
  sw t0, 0x100 + 4 * SLV(s0)
  li t0, 0xff
  sw t0, 0x054(s0)                      // THRESH keeps [2:0]
  lw t1, 0x054(s0)
  CHECK_EQ(t1, 7, 5)
  sw zero, 0x054(s0)
  li t0, 0xffffffff
  sw t0, 0x04C(s0)                      // MER keeps [1:0]
  lw t1, 0x04C(s0)
  CHECK_EQ(t1, 3, 6)
  sw zero, 0x04C(s0)
  li t0, (1 << S1) | (1 << S2) | (1 << S3) | (1 << S4) | (1 << S5) | (1 << S6) | (1 << S7) | \
      (1 << SLV)
  sw t0, 0x020(s0)                      // SIE0
  lw t1, 0x010(s0)
  CHECK_REGS(t1, t0, 7)
  lw t1, 0x020(s0)                      // write-only registers read 0
  CHECK_EQ(t1, 0, 8)
  lw t1, 0x018(s0)
  CHECK_EQ(t1, 0, 9)
  lw t1, 0x030(s0)
  CHECK_EQ(t1, 0, 10)
  lw t1, 0x048(s0)
  CHECK_EQ(t1, IB_IRQC_IVR_NONE, 11)
  lw t1, 0x050(s0)
  CHECK_EQ(t1, 0, 12)
  lw t1, 0x040(s0)
  CHECK_EQ(t1, 0, 13)
  // err answers: each is a precise access fault that the trap hook counts and skips
  li s2, 0
  lw t1, 0x05C(s0)                      // no register
  addi s2, s2, 1
  sw t1, 0x000(s0)                      // ISR0 is read-only
  addi s2, s2, 1
  sw t1, 0x048(s0)                      // IVR is read-only
  addi s2, s2, 1
  sb t1, 0x010(s0)                      // byte store
  addi s2, s2, 1
  sh t1, 0x054(s0)                      // halfword store
  addi s2, s2, 1
  lw t1, 0x080 + 4 * ((NSRC + 7) / 8)(s0)  // PRIO word past the sources
  addi s2, s2, 1
  li t2, IB_IRQC_BASE + 0x100 + 4 * NSRC
  lw t1, 0(t2)                          // VEC word past the sources
  addi s2, s2, 1
  li t2, IB_MTIMER_BASE
  lw t1, 0x014(t2)                      // block 1 past MSIP
  addi s2, s2, 1
  sb t1, 0x010(t2)                      // byte store to MSIP
  addi s2, s2, 1
  la t0, exc_count
  lw t0, 0(t0)
  CHECK_REGS(t0, s2, 14)
  lw t1, 0x010(s0)                      // the byte store to IER changed nothing
  li t0, (1 << S1) | (1 << S2) | (1 << S3) | (1 << S4) | (1 << S5) | (1 << S6) | (1 << S7) | \
      (1 << SLV)
  CHECK_REGS(t1, t0, 15)
  lw t1, 0x000(s0)                      // ISR0: no line is high
  CHECK_EQ(t1, 0, 16)
  lw t1, 0x008(s0)
  CHECK_EQ(t1, 0, 17)

  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE

  // (2) Nesting to every level -------------------------------------------------------------------
  li t0, MODE_NEST
  la t1, mode
  sw t0, 0(t1)
  li s3, 0
nest_round:
  call rand16
  la t1, nest_delay
  sw a0, 0(t1)
  la t2, counts
  lw s4, 4 * 7(t2)                      // entries of the innermost handler so far
  li t0, IB_TB_IRQ_ARM_VALUE(S1, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, counts
  lw t3, 4 * 7(t2)
  beq t3, s4, 1b
  lw t1, 0x050(s0)
  CHECK_EQ(t1, 0, 20)                   // every level returned
  addi s3, s3, 1
  li t0, NEST_ROUNDS
  blt s3, t0, nest_round
  la t2, counts
  lw t3, 4 * 1(t2)
  CHECK_EQ(t3, NEST_ROUNDS, 21)
  lw t3, 4 * 4(t2)
  CHECK_EQ(t3, NEST_ROUNDS, 22)

  // (3) Tail-chaining -----------------------------------------------------------------------------
  la t1, mode
  sw zero, 0(t1)
  csrci mstatus, IB_MSTATUS_MIE
  la t1, order_log
  sw zero, 0(t1)
  li t0, IB_TB_IRQ_ARM_VALUE(S2, 0)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_ARM_VALUE(S5, 3)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_ARM_VALUE(S7, 1)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
  li t2, (1 << S2) | (1 << S5) | (1 << S7)
1:
  addi s6, s6, -1
  beqz s6, timeout
  lw t0, 0x008(s0)
  and t0, t0, t2
  bne t0, t2, 1b
  lw t0, 0x058(s0)                      // WIN: S7 with priority 7
  CHECK_EQ(t0, IB_IRQC_WIN_VALID | (7 << 8) | S7, 30)
  csrsi mstatus, IB_MSTATUS_MIE
  nop
  nop
  la t1, order_log
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  lw t0, 0(t1)
  srli t3, t0, 16
  beqz t3, 1b
  CHECK_EQ(t0, (S7 << 16) | (S5 << 8) | S2, 31)

  // (4) Hold-off of a lower source inside a handler -------------------------------------------
  li t0, MODE_HOLD
  la t1, mode
  sw t0, 0(t1)
  la t2, counts
  lw s4, 4 * 3(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(S5, 5)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, counts
  lw t3, 4 * 3(t2)
  beq t3, s4, 1b                        // S3 entered after S5's mret

  // (5) Level source and disabled sources ------------------------------------------------------
  li t0, MODE_LEVEL
  la t1, mode
  sw t0, 0(t1)
  la t1, lv_again
  li t0, 1
  sw t0, 0(t1)                          // the first entry returns with the line high
  la t2, counts
  lw s4, 4 * 8(t2)
  li t0, IB_TB_IRQ_LEVEL | IB_TB_IRQ_ARM_VALUE(SLV, 7)
  sw t0, 0(s1)
  addi s4, s4, 2
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, counts
  lw t3, 4 * 8(t2)
  bne t3, s4, 1b
  la t1, mode
  sw zero, 0(t1)
  // S6 disabled: its edge pends without an entry; IAR clears it
  li t0, 1 << S6
  sw t0, 0x028(s0)                      // CIE0
  li t0, IB_TB_IRQ_NOENTRY | IB_TB_IRQ_ARM_VALUE(S6, 2)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  lw t0, 0x008(s0)
  srli t0, t0, S6
  andi t0, t0, 1
  beqz t0, 1b
  NOPS(30)
  la t2, counts
  lw t3, 4 * 6(t2)
  CHECK_EQ(t3, NEST_ROUNDS, 40)         // not entered
  li t0, 1 << S6
  sw t0, 0x018(s0)                      // IAR0
  lw t0, 0x008(s0)
  CHECK_EQ(t0, 0, 41)
  // ISP while disabled, then SIE: entered
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(S6, 0)
  sw t0, 0(s1)
  li t0, 1 << S6
  sw t0, 0x030(s0)                      // ISP0
  NOPS(20)
  la t2, counts
  lw t3, 4 * 6(t2)
  CHECK_EQ(t3, NEST_ROUNDS, 42)
  li t0, 1 << S6
  sw t0, 0x020(s0)                      // SIE0
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, counts
  lw t3, 4 * 6(t2)
  li t0, NEST_ROUNDS + 1
  bne t3, t0, 1b

#ifndef IB_CFG_CHANNEL
  // (6) Sources of the second word -------------------------------------------------------------
  li t0, 1 << (SHI1 - 32)
  sw t0, 0x03C(s0)                      // TRIG1: SHI1 edge, SHI2 level
  li t0, (PRIO_HI1 << (4 * (SHI1 % 8))) | 0x8
  sw t0, 0x080 + 4 * (SHI1 / 8)(s0)     // the field of source 40 is 0: bit 3 reads 0
  lw t1, 0x080 + 4 * (SHI1 / 8)(s0)
  CHECK_EQ(t1, PRIO_HI1 << (4 * (SHI1 % 8)), 50)
  li t0, PRIO_HI2 << (4 * (SHI2 % 8))
  sw t0, 0x080 + 4 * (SHI2 / 8)(s0)
  la t0, h9
  sw t0, 0x100 + 4 * SHI1(s0)
  la t0, h10
  sw t0, 0x100 + 4 * SHI2(s0)
  li t0, (1 << (SHI1 - 32)) | (1 << (SHI2 - 32))
  sw t0, 0x024(s0)                      // SIE1
  lw t1, 0x014(s0)
  CHECK_REGS(t1, t0, 51)
  li t0, IB_TB_IRQ_ARM_VALUE(SHI1, 4)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SHI2, 0)
  sw t0, 0(s1)
  li t0, 1 << (SHI2 - 32)
  sw t0, 0x034(s0)                      // ISP1
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, counts
  lw t3, 4 * 9(t2)
  lw t4, 4 * 10(t2)
  and t3, t3, t4
  beqz t3, 1b
#endif

  // (7) Workload while requests arrive ---------------------------------------------------------
  li s3, 0
  li s7, 7
  li s8, 0x12345
work_round:
  la t2, counts
  lw s4, 4 * 3(t2)
  call rand16
  andi t0, s3, 3
  li t1, 3
  bne t0, t1, 2f
  addi a0, a0, 64                       // wfi rounds: the request comes after the wfi
2:
  li t0, IB_TB_IRQ_ARM_VALUE(S3, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
work_again:
  addi s6, s6, -1
  beqz s6, timeout
  andi t0, s3, 3
  beqz t0, work_div
  addi t0, t0, -1
  beqz t0, work_amo
  addi t0, t0, -1
  beqz t0, work_stores
  wfi
  j work_check
work_div:
  div t1, s8, s7
  addi s8, s8, 77
  sw t1, 0(s5)
  rem t2, s8, s7
  add s8, s8, t2
  j work_check
work_amo:
#ifdef IRQ_NEST_AMO
  amoadd.w t1, s7, (s5)
  addi t3, s5, 4
  amoswap.w t2, t1, (t3)
  lw t3, 0(s5)
#else
  lr.w t1, (s5)                         // LR/SC in place of the AMOs (irq_amo runs those)
  add t1, t1, s7
  sc.w t2, t1, (s5)
  mul t3, t1, s7
#endif
  j work_check
work_stores:
  sw s8, 8(s5)
  sw s7, 12(s5)
  sb s8, 16(s5)
  sh s7, 18(s5)
  sw s3, 20(s5)
  lw t1, 8(s5)
work_check:
  la t2, counts
  lw t3, 4 * 3(t2)
  beq t3, s4, work_again
  addi s3, s3, 1
  li t0, WORK_ROUNDS
  blt s3, t0, work_round

  // (8) Timer and software interrupts ------------------------------------------------------------
  li s9, IB_MTIMER_BASE
  csrr t0, time                         // time and timeh: before MTIME is written
  csrr t1, timeh
  lw t2, 0x000(s9)
  // The timer waits while a controller handler is in service
  li t0, MODE_TIMER
  la t1, mode
  sw t0, 0(t1)
  li t0, IB_TB_IRQ_ARM_VALUE(S4, 3)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, timer_count
  lw t3, 0(t2)
  beqz t3, 1b
  la t1, mode
  sw zero, 0(t1)
  // Software ranks above timer: both pending while MIE = 0
  csrci mstatus, IB_MSTATUS_MIE
  la t1, order_log
  sw zero, 0(t1)
  li t0, IB_MIE_MEIE | IB_MIE_MSIE | IB_MIE_MTIE
  csrw mie, t0
  sw zero, 0x00C(s9)
  sw zero, 0x008(s9)                    // mtimecmp = 0: MTIP
  li t0, 1
  sw t0, 0x010(s9)                      // MSIP
  lw t0, 0x010(s9)
  CHECK_EQ(t0, 1, 60)
  NOPS(16)
  csrsi mstatus, IB_MSTATUS_MIE
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, timer_count
  lw t3, 0(t2)
  li t0, 2
  bne t3, t0, 1b
  la t1, order_log
  lw t0, 0(t1)
  CHECK_EQ(t0, (LOG_SOFT << 8) | LOG_TIMER, 61)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  // MTIME written while it runs; the carry of the low half into MTIMEH
  li t0, 5
  sw t0, 0x004(s9)
  li t0, 0xffffff80
  sw t0, 0x000(s9)
  lw t1, 0x004(s9)
  CHECK_EQ(t1, 5, 62)
  li t3, 150
1:
  addi t3, t3, -1
  bnez t3, 1b                           // more than 128 cycles: the low half wraps
  lw t1, 0x004(s9)
  CHECK_EQ(t1, 6, 63)
  lw t2, 0x000(s9)
  li t0, 0x1000
  bltu t2, t0, 1f
  li a0, 64
  j ib_fail
1:
  li t0, 0x12345678
  sw t0, 0x00C(s9)
  lw t1, 0x00C(s9)
  CHECK_REGS(t1, t0, 65)
  li t0, -1
  sw t0, 0x00C(s9)
  sw t0, 0x008(s9)
  lw t1, 0x008(s9)
  CHECK_EQ(t1, 0xffffffff, 66)

  // (9) U-mode ----------------------------------------------------------------------------------
  la t2, counts
  lw s4, 4 * 3(t2)
  li t0, IB_MSTATUS_MPP_M | IB_MSTATUS_MPIE
  csrc mstatus, t0                      // MPP = U, MPIE = 0: U-mode runs with MIE = 0
  la t0, user_code
  csrw mepc, t0
  mret
user_code:
  li t0, IB_TB_IRQ_ARM_VALUE(S3, 9)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, user_timeout
  la t2, counts
  lw t3, 4 * 3(t2)
  beq t3, s4, 1b
  ecall                                 // back to M-mode at user_back
user_timeout:
  ecall
user_back:
  beqz s6, timeout

  // End ----------------------------------------------------------------------------------------
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 90)
  lw t0, 0x048(s0)
  CHECK_EQ(t0, IB_IRQC_IVR_NONE, 91)
  lw t0, 0x040(s0)
  CHECK_EQ(t0, 0, 92)
  lw t0, 0x044(s0)
  CHECK_EQ(t0, 0, 93)
  TEST_PASS

timeout:
  li a0, 99
  j ib_fail

// A random delay 0..15 in a0 from the LFSR in s11 (uses t0).
rand16:
  srli t0, s11, 1
  andi a0, s11, 1
  neg a0, a0
  li s10, 0xA3000000
  and a0, a0, s10
  xor s11, t0, a0
  andi a0, s11, 15
  ret

// -------------------------------------------------------------------------------------------
// Controller handlers: h<k> is the handler of index k (its VEC). Each saves what it uses; the
// entry has set mstatus.MIE, so a source of higher priority may preempt it at any point.
// -------------------------------------------------------------------------------------------
.macro IRQ_STUB k
  .balign 4
h\k:
  addi sp, sp, -48
  sw t0, 0(sp)
  li t0, \k
  j irq_common
.endm
  IRQ_STUB 1
  IRQ_STUB 2
  IRQ_STUB 3
  IRQ_STUB 4
  IRQ_STUB 5
  IRQ_STUB 6
  IRQ_STUB 7
  IRQ_STUB 8
  IRQ_STUB 9
  IRQ_STUB 10

irq_common:
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  sw t4, 16(sp)
  sw t5, 20(sp)
  sw t6, 24(sp)
  sw ra, 28(sp)
  sw a0, 32(sp)
  slli t4, t0, 2
  la t1, src_of
  add t1, t1, t4
  lw t3, 0(t1)                          // t3: the source of this handler
  la t1, prio_of
  add t1, t1, t4
  lw t5, 0(t1)                          // t5: its priority
  csrr t1, mstatus
  andi t1, t1, IB_MSTATUS_MIE
  CHECK_EQ(t1, IB_MSTATUS_MIE, 100)     // the entry set MIE
  csrr t1, mcause
  CHECK_EQ(t1, IB_MCAUSE_IRQC, 101)
  csrr t1, mepc
  call check_service
  // The order of entries, in a critical section (mstatus.MIE cleared)
  csrci mstatus, IB_MSTATUS_MIE
  la t1, order_log
  lw t2, 0(t1)
  slli t2, t2, 8
  or t2, t2, t3
  sw t2, 0(t1)
  csrsi mstatus, IB_MSTATUS_MIE
  la t1, counts
  add t1, t1, t4
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  la t1, mode
  lw t1, 0(t1)
  li t2, MODE_NEST
  beq t1, t2, do_nest
  li t2, MODE_HOLD
  beq t1, t2, do_hold
  li t2, MODE_TIMER
  beq t1, t2, do_timer
  li t2, MODE_LEVEL
  beq t1, t2, do_level
  j irq_done

// Nesting: index k < 7 asks for the source of index k + 1 and waits for its handler.
do_nest:
  li t1, 7
  bge t0, t1, irq_done
  la t1, counts
  add t1, t1, t4
  lw t6, 4(t1)                          // entries of index k + 1
  la t2, src_of
  add t2, t2, t4
  lw t2, 4(t2)
  slli t2, t2, 16
  la a0, nest_delay
  lw a0, 0(a0)
  or t2, t2, a0
  li a0, IB_TB_IRQ_ARM
  sw t2, 0(a0)
  li a0, SPIN_LIMIT
1:
  addi a0, a0, -1
  beqz a0, timeout
  lw t2, 4(t1)
  beq t2, t6, 1b
  call check_service                    // the pop restored this handler's level
  j irq_done

// Hold-off: index 5 asks for S3 (priority 3), which must wait for this handler's mret.
do_hold:
  li t1, 5
  bne t0, t1, irq_done
  la t1, counts
  lw t6, 4 * 3(t1)
  li t2, IB_TB_IRQ_ARM_VALUE(S3, 0)
  li a0, IB_TB_IRQ_ARM
  sw t2, 0(a0)
  li a0, 100
1:
  addi a0, a0, -1
  bnez a0, 1b
  lw t2, 4 * 3(t1)
  CHECK_REGS(t2, t6, 102)
  j irq_done

// Timer: index 4 sets MTIP with mie.MTIE; the timer waits for this handler's mret.
do_timer:
  li t1, 4
  bne t0, t1, irq_done
  li t1, IB_MIE_MTIE
  csrs mie, t1
  li t1, IB_MTIMER_BASE
  sw zero, 0x00C(t1)
  sw zero, 0x008(t1)
  li a0, 100
1:
  addi a0, a0, -1
  bnez a0, 1b
  la t1, timer_count
  lw t2, 0(t1)
  CHECK_EQ(t2, 0, 103)
  j irq_done

// Level source: returns once with the line high (entered again, matched by a software request
// of the test bench), then lowers the line.
do_level:
  li t1, 8
  bne t0, t1, irq_done
  la t1, lv_again
  lw t2, 0(t1)
  beqz t2, 2f
  sw zero, 0(t1)
  li t2, IB_TB_IRQ_SOFTWARE | IB_TB_IRQ_ARM_VALUE(SLV, 0)
  li a0, IB_TB_IRQ_ARM
  sw t2, 0(a0)
  j irq_done
2:
  li t1, IB_TB_IRQ_CLR
  li t2, SLV
  sw t2, 0(t1)                          // the device lowers its line
  lw t2, 0(t1)                          // read back: the store has reached the device

irq_done:
  lw a0, 32(sp)
  lw ra, 28(sp)
  lw t6, 24(sp)
  lw t5, 20(sp)
  lw t4, 16(sp)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 48
  mret

// IVR names the source t3 and LEVEL holds its priority t5 (uses t1, t2, t6).
check_service:
  li t1, IB_IRQC_IVR
  lw t2, 0(t1)
  CHECK_REGS(t2, t3, 104)
  lw t2, 8(t1)                          // LEVEL
  andi t2, t2, 15
  CHECK_REGS(t2, t5, 105)
  ret

// -------------------------------------------------------------------------------------------
// Trap hook of the start-up code's entry (a0 mcause, a1 mepc, a2 mtval; returns the new mepc):
// access faults of phase 1 are skipped, the software and timer interrupts are served, an
// ecall from U-mode returns to M-mode at user_back.
// -------------------------------------------------------------------------------------------
trap_hook:
  li t0, IB_MCAUSE_INTERRUPT | IB_IRQ_M_SOFT
  beq a0, t0, hook_soft
  li t0, IB_MCAUSE_INTERRUPT | IB_IRQ_M_TIMER
  beq a0, t0, hook_timer
  li t0, IB_EXC_ECALL_U
  beq a0, t0, hook_ecall
  li t0, IB_EXC_LOAD_ACCESS
  beq a0, t0, hook_fault
  li t0, IB_EXC_STORE_ACCESS
  beq a0, t0, hook_fault
  li a0, 110
  j ib_fail
hook_fault:
  la t0, exc_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lhu t2, 0(a1)
  andi t2, t2, 3
  li t3, 3
  addi a0, a1, 2
  bne t2, t3, 1f
  addi a0, a1, 4
1:
  ret
hook_soft:
  li t0, IB_MTIMER_BASE
  sw zero, 0x010(t0)
  li t1, LOG_SOFT
  j hook_log
hook_timer:
  li t0, IB_MTIMER_BASE
  li t1, -1
  sw t1, 0x00C(t0)
  sw t1, 0x008(t0)
  la t0, timer_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  li t1, LOG_TIMER
hook_log:
  la t0, order_log
  lw t2, 0(t0)
  slli t2, t2, 8
  or t2, t2, t1
  sw t2, 0(t0)
  mv a0, a1
  ret
hook_ecall:
  li t0, IB_MSTATUS_MPP_M
  csrs mstatus, t0
  la a0, user_back
  ret
