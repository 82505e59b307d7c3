// fault_mailbox.h: C side of the mailbox of the test bench test fault (dv/env/ib_test_fault.sv,
// which adds its operations to those of ib_test_ecc, dv/tests/cases/ecc_mailbox.h), a trap
// hook that records every trap, and the checks of the fault programs (fault_*.c).
//
// A failed check ends the test with its code (ib_exit). Traps (fault_traps_init): exceptions
// and the NMI share the mtvec base (doc/backend.rst, "NMI"); the entry tells them apart by
// mnstatus.NMIE (0 in the NMI handler). An exception goes to the start-up code's trap entry,
// whose hook records it (cause, mepc, mtval) and resumes after the trapping instruction. The NMI
// (resumable, Smrnmi) is acknowledged in the fault collector (NMI_ACK: the collector's NMI is a
// level until then), counted, its mnepc kept, and the handler returns with mnret, so that NMIs
// stay enabled and a later one is taken again.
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
// Written by the NMI handler (fault_trap_entry) as well.
volatile uint32_t nmi_count;
volatile uint32_t nmi_epc;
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
  trap_count++;
  trap_cause = mcause;
  trap_epc = mepc;
  trap_tval = mtval;
  return mepc + ib_instr_length(mepc);
}

// The trap entry of the fault programs (mtvec, direct mode). mnstatus.NMIE = 1: an exception,
// handled by the start-up code's entry (ib_trap_entry) and the hook. NMIE = 0: the NMI (the
// handlers of these programs take no exception): NMI_ACK (written, then read back), nmi_count + 1,
// nmi_epc = mnepc, mnret. t0 and t1 are saved on the stack, below the interrupted code's stack
// pointer; mnscratch is not used, so an NMI taken inside the exception path loses nothing of it.
extern void fault_trap_entry(void);
__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl fault_trap_entry\n"
    "fault_trap_entry:\n"
    "  addi sp, sp, -16\n"
    "  sw t0, 0(sp)\n"
    "  sw t1, 4(sp)\n"
    "  csrr t0, mnstatus\n"
    "  andi t0, t0, 8\n"
    "  beqz t0, 1f\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  j ib_trap_entry\n"
    "1:\n"
    "  li t0, 0x5000209C\n"  // the fault collector's NMI_ACK: lower fault_nmi
    "  li t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  lw t1, 0(t0)\n"  // read back: the level is low before mnret
    "  la t0, nmi_count\n"
    "  lw t1, 0(t0)\n"
    "  addi t1, t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  csrr t1, mnepc\n"
    "  la t0, nmi_epc\n"
    "  sw t1, 0(t0)\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  .word 0x70200073\n");  // mnret, which the toolchain does not assemble for this ISA string

// Installs the hook and the trap entry above.
static inline void fault_traps_init(void) {
  ib_set_trap_hook(fault_hook);
  __asm__ volatile("csrw mtvec, %0" : : "r"(fault_trap_entry));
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
// logs it with the transaction's address (within the 8-byte beat of a), and it is the only
// entry (doc/fault.rst, "Event sources": the caches do not report AXI responses).
static inline void expect_axi_entry(uint32_t info_want, uint32_t info_mask, uint32_t a,
                                    uint32_t code) {
  wait_log(1, code);
  spin(60);
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
  if (n != 1) {
    dump_log();
    ib_exit(code + 1);
  }
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  uint32_t addr = fr(IB_FAULT_LOG_ADDR);
  if ((info & info_mask) != (info_want & info_mask) || a - addr >= 8) {
    dump_log();
    ib_exit(code + 2);
  }
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
}

// A write the D-cache lost to an error response or a timeout: exactly two entries, in either
// order, the timeout unit's (info_want under info_mask, at address a) and the D-cache's fatal
// ERR_SRC_AXI_WRITE one (at the store's address); then pops both.
static inline void expect_axi_entry_lost(uint32_t info_want, uint32_t info_mask, uint32_t a,
                                         uint32_t code) {
  uint32_t seen_unit = 0;
  uint32_t seen_lost = 0;
  wait_log(2, code);
  spin(60);
  if (IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)) != 2) {
    dump_log();
    ib_exit(code + 1);
  }
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    uint32_t addr = fr(IB_FAULT_LOG_ADDR);
    if (IB_FAULT_LOG_CLASS(info) == 3u && IB_FAULT_LOG_SRC(info) == IB_FAULT_SRC_AXI_WRITE &&
        a - addr < 8) {
      seen_lost++;
    } else if ((info & info_mask) == (info_want & info_mask) && a - addr < 8) {
      seen_unit++;
    } else {
      dump_log();
      ib_exit(code + 2);
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  if (seen_unit != 1 || seen_lost != 1) ib_exit(code + 3);
}

// LOG_INFO of an entry.
#define INFO(cls, src, syn, id, be, master)                                           \
  (IB_FAULT_LOG_VALID | ((uint32_t)(cls) << 28) | ((uint32_t)(src) << 24) |            \
   ((uint32_t)(syn) << 16) | ((uint32_t)(id) << 12) | ((uint32_t)(be) << 8) | (master))
#define INFO_ALL 0xBF7FFF31u                     // every field of LOG_INFO
#define INFO_NO_SYN (INFO_ALL & ~(0x7Fu << 16))  // every field but the syndrome

#endif  // FAULT_MAILBOX_H
