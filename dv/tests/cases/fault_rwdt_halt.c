// fault_rwdt_halt.c: the retire watchdog pauses while the debug module halts the core
// (ib_test_fault_rec; doc/fault.rst, retire watchdog). With a limit of 2,000 cycles the bench
// halts the core for 20,000 cycles (HALT) while the program waits for the mailbox, then resumes
// it: no event is logged, no fatal flag or safe state is set and no NMI is taken. That the
// watchdog still bites when retirement stops outside a halt is fault_wdt's check.
#include "fault_rec.h"

#define RWDT 2000u
#define HALT_CYCLES 20000u

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_RWDT_LIMIT, RWDT);
  mb_call(MB_OP_NMI_EXPECT, 0, 0, 0);
  mb_call(MB_OP_HALT, HALT_CYCLES, 0, 0);
  spin(500);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x100);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FATAL | IB_FAULT_STATUS_SAFE), 0, 0x101);
  expect_eq(nmi_count, 0, 0x102);
  fw(IB_FAULT_RWDT_LIMIT, 0);
  return 0;
}
