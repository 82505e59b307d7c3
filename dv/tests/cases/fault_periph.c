// fault_periph.c: the peripheral timeout unit at the top level (run by ib_test_fault,
// doc/fault.rst, "Peripheral timeout unit"). The test bench gives a window of peripheral words
// a fixed number of wait states w (SLOW): the pins' ready then comes w + 1 cycles after the
// request starts. With the limit L: w <= L - 1 answers in time (w = L - 1 in the limit cycle,
// the same-cycle rule), w >= L times out: a load takes a precise load access fault and one
// entry (syndrome 1, byte enables 1111); a store is posted, retires, and is logged by the unit
// (syndrome 1 | write) and by the load-store unit. The late answer is dropped and not logged.
// Then INJ_PP (error and timeout on a load; the field clears when taken) and limit 0.
// fault_periph_inj.c leaves out the cases in which the pins' answer comes after the limit
// (doc/known-issues.rst).
#include "fault_mailbox.h"

#define LIMIT 20u
#define WORDS 32u

static volatile uint32_t sink;

static uint32_t word_value(uint32_t a) { return a ^ 0x0f0f1234u; }

static uint32_t slow_word(uint32_t i) { return PERIPH_SLOW_BASE + 4 * i; }

#ifndef PERIPH_NO_PIN_TIMEOUT
// The entries of a store answered with err or timed out: the unit's (syndrome want) and the
// load-store unit's, in either order.
static void expect_store_entries(uint32_t a, uint32_t want, uint32_t code) {
  wait_log(2, code);
  spin(20);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 2, code + 1);
  uint32_t unit_seen = 0;
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    expect_eq(info & ~(0x7Fu << 16), INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, 0, 0, 0xF, 0),
              code + 2 + i);
    expect_eq(fr(IB_FAULT_LOG_ADDR), a, code + 4 + i);
    if (IB_FAULT_LOG_SYNDROME(info) == want) unit_seen++;
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  expect_eq(unit_seen, 1, code + 6);
}
#endif

static void load_wait(uint32_t i, uint32_t w, uint32_t code) {
  uint32_t a = slow_word(i);
  int times_out = w >= LIMIT;
  mb_call(MB_OP_SLOW, a, 4, w);
  if (times_out) mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  uint32_t v = load32(a);
  // No peripheral access until the late answer has come: a request behind it counts toward
  // its own limit.
  spin(w + 60);
  if (times_out) {
    expect_trap(CAUSE_LOAD_ACCESS, a, code);
    wait_log(1, code + 3);
    expect_entry(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, 1, 0, 0xF, 0), INFO_ALL, a, code + 4);
    mb_call(MB_OP_POISON, a, 0, 0);
  } else {
    expect_no_trap(code + 6);
    expect_eq(v, word_value(a), code + 7);
  }
  mb_call(MB_OP_SLOW, 0, 0, 0);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code + 8);
}

static void inj_load(uint32_t i, uint32_t mode, uint32_t syndrome, uint32_t code) {
  uint32_t a = slow_word(i);
  mb_call(MB_OP_POISON, a, 1, 0);
  fw(IB_FAULT_INJ_PP, mode);
  expect_eq(fr(IB_FAULT_INJ_PP), mode, code);
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, code + 1);
  expect_eq(fr(IB_FAULT_INJ_PP), 0, code + 4);
  wait_log(1, code + 5);
  expect_entry(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, syndrome, 0, 0xF, 0), INFO_ALL, a, code + 6);
  mb_call(MB_OP_POISON, a, 0, 0);
  expect_eq(load32(a), word_value(a), code + 8);
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  for (uint32_t i = 0; i < WORDS; i++) store32(slow_word(i), word_value(slow_word(i)));
  for (uint32_t i = 0; i < WORDS; i++) expect_eq(load32(slow_word(i)), word_value(slow_word(i)), 1);
  fw(IB_FAULT_PP_TMO, LIMIT);
  expect_eq(fr(IB_FAULT_PP_TMO), LIMIT, 2);
  uint32_t idx = 0;
  load_wait(idx++, 1, 0x100);
  load_wait(idx++, 6, 0x110);
#ifdef PERIPH_NO_PIN_TIMEOUT
  for (uint32_t w = LIMIT - 3; w < LIMIT; w++) load_wait(idx++, w, 0x120 + 0x10 * (w - LIMIT + 3));
#else
  for (uint32_t w = LIMIT - 3; w <= LIMIT + 3; w++) load_wait(idx++, w, 0x120 + 0x10 * (w - LIMIT + 3));
  load_wait(idx++, LIMIT + 100, 0x200);

  // A posted store that times out: retires at once, the late answer writes the word.
  {
    uint32_t a = slow_word(idx++);
    mb_call(MB_OP_SLOW, a, 4, LIMIT + 40);
    traps_clear();
    store32(a, 0xabcd0000u);
    spin(LIMIT + 120);
    expect_no_trap(0x300);
    expect_store_entries(a, 1 | 8, 0x301);
    mb_call(MB_OP_SLOW, 0, 0, 0);
    expect_eq(load32(a), 0xabcd0000u, 0x308);
  }
#endif

  inj_load(idx++, IB_FAULT_INJ_PP_ERROR, 2 | 4, 0x400);
  inj_load(idx++, IB_FAULT_INJ_PP_TIMEOUT, 1 | 4, 0x410);

  // Limit 0: no timeout.
  fw(IB_FAULT_PP_TMO, 0);
  {
    uint32_t a = slow_word(idx++);
    mb_call(MB_OP_SLOW, a, 4, 300);
    traps_clear();
    uint32_t v = load32(a);
    expect_no_trap(0x500);
    expect_eq(v, word_value(a), 0x501);
    mb_call(MB_OP_SLOW, 0, 0, 0);
    expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x502);
  }
  check(idx <= WORDS, 0x5f0);
  expect_eq(nmi_count, 0, 0x5f1);
  return 0;
}
