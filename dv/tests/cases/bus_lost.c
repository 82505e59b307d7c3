// bus_lost.c: responses lost on every transaction kind of both AXI masters (ib_test_bus_fault,
// doc/fault.rst, AXI master adapters). For each kind the test bench drops the response of the
// next burst of that kind (DROP_KIND): a D-cache refill, an uncached load, a device load, a
// write-back (cbo.flush of a dirty line), an uncached store, an I-cache demand refill and an
// I-cache prefetch. A load gets a precise load access fault, a fetch an instruction access
// fault, and every lost response one AXI_TIMEOUT entry naming its line. Then the bench drops
// every response of the next 100 device loads and 100 refills: each of the 200 loads still
// ends, with an access fault and its entry (no hang once every ID is quarantined: the request
// is refused at once). RELEASE then answers the dropped responses late; the quarantined IDs are
// released and a device load and a refill complete again without a trap. The reference model
// knows each faulting word (POISON) before its load retires.
#include "bus_mailbox.h"

#define TMO 300u
#define MISS_BASE (0x80000000u + 0x200000u)  // lines never cached before, 4 KiB apart
#define DEV_WORD (DEVICE_BASE + 0x300u)
#define UNC_WORD (UNCACHED_BASE + 0x300u)
#define FURTHER 100u

static volatile uint32_t sink;
static volatile uint32_t fetch_faults;

// A fetch fault is retried once the model no longer marks the word (the next refill of the
// line is answered); other traps resume after the trapping instruction.
static uint32_t bus_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  trap_count++;
  trap_cause = mcause;
  trap_epc = mepc;
  trap_tval = mtval;
  if (mcause == CAUSE_FETCH_ACCESS) {
    fetch_faults++;
    mb_call(MB_OP_POISON, mtval, 0, 0);
    return mepc;
  }
  return mepc + ib_instr_length(mepc);
}

// Two functions in Memory, each at the start of a page of its own, out of reach of the other's
// prefetches; the line after the second is the first the I-cache prefetches on its miss.
__attribute__((section(".mem_text"), noinline, aligned(4096))) uint32_t mem_fn_a(uint32_t x) {
  return x * 3u + 1u;
}
__attribute__((section(".mem_text"), noinline, aligned(4096))) uint32_t mem_fn_b(uint32_t x) {
  return x ^ 0x55u;
}

static void faulting_load(uint32_t addr, uint32_t code) {
  mb_call(MB_OP_POISON, addr, 1, 0);
  traps_clear();
  sink = load32(addr);
  expect_trap(CAUSE_LOAD_ACCESS, addr, code);
  mb_call(MB_OP_POISON, addr, 0, 0);
}

int main(void) {
  ib_set_trap_hook(bus_hook);
  __asm__ volatile("csrw mtvec, %0" : : "r"(fault_trap_entry));
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_TMO_D, TMO);
  fw(IB_FAULT_AXI_TMO_I, TMO);
  uint32_t drops = 0;

  // Data master: refill, uncached load, device load
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_REFILL, 1);
  faulting_load(MISS_BASE, 0x100);
  expect_timeout_entry(MISS_BASE, 0, 0x110);
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_UNCACHED_LOAD, 1);
  faulting_load(UNC_WORD, 0x120);
  expect_timeout_entry(UNC_WORD, 0, 0x130);
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_DEVICE_LOAD, 1);
  faulting_load(DEV_WORD, 0x140);
  expect_timeout_entry(DEV_WORD, 0, 0x150);
  drops += 3;

  // Write-back of a dirty line and an uncached store: no trap; each completed with an error by
  // the timeout unit, whose entry names the line beside the D-cache's fatal entry of the lost
  // data
  uint32_t wb = MISS_BASE + 0x1000u;
  store32(wb, 0x12345678u);
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_WRITE_BACK, 1);
  traps_clear();
  __asm__ volatile("cbo.flush (%0)" : : "r"(wb) : "memory");
  expect_lost_write_entries(wb, 1, 0x160);
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_UNCACHED_STORE, 1);
  store32(UNC_WORD + 4u, 0xCAFEF00Du);
  expect_lost_write_entries(UNC_WORD + 4u, 1, 0x170);
  expect_no_trap(0x17a);
  // The lost write-back and store wrote their data in the agent's memory; the model keeps it.
  drops += 2;

  // Instruction master: a demand refill (fetch fault, back in the caller) and a prefetch
  mb_call(MB_OP_DROP_KIND, MASTER_I, KIND_REFILL, 1);
  mb_call(MB_OP_POISON, (uint32_t)(uintptr_t)mem_fn_a, 1, 0);
  traps_clear();
  sink = mem_fn_a(5);
  expect_trap(CAUSE_FETCH_ACCESS, (uint32_t)(uintptr_t)mem_fn_a, 0x180);
  expect_timeout_entry((uint32_t)(uintptr_t)mem_fn_a, 0, 0x190);
  mb_call(MB_OP_DROP_KIND, MASTER_I, KIND_PREFETCH, 1);
  traps_clear();
  sink = mem_fn_b(7);
  expect_no_trap(0x1a0);
  expect_timeout_entry((uint32_t)(uintptr_t)mem_fn_b + 32u, 0, 0x1b0);
  drops += 2;
  expect_eq(mb_call(MB_OP_DROPPED, MASTER_D, 0, 0) + mb_call(MB_OP_DROPPED, MASTER_I, 0, 0),
            drops, 0x1c0);

  // 100 further device loads and refills, every response dropped
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_DEVICE_LOAD, FURTHER);
  mb_call(MB_OP_DROP_KIND, MASTER_D, KIND_REFILL, FURTHER);
  for (uint32_t n = 0; n < FURTHER; n++) {
    faulting_load(DEV_WORD + 4u * (n & 7u), 0x200);
    expect_timeout_entry(DEV_WORD + 4u * (n & 7u), 0, 0x210);
    uint32_t line = MISS_BASE + 0x10000u + 0x1000u * n;
    faulting_load(line, 0x220);
    expect_timeout_entry(line, 0, 0x230);
  }

  // Late responses, IDs released, normal operation again
  mb_call(MB_OP_RELEASE, 0, 0, 0);
  wait_agents_answered(0x2f0);
  fw(IB_FAULT_AXI_QUAR_I, 0xFFFFu);
  fw(IB_FAULT_AXI_QUAR_D, 0xFFFFu);
  fw(IB_FAULT_AXI_ISO, IB_FAULT_AXI_ISO_I | IB_FAULT_AXI_ISO_D);
  (void)fr(IB_FAULT_AXI_LATE);
  ib_fault_write(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
  traps_clear();
  sink = load32(DEV_WORD + 0x40u);
  sink = load32(MISS_BASE + 0x8000u);
  sink = mem_fn_a(9);
  expect_no_trap(0x300);
  return 0;
}
