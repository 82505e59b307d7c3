// fault_ecc_guard.c: the ECC write-back guards of the TCM banks (doc/tcm.rst, correction
// write-back), run by ib_test_fault. A word of DTCM (and of ITCM) gets a single-bit error
// (test bench injector); a load reads it (corrected, and its correction is queued for
// write-back), then a full-word or a byte store to the same word follows 0 to 3 instructions
// later. The correction must never be written back over the newer store: after a fence the
// word must read the stored value (the reference model checks the load) and the SRAM must hold
// the clean codeword of it (CODE_CHECK). Each load's corrected event is also checked in the
// log (source, address, syndrome); the byte store's read-modify-write may report it a second
// time.
#include "fault_mailbox.h"

#define MB_OP_CODE_CHECK 21u
#define GAPS 4u

static volatile uint32_t dwords[2 * GAPS] = {0x01010101u, 0x02020202u, 0x03030303u,
                                             0x04040404u, 0x05050505u, 0x06060606u,
                                             0x07070707u, 0x08080808u};
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[2 * GAPS] = {
    0x11110101u, 0x11110202u, 0x11110303u, 0x11110404u,
    0x11110505u, 0x11110606u, 0x11110707u, 0x11110808u};

// lw, gap instructions, store (sw or sb) to the same word; returns the loaded value.
#define SEQ(gap_asm, store)                                                                \
  __asm__ volatile("lw %0, 0(%1)\n" gap_asm store " %2, 0(%1)\n"                          \
                   : "=&r"(v)                                                             \
                   : "r"(p), "r"(nv)                                                      \
                   : "memory")

static uint32_t load_then_store(volatile uint32_t *p, uint32_t gap, int byte, uint32_t nv) {
  uint32_t v;
  if (byte) {
    switch (gap) {
      case 0: SEQ("", "sb"); break;
      case 1: SEQ("nop\n", "sb"); break;
      case 2: SEQ("nop\nnop\n", "sb"); break;
      default: SEQ("nop\nnop\nnop\n", "sb"); break;
    }
  } else {
    switch (gap) {
      case 0: SEQ("", "sw"); break;
      case 1: SEQ("nop\n", "sw"); break;
      case 2: SEQ("nop\nnop\n", "sw"); break;
      default: SEQ("nop\nnop\nnop\n", "sw"); break;
    }
  }
  return v;
}

static void guard(volatile uint32_t *p, uint32_t src, uint32_t gap, int byte, uint32_t code) {
  uint32_t old = *p;
  uint32_t syn = mb_call(MB_OP_INJECT_SYN, (uint32_t)(uintptr_t)p, 1, 0);
  uint32_t nv = 0xA5000000u + code;
  uint32_t v = load_then_store(p, gap, byte, nv);
  __asm__ volatile("fence" ::: "memory");
  expect_eq(v, old, code);
  uint32_t want = byte ? ((old & ~0xFFu) | (nv & 0xFFu)) : nv;
  spin(40);
  expect_eq(*p, want, code + 1);
  expect_eq(mb_call(MB_OP_CODE_CHECK, (uint32_t)(uintptr_t)p, want, 0), 0, code + 2);
  wait_log(1, code + 3);
  // The byte store's read-modify-write may read the word before the correction is written
  // back and report the same error again: one or two identical entries.
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
  check(n == 1 || (byte && n == 2), code + 4);
  for (uint32_t i = 0; i < n; i++) {
    expect_entry(INFO(CLASS_CORR, src, syn, 0, 0, 0), INFO_ALL, (uint32_t)(uintptr_t)p,
                 code + 5);
  }
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 7);
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  for (uint32_t g = 0; g < GAPS; g++) {
    guard(&dwords[2 * g], IB_FAULT_SRC_DTCM_CORE, g, 0, 0x100 + 0x10 * g);
    guard(&dwords[2 * g + 1], IB_FAULT_SRC_DTCM_CORE, g, 1, 0x200 + 0x10 * g);
    guard(&iwords[2 * g], IB_FAULT_SRC_ITCM_CORE, g, 0, 0x300 + 0x10 * g);
    guard(&iwords[2 * g + 1], IB_FAULT_SRC_ITCM_CORE, g, 1, 0x400 + 0x10 * g);
  }
  check(fr(IB_FAULT_CNT_CORR) >= 4 * GAPS, 0x500);
  return 0;
}
