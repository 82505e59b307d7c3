// dcache_bus_err: error responses on the AXI data master (doc/dcache.rst, "MSHRs, refill and
// install", "Uncached and device paths"; doc/fault.rst, "Log"). The run sets a SLVERR window
// over two Memory lines (+daxi_slverr_base=SLV_LINES, 64 bytes) and a DECERR window in
// Uncached memory (+daxi_decerr_base=DEC_WORDS, 32 bytes); the test bench marks their words in
// the reference model, whose loads of them then fault. Checked: a load that misses into a line
// whose refill answers SLVERR takes a precise load access fault with mtval the address (word,
// halfword and byte loads, the same line twice, the second line), the destination unchanged;
// an Uncached load answered DECERR faults likewise and logs an uncorrected event of source
// AXI_READ; a posted Uncached byte store answered DECERR does not trap and logs two events of
// source AXI_WRITE with the store's address, in either order: the timeout unit's uncorrected
// one and the D-cache's fatal one (the store is lost; its fault NMI returns at once); accesses
// to good lines in between complete. The test ends with the whole-cache flush.
#include "dcache_test.h"

// Fault collector registers and fields (doc/fault.rst, "Register map"; sw/include/ib_fault.h
// holds the same for C)
#define FAULT_BASE 0x50002000
#define FAULT_LOG_INFO 0x020
#define FAULT_LOG_ADDR 0x024
#define FAULT_LOG_CTRL 0x02C
#define FAULT_LOG_CLEAR 2
#define FAULT_LOG_POP 1
#define FAULT_SRC_AXI_WRITE 13
#define FAULT_SRC_AXI_READ 15

#define SLV_LINES 0x80020000
#define DEC_WORDS 0xC0020000
#define GOOD (IB_MEM_BASE + 0x4000)

  DC_LOG_SPACE

// Empties the fault collector's log. Uses t0, t1.
#define FLOG_CLEAR                          \
  li t0, FAULT_BASE;                     \
  li t1, FAULT_LOG_CLEAR;                \
  sw t1, FAULT_LOG_CTRL(t0)

// Waits (up to 2000 polls) for an entry in the log; a1 = LOG_INFO, a2 = LOG_ADDR of the oldest
// entry; fails with code when none comes. Uses t0, t1.
#define FLOG_WAIT(code)                     \
  li t0, FAULT_BASE;                     \
  li t1, 2000;                              \
9:                                          \
  lw a1, FAULT_LOG_INFO(t0);             \
  bltz a1, 10f;                             \
  addi t1, t1, -1;                          \
  bnez t1, 9b;                              \
  li a0, code;                              \
  j ib_fail;                                \
10:                                         \
  lw a2, FAULT_LOG_ADDR(t0)

// Removes the oldest entry of the log. Uses t0, t1.
#define FLOG_POP                            \
  li t0, FAULT_BASE;                     \
  li t1, FAULT_LOG_POP;                  \
  sw t1, FAULT_LOG_CTRL(t0)

// Fails with code when the source of LOG_INFO in a1 differs; the class goes to reg. Uses t1,
// t6.
#define FLOG_SRC_IS(src, reg, code)         \
  srli t1, a1, 24;                          \
  andi t1, t1, 0xF;                         \
  CHECK_EQ(t1, src, code);                  \
  srli reg, a1, 28;                         \
  andi reg, reg, 3

// Fails with code when the class and source of LOG_INFO in a1 differ. Uses t1, t6.
#define FLOG_IS(cls, src, code)             \
  srli t1, a1, 24;                          \
  andi t1, t1, 0x3F;                        \
  CHECK_EQ(t1, ((cls) << 4) | (src), code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  li s1, SLV_LINES
  li s2, DEC_WORDS
  li s3, GOOD
  li t2, 0x600DF00D
  sw t2, 0(s3)

  // Refill with SLVERR: precise faults, the destination keeps its value
  li a3, 0x77
  lw a3, 0(s1)
  lhu a3, 0x26(s1)
  lw a4, 0(s3)              // a good line between
  lb a3, 0x5(s1)
  lw a3, 0x3C(s1)
  CHECK_EQ(a3, 0x77, 10)
  CHECK_EQ(a4, 0x600DF00D, 11)

  // Uncached load with DECERR: a precise fault and an uncorrected AXI_READ event
  FLOG_CLEAR
  li a3, 0x55
  lw a3, 4(s2)
  CHECK_EQ(a3, 0x55, 12)
  FLOG_WAIT(13)
  FLOG_IS(2, FAULT_SRC_AXI_READ, 14)

  // Posted Uncached store with DECERR: no trap; an uncorrected (class 2) and a fatal (class 3)
  // AXI_WRITE event with its address, in either order
  FLOG_CLEAR
  li t2, 0xA5
  sb t2, 0x11(s2)
  FLOG_WAIT(15)
  FLOG_SRC_IS(FAULT_SRC_AXI_WRITE, s4, 16)
  CHECK_EQ(a2, DEC_WORDS + 0x11, 17)
  FLOG_POP
  FLOG_WAIT(24)
  FLOG_SRC_IS(FAULT_SRC_AXI_WRITE, s5, 25)
  CHECK_EQ(a2, DEC_WORDS + 0x11, 26)
  add s4, s4, s5
  CHECK_EQ(s4, 5, 27)
  FLOG_CLEAR

  // The good line still answers, also after a second refill error of the first line
  lw a3, 0x10(s1)
  lw a4, 0(s3)
  CHECK_EQ(a4, 0x600DF00D, 18)

  // The log: cause 5 and the address of every faulting load
  LOG_COUNT_IS(6, 20)
  LOG_IS(0, IB_EXC_LOAD_ACCESS, SLV_LINES, 30)
  LOG_IS(1, IB_EXC_LOAD_ACCESS, SLV_LINES + 0x26, 32)
  LOG_IS(2, IB_EXC_LOAD_ACCESS, SLV_LINES + 0x5, 34)
  LOG_IS(3, IB_EXC_LOAD_ACCESS, SLV_LINES + 0x3C, 36)
  LOG_IS(4, IB_EXC_LOAD_ACCESS, DEC_WORDS + 4, 38)
  LOG_IS(5, IB_EXC_LOAD_ACCESS, SLV_LINES + 0x10, 40)

  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK
