// fault_flood.c: an event flood from two sources with fatal events among it (ib_test_fault_rec;
// doc/fault.rst, event queue and log). 24 DTCM and 8 ITCM words get a single-bit error each
// (INJECT_SYN); a lost read-modify-write store (fatal) comes first, then the 32 words are
// loaded back to back (32 corrected events within a few dozen cycles, more than the log holds),
// then a second lost store. Both fatal entries must be in the log with their syndromes and
// addresses (no fatal event lost, whatever the log's size), no uncorrected or fatal event is
// counted as dropped, and every corrected event is either in the log or counted in
// DROP_CNT.CORR.
#include "fault_rec.h"

#define DWORDS 24u
#define IWORDS 8u

static volatile uint32_t dbuf[DWORDS];
__attribute__((section(".itcm_data"))) static volatile uint32_t ibuf[IWORDS];
static volatile uint32_t fwords[4] = {0x91919191u, 0x92929292u, 0x93939393u, 0x94949494u};
static volatile uint32_t sink;

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SAFE_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  for (uint32_t i = 0; i < DWORDS; i++) dbuf[i] = 0x1000u + i;
  for (uint32_t i = 0; i < IWORDS; i++) ibuf[i] = 0x2000u + i;
  __asm__ volatile("fence" ::: "memory");
  spin(100);
  for (uint32_t i = 0; i < DWORDS; i++) mb_call(MB_OP_INJECT_SYN, (uint32_t)(uintptr_t)&dbuf[i], 1, 0);
  for (uint32_t i = 0; i < IWORDS; i++) mb_call(MB_OP_INJECT_SYN, (uint32_t)(uintptr_t)&ibuf[i], 1, 0);
  uint32_t syn0 = lost_byte_store((uint32_t)(uintptr_t)&fwords[0]);
  for (uint32_t i = 0; i < DWORDS; i++) sink = dbuf[i];
  for (uint32_t i = 0; i < IWORDS; i++) sink = ibuf[i];
  uint32_t syn1 = lost_byte_store((uint32_t)(uintptr_t)&fwords[2]);
  spin(1000);
  ib_fault_entry_t e;
  uint32_t corrected = 0;
  uint32_t fatal_seen = 0;
  while (ib_fault_log_pop(&e)) {
    uint32_t cls = IB_FAULT_LOG_CLASS(e.info);
    if (cls == CLASS_CORR) {
      corrected++;
    } else if ((e.info & INFO_ALL) == (RMW_INFO(syn0) & INFO_ALL) &&
               e.addr == (uint32_t)(uintptr_t)&fwords[0]) {
      fatal_seen |= 1u;
    } else if ((e.info & INFO_ALL) == (RMW_INFO(syn1) & INFO_ALL) &&
               e.addr == (uint32_t)(uintptr_t)&fwords[2]) {
      fatal_seen |= 2u;
    } else {
      expect_eq(e.info, 0, 0x100);  // an entry that nothing injected
    }
  }
  expect_eq(fatal_seen, 3u, 0x110);
  uint32_t drops = fr(IB_FAULT_DROP_CNT);
  expect_eq(IB_FAULT_DROP_UNC(drops), 0, 0x111);
  expect_eq(IB_FAULT_DROP_FATAL(drops), 0, 0x112);
  expect_eq(corrected + IB_FAULT_DROP_CORR(drops), DWORDS + IWORDS, 0x113);
  check(IB_FAULT_DROP_CORR(drops) != 0, 0x114);  // the flood did overflow the log
  return 0;
}
