// fault_axi_err.c: AXI error responses on the data master at the top level (run by
// ib_test_fault, doc/fault.rst, "Event sources" and "AXI timeout unit"): a SLVERR that the
// data agent gives to a posted uncached store (no trap, the store writes nothing) and a DECERR
// to an uncached load (precise load access fault). Each gives one entry from the timeout unit:
// uncorrected, ERR_SRC_AXI_WRITE or ERR_SRC_AXI_READ, the response in the syndrome, the
// transaction's AXI ID (as the agent saw it) and address, be = 0, master 0; the lost store also
// gives the D-cache's fatal entry, whose NMI (NMI_EN.FATAL, set at reset) the program counts.
// This program masks NMI_EN.UNC (on at reset); fault_axi_err_unit.c runs the same checks with
// it kept: each uncorrected entry gives an NMI request too (the store's two may be raised as
// one), counted by the program and by the test bench.
#include "fault_mailbox.h"

static volatile uint32_t sink;

static void axi_err(void) {
  const uint32_t st = UNCACHED_BASE + 0x100;
  const uint32_t ld = UNCACHED_BASE + 0x208;
  store32(st, 0x77);
  store32(ld, 0x88);
  expect_eq(load32(st), 0x77, 0x400);
  expect_eq(load32(ld), 0x88, 0x401);
  mb_call(MB_OP_AXI_ERR, st, 0, 0);
  traps_clear();
  store32(st, 0x99);
  wait_log(1, 0x402);
  uint32_t id = mb_call(MB_OP_AXI_ID, 0, 0, 0);
  expect_axi_entry_lost(INFO(CLASS_UNC, SRC_AXI_WRITE, 2, id, 0, 0), INFO_ALL, st, 0x410);
  expect_no_trap(0x403);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x404);
  mb_call(MB_OP_POISON, st, 0, 0);
  expect_eq(load32(st), 0x77, 0x405);
  mb_call(MB_OP_AXI_ERR, ld, 1, 0);
  traps_clear();
  sink = load32(ld);
  expect_trap(CAUSE_LOAD_ACCESS, ld, 0x420);
  id = mb_call(MB_OP_AXI_ID, 0, 0, 0);
  expect_axi_entry(INFO(CLASS_UNC, SRC_AXI_READ, 3, id, 0, 0), INFO_ALL, ld, 0x430);
  mb_call(MB_OP_POISON, ld, 0, 0);
  expect_eq(load32(ld), 0x88, 0x440);
  expect_eq(fr(IB_FAULT_CNT_UNC) >= 2, 1, 0x441);
}

#ifndef AXI_ERR_UNC
#define AXI_ERR_UNC 0u
#endif

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_SCRUB_INTVL, 0);
  if (AXI_ERR_UNC != 0) {
    fw(IB_FAULT_NMI_EN, IB_FAULT_EN_UNC | IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  } else {
    // NMI_EN.UNC is on at reset; without the uncorrected entries' NMIs this program masks it.
    fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  }
  axi_err();
  spin(100);
  // The lost store's fatal event: one NMI; with NMI_EN.UNC also the load's (one) and the
  // store's uncorrected one (raised with the fatal one or apart).
  if (AXI_ERR_UNC != 0) {
    check(nmi_count >= 2 && nmi_count <= 3, 0x500);
  } else {
    expect_eq(nmi_count, 1, 0x500);
  }
  mb_call(MB_OP_NMI_EXPECT, nmi_count, 0, 0);
  return 0;
}
