// fault_wdt.c: both watchdogs at the top level (run by ib_test_fault, doc/fault.rst,
// "Retire watchdog", "Windowed watchdog"). The windowed watchdog (wdt_clk_i at 50 MHz, about
// 8.5 core cycles a tick) with window 32, bark 150 and bite (timeout) 200 ticks: refreshes in
// the window, an early refresh, a wrong key, the first key twice (each reported, none
// restarting the counter), refreshes while disabled, a missing refresh (the bark, then the
// bite: fatal, the safe state whatever SAFE_EN and the reset request), each logged with its
// syndrome and its NMI (NMI_EN.WDT, fatal); the locks. Then the retire watchdog: an uncached
// load held 200 cycles with RWDT_LIMIT 30 gives fatal entries with the PC of the last retired
// instruction.
#include "fault_mailbox.h"

#define WDT_TIMEOUT 200u
#define WDT_WINDOW 32u
#define WDT_BARK 150u
#define TICK_CYCLES 9u
#define IN_WINDOW_CYCLES (TICK_CYCLES * 55u)  // mid-window, from the last restart

static volatile uint32_t sink;

static void refresh(void) {
  fw(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY1);
  fw(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY2);
}

static void wait_nmi(uint32_t n, uint32_t code) {
  for (uint32_t i = 0; i < 20000 && nmi_count < n; i++) {
  }
  expect_eq(nmi_count, n, code);
}

static uint32_t wdt_status(void) {
  spin(40);
  return fr(IB_FAULT_WDT_STATUS);
}

// One windowed-watchdog entry: class cls, syndrome syn.
static void expect_wdt_entry(uint32_t cls, uint32_t syn, uint32_t code) {
  wait_log(1, code);
  expect_entry(INFO(cls, IB_FAULT_SRC_WINDOW_WDT, syn, 0, 0, 0), INFO_ALL, 0, code + 1);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 3);
}

static void window_wdt(void) {
  uint32_t nmis = 0;
  fw(IB_FAULT_WDT_BARK, WDT_BARK);
  ib_fault_wdt_start(WDT_TIMEOUT, WDT_WINDOW);
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_WDT_STATUS) & IB_FAULT_WDT_ENABLED) == 0; i++) {
  }
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x100);
  // Refreshes in the window: no fault.
  for (uint32_t k = 0; k < 3; k++) {
    spin(IN_WINDOW_CYCLES);
    refresh();
  }
  spin(200);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x101);
  expect_eq(nmi_count, 0, 0x102);
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x103);
  // Early refresh: a valid one, then one at once (below the window).
  spin(IN_WINDOW_CYCLES);
  refresh();
  // Past the refresh's crossing (refreshes during a crossing merge), well below the window.
  spin(150);
  refresh();
  wait_nmi(++nmis, 0x110);
  expect_wdt_entry(CLASS_UNC, 2, 0x111);
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x115);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE), 0, 0x116);
  // A valid refresh (the early one did not restart the counter, which is past the window).
  spin(IN_WINDOW_CYCLES - 40);
  refresh();
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x120);
  // A wrong key.
  spin(IN_WINDOW_CYCLES - 40);
  fw(IB_FAULT_WDT_REFRESH, 0x12345678u);
  wait_nmi(++nmis, 0x130);
  expect_wdt_entry(CLASS_UNC, 4, 0x131);
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x135);
  spin(IN_WINDOW_CYCLES - 40);
  refresh();
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x136);
  // The first key twice: a wrong-key refresh.
  spin(IN_WINDOW_CYCLES - 40);
  fw(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY1);
  fw(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY1);
  wait_nmi(++nmis, 0x140);
  expect_wdt_entry(CLASS_UNC, 4, 0x141);
  spin(IN_WINDOW_CYCLES - 40);
  refresh();
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED, 0x145);
  // Disabled: refreshes are ignored, no fault however long.
  fw(IB_FAULT_WDT_CTRL, 0);
  spin(100);
  expect_eq(wdt_status(), 0, 0x150);
  refresh();
  fw(IB_FAULT_WDT_REFRESH, 1);
  spin(TICK_CYCLES * (WDT_TIMEOUT + 10));
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x151);
  expect_eq(nmi_count, nmis, 0x152);
  // Missing refresh: the bark (NMI), then the bite (fatal, safe state, reset request).
  fw(IB_FAULT_WDT_CTRL, 1);
  wait_nmi(++nmis, 0x160);
  expect_wdt_entry(CLASS_UNC, 1, 0x161);
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED | IB_FAULT_WDT_BARKED, 0x165);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE), 0, 0x166);
  fw(IB_FAULT_SAFE_EN, 0);
  wait_nmi(++nmis, 0x170);
  expect_wdt_entry(CLASS_FATAL, 1 | 8, 0x171);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE |
                                   IB_FAULT_STATUS_RST_REQ),
            IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE | IB_FAULT_STATUS_RST_REQ, 0x175);
  expect_eq(fr(IB_FAULT_RST_REQ), IB_FAULT_RST_REQ_REQ | IB_FAULT_RST_CAUSE_WDT_BITE, 0x178);
  expect_eq(wdt_status(), IB_FAULT_WDT_ENABLED | IB_FAULT_WDT_BARKED | IB_FAULT_WDT_BITTEN,
            0x179);
  expect_eq(fr(IB_FAULT_CNT_FATAL), 1, 0x176);
  expect_eq(fr(IB_FAULT_CNT_UNC), 4, 0x177);
  // Disable, then lock: the watchdog's registers refuse writes.
  fw(IB_FAULT_WDT_CTRL, 0);
  expect_eq(wdt_status() & IB_FAULT_WDT_ENABLED, 0, 0x180);
  spin(100);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
  nmi_count = 0;
}

static void wdt_lock(void) {
  uint32_t a = IB_FAULT_BASE + IB_FAULT_WDT_TIMEOUT;
  // WDT_LOCK: the watchdog's registers refuse writes, the others take them.
  fw(IB_FAULT_WDT_LOCK, IB_FAULT_WDT_LOCK_LOCK);
  expect_eq(fr(IB_FAULT_WDT_LOCK), 1, 0x185);
  mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  store32(a, 5);
  expect_trap(CAUSE_STORE_ACCESS, a, 0x186);
  mb_call(MB_OP_POISON, a, 0, 0);
  expect_eq(fr(IB_FAULT_WDT_TIMEOUT), WDT_TIMEOUT, 0x189);
  fw(IB_FAULT_RWDT_LIMIT, 0);
  // CTRL.LOCK
  a = IB_FAULT_BASE + IB_FAULT_WDT_CTRL;
  fw(IB_FAULT_CTRL, IB_FAULT_CTRL_LOCK);
  mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  store32(a, 1);
  expect_trap(CAUSE_STORE_ACCESS, a, 0x190);
  mb_call(MB_OP_POISON, a, 0, 0);
  expect_eq(fr(IB_FAULT_WDT_CTRL), 0, 0x193);
  expect_eq(wdt_status() & IB_FAULT_WDT_ENABLED, 0, 0x194);
}

// The core waits on an uncached load answered after 200 cycles: the retire watchdog fires
// once, with the PC of the last retired instruction (the csrr just before the load, which
// issues alone).
static void retire_wdt(void) {
  const uint32_t a = UNCACHED_BASE + 0x3000;
  store32(a, 0x5151u);
  expect_eq(load32(a), 0x5151u, 0x200);
  fw(IB_FAULT_CNT_FATAL, 0);
  fw(IB_FAULT_RWDT_LIMIT, 30);
  expect_eq(fr(IB_FAULT_RWDT_LIMIT), 30, 0x201);
  mb_call(MB_OP_AXI_LATE, a, 200, 0x400);
  uint32_t pc;
  uint32_t v;
  uint32_t scratch;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: csrr %2, mcycle\n"
      "lw %1, 0(%3)\n"
      : "=&r"(pc), "=&r"(v), "=&r"(scratch)
      : "r"(a)
      : "memory");
  expect_eq(v, 0x5151u, 0x202);
  mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
  for (uint32_t i = 0; i < 20000 && nmi_count == 0; i++) {
  }
  check(nmi_count >= 1, 0x203);
  // The NMI may be taken while the load waits; the load then runs again and waits for the
  // uncached read slot until the late response: the watchdog may fire again after the NMI
  // entry (a retirement). Every event is fatal, requests an NMI and is logged.
  spin(600);
  fw(IB_FAULT_RWDT_LIMIT, 0);
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
  check(n >= 1 && n <= 4, 0x204);
  expect_eq(fr(IB_FAULT_CNT_FATAL), n, 0x205);
  // One NMI at least; events before the handler's acknowledge share one.
  check(nmi_count >= 1 && nmi_count <= n, 0x206);
  expect_entry(INFO(CLASS_FATAL, IB_FAULT_SRC_RETIRE_WDT, 0, 0, 0, 0), INFO_ALL, pc, 0x207);
  for (uint32_t i = 1; i < n; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    expect_eq(info, INFO(CLASS_FATAL, IB_FAULT_SRC_RETIRE_WDT, 0, 0, 0, 0), 0x209);
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  spin(100);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x20a);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FATAL, IB_FAULT_STATUS_FATAL, 0x20b);
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_SCRUB_INTVL, 0);
  window_wdt();
  retire_wdt();
  wdt_lock();
  return 0;
}
