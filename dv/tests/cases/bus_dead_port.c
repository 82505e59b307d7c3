// bus_dead_port.c: AXI channels that stop accepting (ib_test_bus_fault; doc/fault.rst, AXI
// master adapters). For each of the data master's AR, AW and W channels and the instruction
// master's AR, the test bench stops the channel at the next request of a chosen word (STALL):
// the access ends at the handshake limit (AXI_HS_TMO at its reset value) with an error (a load
// or fetch access fault; a store posted, no trap, its data lost: the D-cache's fatal entry), one
// AXI_TIMEOUT entry names it, and the master is isolated (AXI_ISO); a
// second access through the isolated master is refused at once with an error and its entry.
// The bench then accepts again (the downstream reset), software releases the isolation and the
// quarantined IDs, and an access of the same kind completes without a trap (the fetch: its
// retry from the trap handler).
#include "bus_mailbox.h"

#define DEV_WORD (DEVICE_BASE + 0x400u)
#define UNC_WORD (UNCACHED_BASE + 0x400u)

static volatile uint32_t sink;

static volatile uint32_t fetch_iso;

// A fetch fault (the instruction master's AR stalled): the isolation is read, the channel
// accepts again, the isolation and the IDs are released and the fetch is retried, no longer
// marked in the model. Other traps resume after the trapping instruction.
static uint32_t dead_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  trap_count++;
  trap_cause = mcause;
  trap_epc = mepc;
  trap_tval = mtval;
  if (mcause == CAUSE_FETCH_ACCESS) {
    fetch_iso = fr(IB_FAULT_AXI_ISO);
    mb_call(MB_OP_RELEASE, 0, 0, 0);
    wait_agents_answered(0x4f0);
    fw(IB_FAULT_AXI_QUAR_I, 0xFFFFu);
    fw(IB_FAULT_AXI_ISO, IB_FAULT_AXI_ISO_I);
    mb_call(MB_OP_POISON, mtval, 0, 0);
    return mepc;
  }
  return mepc + ib_instr_length(mepc);
}

__attribute__((section(".mem_text"), noinline, aligned(4096))) uint32_t dead_fn(uint32_t x) {
  return x + 11u;
}

static void faulting_load(uint32_t addr, uint32_t code) {
  mb_call(MB_OP_POISON, addr, 1, 0);
  traps_clear();
  sink = load32(addr);
  expect_trap(CAUSE_LOAD_ACCESS, addr, code);
  mb_call(MB_OP_POISON, addr, 0, 0);
}

static void release(uint32_t mask, uint32_t code) {
  expect_eq(fr(IB_FAULT_AXI_ISO) & mask, mask, code);
  mb_call(MB_OP_RELEASE, 0, 0, 0);
  wait_agents_answered(code + 2);
  fw(IB_FAULT_AXI_QUAR_I, 0xFFFFu);
  fw(IB_FAULT_AXI_QUAR_D, 0xFFFFu);
  fw(IB_FAULT_AXI_ISO, mask);
  expect_eq(fr(IB_FAULT_AXI_ISO) & mask, 0, code + 1);
  ib_fault_write(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
}

int main(void) {
  ib_set_trap_hook(dead_hook);
  __asm__ volatile("csrw mtvec, %0" : : "r"(fault_trap_entry));
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);

  // Data AR: a device load whose address is never accepted
  mb_call(MB_OP_STALL, DEV_WORD, CHAN_D_AR, 0);
  faulting_load(DEV_WORD, 0x100);
  expect_timeout_entry(DEV_WORD, 0, 0x110);
  faulting_load(DEV_WORD + 4u, 0x120);  // refused: the master is isolated
  expect_timeout_entry(DEV_WORD + 4u, 0, 0x130);
  release(IB_FAULT_AXI_ISO_D, 0x140);
  traps_clear();
  sink = load32(DEV_WORD + 8u);
  expect_no_trap(0x150);

  // Data AW: an uncached store whose address is never accepted. The timeout unit completes it
  // with an error: its data is lost (the D-cache's fatal entry beside the unit's), and what the
  // word holds once the reset slave accepts again is the slave's, not the core's. The word is
  // marked in the model, which then keeps nothing of the store, and the end-of-test compare
  // skips it; no load of it follows.
  mb_call(MB_OP_STALL, UNC_WORD, CHAN_D_AW, 0);
  mb_call(MB_OP_POISON, UNC_WORD, 1, 0);
  traps_clear();
  store32(UNC_WORD, 0x11111111u);
  expect_lost_write_entries(UNC_WORD, 1, 0x200);
  faulting_load(UNC_WORD + 0x20u, 0x210);  // refused
  expect_timeout_entry(UNC_WORD + 0x20u, 1, 0x220);
  release(IB_FAULT_AXI_ISO_D, 0x230);
  traps_clear();
  store32(UNC_WORD + 0x40u, 0x22222222u);
  sink = load32(UNC_WORD + 0x40u);
  expect_no_trap(0x240);

  // Data W: an uncached store whose address is accepted and whose data is not
  mb_call(MB_OP_STALL, UNC_WORD + 0x80u, CHAN_D_W, 0);
  traps_clear();
  store32(UNC_WORD + 0x80u, 0x33333333u);
  expect_lost_write_entries(UNC_WORD + 0x80u, 1, 0x300);
  release(IB_FAULT_AXI_ISO_D, 0x310);
  traps_clear();
  store32(UNC_WORD + 0xC0u, 0x44444444u);
  sink = load32(UNC_WORD + 0xC0u);
  expect_no_trap(0x320);
  expect_eq(mb_call(MB_OP_STALLED, MASTER_D, 0, 0), 3, 0x330);

  // Instruction AR: a fetch from Memory whose refill address is never accepted; the hook
  // releases the master and the fetch is retried
  uint32_t fn = (uint32_t)(uintptr_t)dead_fn;
  mb_call(MB_OP_STALL, fn, CHAN_I_AR, 0);
  mb_call(MB_OP_POISON, fn, 1, 0);
  traps_clear();
  sink = dead_fn(4);
  expect_trap(CAUSE_FETCH_ACCESS, fn, 0x400);
  expect_eq(fetch_iso & IB_FAULT_AXI_ISO_I, IB_FAULT_AXI_ISO_I, 0x410);
  expect_eq(fr(IB_FAULT_AXI_ISO) & IB_FAULT_AXI_ISO_I, 0, 0x411);
  expect_timeout_entry(fn, 1, 0x420);  // refused prefetches of the isolated master may follow
  expect_eq(mb_call(MB_OP_STALLED, MASTER_I, 0, 0), 1, 0x430);
  return 0;
}
