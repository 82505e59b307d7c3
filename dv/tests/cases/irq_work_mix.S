// irq_work_mix.S: the interrupt entry, preemption and NMI latency over a workload that mixes
// the long memory operations (make bench: irq_latency_cycles, irq_preempt_latency_cycles,
// nmi_latency_cycles, irq_latency_device_cycles; ib_test_irq with the data memory at 60
// cycles and peripheral wait states, dv/dv.mk). Source A (edge, priority 2) is asked for from
// the main line at a random delay of 0..31 cycles while the main line runs one of eight kinds
// of work: a divide chain, a store burst drained by a fence, LR/SC with a multiply, loads
// with mispredicting branches (all in TCM), fence.i after a store to Memory (the D-cache's
// clean), cbo.flush of a dirty line, an AMO that misses into a set of dirty lines (eviction
// with write-back) and a load of an absent line; these entries are measured against the
// specification's 20 cycles from the source's assertion to the handler's first instruction
// in ITCM. Then A's handler asks for B (edge, priority 6) at a random delay, writes the
// controller six times and runs the same work until B has preempted it (preemptions). NMI
// pulses at random times over both phases (NMI latency). Last, device loads and peripheral
// loads, each already on its bus when A arrives or not, measured apart as
// irq_latency_device_cycles (20 cycles plus the access on the bus). The D-cache is flushed at
// the end, so that memory is compared with the model.
#include "dcache_test.h"
#include "nmi_entry.h"

// Request bit of ib_test_irq: measured in the device window (irq_latency_device_cycles)
#define IB_TB_IRQ_DEVICE (1 << 22)
// Control word of ib_test_irq: NMI traffic on (with IRQ_TB_NMI_ON) or off
#define IRQ_TB_NMI_CTRL ((1 << 29) | (1 << 28))
#define IRQ_TB_NMI_ON (1 << 30)

#define SRC_A 5
#define SRC_B 12
#define PRIO_A 2
#define PRIO_B 6
#define ROUNDS 96
#define PREEMPT_ROUNDS 64
#define DEVICE_ROUNDS 32
#define SPIN_LIMIT 20000
#define SET_STRIDE 0x2000          // lines of one D-cache set, both configurations
#define MIX_LINES 0x80080000       // fence.i and cbo.flush lines
#define AMO_SET 0x80090040         // the AMO's line; four dirty lines of its set above it
#define STREAM_BASE 0x800A0000     // 64 KiB of loads, twice the D-cache
#define STREAM_MASK 0xFFE0
#define DEV_BASE 0x60000200

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_nmi: .word 0
preempt_val: .word 0
scratch: .space 64
hscratch: .space 64

  .text
  .globl main
main:
  la t0, nmi_entry
  csrw mtvec, t0
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  la s5, scratch
  li s11, 0x1F2E3D4C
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
  csrsi mstatus, IB_MSTATUS_MIE
  li t0, IRQ_TB_NMI_CTRL | IRQ_TB_NMI_ON
  sw t0, 0(s1)

  // Entries from the main line ------------------------------------------------------------------
  li s3, 0
main_round:
  la t2, count_a
  lw s4, 0(t2)
  call rand32
  li t0, IB_TB_IRQ_MEASURE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
  mv a1, s3
1:
  addi s6, s6, -1
  beqz s6, timeout
  mv a2, s5
  call work
  addi a1, a1, 8                        // the same kind until A has come
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, main_round

  // Preemption of A's handler by B ---------------------------------------------------------------
  li s3, 0
preempt_round:
  call rand32
  li t0, IB_TB_IRQ_PREEMPT | IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  or t0, t0, a0
  la t1, preempt_val
  sw t0, 0(t1)
  la t2, count_a
  lw s4, 0(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, PREEMPT_ROUNDS
  blt s3, t0, preempt_round

  // Device and peripheral loads ------------------------------------------------------------------
  li s3, 0
device_round:
  li s2, DEV_BASE
  andi t0, s3, 7
  slli t0, t0, 2
  add s2, s2, t0
  slli s6, s3, 12
  addi s6, s6, 0x3c
  sw s6, 0(s2)                          // device store (posted)
  li s7, IB_SEQ_REG(5)
  sw s6, 0(s7)
  fence
  la t2, count_a
  lw s4, 0(t2)
  call rand32
  li t0, IB_TB_IRQ_DEVICE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  andi t0, s3, 1
  bnez t0, 2f
  lw t1, 0(s2)                          // device load
  j 3f
2:
  lw t1, 0(s7)                          // peripheral load with wait states
3:
  CHECK_REGS(t1, s6, 8)
  li s7, SPIN_LIMIT
1:
  addi s7, s7, -1
  beqz s7, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, DEVICE_ROUNDS
  blt s3, t0, device_round

  li t0, IRQ_TB_NMI_CTRL
  sw t0, 0(s1)
  li t0, 400                            // a pulse driven before the stop is taken meanwhile
1:
  addi t0, t0, -1
  bnez t0, 1b
  la t2, count_nmi
  lw t3, 0(t2)
  bnez t3, 9f                           // the NMI handler ran
  li a0, 4
  j ib_fail
9:
  la t2, count_a
  lw t3, 0(t2)
  CHECK_EQ(t3, ROUNDS + PREEMPT_ROUNDS + DEVICE_ROUNDS, 1)
  la t2, count_b
  lw t3, 0(t2)
  CHECK_EQ(t3, PREEMPT_ROUNDS, 2)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 3)
  DC_FLUSH_ALL
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// A random delay 0..31 in a0 from the LFSR in s11 (uses t0, t1).
rand32:
  srli t0, s11, 1
  andi a0, s11, 1
  neg a0, a0
  li t1, 0xA3000000
  and a0, a0, t1
  xor s11, t0, a0
  andi a0, s11, 31
  ret

// One piece of work of kind a1 mod 8 on the 64-byte buffer at a2 (uses t0-t3, a3).
work:
  andi t0, a1, 7
  beqz t0, work_div
  addi t0, t0, -1
  beqz t0, work_stores
  addi t0, t0, -1
  beqz t0, work_atomic
  addi t0, t0, -1
  beqz t0, work_branches
  addi t0, t0, -1
  beqz t0, work_fence_i
  addi t0, t0, -1
  beqz t0, work_cbo_flush
  addi t0, t0, -1
  beqz t0, work_amo_miss
  // A load of an absent line: the stream is twice the D-cache
  li t1, STREAM_BASE
  srli t2, a1, 3
  slli t2, t2, 5
  li t3, STREAM_MASK
  and t2, t2, t3
  add t1, t1, t2
  lw t2, 0(t1)
  add t3, t2, a1
  sw t3, 48(a2)
  ret
work_branches:
  lw t1, 0(a2)
  addi t1, t1, 1
  sw t1, 0(a2)
  andi t2, t1, 1
  beqz t2, 2f
  addi t3, t1, 5
  andi t2, t1, 2
  bnez t2, 2f
  xor t3, t3, t1
2:
  lw t2, 4(a2)
  add t2, t2, t1
  sw t2, 4(a2)
  ret
work_div:
  lw t1, 8(a2)
  addi t1, t1, 1237
  sw t1, 8(a2)
  li t2, 7
  div t3, t1, t2
  rem t0, t3, t2
  divu t3, t1, t0
  mul t0, t3, t1
  sw t0, 12(a2)
  ret
work_stores:
  sw a1, 16(a2)
  sw a2, 20(a2)
  sb a1, 24(a2)
  sh a1, 26(a2)
  sw a1, 28(a2)
  sw a2, 32(a2)
  fence                                 // waits for the store buffer to drain
  ret
work_atomic:
  addi t1, a2, 40
  lr.w t2, (t1)
  add t2, t2, a1
  sc.w t3, t2, (t1)
  mul t0, t2, a1
  sw t0, 44(a2)
  ret
work_fence_i:
  li t1, MIX_LINES
  sw a1, 0(t1)                          // a dirty line for the D-cache's clean
  fence.i
  ret
work_cbo_flush:
  li t1, MIX_LINES + 0x20
  srli t2, a1, 3
  andi t2, t2, 7
  slli t2, t2, 5
  add t1, t1, t2
  sw a1, 4(t1)                          // dirty
  cbo.flush (t1)
  ret
work_amo_miss:
  li t1, AMO_SET
  li t2, SET_STRIDE
  add t3, t1, t2
  sw a1, 0(t3)                          // four dirty lines of the set
  add t3, t3, t2
  sw a1, 0(t3)
  add t3, t3, t2
  sw a1, 0(t3)
  add t3, t3, t2
  sw a1, 0(t3)
  amoadd.w t2, a1, (t1)                 // misses; its refill evicts a dirty line
  ret

// A: counts; with a preemption request pending, asks for B, writes the controller six times
// (values it already holds) and works until B has run.
  .balign 4
handler_a:
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  sw a1, 16(sp)
  sw a2, 20(sp)
  sw ra, 24(sp)
  sw a3, 28(sp)
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  la t1, preempt_val
  lw t0, 0(t1)
  beqz t0, a_done
  sw zero, 0(t1)
  la t1, count_b
  lw a3, 0(t1)
  li t2, IB_TB_IRQ_ARM
  sw t0, 0(t2)
  li t1, IB_IRQC_BASE
  sw zero, 0x054(t1)                    // THRESH
  li t0, (1 << SRC_A) | (1 << SRC_B)
  sw t0, 0x020(t1)                      // SIE0
  sw t0, 0x038(t1)                      // TRIG0
  li t0, PRIO_A << (4 * SRC_A)
  sw t0, 0x080(t1)                      // PRIO0
  li t0, PRIO_B << (4 * (SRC_B - 8))
  sw t0, 0x084(t1)                      // PRIO1
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(t1)                      // MER
  la t1, count_a
  lw a1, 0(t1)                          // the kind of work follows the round
  la a2, hscratch
1:
  call work
  addi a1, a1, 8
  la t1, count_b
  lw t0, 0(t1)
  beq t0, a3, 1b
a_done:
  lw a3, 28(sp)
  lw ra, 24(sp)
  lw a2, 20(sp)
  lw a1, 16(sp)
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 32
  mret

  .balign 4
handler_b:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 8
  mret

// The mtvec base: an NMI is counted and returns with mnret; an exception, which no part of
// the program expects, ends the test through the start-up code's entry.
NMI_ENTRY(nmi_entry, count_nmi)
