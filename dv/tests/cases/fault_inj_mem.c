// fault_inj_mem.c: error injection into the memories through the fault collector's registers
// only (run by ib_test_fault, doc/fault.rst, "Error injection into the memories"), on the
// D-cache (targets 4 and 5): a single-bit data error on read (corrected, the loaded value
// intact), a double-bit data error on read (precise load access fault; a full store repairs
// the word), a single-bit error on write (the next load corrects it), a tag parity error on a
// clean line (corrected, the line refetched). Each: ARM clears on the target's done, one
// entry from ERR_SRC_DCACHE with the word's address, and nothing else armed. Targets 6 and 7
// reach nothing: ARM stays set until disarmed. fault_inj_tcm.c does the same on the TCMs.
#include "fault_mailbox.h"

#define MEM_WORDS (0x80000000u + 0x2000u)

static volatile uint32_t sink;

static void arm(uint32_t target, uint32_t addr, uint32_t bit0, uint32_t bit1, uint32_t flags) {
  fw(IB_FAULT_INJ_MEM_ADDR, addr);
  fw(IB_FAULT_INJ_MEM_BITS, (bit1 << 8) | bit0);
  fw(IB_FAULT_INJ_MEM_CTRL, IB_FAULT_INJ_MEM_ARM | flags | target);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL), IB_FAULT_INJ_MEM_ARM | flags | target, 0x10);
  expect_eq(fr(IB_FAULT_INJ_MEM_BITS), (bit1 << 8) | bit0, 0x11);
}

static void expect_disarmed(uint32_t code) {
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM); i++) {
  }
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM, 0, code);
}

// One entry of the memory: class, source, address; way, byte enables and syndrome are the
// D-cache's (doc/dcache.rst) and not known here (a syndrome is nonzero).
static void expect_mem_entry(uint32_t cls, uint32_t src, uint32_t addr, uint32_t code) {
  wait_log(1, code);
  spin(40);
  expect_count(1, code + 1);
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  check(IB_FAULT_LOG_SYNDROME(info) != 0, code + 2);
  expect_entry(INFO(cls, src, 0, 0, 0, 0), INFO_ALL & ~(0x7Fu << 16) & ~(0x3u << 4) & ~(0xFu << 8),
               addr, code + 3);
}

static void dcache(void) {
  uint32_t a = MEM_WORDS;
  for (uint32_t i = 0; i < 16; i++) store32(a + 4 * i, 0x600df00du + i);
  for (uint32_t i = 0; i < 16; i++) expect_eq(load32(a + 4 * i), 0x600df00du + i, 0x100);
  // Single-bit data error on read.
  arm(IB_FAULT_INJ_DCACHE_DATA, a, 5, 0, 0);
  expect_eq(load32(a), 0x600df00du, 0x110);
  expect_disarmed(0x111);
  expect_mem_entry(CLASS_CORR, IB_FAULT_SRC_DCACHE, a, 0x112);
  expect_eq(load32(a), 0x600df00du, 0x117);
  // Double-bit data error on read: the load faults; a full store repairs the word.
  mb_call(MB_OP_POISON, a + 4, 1, 0);
  arm(IB_FAULT_INJ_DCACHE_DATA, a + 4, 3, 20, IB_FAULT_INJ_MEM_TWO);
  traps_clear();
  sink = load32(a + 4);
  expect_trap(CAUSE_LOAD_ACCESS, a + 4, 0x120);
  expect_disarmed(0x123);
  expect_mem_entry(CLASS_UNC, IB_FAULT_SRC_DCACHE, a + 4, 0x124);
  store32(a + 4, 0x12344321u);
  expect_eq(load32(a + 4), 0x12344321u, 0x129);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x12a);
  // Single-bit error on write: the stored codeword is flipped; the next load corrects it.
  arm(IB_FAULT_INJ_DCACHE_DATA, a + 8, 30, 0, IB_FAULT_INJ_MEM_ON_WRITE);
  store32(a + 8, 0x0a0b0c0du);
  expect_disarmed(0x130);
  expect_eq(load32(a + 8), 0x0a0b0c0du, 0x131);
  expect_mem_entry(CLASS_CORR, IB_FAULT_SRC_DCACHE, a + 8, 0x132);
  // Tag parity error on a clean line: corrected, refetched (the loaded value intact).
  uint32_t b = MEM_WORDS + 0x400;
  expect_eq(load32(b), 0, 0x140);
  arm(IB_FAULT_INJ_DCACHE_TAG, b, 2, 0, 0);
  expect_eq(load32(b), 0, 0x141);
  expect_disarmed(0x142);
  wait_log(1, 0x143);
  spin(40);
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  expect_eq(info & (INFO_ALL & ~(0x3u << 4) & ~(0xFu << 8)),
            INFO(CLASS_CORR, IB_FAULT_SRC_DCACHE, 1, 0, 0, 0), 0x144);
  check((fr(IB_FAULT_LOG_ADDR) & ~63u) == b, 0x145);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
}

// A target that is not built never answers done: ARM stays set until written 0.
static void no_target(void) {
  uint32_t a = MEM_WORDS + 0x40;
  arm(6, a, 1, 0, 0);
  sink = load32(a);
  spin(100);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL), IB_FAULT_INJ_MEM_ARM | 6, 0x201);
  fw(IB_FAULT_INJ_MEM_CTRL, 6);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL), 6, 0x202);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x203);
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  dcache();
  no_target();
  expect_eq(nmi_count, 0, 0x300);
  return 0;
}
