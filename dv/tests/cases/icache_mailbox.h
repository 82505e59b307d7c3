// icache_mailbox.h: the mailbox operations of the test bench test icache
// (dv/env/ib_test_icache.sv) for the programs icache_*.S, over the mailbox call, trap hook and
// trap log of ecc_mailbox.h, and the fault collector's registers that the programs use.
#ifndef ICACHE_MAILBOX_H
#define ICACHE_MAILBOX_H

#include "ecc_mailbox.h"

#define MB_OP_AXI_INJECT 32
#define MB_OP_AXI_CLEAR 33
#define MB_OP_POISON 34
#define MB_OP_LATENCY 35
#define MB_OP_EVENTS 36
#define MB_OP_AXI_REMOVE 37

#define AXI_KIND_SLVERR 0
#define AXI_KIND_DECERR 1

// Fault collector (system-register block 2, doc/fault.rst)
#define FC_BASE 0x50002000
#define FC_CNT_CORR 0x010
#define FC_CNT_UNC 0x014
#define FC_AXI_TMO_I 0x040
#define FC_LOG_INFO 0x020
#define FC_LOG_ADDR 0x024
#define FC_LOG_CTRL 0x02C
#define FC_INJ_MEM_CTRL 0x078
#define FC_INJ_MEM_ADDR 0x07C
#define FC_INJ_MEM_BITS 0x080
#define FC_INJ_ARM (1 << 31)
#define FC_INJ_ON_WRITE (1 << 4)
#define FC_TARGET_IC_DATA 2
#define FC_TARGET_IC_TAG 3

#define CAUSE_FETCH_ACCESS 1

// Read bursts touching [reg, reg + bytes) answer kind on every beat, the next count of them
// (0: every one until AXI_CLEAR).
#define AXI_INJECT(reg, bytes, kind, count, code) \
  mv a1, reg;                                     \
  li a2, bytes;                                   \
  li a3, (kind) | ((count) << 8);                 \
  MB_DO(MB_OP_AXI_INJECT, code)

// Removes every injection window; a0 = the bursts answered with an injected error so far.
#define AXI_CLEAR()      \
  li a0, MB_OP_AXI_CLEAR; \
  call mb_call

// Removes the injection windows that start at reg; a0 = the bursts injected so far.
#define AXI_REMOVE(reg)  \
  mv a1, reg;              \
  li a0, MB_OP_AXI_REMOVE; \
  call mb_call

// Marks (1) or clears (0) the words of [reg, reg + bytes) in the model as faulting on fetch.
#define POISON(reg, bytes, mark, code) \
  mv a1, reg;                          \
  li a2, bytes;                        \
  li a3, mark;                         \
  MB_DO(MB_OP_POISON, code)

// Latency range and ready percentage of the instruction master's memory agent.
#define LATENCY(lo, hi, ready, code) \
  li a1, lo;                         \
  li a2, hi;                         \
  li a3, ready;                      \
  MB_DO(MB_OP_LATENCY, code)

// a0 = I-cache corrected [7:0], uncorrected [15:8] and AXI read error events [23:16] seen by
// the test bench since the last EVENTS.
#define EVENTS()          \
  li a0, MB_OP_EVENTS;    \
  call mb_call

// Arms an injection of the fault collector: target, the word address in reg, codeword bit
// bit0, flags (FC_INJ_ON_WRITE or 0). Uses t0, t1.
#define FC_INJECT(target, reg, bit0, flags) \
  li t0, FC_BASE;                           \
  sw reg, FC_INJ_MEM_ADDR(t0);              \
  li t1, bit0;                              \
  sw t1, FC_INJ_MEM_BITS(t0);               \
  li t1, FC_INJ_ARM | (flags) | (target);   \
  sw t1, FC_INJ_MEM_CTRL(t0)

// Fails with code unless the armed injection has acted (ARM clear). Uses t0, t1, t6.
#define FC_CHECK_DONE(code)       \
  li t0, FC_BASE;                 \
  lw t1, FC_INJ_MEM_CTRL(t0);     \
  srli t1, t1, 31;                \
  CHECK_EQ(t1, 0, code)

// Fails with code unless an injection is armed (ARM set): the read also makes sure that the
// stores of FC_INJECT have reached the fault collector. Uses t0, t1, t6.
#define FC_CHECK_ARMED(code)      \
  li t0, FC_BASE;                 \
  lw t1, FC_INJ_MEM_CTRL(t0);     \
  srli t1, t1, 31;                \
  CHECK_EQ(t1, 1, code)

// reg = the fault collector's counter at offset off. Uses t0.
#define FC_READ(reg, off) \
  li t0, FC_BASE;         \
  lw reg, off(t0)

#endif  // ICACHE_MAILBOX_H
