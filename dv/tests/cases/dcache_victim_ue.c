// dcache_victim_ue.c: an uncorrectable error in a D-cache victim copy (run by ib_test_fault;
// doc/dcache.rst, "Write-back buffer, victim copy and writes" and "Errors and injection";
// doc/fault.rst, "Error injection into the memories"). The victim-copy reads take no
// injection, so the error is put into the array before: a line of Memory is read (clean),
// a load of another line of its set waits for its install, the fault collector arms a
// double-bit data injection on write (target 4, ON_WRITE, TWO) at one word, and a store to
// that word hits and writes the flipped codeword (ARM clears). The
// word is marked in the reference model (its written-back value is not compared), and loads
// of conflicting lines evict the dirty line without reading the word again: the copy engine
// finds the double-bit error, a fatal event (ERR_SRC_DCACHE, class fatal, the word's
// address, a nonzero syndrome) and, with NMI_EN.FATAL (reset value), one NMI; nothing traps.
// The other words of the line are written back intact (the end-of-test compare).
#include "fault_nmi.h"
#include "dcache_evict.h"

#define LINE 0x80070000u
#define WORD (LINE + 4u)
#define TARGET_DC_DATA 4u

static volatile uint32_t sink;

int main(void) {
  ib_set_trap_hook(fault_hook);
  nmi_entry_install();
  mb_call(MB_OP_NMI_EXPECT, 1, 0, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  traps_clear();
  store32(LINE, 0x11111111u);  // the line is allocated and dirty
  sink = load32(WORD);
  // The refill of LINE, with the store merged into it, may still be writing the line into the
  // array, and an install is a write that takes the armed injection (doc/dcache.rst, "Errors
  // and injection"). A miss in a set with an active MSHR waits until that MSHR is done, so the
  // load of another line of the set returns only once LINE is installed; that line's own
  // install writes other addresses.
  sink = load32(LINE + DC_SET_STRIDE);
  fw(IB_FAULT_INJ_MEM_ADDR, WORD);
  fw(IB_FAULT_INJ_MEM_BITS, (17u << 8) | 3u);
  fw(IB_FAULT_INJ_MEM_CTRL,
     IB_FAULT_INJ_MEM_ARM | IB_FAULT_INJ_MEM_TWO | IB_FAULT_INJ_MEM_ON_WRITE | TARGET_DC_DATA);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM, IB_FAULT_INJ_MEM_ARM, 0x100);
  store32(WORD, 0xCAFEF00Du);
  __asm__ volatile("fence" ::: "memory");
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM); i++) {
  }
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM, 0, 0x101);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x102);
  mb_call(MB_OP_POISON, WORD, 1, 0);
  evict_line(LINE);
  wait_log(1, 0x103);
  expect_count(1, 0x104);
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  expect_eq(IB_FAULT_LOG_CLASS(info), CLASS_FATAL, 0x110);
  expect_eq(IB_FAULT_LOG_SRC(info), IB_FAULT_SRC_DCACHE, 0x111);
  check(IB_FAULT_LOG_SYNDROME(info) != 0, 0x112);
  expect_eq(fr(IB_FAULT_LOG_ADDR), WORD, 0x113);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  check(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FATAL, 0x114);
  wait_nmis(1, 0x115);
  expect_no_trap(0x116);
  return 0;
}
