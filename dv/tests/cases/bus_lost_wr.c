// bus_lost_wr.c: a lost write response quarantines its pin ID (ib_test_bus_fault, doc/fault.rst,
// AXI master adapters). The bench drops the B response of the next uncached store
// (DROP_KIND): the store ends without a trap and with its entry in the log, and from then on
// AXI_QUAR_D shows exactly one pin ID quarantined, so that no later write can take the ID the
// late response will still name. RELEASE then answers the dropped response late; writing the
// bit releases the ID, and an uncached store and load of the same kind complete again.
#include "bus_mailbox.h"

#define TMO 300u
#define UNC_WORD (UNCACHED_BASE + 0x380u)

static volatile uint32_t sink;

static uint32_t bit_count(uint32_t v) {
  uint32_t n = 0;
  for (; v != 0; v &= v - 1u) n++;
  return n;
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_TMO_D, TMO);
  fw(IB_FAULT_AXI_TMO_I, TMO);
  expect_eq(fr(IB_FAULT_AXI_QUAR_D), 0, 0x100);

  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_UNCACHED_STORE, 1);
  traps_clear();
  store32(UNC_WORD, 0xCAFEF00Du);
  wait_log(1, 0x110);
  spin(200);
  uint32_t others = 0;
  check(pop_axi_entries(UNC_WORD, &others) >= 1, 0x111);
  expect_no_trap(0x118);
  uint32_t quar = fr(IB_FAULT_AXI_QUAR_D);
  expect_eq(bit_count(quar), 1, 0x120);

  mb_call(MB_OP_RELEASE, 0, 0, 0);
  wait_agents_answered(0x130);
  fw(IB_FAULT_AXI_QUAR_D, quar);
  expect_eq(fr(IB_FAULT_AXI_QUAR_D), 0, 0x140);
  store32(UNC_WORD + 4u, 0x12345678u);
  __asm__ volatile("fence rw, rw" : : : "memory");
  sink = load32(UNC_WORD + 4u);
  expect_eq(sink, 0x12345678u, 0x150);
  expect_no_trap(0x160);
  return 0;
}
