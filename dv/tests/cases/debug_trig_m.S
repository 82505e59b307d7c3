// debug_trig_m.S: triggers with action 0 set by M-mode software (doc/debug.rst, "Triggers"),
// under the reference model, which models them (every trap record, mcause 3 and mtval, every
// read of tdata1 with its hit0 bit, is compared). Each case sets trigger 0 (and 1 for the
// chain) with m = 1, runs accesses that must not match and one that must; the handler reads
// and clears tdata1 of triggers 0 and 1 before it touches memory, counts the trap, keeps mcause
// and mtval and returns to the instruction, which then runs. The main line checks the count,
// mcause 3 and mtval (the instruction's address for execute, the access address otherwise).
// Cases: execute equal; load equal, >=, <; store NAPOT; store data equal and < (a byte store
// compares its byte zero-extended); a chain of load >= and load <; a trigger with u only that
// must not fire in M-mode; dmode and action 1 written from M-mode read 0.
#include "ib_test.h"

#define T1_SELECT (1 << 21)
#define T1_CHAIN (1 << 11)
#define T1_NAPOT (1 << 7)
#define T1_GE (2 << 7)
#define T1_LT (3 << 7)
#define T1_M (1 << 6)
#define T1_U (1 << 3)
#define T1_EXEC (1 << 2)
#define T1_STORE (1 << 1)
#define T1_LOAD (1 << 0)
#define T1_DMODE (1 << 27)
#define T1_ACTION_DBG (1 << 12)
#define T1_TYPE6 0x60000000
#define CSR_TSELECT 0x7a0
#define CSR_TDATA1 0x7a1
#define CSR_TDATA2 0x7a2
#define CSR_TINFO 0x7a4

// Trigger 0 on value (a register) with the tdata1 fields in t0
#define SET_T0(fields, valreg) \
  csrwi CSR_TSELECT, 0;        \
  csrw CSR_TDATA2, valreg;     \
  li t0, fields;               \
  csrw CSR_TDATA1, t0

// The count must be n, mcause 3 and mtval the register's value
#define CHECK_TRAP(n, tvalreg, code) \
  la t3, trap_count;                 \
  lw t4, 0(t3);                      \
  CHECK_EQ(t4, n, code);             \
  lw t4, 8(t3);                      \
  CHECK_EQ(t4, IB_EXC_BREAKPOINT, code + 1); \
  lw t4, 4(t3);                      \
  CHECK_REGS(t4, tvalreg, code + 2)

  .data
  .balign 16
trig_buf: .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
trap_count: .word 0
last_tval: .word 0
last_cause: .word 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 0(sp)
  la t0, trig_trap
  csrw mtvec, t0
  la s1, trig_buf
  csrr t0, CSR_TINFO
  CHECK_EQ(t0, 0x01000040, 1)
  // dmode and action 1 are not writable from M-mode
  csrwi CSR_TSELECT, 0
  li t0, T1_DMODE | T1_ACTION_DBG | T1_M | T1_U
  csrw CSR_TDATA1, t0
  csrr t1, CSR_TDATA1
  CHECK_EQ(t1, T1_TYPE6 | T1_M | T1_U, 2)
  csrw CSR_TDATA1, zero

  // (1) execute, equal
  la t1, exec_target
  SET_T0(T1_M | T1_EXEC, t1)
exec_target:
  addi s2, zero, 7
  CHECK_EQ(s2, 7, 10)
  la t5, exec_target
  CHECK_TRAP(1, t5, 11)

  // (2) load, equal: the word at +4
  addi t1, s1, 4
  SET_T0(T1_M | T1_LOAD, t1)
  lw t2, 0(s1)
  lw t2, 8(s1)
  lw t2, 4(s1)
  CHECK_EQ(t2, 0x22222222, 20)
  addi t5, s1, 4
  CHECK_TRAP(2, t5, 21)

  // (3) load, >= +9
  addi t1, s1, 9
  SET_T0(T1_M | T1_LOAD | T1_GE, t1)
  lw t2, 0(s1)
  lbu t2, 8(s1)
  lbu t2, 9(s1)
  addi t5, s1, 9
  CHECK_TRAP(3, t5, 30)

  // (4) load, < +4
  addi t1, s1, 4
  SET_T0(T1_M | T1_LOAD | T1_LT, t1)
  lw t2, 12(s1)
  lhu t2, 4(s1)
  lhu t2, 2(s1)
  addi t5, s1, 2
  CHECK_TRAP(4, t5, 40)

  // (5) store, NAPOT over the first 8 bytes
  ori t1, s1, 3
  SET_T0(T1_M | T1_STORE | T1_NAPOT, t1)
  li t2, 0x55
  sw t2, 8(s1)
  sh t2, 6(s1)
  addi t5, s1, 6
  CHECK_TRAP(5, t5, 50)

  // (6) store data, equal
  li t1, 0x5A5A1234
  SET_T0(T1_M | T1_STORE | T1_SELECT, t1)
  li t2, 0x12345678
  sw t2, 0(s1)
  li t2, 0x5A5A1234
  sw t2, 4(s1)
  addi t5, s1, 4
  CHECK_TRAP(6, t5, 60)

  // (7) store data < 0x100: a halfword 0x01FF does not match, its byte 0xFF does
  li t1, 0x100
  SET_T0(T1_M | T1_STORE | T1_SELECT | T1_LT, t1)
  li t2, 0x1FF
  sh t2, 8(s1)
  sb t2, 13(s1)
  addi t5, s1, 13
  CHECK_TRAP(7, t5, 70)

  // (8) chain: trigger 0 load >= +4 (chain), trigger 1 load < +8
  addi t1, s1, 4
  SET_T0(T1_M | T1_LOAD | T1_GE | T1_CHAIN, t1)
  csrwi CSR_TSELECT, 1
  addi t1, s1, 8
  csrw CSR_TDATA2, t1
  li t0, T1_M | T1_LOAD | T1_LT
  csrw CSR_TDATA1, t0
  lw t2, 0(s1)
  lw t2, 8(s1)
  lw t2, 4(s1)
  addi t5, s1, 4
  CHECK_TRAP(8, t5, 80)

  // (9) u only: no trap in M-mode
  li t1, 0
  SET_T0(T1_U | T1_EXEC | T1_GE, t1)
  addi t2, zero, 1
  lw t2, 0(s1)
  csrw CSR_TDATA1, zero
  la t3, trap_count
  lw t4, 0(t3)
  CHECK_EQ(t4, 8, 90)

  lw ra, 0(sp)
  addi sp, sp, 16
  TEST_PASS

  // Breakpoint handler: the triggers are read and cleared before any memory access (a load or
  // store trigger would fire in the handler too), then the trap is counted.
  .balign 4
trig_trap:
  csrw mscratch, t0
  csrwi CSR_TSELECT, 1
  csrr t0, CSR_TDATA1
  csrw CSR_TDATA1, zero
  csrwi CSR_TSELECT, 0
  csrr t0, CSR_TDATA1
  csrw CSR_TDATA1, zero
  addi sp, sp, -16
  sw t1, 0(sp)
  la t0, trap_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t1, mtval
  sw t1, 4(t0)
  csrr t1, mcause
  sw t1, 8(t0)
  lw t1, 0(sp)
  addi sp, sp, 16
  csrr t0, mscratch
  mret
