// dcache_test.h: macros shared by the D-cache tests. The whole-cache flush through the
// cache-control registers that every D-cache test runs before it ends (so that the memory
// image holds every store for the end-of-test comparison), and a trap log: the hook dc_hook
// records mcause and mtval of every trap and resumes after the trapping instruction.
#ifndef DCACHE_TEST_H
#define DCACHE_TEST_H

#include "ib_test.h"

// Starts the whole D-cache operation op (IB_DC_OP_*) and waits until no cache operation runs.
// Uses t0, t1.
#define DC_WHOLE(op)            \
  li t0, IB_CACHE_BASE;         \
  li t1, op;                    \
  sw t1, 0(t0);                 \
7:                              \
  lw t1, 8(t0);                 \
  andi t1, t1, IB_CACHE_STATUS_RUNNING; \
  bnez t1, 7b

#define DC_FLUSH_ALL DC_WHOLE(IB_DC_OP_FLUSH)

// The trap log: DC_LOG_SPACE in .bss, DC_HOOK in .text, SET_TRAP_HOOK(dc_hook) in main.
#define DC_LOG_ENTRIES 32
#define DC_LOG_SPACE      \
  .section .bss;          \
  .align 3;               \
dc_log:                   \
  .skip 8 * DC_LOG_ENTRIES; \
dc_count:                 \
  .skip 4;                \
  .text

// Fails with code + 0/1 when trap n of the log is not (cause, addr). Uses t0, t1.
#define LOG_IS(n, cause, addr, code) \
  la t0, dc_log;                     \
  lw t1, (8 * (n))(t0);              \
  CHECK_EQ(t1, cause, code)          \
  lw t1, (8 * (n) + 4)(t0);          \
  CHECK_EQ(t1, addr, code + 1)

// Fails with code when the log does not hold n traps. Uses t0, t1.
#define LOG_COUNT_IS(n, code) \
  la t0, dc_count;            \
  lw t1, 0(t0);               \
  CHECK_EQ(t1, n, code)

// Trap hook (sw/ib_drv.h: a0 = mcause, a1 = mepc, a2 = mtval): logs mcause and mtval of an
// exception and resumes after the instruction (2 or 4 bytes, from its first halfword); an
// interrupt or the NMI (the fault collector's, for a store the D-cache lost) is not logged and
// resumes at the interrupted instruction, after acknowledging the collector's NMI (NMI_ACK at
// 0x5000_209C, written and read back: the collector's NMI is a level until then,
// doc/fault.rst; an acknowledge with no NMI pending has no effect).
#define DC_HOOK            \
dc_hook:                   \
  bltz a0, 5f;             \
  la t0, dc_count;         \
  lw t1, 0(t0);            \
  addi t2, t1, 1;          \
  sw t2, 0(t0);            \
  slli t1, t1, 3;          \
  la t0, dc_log;           \
  add t0, t0, t1;          \
  sw a0, 0(t0);            \
  sw a2, 4(t0);            \
  lhu t2, 0(a1);           \
  andi t2, t2, 3;          \
  li t3, 3;                \
  addi a0, a1, 2;          \
  bne t2, t3, 4f;          \
  addi a0, a1, 4;          \
4:                         \
  ret;                     \
5:                         \
  li t0, 0x5000209C;       \
  li t1, 1;                \
  sw t1, 0(t0);            \
  lw t1, 0(t0);            \
  mv a0, a1;               \
  ret

#endif  // DCACHE_TEST_H
