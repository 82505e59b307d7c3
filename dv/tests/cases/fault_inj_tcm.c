// fault_inj_tcm.c: error injection into the TCMs through the fault collector's registers only
// (run by ib_test_fault, doc/fault.rst, "Error injection into the memories"): a single-bit
// error on read of a DTCM word (corrected, one entry from ERR_SRC_DTCM_CORE with its address,
// ARM cleared by the TCM's done), a double-bit error on read of a DTCM word (precise load
// access fault), a single-bit error on write of an ITCM word (the next load corrects it).
// Each injection is announced to the test bench (EXPECT_INJ), which expects its events.
#include "fault_mailbox.h"

static volatile uint32_t dwords[4] = {0x31313131u, 0x32323232u, 0x33333333u, 0x34343434u};
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[2] = {0x41414141u,
                                                                             0x42424242u};
static volatile uint32_t sink;

static void arm(uint32_t target, uint32_t addr, uint32_t bit0, uint32_t bit1, uint32_t flags) {
  mb_call(MB_OP_EXPECT_INJ, addr, (bit1 << 8) | bit0, (flags & IB_FAULT_INJ_MEM_TWO) ? 1u : 0u);
  fw(IB_FAULT_INJ_MEM_ADDR, addr);
  fw(IB_FAULT_INJ_MEM_BITS, (bit1 << 8) | bit0);
  fw(IB_FAULT_INJ_MEM_CTRL, IB_FAULT_INJ_MEM_ARM | flags | target);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL), IB_FAULT_INJ_MEM_ARM | flags | target, 0x10);
}

static void expect_disarmed(uint32_t code) {
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM); i++) {
  }
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM, 0, code);
}

static void expect_tcm_entry(uint32_t cls, uint32_t src, uint32_t addr, uint32_t code) {
  wait_log(1, code);
  expect_count(1, code + 1);
  check(IB_FAULT_LOG_SYNDROME(fr(IB_FAULT_LOG_INFO)) != 0, code + 2);
  expect_entry(INFO(cls, src, 0, 0, 0, 0), INFO_ALL & ~(0x7Fu << 16), addr, code + 3);
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  uint32_t a = (uint32_t)(uintptr_t)&dwords[0];
  arm(IB_FAULT_INJ_DTCM, a, 7, 0, 0);
  expect_eq(load32(a), 0x31313131u, 0x100);
  expect_disarmed(0x101);
  expect_tcm_entry(CLASS_CORR, IB_FAULT_SRC_DTCM_CORE, a, 0x102);
  a = (uint32_t)(uintptr_t)&dwords[1];
  mb_call(MB_OP_POISON, a, 1, 0);
  arm(IB_FAULT_INJ_DTCM, a, 2, 33, IB_FAULT_INJ_MEM_TWO);
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, 0x110);
  expect_disarmed(0x113);
  expect_tcm_entry(CLASS_UNC, IB_FAULT_SRC_DTCM_CORE, a, 0x114);
  store32(a, 0x5a5a5a5au);
  a = (uint32_t)(uintptr_t)&iwords[0];
  arm(IB_FAULT_INJ_ITCM, a, 11, 0, IB_FAULT_INJ_MEM_ON_WRITE);
  store32(a, 0x43434343u);
  expect_disarmed(0x120);
  expect_eq(load32(a), 0x43434343u, 0x121);
  expect_tcm_entry(CLASS_CORR, IB_FAULT_SRC_ITCM_CORE, a, 0x122);
  return 0;
}
