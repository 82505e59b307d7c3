// fault_log.c: the fault collector's registers, log and counters at the top level (run by
// ib_test_fault, doc/fault.rst). Reset values; TCM single and double errors (injected by the
// test bench's ECC injector: the TCMs take no injection from the registers yet) on DTCM and
// ITCM data loads; a peripheral error load and store (AXI errors: fault_axi_err.c); every
// entry checked against what was injected (class, source, syndrome, address, byte enables,
// timestamp window); counters and their
// clearing; log overflow; pop and clear; the access errors of the register map; the lock and
// SAFE_FORCE last (they hold until reset).
#include "fault_mailbox.h"

#ifdef IB_CFG_CHANNEL
#define LOG_ENTRIES 4u
#else
#define LOG_ENTRIES 8u
#endif
#define OVF_WORDS (LOG_ENTRIES + 3u)
// Corrected entries the log keeps (doc/fault.rst, "Event queue and log")
#define LOG_CORR_MAX (LOG_ENTRIES - LOG_ENTRIES / 2u)

static volatile uint32_t dwords[16] = {0x11111111u, 0x22222222u, 0x33333333u, 0x44444444u,
                                       0x55555555u, 0x66666666u, 0x77777777u, 0x88888888u,
                                       0x99999999u, 0xaaaaaaaau, 0xbbbbbbbbu, 0xccccccccu,
                                       0xddddddddu, 0xeeeeeeeeu, 0x12345678u, 0x9abcdef0u};
static const volatile uint32_t iwords[4] = {0x0badf00du, 0xcafe0001u, 0xcafe0002u, 0xcafe0003u};
static volatile uint32_t sink;

static uint32_t inject(volatile const uint32_t *p, uint32_t bits) {
  return mb_call(MB_OP_INJECT_SYN, (uint32_t)(uintptr_t)p, bits, 0);
}

static void expect_empty(uint32_t code) {
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, code);
  expect_eq(fr(IB_FAULT_LOG_INFO), 0, code + 1);
  expect_eq(fr(IB_FAULT_LOG_ADDR), 0, code + 2);
  expect_eq(fr(IB_FAULT_LOG_TIME), 0, code + 3);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FAULT, 0, code + 4);
}

static void reset_values(void) {
  expect_eq(fr(IB_FAULT_STATUS), 0, 0x100);
  expect_eq(fr(IB_FAULT_CTRL), 0, 0x101);
  expect_eq(fr(IB_FAULT_NMI_EN), IB_FAULT_NMI_EN_RESET, 0x102);
  expect_eq(fr(IB_FAULT_SAFE_EN), 0x4, 0x103);
  expect_eq(fr(IB_FAULT_CNT_CORR), 0, 0x104);
  expect_eq(fr(IB_FAULT_CNT_UNC), 0, 0x105);
  expect_eq(fr(IB_FAULT_CNT_FATAL), 0, 0x106);
  expect_eq(fr(IB_FAULT_CNT_OVF), 0, 0x107);
  expect_empty(0x108);
  expect_eq(fr(IB_FAULT_LOG_CTRL), 0, 0x10d);
  expect_eq(fr(IB_FAULT_AXI_TMO_I), 0x400, 0x10e);
  expect_eq(fr(IB_FAULT_AXI_TMO_D), 0x400, 0x10f);
  expect_eq(fr(IB_FAULT_PP_TMO), 0x100, 0x110);
  expect_eq(fr(IB_FAULT_RWDT_LIMIT), 0, 0x111);
  expect_eq(fr(IB_FAULT_WDT_CTRL), 0, 0x112);
  expect_eq(fr(IB_FAULT_WDT_TIMEOUT), 0xC350, 0x113);
  expect_eq(fr(IB_FAULT_WDT_WINDOW), 0, 0x114);
  expect_eq(fr(IB_FAULT_WDT_REFRESH), 0, 0x115);
  expect_eq(fr(IB_FAULT_WDT_STATUS), 0, 0x116);
  expect_eq(fr(IB_FAULT_INJ_AXI), 0, 0x117);
  expect_eq(fr(IB_FAULT_INJ_PP), 0, 0x118);
  expect_eq(fr(IB_FAULT_INJ_MEM_CTRL), 0, 0x119);
  expect_eq(fr(IB_FAULT_INJ_MEM_ADDR), 0, 0x11a);
  expect_eq(fr(IB_FAULT_INJ_MEM_BITS), 0, 0x11b);
  expect_eq(fr(IB_FAULT_SCRUB_INTVL), 1024, 0x11c);
  uint32_t t0 = fr(IB_FAULT_TIME);
  uint32_t t1 = fr(IB_FAULT_TIME);
  check(t1 > t0, 0x11d);
}

// A single-bit error in a TCM word read by a load: corrected, logged with the syndrome.
static void tcm_single(volatile const uint32_t *p, uint32_t src, uint32_t want, uint32_t code) {
  uint32_t syn = inject(p, 1);
  uint32_t corr = fr(IB_FAULT_CNT_CORR);
  uint32_t t0 = fr(IB_FAULT_TIME);
  sink = *p;
  expect_eq(sink, want, code);
  wait_log(1, code + 1);
  uint32_t t1 = fr(IB_FAULT_TIME);
  uint32_t t = fr(IB_FAULT_LOG_TIME);
  check(t > t0 && t < t1, code + 2);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_FAULT | 0xFF00u), IB_FAULT_STATUS_FAULT | 0x100u,
            code + 3);
  expect_entry(INFO(CLASS_CORR, src, syn, 0, 0, 0), INFO_ALL, (uint32_t)(uintptr_t)p, code + 4);
  expect_eq(fr(IB_FAULT_CNT_CORR), corr + 1, code + 6);
  expect_empty(code + 7);
}

// A double-bit error in a DTCM word: the load faults; uncorrected, logged; a full store cleans.
static void dtcm_double(volatile uint32_t *p, uint32_t code) {
  uint32_t syn = inject(p, 2);
  uint32_t unc = fr(IB_FAULT_CNT_UNC);
  traps_clear();
  sink = *p;
  expect_trap(CAUSE_LOAD_ACCESS, (uint32_t)(uintptr_t)p, code);
  wait_log(1, code + 3);
  expect_entry(INFO(CLASS_UNC, IB_FAULT_SRC_DTCM_CORE, syn, 0, 0, 0), INFO_ALL,
               (uint32_t)(uintptr_t)p, code + 4);
  expect_eq(fr(IB_FAULT_CNT_UNC), unc + 1, code + 6);
  expect_empty(code + 7);
  *p = 0x5a5a0000u + code;
  // The store leaves the store buffer first: a load covered by the buffered store still reads
  // the TCM word and would report its double-bit error again (doc/known-issues.rst).
  __asm__ volatile("fence" ::: "memory");
  expect_eq(*p, 0x5a5a0000u + code, code + 12);
}

// A load of the peripheral error word: precise fault; the peripheral unit logs the error
// answer (syndrome 2, byte enables of the request). A store to it: posted, no trap; logged by
// the peripheral unit (syndrome 2 | write) and by the load-store unit (its own event).
static void periph_err(void) {
  traps_clear();
  sink = load32(PERIPH_ERR_WORD);
  expect_trap(CAUSE_LOAD_ACCESS, PERIPH_ERR_WORD, 0x300);
  wait_log(1, 0x303);
  expect_entry(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, 2, 0, 0xF, 0), INFO_ALL, PERIPH_ERR_WORD,
               0x304);
  expect_empty(0x306);
  traps_clear();
  store32(PERIPH_ERR_WORD, 0x1234);
  spin(40);
  expect_no_trap(0x30b);
  uint32_t n = IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS));
  expect_eq(n, 2, 0x30c);
  int unit_seen = 0;
  int lsu_seen = 0;
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    expect_eq(info & ~(0x7Fu << 16), INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, 0, 0, 0xF, 0),
              0x30d + i);
    expect_eq(fr(IB_FAULT_LOG_ADDR), PERIPH_ERR_WORD, 0x30f + i);
    if (IB_FAULT_LOG_SYNDROME(info) == 0xA) {
      unit_seen++;
    } else {
      lsu_seen++;
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  expect_eq(unit_seen, 1, 0x311);
  expect_eq(lsu_seen, 1, 0x312);
  expect_empty(0x313);
}

// More corrected events than the log keeps: the first LOG_CORR_MAX stay, in order, the rest
// count as overflow; all count as corrected.
static void overflow(void) {
  uint32_t syn[OVF_WORDS];
  fw(IB_FAULT_CNT_CORR, 0);
  fw(IB_FAULT_CNT_OVF, 0);
  expect_eq(fr(IB_FAULT_CNT_CORR), 0, 0x500);
  for (uint32_t i = 0; i < OVF_WORDS; i++) syn[i] = inject(&dwords[i + 2], 1);
  for (uint32_t i = 0; i < OVF_WORDS; i++) sink = dwords[i + 2];
  // Corrected entries fill their share of the log only (the rest is kept for uncorrected and
  // fatal events); the others are counted as log overflows and in DROP_CNT.CORR.
  wait_log(LOG_CORR_MAX, 0x501);
  spin(40);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), LOG_CORR_MAX, 0x502);
  expect_eq(fr(IB_FAULT_CNT_CORR), OVF_WORDS, 0x503);
  expect_eq(fr(IB_FAULT_CNT_OVF), OVF_WORDS - LOG_CORR_MAX, 0x504);
  expect_eq(IB_FAULT_DROP_CORR(fr(IB_FAULT_DROP_CNT)), OVF_WORDS - LOG_CORR_MAX, 0x505);
  for (uint32_t i = 0; i < LOG_CORR_MAX - 1; i++) {
    expect_entry(INFO(CLASS_CORR, IB_FAULT_SRC_DTCM_CORE, syn[i], 0, 0, 0), INFO_ALL,
                 (uint32_t)(uintptr_t)&dwords[i + 2], 0x510 + 2 * i);
  }
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 1, 0x530);
  // One entry left: a clear empties the log; the counters stay until written.
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
  expect_empty(0x531);
  expect_eq(fr(IB_FAULT_CNT_CORR), OVF_WORDS, 0x536);
  fw(IB_FAULT_CNT_CORR, 0x1234);
  fw(IB_FAULT_CNT_OVF, 0xFFFFFFFFu);
  expect_eq(fr(IB_FAULT_CNT_CORR), 0, 0x537);
  expect_eq(fr(IB_FAULT_CNT_OVF), 0, 0x538);
  // A pop of an empty log has no effect.
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  expect_empty(0x539);
}

// A register access that the collector refuses: marked for the model, trapped, unmarked.
static void bad_store(uint32_t off, uint32_t v, uint32_t code) {
  uint32_t a = IB_FAULT_BASE + off;
  mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  store32(a, v);
  expect_trap(CAUSE_STORE_ACCESS, a, code);
  mb_call(MB_OP_POISON, a, 0, 0);
}

static void access_errors(void) {
  uint32_t a;
  bad_store(IB_FAULT_STATUS, 1, 0x600);
  bad_store(IB_FAULT_LOG_INFO, 1, 0x603);
  bad_store(IB_FAULT_TIME, 1, 0x606);
  bad_store(IB_FAULT_WDT_STATUS, 1, 0x609);
  bad_store(0x034, 1, 0x60c);
  bad_store(0x100, 1, 0x60f);
  // An offset not listed: loads fault too.
  a = IB_FAULT_BASE + 0x038;
  mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, 0x612);
  mb_call(MB_OP_POISON, a, 0, 0);
  // A byte store (byte enables other than 1111) to a writable register.
  a = IB_FAULT_BASE + IB_FAULT_PP_TMO;
  mb_call(MB_OP_POISON, a, 1, 0);
  traps_clear();
  *(volatile uint8_t *)(uintptr_t)a = 0x55;
  expect_trap(CAUSE_STORE_ACCESS, a, 0x615);
  mb_call(MB_OP_POISON, a, 0, 0);
  expect_eq(fr(IB_FAULT_PP_TMO), 0x100, 0x618);
  // Writable fields: only the listed bits take a write.
  traps_clear();
  fw(IB_FAULT_PP_TMO, 0xFFFFFFFFu);
  expect_eq(fr(IB_FAULT_PP_TMO), 0xFFFF, 0x619);
  fw(IB_FAULT_PP_TMO, 0x100);
  // UNC, once masked, is not set again by a write.
  fw(IB_FAULT_NMI_EN, 0xFFFFFFFFu);
  expect_eq(fr(IB_FAULT_NMI_EN), 0xD, 0x61a);
  fw(IB_FAULT_NMI_EN, 0xC);
  expect_no_trap(0x61b);
}

// The lock: lockable registers refuse writes and keep their value; the others and CTRL still
// take them; SAFE_FORCE sets the safe state.
static void lock(void) {
  fw(IB_FAULT_CTRL, IB_FAULT_CTRL_LOCK);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_LOCKED, IB_FAULT_STATUS_LOCKED, 0x700);
  expect_eq(fr(IB_FAULT_CTRL), 0, 0x701);
  bad_store(IB_FAULT_NMI_EN, 0xF, 0x702);
  bad_store(IB_FAULT_AXI_TMO_D, 0x10, 0x705);
  bad_store(IB_FAULT_INJ_MEM_CTRL, 0x80000001u, 0x708);
  bad_store(IB_FAULT_SCRUB_INTVL, 0x10, 0x70b);
  expect_eq(fr(IB_FAULT_NMI_EN), 0xC, 0x70e);
  expect_eq(fr(IB_FAULT_AXI_TMO_D), 0x400, 0x70f);
  expect_eq(fr(IB_FAULT_SCRUB_INTVL), 0, 0x710);
  traps_clear();
  fw(IB_FAULT_CNT_UNC, 0);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  expect_no_trap(0x711);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_SAFE, 0, 0x712);
  fw(IB_FAULT_CTRL, IB_FAULT_CTRL_SAFE_FORCE);
  expect_no_trap(0x713);
  expect_eq(fr(IB_FAULT_STATUS) & (IB_FAULT_STATUS_SAFE | IB_FAULT_STATUS_LOCKED),
            IB_FAULT_STATUS_SAFE | IB_FAULT_STATUS_LOCKED, 0x714);
}

int main(void) {
  fault_traps_init();
  reset_values();
  // Mask the NMI of uncorrected events: this program checks the log and counts no NMI.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  // No scrubbing: the scrubber would find the injected words first.
  fw(IB_FAULT_SCRUB_INTVL, 0);
  expect_eq(fr(IB_FAULT_SCRUB_INTVL), 0, 0x120);
  tcm_single(&dwords[0], IB_FAULT_SRC_DTCM_CORE, 0x11111111u, 0x200);
  tcm_single(&iwords[1], IB_FAULT_SRC_ITCM_CORE, 0xcafe0001u, 0x210);
  dtcm_double(&dwords[1], 0x220);
  periph_err();
  overflow();
  access_errors();
  expect_eq(nmi_count, 0, 0x800);
  lock();
  expect_eq(nmi_count, 0, 0x801);
  return 0;
}
