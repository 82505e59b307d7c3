// dcache_wb_once.c: a refill that ends in a bus error while its victim is dirty, then a store
// to the victim and cbo.clean of it (ib_test_bus_fault; doc/dcache.rst, write-back buffer):
// the victim's line is written back exactly once, with the store's data, as the data agent
// counts the write bursts of that line at the pins (WB_ARM, WB_COUNT). The agent lands writes
// at their B response in any order across IDs, so a stale copy written back under a second ID
// can land last; the end-of-test memory compare then finds it.
#include "bus_mailbox.h"

#ifdef IB_CFG_CHANNEL
#define WAYS 2u
#define WAY_STRIDE 0x800u
#else
#define WAYS 4u
#define WAY_STRIDE 0x2000u
#endif
#define VICTIM (0x80000000u + 0x300000u)

static volatile uint32_t sink;

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  // The victim first, then the other ways of its set: the victim is the least recently used
  store32(VICTIM, 0xA0A0A0A0u);
  for (uint32_t w = 1; w < WAYS; w++) store32(VICTIM + w * WAY_STRIDE, 0xB0000000u + w);
  mb_call(MB_OP_WB_ARM, VICTIM, 0, 0);
  uint32_t miss = VICTIM + WAYS * WAY_STRIDE;
  mb_call(MB_OP_AXI_ERR, miss, 0, 0);
  traps_clear();
  sink = load32(miss);
  expect_trap(CAUSE_LOAD_ACCESS, miss, 0x100);
  mb_call(MB_OP_POISON, miss, 0, 0);
  store32(VICTIM + 4u, 0xC1C1C1C1u);
  __asm__ volatile("cbo.clean (%0)" : : "r"(VICTIM) : "memory");
  spin(300);
  uint32_t write_backs = mb_call(MB_OP_WB_COUNT, 0, 0, 0);
  uint32_t v0 = load32(VICTIM);
  uint32_t v1 = load32(VICTIM + 4u);
  // The whole cache is flushed before the checks, so that a failed check still leaves memory
  // comparable with the model
  store32(IB_DC_CMD, IB_DC_OP_FLUSH);
  while ((load32(IB_CACHE_STATUS) & IB_CACHE_STATUS_RUNNING) != 0) {
  }
  expect_eq(write_backs, 1, 0x110);
  expect_eq(v0, 0xA0A0A0A0u, 0x120);
  expect_eq(v1, 0xC1C1C1C1u, 0x121);
  return 0;
}
