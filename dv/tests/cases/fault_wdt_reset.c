// fault_wdt_reset.c: the windowed watchdog across a reset of either domain alone
// (ib_test_fault_rec; doc/fault.rst, windowed watchdog). Run 0: the watchdog runs (timeout 96
// ticks of wdt_clk_i, about 8.5 core cycles each, no window) and is refreshed every 300 core
// cycles; the bench resets the watchdog domain alone (wdt_rst_ni, 20 cycles) in the middle;
// refreshes go on: no event is logged (the watchdog counts again from 0 with its configuration)
// and it runs again. The bench then resets the core alone (rst_ni). Run 1: the watchdog is off
// (its enable is at its reset value) and stays silent through four timeouts without a refresh:
// no event, no fatal flag, no safe state.
#include "fault_rec.h"

#define WDT_TIMEOUT 96u
#define REFRESH_CYCLES 300u
#define TIMEOUT_CYCLES (WDT_TIMEOUT * 9u)

static uint32_t wdt_status(void) {
  for (uint32_t i = 0; i < 1000; i++) {
    uint32_t s = fr(IB_FAULT_WDT_STATUS);
    if ((s & IB_FAULT_WDT_CFG_BUSY) == 0) return s;
  }
  return fr(IB_FAULT_WDT_STATUS);
}

static void refresh_for(uint32_t n) {
  for (uint32_t i = 0; i < n; i++) {
    spin(REFRESH_CYCLES);
    ib_fault_wdt_refresh();
  }
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_SCRUB_INTVL, 0);
  uint32_t run = mb_call(MB_OP_RUN_INDEX, 0, 0, 0);
  if (run == 0) {
    fw(IB_FAULT_NMI_EN, 0);
    mb_call(MB_OP_NMI_EXPECT, 0, 0, 0);
    ib_fault_wdt_start(WDT_TIMEOUT, 0);
    refresh_for(8);
    expect_eq(wdt_status() & IB_FAULT_WDT_ENABLED, IB_FAULT_WDT_ENABLED, 0x100);
    mb_call(MB_OP_WDT_RESET, 0, 20, 0);
    refresh_for(20);
    expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x110);
    expect_eq(wdt_status() & IB_FAULT_WDT_ENABLED, IB_FAULT_WDT_ENABLED, 0x111);
    mb_call(MB_OP_WDT_RESET, 1, 20, 0);
    for (;;) {
    }
  }
  fw(IB_FAULT_NMI_EN, 0);
  mb_call(MB_OP_NMI_EXPECT, 0, 0, 0);
  expect_eq(run, 1, 0x200);
  expect_eq(wdt_status() & IB_FAULT_WDT_ENABLED, 0, 0x201);
  spin(4u * TIMEOUT_CYCLES);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x210);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE), 0, 0x211);
  return 0;
}
