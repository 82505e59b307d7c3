// fencei_progress: fence.i executed again and again after interrupts that abandon it (test bench
// test fencei_progress, dv/env/ib_test_fencei_progress.sv; 60-cycle data memory). The loop runs
// fence.i, counts it in a3 and stores a3 to a peripheral word. Source 0 is a level source at
// priority 3 with its handler in ITCM; the test bench raises its line at fixed intervals and
// lowers it when the handler's store to IB_TB_IRQ_CLR retires. The handler: a peripheral
// store, save t0 and t1, read IVR (source 0 in service, else code 2), lower the line, store gp
// to a line of Memory (0x8015_0000, cacheable: the handler dirties one D-cache set between two
// attempts of the fence.i), a peripheral load, the entry count, restore, mret; at the last
// entry it returns to the program's end instead. The end checks the count (code 1), runs one
// more fence.i with interrupts off, prints the fence.i completed in the loop and flushes the
// D-cache (memory is compared with the model). The start word (IB_TB_IRQ_ARM) gives the
// number of requests per phase to the test bench.
#include "dcache_test.h"

#define PHASE_RAISES 32
#define PHASES 3
#define RAISES (PHASES * PHASE_RAISES)
#define LOOP_WORD (IB_SEQ_REG_BASE + 0x04)
#define MARK_WORD (IB_SEQ_REG_BASE + 0x08)
#define HANDLER_LINE 0x80150000

  .data
  .balign 4
count: .word 0

  .section .rodata
s_head: .string "fencei_progress: fence.i completed in the loop 0x"
s_nl: .string "\n"

  .text
  .globl main
main:
  li s3, HANDLER_LINE
  li s4, LOOP_WORD
  li s5, MARK_WORD
  li a3, 0
  // Source 0: level (TRIG 0), priority 3, handler, enabled; ME and HIE; mie.MEIE, mstatus.MIE
  li t0, IB_IRQC_BASE
  sw zero, 0x038(t0)
  li t1, 3
  sw t1, 0x080(t0)
  la t1, handler
  sw t1, 0x100(t0)
  li t1, 1
  sw t1, 0x020(t0)
  li t1, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t1, 0x04C(t0)
  li t1, IB_MIE_MEIE
  csrw mie, t1
  csrsi mstatus, IB_MSTATUS_MIE
  li t0, PHASE_RAISES
  li t1, IB_TB_IRQ_ARM
  sw t0, 0(t1)
loop:
  .globl fp_fencei
fp_fencei:
  fence.i
  addi a3, a3, 1
  sw a3, 0(s4)
  j loop

finish:
  csrci mstatus, IB_MSTATUS_MIE
  la t0, count
  lw t1, 0(t0)
  CHECK_EQ(t1, RAISES, 1)
  fence.i
  mv s6, a3
  la a0, s_head
  call ib_puts
  mv a0, s6
  call ib_puthex
  la a0, s_nl
  call ib_puts
  DC_FLUSH_ALL
  TEST_PASS

// The controller handler of source 0 (ITCM).
  .balign 4
handler:
  sw a3, 0(s5)
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  li t0, IB_IRQC_IVR
  lw t1, 0(t0)
  bnez t1, 8f
  li t0, IB_TB_IRQ_CLR
  sw zero, 0(t0)
  sw gp, 0(s3)
  lw t1, 0(t0)
  la t0, count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  addi t1, t1, -RAISES
  bnez t1, 1f
  la t0, finish
  csrw mepc, t0
1:
  lw t1, 4(sp)
  lw t0, 0(sp)
  addi sp, sp, 8
  mret
8:
  li a0, 2
  j ib_fail
