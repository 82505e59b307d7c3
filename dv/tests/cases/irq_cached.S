// irq_cached.S: interrupt-controller handlers in the cacheable Memory region (0x8000_0000,
// fetched through the I-cache), run by ib_test_irq (doc/irq.rst). Sources A (priority 2),
// C (4) and B (6), all edge, each with its own VEC in .mem_text; every entry, mepc, mcause and
// pop is checked by the reference model, and each handler appends its letter to a log that the
// main line compares with the order doc/irq.rst gives:
// (1) Entry: A asked for from the main line at random delays, ROUNDS times (the first entry
//     misses in the I-cache, later ones hit).
// (2) Nesting: A's handler asks for B and waits until B has run; B preempts A (LEVEL 6,
//     depth 2 inside B; LEVEL 2, depth 1 in A before and after).
// (3) Tail-chaining inside a nest: B (nested over A) asks for C, waits until C is pending
//     (held off by level 6) and returns; the pop lowers the level to 2 and C is entered before
//     A resumes. Log A B C per round.
// (4) Tail-chaining from the main line: A and C pend while mstatus.MIE = 0; with MIE set C is
//     entered first and A on C's mret. Log C A.
// The end checks LEVEL = 0 and ACT0 = 0.
#include "ib_test.h"

#define SRC_A 3
#define SRC_C 9
#define SRC_B 14
#define PRIO_A 2
#define PRIO_C 4
#define PRIO_B 6
#define ROUNDS 8
#define SPIN_LIMIT 4000
#define MODE_PLAIN 0
#define MODE_NEST 1
#define MODE_CHAIN 2
#define LOG_BYTES 64

// A handler's frame: what the handlers use, saved on entry and restored before mret.
#define HANDLER_SAVE  \
  addi sp, sp, -32;   \
  sw ra, 0(sp);       \
  sw t0, 4(sp);       \
  sw t1, 8(sp);       \
  sw t2, 12(sp);      \
  sw a0, 16(sp);      \
  sw a1, 20(sp);      \
  sw t3, 24(sp)
#define HANDLER_RETURN \
  lw t3, 24(sp);       \
  lw a1, 20(sp);       \
  lw a0, 16(sp);       \
  lw t2, 12(sp);       \
  lw t1, 8(sp);        \
  lw t0, 4(sp);        \
  lw ra, 0(sp);        \
  addi sp, sp, 32;     \
  mret

  .data
  .balign 4
count_a: .word 0
count_b: .word 0
count_c: .word 0
mode: .word 0
log_len: .word 0
log: .space LOG_BYTES
lfsr: .word 0x1D872B41

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s0, IB_IRQC_BASE
  li s1, IB_TB_IRQ_ARM
  li t0, (1 << SRC_A) | (1 << SRC_B) | (1 << SRC_C)
  sw t0, 0x038(s0)                      // TRIG0: edge
  li t0, (PRIO_A << (4 * SRC_A))
  sw t0, 0x080(s0)                      // PRIO0: sources 0..7
  li t0, (PRIO_C << (4 * (SRC_C - 8))) | (PRIO_B << (4 * (SRC_B - 8)))
  sw t0, 0x084(s0)                      // PRIO1: sources 8..15
  la t0, handler_a
  sw t0, 0x100 + 4 * SRC_A(s0)
  la t0, handler_b
  sw t0, 0x100 + 4 * SRC_B(s0)
  la t0, handler_c
  sw t0, 0x100 + 4 * SRC_C(s0)
  li t0, (1 << SRC_A) | (1 << SRC_B) | (1 << SRC_C)
  sw t0, 0x020(s0)                      // SIE0
  li t0, IB_IRQC_MER_ME | IB_IRQC_MER_HIE
  sw t0, 0x04C(s0)
  li t0, IB_MIE_MEIE
  csrw mie, t0
  csrsi mstatus, IB_MSTATUS_MIE

  // (1) Entries from the main line
  li s3, 0
1:
  call rand32
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  or t0, t0, a0
  la t2, count_a
  lw s4, 0(t2)
  sw t0, 0(s1)
  call wait_a
  addi s3, s3, 1
  li t0, ROUNDS
  blt s3, t0, 1b
  la t2, count_a
  lw t3, 0(t2)
  CHECK_EQ(t3, ROUNDS, 1)

  // (2) Nesting: A asks for B
  li a0, MODE_NEST
  li a1, ROUNDS
  call rounds_of_a
  la t2, count_b
  lw t3, 0(t2)
  CHECK_EQ(t3, ROUNDS, 2)

  // (3) Tail-chaining inside a nest: A asks for B, B asks for C
  call log_clear
  li a0, MODE_CHAIN
  li a1, 4
  call rounds_of_a
  la t0, mode
  sw zero, 0(t0)
  la t2, count_c
  lw t3, 0(t2)
  CHECK_EQ(t3, 4, 3)
  la t2, log_len
  lw t3, 0(t2)
  CHECK_EQ(t3, 12, 4)
  la a0, log
  li a1, 0x00434241                     // "ABC" per round
  li a2, 4
  call log_check_rounds
  CHECK_EQ(a0, 0, 5)

  // (4) Tail-chaining from the main line: A and C pend while MIE = 0
  call log_clear
  csrci mstatus, IB_MSTATUS_MIE
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_C, 3)
  sw t0, 0(s1)
  li s6, SPIN_LIMIT
  li t1, (1 << SRC_A) | (1 << SRC_C)
4:
  addi s6, s6, -1
  beqz s6, timeout
  lw t0, 0x008(s0)                      // IPR0
  and t0, t0, t1
  bne t0, t1, 4b
  csrsi mstatus, IB_MSTATUS_MIE
  li s6, SPIN_LIMIT
5:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, log_len
  lw t3, 0(t2)
  li t0, 2
  bltu t3, t0, 5b
  csrci mstatus, IB_MSTATUS_MIE
  la t2, log_len
  lw t3, 0(t2)
  CHECK_EQ(t3, 2, 6)
  la t2, log
  lhu t3, 0(t2)
  CHECK_EQ(t3, 0x4143, 7)               // C first, then A
  csrsi mstatus, IB_MSTATUS_MIE

  lw t0, 0x050(s0)
  CHECK_EQ(t0, 0, 8)                    // LEVEL: no handler in service
  lw t0, 0x040(s0)
  CHECK_EQ(t0, 0, 9)                    // ACT0
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

timeout:
  li a0, 20
  j ib_fail

// Sets mode to a0, then a1 times asks for A at once and waits for its handler (uses s3, s4,
// s5, t0-t3, s6).
rounds_of_a:
  addi sp, sp, -16
  sw ra, 12(sp)
  la t0, mode
  sw a0, 0(t0)
  mv s5, a1
  li s3, 0
1:
  la t2, count_a
  lw s4, 0(t2)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_A, 0)
  sw t0, 0(s1)
  call wait_a
  addi s3, s3, 1
  blt s3, s5, 1b
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

// Waits until count_a differs from s4 (uses t2, t3, s6).
wait_a:
  li s6, SPIN_LIMIT
1:
  addi s6, s6, -1
  beqz s6, timeout
  la t2, count_a
  lw t3, 0(t2)
  beq t3, s4, 1b
  ret

// A random delay 0..31 in a0 (uses t0, t1).
rand32:
  la t1, lfsr
  lw t0, 0(t1)
  srli a0, t0, 1
  andi t0, t0, 1
  neg t0, t0
  li t1, 0xA3000000
  and t0, t0, t1
  xor a0, a0, t0
  la t1, lfsr
  sw a0, 0(t1)
  andi a0, a0, 31
  ret

log_clear:
  la t0, log_len
  sw zero, 0(t0)
  ret

// a0 = 0 when the log holds a2 rounds of the three letters in a1 (bytes 0..2), else 1.
log_check_rounds:
  la t0, log
  li t3, 0
1:
  lbu t1, 0(t0)
  andi t2, a1, 0xff
  bne t1, t2, 2f
  lbu t1, 1(t0)
  srli t2, a1, 8
  andi t2, t2, 0xff
  bne t1, t2, 2f
  lbu t1, 2(t0)
  srli t2, a1, 16
  andi t2, t2, 0xff
  bne t1, t2, 2f
  addi t0, t0, 3
  addi t3, t3, 1
  blt t3, a2, 1b
  li a0, 0
  ret
2:
  li a0, 1
  ret

// ------------------------------------------------------------------------------------------------
// Handlers in Memory. Each saves what it uses, appends its letter to the log and counts.
// ------------------------------------------------------------------------------------------------
  .section .mem_text, "ax", @progbits

// Appends the letter in a0 to the log (uses t0, t1, t2).
  .balign 32
log_put:
  la t0, log_len
  lw t1, 0(t0)
  li t2, LOG_BYTES
  bgeu t1, t2, 1f
  addi t2, t1, 1
  sw t2, 0(t0)
  la t0, log
  add t0, t0, t1
  sb a0, 0(t0)
1:
  ret

// Fails with the code in a0 unless LEVEL (0x5000_0050) equals a1 (uses t0).
check_level:
  li t0, IB_IRQC_BASE
  lw t0, 0x050(t0)
  bne t0, a1, 1f
  ret
1:
  tail ib_fail

  .balign 32
handler_a:
  HANDLER_SAVE
  li a0, 0x41
  call log_put
  li a0, 30
  li a1, PRIO_A | (1 << 8)
  call check_level
  la t0, mode
  lw t0, 0(t0)
  beqz t0, 2f
  // Nesting (and, in MODE_CHAIN, B asks for C): ask for B and wait until B has run
  la t1, count_b
  lw t3, 0(t1)
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_B, 0)
  li t2, IB_TB_IRQ_ARM
  sw t0, 0(t2)
  li t2, SPIN_LIMIT
1:
  addi t2, t2, -1
  beqz t2, 3f
  la t1, count_b
  lw t0, 0(t1)
  beq t0, t3, 1b
  li a0, 31
  li a1, PRIO_A | (1 << 8)
  call check_level                      // level and depth restored by B's (or C's) pop
2:
  la t1, count_a
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  HANDLER_RETURN
3:
  li a0, 21
  tail ib_fail

  .balign 32
handler_b:
  HANDLER_SAVE
  li a0, 0x42
  call log_put
  li a0, 32
  li a1, PRIO_B | (2 << 8)
  call check_level
  la t0, mode
  lw t0, 0(t0)
  li t1, MODE_CHAIN
  bne t0, t1, 2f
  // Ask for C (priority 4, held off by level 6) and return once it is pending
  li t0, IB_TB_IRQ_ARM_VALUE(SRC_C, 0)
  li t2, IB_TB_IRQ_ARM
  sw t0, 0(t2)
  li t2, SPIN_LIMIT
  li a1, 1 << SRC_C
1:
  addi t2, t2, -1
  beqz t2, 3f
  li t0, IB_IRQC_BASE
  lw t0, 0x008(t0)                      // IPR0
  and t0, t0, a1
  beqz t0, 1b
2:
  la t1, count_b
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  HANDLER_RETURN
3:
  li a0, 22
  tail ib_fail

  .balign 32
handler_c:
  HANDLER_SAVE
  li a0, 0x43
  call log_put
  la t0, mode
  lw t0, 0(t0)
  li a1, PRIO_C | (2 << 8)              // tail-chained over A: depth 2
  bnez t0, 1f
  li a1, PRIO_C | (1 << 8)              // from the main line: depth 1
1:
  li a0, 33
  call check_level
  la t1, count_c
  lw t0, 0(t1)
  addi t0, t0, 1
  sw t0, 0(t1)
  HANDLER_RETURN
