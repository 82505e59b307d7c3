// dcache_plru.c: the D-cache's replacement order (doc/dcache.rst): the victim of a miss is the
// least recently used way of its set, whichever way that is. Dirty lines of one set are
// written back only when evicted, and the data agent counts the write bursts of line A at the
// pins (WB_ARM, WB_COUNT; ib_test_bus_fault). A and B, stored to and drained, fill the set's
// ways (the channel's two, or two of four with the other ways filled before them); a load of
// A makes B the least recently used, so the miss on C evicts B and A is not written back; then
// C is loaded again and the miss on D must evict A, the least recently used now. A replacement
// that always takes one way fails one of the two checks.
#include "bus_mailbox.h"

#ifdef IB_CFG_CHANNEL
#define WAYS 2u
#define WAY_STRIDE 0x800u
#else
#define WAYS 4u
#define WAY_STRIDE 0x2000u
#endif
#define LINE_A (0x80000000u + 0x310000u)
#define LINE_B (LINE_A + 1u * WAY_STRIDE)
#define LINE_C (LINE_A + 2u * WAY_STRIDE)
#define LINE_D (LINE_A + 3u * WAY_STRIDE)
// Lines of the set that are used only to fill the ways above the first two (ftl)
#define LINE_FILL(w) (LINE_A + (8u + (w)) * WAY_STRIDE)

static volatile uint32_t sink;

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  // ftl: the ways above two are filled and used before A and B, then touched after them only
  // where stated, so that A and B compete for the least recently used place
  for (uint32_t w = 2; w < WAYS; w++) sink = load32(LINE_FILL(w));
  store32(LINE_A, 0xA0A0A0A0u);
  store32(LINE_B, 0xB0B0B0B0u);
  // The stores leave the store buffer and their refills install before A is loaded: a load
  // answered from the store buffer would not touch A's way
  __asm__ volatile("fence rw, rw" : : : "memory");
  spin(300);
  mb_call(MB_OP_WB_ARM, LINE_A, 0, 0);
  sink = load32(LINE_A);
  for (uint32_t w = 2; w < WAYS; w++) sink = load32(LINE_FILL(w));
  sink = load32(LINE_C);
  spin(300);
  uint32_t after_c = mb_call(MB_OP_WB_COUNT, 0, 0, 0);
  sink = load32(LINE_C);
  for (uint32_t w = 2; w < WAYS; w++) sink = load32(LINE_FILL(w));
  sink = load32(LINE_D);
  spin(300);
  uint32_t after_d = mb_call(MB_OP_WB_COUNT, 0, 0, 0);
  // The whole cache is flushed before the checks, so that a failed check still leaves memory
  // comparable with the model
  store32(IB_DC_CMD, IB_DC_OP_FLUSH);
  while ((load32(IB_CACHE_STATUS) & IB_CACHE_STATUS_RUNNING) != 0) {
  }
  expect_eq(after_c, 0, 0x110);
  expect_eq(after_d, 1, 0x111);
  expect_eq(load32(LINE_A), 0xA0A0A0A0u, 0x120);
  expect_eq(load32(LINE_B), 0xB0B0B0B0u, 0x121);
  return 0;
}
