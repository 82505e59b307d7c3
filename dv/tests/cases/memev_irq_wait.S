// memev_irq_wait: interrupts and NMIs that arrive while a load waits for 60-cycle memory (test
// bench test irq, dv/env/ib_test_irq.sv, the data memory at a fixed latency of 60 cycles:
// dv/dv.mk), under the reference model. The program first writes a value into every line it
// will load and flushes the whole D-cache, so that every later load misses and no store,
// drain or maintenance runs afterwards. Then it asks for source A (edge, priority 2) at a
// delay of 0..31 cycles and loads the next line: the interrupt arrives while the miss waits.
// The specification takes the interrupt then: the load is abandoned and executed again after
// the handler, and its value is right (checked by the program and by the model); the entry
// latency is measured against the 20 cycles of the specification (+irq_latency). Then A's
// handler asks for B (edge, priority 6) and loads absent lines until B has preempted it
// (measured as preemptions). NMI traffic (random pulses) runs over both phases and its
// latency is measured (+nmi_latency). Last, device loads (the Device region, at the same
// latency) with A asked for meanwhile: a device load already on its bus completes first and
// is never repeated (the test bench counts the device reads at the data master against the
// device loads retired); these entries are measured apart (irq_latency_device_cycles, 20
// cycles plus the access on the bus).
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
#define ROUNDS 32
#define PREEMPT_ROUNDS 16
#define DEVICE_ROUNDS 16
#define SPIN_LIMIT 20000
#define LINES_BASE 0x80070000      // ROUNDS lines, 32 bytes apart
#define HLINES_BASE 0x80074000     // the handler's lines
#define HLINES 256
#define DEV_BASE 0x60000100

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_nmi: .word 0
preempt_val: .word 0
h_next: .word HLINES_BASE

  .text
  .globl main
main:
  la t0, nmi_entry
  csrw mtvec, t0
  // mnstatus.NMIE (Smrnmi) resets to 0 and holds off every interrupt until it is set.
  csrsi mnstatus, 8
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li s11, 0x3C6EF372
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
  // Every line holds its own address (plus 1 in the main line's), then none is cached
  li t2, LINES_BASE
  li t3, ROUNDS
1:
  addi t0, t2, 1
  sw t0, 0(t2)
  addi t2, t2, 32
  addi t3, t3, -1
  bnez t3, 1b
  li t2, HLINES_BASE
  li t3, HLINES
1:
  sw t2, 0(t2)
  addi t2, t2, 32
  addi t3, t3, -1
  bnez t3, 1b
  DC_FLUSH_ALL
  li t0, IRQ_TB_NMI_CTRL | IRQ_TB_NMI_ON
  sw t0, 0(s1)

  // Entries while a miss waits -----------------------------------------------------------------
  li s3, 0
main_round:
  slli t0, s3, 5
  li s2, LINES_BASE
  add s2, s2, t0                        // the round's line, absent
  addi s6, s2, 1                        // its value
  la t2, count_a
  lw s4, 0(t2)
  call rand32
  li t0, IB_TB_IRQ_MEASURE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  lw t1, 0(s2)                          // misses; the request arrives while it waits
  CHECK_REGS(t1, s6, 1)
  li s7, SPIN_LIMIT
1:
  addi s7, s7, -1
  beqz s7, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, main_round

  // Preemption of A's handler, which waits for misses ------------------------------------------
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
  li s7, SPIN_LIMIT
1:
  addi s7, s7, -1
  beqz s7, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  addi s3, s3, 1
  li t0, PREEMPT_ROUNDS
  blt s3, t0, preempt_round

  // Device loads --------------------------------------------------------------------------------
  li s3, 0
  li s2, DEV_BASE
device_round:
  andi t0, s3, 7
  slli t0, t0, 2
  add s5, s2, t0
  slli s6, s3, 12
  addi s6, s6, 0x3c
  sw s6, 0(s5)                          // device store (posted)
  fence
  la t2, count_a
  lw s4, 0(t2)
  call rand32
  li t0, IB_TB_IRQ_DEVICE | IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  sw t0, 0(s1)
  lw t1, 0(s5)                          // device load: completes once, never repeated
  CHECK_REGS(t1, s6, 2)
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
  CHECK_EQ(t3, ROUNDS + PREEMPT_ROUNDS + DEVICE_ROUNDS, 5)
  la t2, count_b
  lw t3, 0(t2)
  CHECK_EQ(t3, PREEMPT_ROUNDS, 6)
  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 7)
  la t1, h_next
  lw t0, 0(t1)
  li t1, HLINES_BASE + 32 * HLINES
  bltu t0, t1, 8f                       // the handler's loads stayed in its absent lines
  li a0, 9
  j ib_fail
8:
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

// A: counts; with a preemption request pending, asks for B and loads absent lines of its own
// until B has run (at most HLINES over the run: each preemption takes a few).
  .balign 4
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  la t1, preempt_val
  lw t0, 0(t1)
  beqz t0, a_done
  sw zero, 0(t1)
  la t1, count_b
  lw t3, 0(t1)
  li t2, IB_TB_IRQ_ARM
  sw t0, 0(t2)
  la t1, h_next
  lw t2, 0(t1)                          // the next absent line of the handler's
1:
  lw t0, 0(t2)                          // misses while B is on its way
  bne t0, t2, a_bad
  addi t2, t2, 32
  la t1, h_next
  sw t2, 0(t1)
  la t1, count_b
  lw t0, 0(t1)
  beq t0, t3, 1b
a_done:
  lw t3, 12(sp)
  lw t2, 8(sp)
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 16
  mret
a_bad:
  li a0, 30
  j ib_fail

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
