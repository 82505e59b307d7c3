// fault_first_reset.c: the first fatal event's record and the log across a core reset and an
// ndmreset (ib_test_fault_rec; doc/fault.rst). Run 0: no record yet; two fatal events (lost
// read-modify-write stores into two DTCM words); the log holds both and FIRST_* name the first; the bench resets the
// core (rst_ni). Run 1: the log still holds both entries and FIRST_* still the first; the
// bench applies an ndmreset. Run 2: the same again. The expected syndrome and address are the
// bench's own (INJECT_SYN), carried across the resets by the bench (SAVED).
#include "fault_rec.h"

static volatile uint32_t dwords[4] = {0x71717171u, 0x72727272u, 0x73737373u, 0x74747474u};

// The log and the counter (both runs), then the record (first: the registers of the record).
static void expect_records(uint32_t syn, int first, uint32_t code) {
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 2, code);
  expect_eq(fr(IB_FAULT_CNT_FATAL), 2, code + 1);
  expect_eq(fr(IB_FAULT_LOG_INFO) & INFO_ALL, RMW_INFO(syn) & INFO_ALL, code + 5);
  expect_eq(fr(IB_FAULT_LOG_ADDR), (uint32_t)(uintptr_t)&dwords[0], code + 6);
  if (!first) return;
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FIRST_VALID, IB_FAULT_STATUS_FIRST_VALID,
            code + 2);
  expect_eq(fr(IB_FAULT_FIRST_INFO) & INFO_ALL, RMW_INFO(syn) & INFO_ALL, code + 3);
  expect_eq(fr(IB_FAULT_FIRST_ADDR), (uint32_t)(uintptr_t)&dwords[0], code + 4);
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  uint32_t run = mb_call(MB_OP_RUN_INDEX, 0, 0, 0);
  if (run == 0) {
    uint32_t syn0 = lost_byte_store((uint32_t)(uintptr_t)&dwords[0]);
    wait_log(1, 0x101);
    uint32_t syn1 = lost_byte_store((uint32_t)(uintptr_t)&dwords[2]);
    wait_log(2, 0x102);
    expect_records(syn0, 0, 0x110);
    // The double-bit errors stay in the words: nothing loads them again.
    core_reset(RESET_CORE, syn0, syn1);
  }
  uint32_t syn0 = mb_call(MB_OP_SAVED, 0, 0, 0);
  if (run == 1) {
    expect_records(syn0, 1, 0x200);
    core_reset(RESET_NDM, syn0, 0);
  }
  expect_eq(run, 2, 0x300);
  expect_records(syn0, 1, 0x310);
  mb_call(MB_OP_NMI_EXPECT, 0, 0, 0);
  return 0;
}
