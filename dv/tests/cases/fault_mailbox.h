// fault_mailbox.h: C side of the mailbox of the test bench test fault (dv/env/ib_test_fault.sv,
// which adds its operations to those of ib_test_ecc, dv/tests/cases/ecc_mailbox.h), a trap
// hook that records every trap, and the checks of the fault programs (fault_*.c).
//
// A failed check ends the test with its code (ib_exit). Traps: the hook records the last
// exception (cause, mepc, mtval) and resumes after the trapping instruction; an NMI
// (mcause 0x8000_0000) is counted and resumes at mepc.
#ifndef FAULT_MAILBOX_H
#define FAULT_MAILBOX_H

#include <stdint.h>

#include "ib_drv.h"
#include "ib_fault.h"

#define MB_BASE 0x40000E00u
#define MB_CMD 0x00u
#define MB_ARG0 0x04u
#define MB_ARG1 0x08u
#define MB_ARG2 0x0Cu
#define MB_ACK 0x10u
#define MB_RESULT 0x14u

#define MB_OP_INJECT 1u
#define MB_OP_CHECK 2u
#define MB_OP_POISON 13u
#define MB_OP_AXI_LATE 14u
#define MB_OP_AXI_VERDICT 15u
#define MB_OP_AXI_ERR 16u
#define MB_OP_AXI_ID 17u
#define MB_OP_SLOW 18u
#define MB_OP_INJECT_SYN 19u
#define MB_OP_NMI_EXPECT 20u
#define MB_OP_EXPECT_INJ 24u

#define VERDICT_TIMED_OUT (1u << 0)
#define VERDICT_DECIDED (1u << 1)
#define VERDICT_AT_LIMIT (1u << 2)
#define VERDICT_ID(v) (((v) >> 8) & 0xFu)

#define CAUSE_LOAD_ACCESS 5u
#define CAUSE_STORE_ACCESS 7u
#define CAUSE_NMI 0x80000000u

// Log classes (LOG_INFO.CLASS)
#define CLASS_CORR 1u
#define CLASS_UNC 2u
#define CLASS_FATAL 3u

// Sources of the collector's own units (rtl/pkg/ib_if_pkg.sv, ib_err_src_e; sw/include/ib_fault.h)
#define SRC_AXI_TIMEOUT IB_FAULT_SRC_AXI_TIMEOUT
#define SRC_AXI_READ IB_FAULT_SRC_AXI_READ
#define SRC_AXI_WRITE IB_FAULT_SRC_AXI_WRITE

#define UNCACHED_BASE 0xC0000000u
#define DEVICE_BASE 0x60000000u
// Peripheral words that the test bench slows down (SLOW) or that answer with err
#define PERIPH_SLOW_BASE 0x40000800u
#define PERIPH_ERR_WORD 0x40000D00u

static volatile uint32_t trap_count;
static volatile uint32_t trap_cause;
static volatile uint32_t trap_epc;
static volatile uint32_t trap_tval;
static volatile uint32_t nmi_count;
static volatile uint32_t nmi_epc;
static uint32_t mb_seq;

static inline void mb_write(uint32_t off, uint32_t v) {
  *(volatile uint32_t *)(uintptr_t)(MB_BASE + off) = v;
}

static inline uint32_t mb_read(uint32_t off) {
  return *(volatile uint32_t *)(uintptr_t)(MB_BASE + off);
}

// One mailbox operation; returns RESULT.
static uint32_t mb_call(uint32_t op, uint32_t a0, uint32_t a1, uint32_t a2) {
  mb_write(MB_ARG0, a0);
  mb_write(MB_ARG1, a1);
  mb_write(MB_ARG2, a2);
  mb_seq++;
  mb_write(MB_CMD, (mb_seq << 8) | op);
  while (mb_read(MB_ACK) != mb_seq) {
  }
  return mb_read(MB_RESULT);
}

static uint32_t fault_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  if (mcause == CAUSE_NMI) {
    nmi_count++;
    nmi_epc = mepc;
    return mepc;
  }
  trap_count++;
  trap_cause = mcause;
  trap_epc = mepc;
  trap_tval = mtval;
  return mepc + ib_instr_length(mepc);
}

static inline void check(int cond, uint32_t code) {
  if (!cond) {
    ib_puts("fault check failed: ");
    ib_puthex(code);
    ib_putchar('\n');
    ib_exit(code);
  }
}

static inline void expect_eq(uint32_t got, uint32_t want, uint32_t code) {
  if (got != want) {
    ib_puts("fault check ");
    ib_puthex(code);
    ib_puts(": got ");
    ib_puthex(got);
    ib_puts(" expected ");
    ib_puthex(want);
    ib_putchar('\n');
    ib_exit(code);
  }
}

static inline void traps_clear(void) { trap_count = 0; }

// Exactly one trap since traps_clear, with that cause and mtval.
static inline void expect_trap(uint32_t cause, uint32_t tval, uint32_t code) {
  expect_eq(trap_count, 1, code);
  expect_eq(trap_cause, cause, code + 1);
  expect_eq(trap_tval, tval, code + 2);
}

static inline void expect_no_trap(uint32_t code) { expect_eq(trap_count, 0, code); }

static inline uint32_t fr(uint32_t off) { return ib_fault_read(off); }
static inline void fw(uint32_t off, uint32_t v) { ib_fault_write(off, v); }

static inline uint32_t load32(uint32_t addr) { return *(volatile uint32_t *)(uintptr_t)addr; }
static inline void store32(uint32_t addr, uint32_t v) { *(volatile uint32_t *)(uintptr_t)addr = v; }

// Busy wait of about n core cycles outside every memory port (register arithmetic only).
static inline void spin(uint32_t n) {
  uint32_t start = ib_read_cycle32();
  while (ib_read_cycle32() - start < n) {
  }
}

// Waits (bounded) until the log holds at least n entries.
static inline void wait_log(uint32_t n, uint32_t code) {
  for (uint32_t i = 0; i < 2000; i++) {
    if (IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)) >= n) return;
  }
  ib_puts("log count ");
  ib_puthex(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)));
  ib_putchar('\n');
  ib_exit(code);
}

// Prints every entry of the log on the console without removing any (diagnosis of a failure).
static inline void dump_log(void) {
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
  ib_puts("log entries: ");
  ib_puthex(n);
  ib_putchar('\n');
  ib_puts(" head info ");
  ib_puthex(fr(IB_FAULT_LOG_INFO));
  ib_puts(" addr ");
  ib_puthex(fr(IB_FAULT_LOG_ADDR));
  ib_putchar('\n');
}

// Waits 60 cycles, then requires exactly n entries (dumps the head otherwise).
static inline void expect_count(uint32_t n, uint32_t code) {
  spin(60);
  if (IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)) != n) {
    dump_log();
    ib_exit(code);
  }
}

// The oldest entry: LOG_INFO fields against the expected ones (mask selects the compared
// bits of LOG_INFO), LOG_ADDR against addr; then pops it.
static inline void expect_entry(uint32_t info_want, uint32_t info_mask, uint32_t addr,
                                uint32_t code) {
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  expect_eq(info & info_mask, info_want & info_mask, code);
  expect_eq(fr(IB_FAULT_LOG_ADDR), addr, code + 1);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
}

// The entry of an AXI error or timeout of the data master at address a: the timeout unit
// logs it with the transaction's address (within the 8-byte beat of a). Exactly one entry is
// expected (doc/fault.rst: the caches do not report AXI responses). With
// CACHE_AXI_EVENTS_TOLERATED, further entries of the D-cache's own report of the response
// (ERR_SRC_AXI_READ or _WRITE; one per refill beat, doc/known-issues.rst) are read and ignored,
// and the unit's entry must be among them.
static inline void expect_axi_entry(uint32_t info_want, uint32_t info_mask, uint32_t a,
                                    uint32_t code) {
  wait_log(1, code);
  spin(60);
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
#ifdef CACHE_AXI_EVENTS_TOLERATED
  if (n < 1 || n > 9) {
#else
  if (n != 1) {
#endif
    dump_log();
    ib_exit(code + 1);
  }
  uint32_t found = 0;
  for (uint32_t i = 0; i < n; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    uint32_t addr = fr(IB_FAULT_LOG_ADDR);
    if ((info & info_mask) == (info_want & info_mask) && a - addr < 8) {
      found++;
    } else {
      dump_log();
#ifdef CACHE_AXI_EVENTS_TOLERATED
      // Only the D-cache's own report of the response is tolerated.
      uint32_t src = IB_FAULT_LOG_SRC(info);
      check(src == SRC_AXI_READ || src == SRC_AXI_WRITE, code + 3);
#endif
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
#ifdef CACHE_AXI_EVENTS_TOLERATED
  // The D-cache's entry of a read error may carry the same fields as the unit's.
  check(found >= 1, code + 2);
#else
  expect_eq(found, 1, code + 2);
#endif
}

// LOG_INFO of an entry.
#define INFO(cls, src, syn, id, be, master)                                           \
  (IB_FAULT_LOG_VALID | ((uint32_t)(cls) << 28) | ((uint32_t)(src) << 24) |            \
   ((uint32_t)(syn) << 16) | ((uint32_t)(id) << 12) | ((uint32_t)(be) << 8) | (master))
#define INFO_ALL 0xBF7FFF31u                     // every field of LOG_INFO
#define INFO_NO_SYN (INFO_ALL & ~(0x7Fu << 16))  // every field but the syndrome

#endif  // FAULT_MAILBOX_H
