// debug_openocd.S: the program that OpenOCD drives in the debug_openocd test
// (dv/env/ib_test_debug_openocd.sv, dv/debug/debug_openocd.tcl).
// main gives every register x1..x31 the value 0xA500_0000 + n * 0x0001_0101 and spins at
// ib_ocd_wait, where the debugger halts the core, checks them, writes 0x3C00_0000 + n *
// 0x0002_0003 into each, writes ib_ocd_buf over the system bus (a word 0xCAFE_F00D, the
// halfword 0xBEEF at +4, the bytes 0x5A at +6 and 0xC3 at +7), sets a hardware breakpoint on
// ib_ocd_target and resumes at ib_ocd_check. There the program checks every register (code 1)
// and the buffer (code 2), then calls ib_ocd_target with a0 = 0x600D_CAFE: the debugger halts
// there, single-steps its first instruction (a0 + 1, pc = ib_ocd_step_next), removes the
// breakpoint and resumes; the program checks that a0 came back as 0x600D_CB00 (code 3).
#include "ib_test.h"

#define VAL_START(n) (0xA5000000 + (n) * 0x00010101)
#define VAL_DEBUGGER(n) (0x3C000000 + (n) * 0x00020003)
#define A0_CALL 0x600DCAFE

  .data
  .balign 8
  .globl ib_ocd_buf
ib_ocd_buf: .word 0, 0
  .globl ib_ocd_data
ib_ocd_data: .word 0x13579BDF, 0x2468ACE0

  .text
  .option push
  .option norvc
  .globl main
main:
  .irp n,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  li x\n, VAL_START(\n)
  .endr
  .globl ib_ocd_wait
ib_ocd_wait:
  j ib_ocd_wait

  // The debugger resumes here with the registers it wrote.
  .globl ib_ocd_check
ib_ocd_check:
  // x31 is the scratch register of the compares: keep its value in mscratch meanwhile.
  csrw mscratch, x31
  .irp n,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30
  li x31, VAL_DEBUGGER(\n)
  bne x\n, x31, bad_reg
  .endr
  csrr x30, mscratch
  li x31, VAL_DEBUGGER(31)
  bne x30, x31, bad_reg
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, ib_ocd_buf
  lw t1, 0(t0)
  li t2, 0xCAFEF00D
  bne t1, t2, bad_mem
  lw t1, 4(t0)
  li t2, 0xC35ABEEF
  bne t1, t2, bad_mem
  li a0, A0_CALL
  call ib_ocd_target
  li t2, A0_CALL + 2
  bne a0, t2, bad_step
  j ib_pass

bad_reg:
  li a0, 1
  j ib_fail
bad_mem:
  li a0, 2
  j ib_fail
bad_step:
  li a0, 3
  j ib_fail

  // The hardware breakpoint's target; its first instruction is single-stepped.
  .globl ib_ocd_target
ib_ocd_target:
  addi a0, a0, 1
  .globl ib_ocd_step_next
ib_ocd_step_next:
  addi a0, a0, 1
  ret
  .option pop
