// fault_axi.c: the data master's AXI timeout unit at the top level (run by ib_test_fault,
// doc/fault.rst, "AXI timeout unit"). Uncached loads whose response the data agent delays
// around the programmed limit (before, at and after it): the test bench decides from the
// pins whether the timeout fires (rules 4 and 5; a response offered in the cycle the limit is
// reached wins); the program checks the outcome: the loaded value and no entry, or a precise
// load access fault and one entry (AXI timeout, SLVERR to the cache, the transaction's ID and
// address), and an NMI (NMI_EN.UNC is on at reset). Posted uncached stores whose B comes after
// the limit with NMI_EN.UNC: the timeout unit's entry and, as the store is lost, the D-cache's
// fatal one, and one or two NMIs each (one per event, or one for both when the second comes
// before the acknowledge; resumable: the handler returns with mnret), whose arrival the test
// bench measures (axi_timeout_nmi_cycles, from the first). Then the register injection INJ_AXI
// on the data master: missing response (load), SLVERR (load) and DECERR (posted store: also the
// D-cache's fatal entry and its NMI), the field clearing when taken; and limit 0 (no timeout).
// Each other AXI error or timeout gives exactly one entry, from the timeout unit.
// fault_axi_unit.c sweeps the posted stores over more response latencies.
#include "fault_mailbox.h"

#define LIMIT 40u
#define WORDS_BASE (UNCACHED_BASE + 0x1000u)
#define SWEEP_LO (LIMIT - 8u)
#define SWEEP_HI (LIMIT + 8u)
#define LATE_WAIT 400u
#define AT_LIMIT_ROUNDS 8u
// Posted stores that time out, their B LATE_WRITE_LAT0 + LATE_WRITE_STEP x k cycles late
#ifndef LATE_WRITES
#define LATE_WRITES 4u
#define LATE_WRITE_STEP 7u
#endif
#define LATE_WRITE_LAT0 (LIMIT + 60u)

static volatile uint32_t sink;

static uint32_t word_value(uint32_t a) { return a ^ 0x3c3c5a5au; }

// One uncached load answered after lat cycles.
static uint32_t late_read(uint32_t a, uint32_t lat, uint32_t code) {
  mb_call(MB_OP_AXI_LATE, a, lat, LIMIT);
  uint32_t t0 = fr(IB_FAULT_TIME);
  traps_clear();
  uint32_t v = load32(a);
  uint32_t verdict = mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
  check(verdict & VERDICT_DECIDED, code);
  if (verdict & VERDICT_TIMED_OUT) {
    expect_trap(CAUSE_LOAD_ACCESS, a, code + 1);
    wait_log(1, code + 4);
    check(fr(IB_FAULT_LOG_TIME) > t0, code + 5);
    expect_axi_entry(INFO(CLASS_UNC, SRC_AXI_TIMEOUT, 2, VERDICT_ID(verdict), 0, 0), INFO_ALL, a,
                     code + 6);
  } else {
    expect_no_trap(code + 9);
    expect_eq(v, word_value(a), code + 10);
  }
  // The late response of a timed-out read still comes and is dropped; no entry for it.
  spin(LATE_WAIT);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 11);
  return verdict;
}

// NMIs the program has seen and accepted so far.
static uint32_t nmi_want;

// One posted store whose B comes after the limit: the timeout unit's entry and the D-cache's
// fatal one, one or two NMIs (NMI_EN.UNC and FATAL; the collector may raise them as one),
// the first taken while the program polls nmi_count; the test bench measures its arrival.
static void late_write(uint32_t a, uint32_t lat, uint32_t code) {
  uint32_t nmis = nmi_count;
  mb_call(MB_OP_AXI_LATE, a, lat, LIMIT | (1u << 16) | (1u << 17));
  traps_clear();
  store32(a, word_value(a) + 1);
  for (uint32_t i = 0; i < 20000 && nmi_count == nmis; i++) {
  }
  spin(100);
  uint32_t got = nmi_count - nmis;
  check(got >= 1 && got <= 2, code);
  uint32_t verdict = mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
  expect_eq(verdict & (VERDICT_DECIDED | VERDICT_TIMED_OUT), VERDICT_DECIDED | VERDICT_TIMED_OUT,
            code + 1);
  expect_no_trap(code + 2);
  expect_axi_entry_lost(INFO(CLASS_UNC, SRC_AXI_TIMEOUT, 2 | IB_FAULT_AXI_SYN_WRITE,
                             VERDICT_ID(verdict), 0, 0),
                        INFO_ALL, a, code + 3);
  spin(LATE_WAIT);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 7);
  expect_eq(nmi_count - nmis, got, code + 8);
  nmi_want += got;
  // The late B wrote the word at the pins: it reads back.
  expect_eq(load32(a), word_value(a) + 1, code + 9);
}

// INJ_AXI on the data master: mode (1 SLVERR, 2 DECERR, 3 missing response) for a load.
static void inj_read(uint32_t a, uint32_t mode, uint32_t syndrome, uint32_t src, uint32_t code) {
  mb_call(MB_OP_POISON, a, 1, 0);
  fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(mode));
  expect_eq(fr(IB_FAULT_INJ_AXI), IB_FAULT_INJ_AXI_D(mode), code);
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, code + 1);
  expect_eq(fr(IB_FAULT_INJ_AXI), 0, code + 4);
  // The ID of a transaction that never reached the pins is not known here.
  expect_axi_entry(INFO(CLASS_UNC, src, syndrome, 0, 0, 0), INFO_ALL & ~(0xFu << 12), a,
                   code + 5);
  mb_call(MB_OP_POISON, a, 0, 0);
  spin(100);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 9);
  expect_eq(load32(a), word_value(a), code + 10);
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_SCRUB_INTVL, 0);
  uint32_t n_words = SWEEP_HI - SWEEP_LO + 1 + 4 * AT_LIMIT_ROUNDS + 8 + LATE_WRITES;
  for (uint32_t i = 0; i < n_words; i++) {
    uint32_t a = WORDS_BASE + 16 * i;
    store32(a, word_value(a));
  }
  for (uint32_t i = 0; i < n_words; i++) {
    uint32_t a = WORDS_BASE + 16 * i;
    expect_eq(load32(a), word_value(a), 0x100);
  }
  fw(IB_FAULT_AXI_TMO_D, LIMIT);
  expect_eq(fr(IB_FAULT_AXI_TMO_D), LIMIT, 0x101);

  // Reads: well before the limit, around it, well after it.
  uint32_t at_limit = 0;
  uint32_t in_time = 0;
  uint32_t timed_out = 0;
  uint32_t idx = 0;
  uint32_t v = late_read(WORDS_BASE + 16 * idx++, 4, 0x200);
  check(!(v & VERDICT_TIMED_OUT), 0x20f);
  for (uint32_t lat = SWEEP_LO; lat <= SWEEP_HI; lat++) {
    v = late_read(WORDS_BASE + 16 * idx++, lat, 0x210 + 0x10 * (lat - SWEEP_LO));
    if (v & VERDICT_AT_LIMIT) at_limit++;
    if (v & VERDICT_TIMED_OUT) {
      timed_out++;
    } else {
      in_time++;
    }
  }
  // The data agent's random backpressure may hold a response back by a cycle or more: until
  // one has been offered exactly at the limit, the latencies next to it are tried again.
  for (uint32_t round = 0; round < AT_LIMIT_ROUNDS && at_limit == 0; round++) {
    for (uint32_t lat = LIMIT - 2; lat <= LIMIT + 1 && at_limit == 0; lat++) {
      v = late_read(WORDS_BASE + 16 * idx++, lat, 0x380);
      if (v & VERDICT_AT_LIMIT) at_limit++;
    }
  }
  v = late_read(WORDS_BASE + 16 * idx++, LIMIT + 150, 0x400);
  check(v & VERDICT_TIMED_OUT, 0x40f);
  check(in_time > 0 && timed_out > 0, 0x410);
  // The same-cycle rule was reached: a response offered exactly at the limit.
  check(at_limit > 0, 0x411);

  // Posted stores that time out, with the NMI for uncorrected events (on since reset: the
  // loads' timeouts above requested it as well, each beside its precise fault).
  expect_eq(fr(IB_FAULT_NMI_EN), IB_FAULT_EN_UNC | IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT, 0x4ff);
  uint32_t nmis_before = nmi_count;
  for (uint32_t k = 0; k < LATE_WRITES; k++) {
    late_write(WORDS_BASE + 16 * idx++, LATE_WRITE_LAT0 + LATE_WRITE_STEP * k, 0x500 + 0x10 * k);
  }
  uint32_t nmis_late = nmi_count - nmis_before;
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);

  // Register injection on the data master (a dropped read never reaches the pins: syndrome
  // bit 4, doc/fault.rst "Event sources").
  inj_read(WORDS_BASE + 16 * idx++, IB_FAULT_INJ_AXI_NO_RESPONSE, 2 | 4 | 16, SRC_AXI_TIMEOUT,
           0x600);
  inj_read(WORDS_BASE + 16 * idx++, IB_FAULT_INJ_AXI_SLVERR, 2 | 4, SRC_AXI_READ, 0x610);
  {
    // DECERR on a posted store: the port answers OKAY and the word is written, the cache gets
    // DECERR and the unit logs it.
    uint32_t a = WORDS_BASE + 16 * idx++;
    fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(IB_FAULT_INJ_AXI_DECERR));
    traps_clear();
    store32(a, 0x600d600du);
    wait_log(1, 0x620);
    expect_no_trap(0x621);
    expect_eq(fr(IB_FAULT_INJ_AXI), 0, 0x622);
    expect_axi_entry_lost(INFO(CLASS_UNC, SRC_AXI_WRITE, 3 | 4, 0, 0, 0),
                          INFO_ALL & ~(0xFu << 12), a, 0x623);
    nmi_want++;  // the D-cache's fatal event (NMI_EN.FATAL)
    expect_eq(load32(a), 0x600d600du, 0x626);
  }

  // Limit 0: no timeout, however late the response.
  fw(IB_FAULT_AXI_TMO_D, 0);
  {
    uint32_t a = WORDS_BASE + 16 * idx++;
    mb_call(MB_OP_AXI_LATE, a, 300, 0);
    traps_clear();
    uint32_t w = load32(a);
    uint32_t verdict = mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
    expect_eq(verdict & (VERDICT_DECIDED | VERDICT_TIMED_OUT), VERDICT_DECIDED, 0x700);
    expect_no_trap(0x701);
    expect_eq(w, word_value(a), 0x702);
    expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x703);
  }
  check(idx <= n_words, 0x7f0);
  // Every NMI after the loads' timeouts came from a posted store's timeout (one or two each)
  // or from the lost store of the DECERR, none from the loads after the mask.
  check(nmis_late >= LATE_WRITES, 0x7f1);
  expect_eq(nmi_count - nmis_before, nmi_want, 0x7f2);
  return 0;
}
