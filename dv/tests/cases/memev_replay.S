// memev_replay: loads that wait in the memory stage (D-cache misses at 60 cycles, a device
// load) raced by a mispredicted branch and by a trap of the older instruction, under the
// reference model (test bench test irq, which counts the device reads at the data master
// against the device loads retired; dv/dv.mk: the data memory at 60 cycles). Values and traps
// are checked by the program:
//  1 a miss in slot 0 and a mispredicted branch behind it (taken, not predicted on its first
//    execution; the branch depends on an ALU result, not on the load): the load's value is
//    right and the wrong path's loads and stores have no effect
//  2 a mispredicted branch that depends on the missing load
//  3 a trap in slot 0 (misaligned load) with a missing load behind it: the trap is taken at
//    the older instruction (mtval its address) and the younger load's destination is unchanged
//  4 a misaligned load (it traps in writeback) with a device load right behind it, and an
//    illegal instruction with a device load behind it: the device load does not reach the
//    bus before the trap (it is read once, when it is executed after the handler: one device
//    read for one device load retired)
//  5 an ecall with a missing load behind it, the load then executed after the return
#include "dcache_test.h"

#define LINE_A 0x80060000
#define LINE_B 0x80060460
#define DEV_WORD 0x60000400
#define DEV_VAL 0x0d0d0d0d
#define VAL_A 0x0a0a0a0a
#define VAL_B 0x0b0b0b0b
#define ILLEGAL_CUSTOM0 0x0000000b

  DC_LOG_SPACE

  .section .bss
  .p2align 3
d_words:
  .skip 64

// Stores value into word 0 of the line at reg and writes it back (uses t0).
#define PREP_ABSENT(reg, value) \
  li t0, value;                 \
  sw t0, 0(reg);                \
  cbo.flush (reg);              \
  fence

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  li s1, LINE_A
  li s2, LINE_B
  la s4, d_words
  li s5, 0x5555
  sw s5, 0(s4)
  sw s5, 4(s4)

  // ------------------------------------------------------------- 1: miss, mispredict
  PREP_ABSENT(s1, VAL_A)
  li t3, 1
  li t2, 0
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s1)             // miss
  bnez t3, 1f              // taken; mispredicted the first time
  sw zero, 0(s4)           // wrong path
  lw t2, 0(s2)
  addi t3, t3, 100
1:
  .option pop
  CHECK_EQ(t1, VAL_A, 10)
  CHECK_EQ(t2, 0, 11)
  CHECK_EQ(t3, 1, 12)
  lw t0, 0(s4)
  CHECK_REGS(t0, s5, 13)

  // ------------------------------------------------------------- 2: branch on the miss
  PREP_ABSENT(s1, VAL_A)
  li t2, 0
  .option push
  .option norvc
  .p2align 3
  lw t1, 0(s1)             // miss
  bnez t1, 2f              // taken on the loaded value
  sw zero, 4(s4)           // wrong path
  addi t2, t2, 1
2:
  .option pop
  CHECK_EQ(t1, VAL_A, 20)
  CHECK_EQ(t2, 0, 21)
  lw t0, 4(s4)
  CHECK_REGS(t0, s5, 22)

  // ------------------------------------------------------------- 3: trap in slot 0
  PREP_ABSENT(s2, VAL_B)
  addi s6, s4, 1           // misaligned
  li t1, 0x77
  .option push
  .option norvc
  .p2align 3
ib_trap_slot0_memev_misaligned:
  lw t0, 0(s6)             // traps (misaligned)
  lw t1, 0(s2)             // younger miss, killed; executed again after the trap
  .option pop
  mv s8, t1                             // the younger load's destination
  LOG_COUNT_IS(1, 30)
  la t0, dc_log
  lw t2, 0(t0)
  CHECK_EQ(t2, IB_EXC_LOAD_MISALIGNED, 32)
  lw t2, 4(t0)
  CHECK_REGS(t2, s6, 33)                // mtval: the older load's address
  CHECK_EQ(s8, VAL_B, 34)

  // ------------------------------------------------------------- 4: device load behind a trap
  li s7, DEV_WORD
  li t0, DEV_VAL
  sw t0, 0(s7)             // device store (posted)
  fence
  li t1, 0x66
  .option push
  .option norvc
  .p2align 3
  lw t0, 0(s6)             // traps (misaligned) in writeback
  lw t1, 0(s7)             // resumed here: the device load, executed once
  .option pop
  mv s8, t1
  LOG_COUNT_IS(2, 40)
  CHECK_EQ(s8, DEV_VAL, 41)
  li t1, 0x66
  .option push
  .option norvc
  .p2align 3
  .word ILLEGAL_CUSTOM0    // traps (illegal)
  lw t1, 0(s7)             // resumed here: the device load, executed once
  .option pop
  mv s8, t1
  LOG_COUNT_IS(3, 42)
  CHECK_EQ(s8, DEV_VAL, 43)

  // ------------------------------------------------------------- 5: ecall, miss behind it
  PREP_ABSENT(s1, VAL_A + 1)
  li t1, 0
  .option push
  .option norvc
  .p2align 3
  ecall
  lw t1, 0(s1)             // executed after the return
  .option pop
  mv s8, t1
  LOG_COUNT_IS(4, 50)
  CHECK_EQ(s8, VAL_A + 1, 51)

  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK
