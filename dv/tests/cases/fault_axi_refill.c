// fault_axi_refill.c: timeouts of D-cache line refills on the data master (run by
// ib_test_fault, doc/fault.rst, "AXI timeout unit"; doc/dcache.rst). A load of the first word
// of a line of Memory that is not cached misses; the data agent answers the refill after 20 to
// 60 cycles with the limit 40: the test bench decides from the pins whether the refill times
// out; the program checks a precise load access fault and the timeout unit's entry, the only
// one (the D-cache does not report AXI responses), or no trap (the reference model checks every
// loaded value). A later load of the line refetches it.
#include "fault_mailbox.h"

#define LIMIT 40u
#define LINES_BASE (0x80000000u + 0x10000u)
#define LINE_BYTES 64u

static volatile uint32_t sink;

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_TMO_D, LIMIT);
  uint32_t timed_out = 0;
  uint32_t in_time = 0;
  for (uint32_t k = 0; k < 9; k++) {
    uint32_t a = LINES_BASE + 0x1000u * k;  // a line of its own, never cached before
    uint32_t lat = 20 + 5 * k;
    mb_call(MB_OP_AXI_LATE, a, lat, LIMIT);
    traps_clear();
    sink = load32(a);  // its value is checked by the reference model
    uint32_t verdict = mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
    check(verdict & VERDICT_DECIDED, 0x100 + 0x10 * k);
    if (verdict & VERDICT_TIMED_OUT) {
      timed_out++;
      expect_trap(CAUSE_LOAD_ACCESS, a, 0x101 + 0x10 * k);
      expect_axi_entry(INFO(CLASS_UNC, SRC_AXI_TIMEOUT, 2, VERDICT_ID(verdict), 0, 0), INFO_ALL,
                       a, 0x104 + 0x10 * k);
      spin(400);
    } else {
      in_time++;
      expect_no_trap(0x108 + 0x10 * k);
    }
    expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x10a + 0x10 * k);
    // The line is fetched again (or hit) with the right data.
    traps_clear();
    sink = load32(a);
    expect_no_trap(0x10b + 0x10 * k);
  }
  check(timed_out > 0 && in_time > 0, 0x200);
  return 0;
}
