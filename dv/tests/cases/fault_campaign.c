// fault_campaign.c: a fault campaign on a fixed seed (run by ib_test_fault; the seed and the
// number of faults come from the test bench, +campaign_seed and +campaign_faults). A random
// sequence of plain loads and stores over DTCM, ITCM data, Memory (D-cache), Uncached memory
// and peripheral words, with a fault of a random kind (fault_campaign.h, KIND_*) injected
// every few accesses: TCM single- and double-bit errors read by the core and through the AXI
// slave port (the test bench's ECC injector and host),
// D-cache data and tag errors and I-cache data and tag parity errors (INJ_MEM_*), SLVERR,
// DECERR and missing responses on uncached loads and posted stores (INJ_AXI and the data
// agent's error responses), peripheral errors and timeouts on loads (INJ_PP), the error word
// loaded and stored, windowed-watchdog barks and wrong keys, and, at the end with the fatal
// NMI masked, retire-watchdog expiries.
//
// Each fault has its list of expected log entries, computed here from what was injected and
// from doc/fault.rst and doc/dcache.rst (source, class, syndrome, ID, byte enables, master and
// address; the syndrome of a TCM error from the test bench's injector, of a D-cache data error
// from the code's columns for the injected bits, the pin ID from the test bench's view of the
// pins; a D-cache entry carries the access's byte enables, its way is not checked). The log
// is then emptied: an entry that matches no expected one is extra, an expected entry not
// found is missing (silent), and lost-fatal when it is uncorrected or fatal. The reference
// model checks every retirement; the test bench's cycle watchdog judges hangs. The figures go
// to the test bench (REPORT, REPORT_MORE).
#include "fault_campaign.h"

static volatile uint32_t dwords[WORDS];
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[WORDS] = {1, 2, 3, 4};
static volatile uint32_t sink;
static uint32_t rng;
static uint32_t injected_by_kind[KINDS];
static uint32_t extra_entries;
static uint32_t lost_fatal;
static uint32_t missing;
static uint32_t nmi_due;

// A function in Memory, fetched through the I-cache (the I-cache faults).
__attribute__((section(".mem_text"), noinline, aligned(LINE_BYTES))) uint32_t mem_fn(uint32_t x) {
  return x * 3u + 1u;
}

static expect_t expq[EXPECT_MAX];
static uint32_t nexp;

static uint32_t rnd(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static uint32_t pick(uint32_t n) { return rnd() % n; }

static uint32_t word_addr(uint32_t region, uint32_t i) {
  switch (region) {
    case REGION_DTCM: return (uint32_t)(uintptr_t)&dwords[i];
    case REGION_ITCM: return (uint32_t)(uintptr_t)&iwords[i];
    case REGION_MEM: return MEM_BASE + 4 * i;
    case REGION_UNC: return UNC_BASE + 4 * i;
    default: return PP_BASE + 4 * i;
  }
}

// A plain access: a load (its value checked by the model) or a full-word store.
static void plain_access(void) {
  uint32_t a = word_addr(pick(REGIONS), pick(WORDS));
  if (pick(2)) {
    sink = load32(a);
  } else {
    store32(a, rnd());
  }
}

static void expect(uint32_t info, uint32_t mask, uint32_t addr, uint32_t addr_mask) {
  if (nexp == EXPECT_MAX) ib_exit(0x300);
  expq[nexp].info = info;
  expq[nexp].mask = mask;
  expq[nexp].addr = addr;
  expq[nexp].addr_mask = addr_mask;
  expq[nexp].seen = 0;
  nexp++;
}

// "campaign: kind K <what> info I addr A"
static void print_entry(uint32_t kind, const char *what, uint32_t info, uint32_t addr) {
  ib_puts("campaign: kind ");
  ib_puthex(kind);
  ib_puts(what);
  ib_puts(" info ");
  ib_puthex(info);
  ib_puts(" addr ");
  ib_puthex(addr);
  ib_putchar('\n');
}

// Waits (bounded) for the expected entries, then a settling time for extra ones, and empties
// the log, matching each entry with one expected entry. Returns 1 when every expected entry
// was found and no other entry was in the log.
static int check_entries(uint32_t kind) {
  for (uint32_t i = 0; i < WAIT_POLLS; i++) {
    if (IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)) >= nexp) break;
  }
  spin(SETTLE_CYCLES);
  int ok = 1;
  for (uint32_t k = 0; k < LOG_READ_MAX; k++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    if ((info & IB_FAULT_LOG_VALID) == 0) break;
    uint32_t addr = fr(IB_FAULT_LOG_ADDR);
    int found = 0;
    for (uint32_t e = 0; e < nexp && !found; e++) {
      if (!expq[e].seen && (info & expq[e].mask) == (expq[e].info & expq[e].mask) &&
          (addr & expq[e].addr_mask) == (expq[e].addr & expq[e].addr_mask)) {
        expq[e].seen = 1;
        found = 1;
      }
    }
    if (!found) {
      extra_entries++;
      ok = 0;
      print_entry(kind, " extra entry", info, addr);
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  for (uint32_t e = 0; e < nexp; e++) {
    if (expq[e].seen) continue;
    ok = 0;
    missing++;
    if (IB_FAULT_LOG_CLASS(expq[e].info) >= CLASS_UNC) lost_fatal++;
    print_entry(kind, " missing entry", expq[e].info, expq[e].addr);
  }
  nexp = 0;
  return ok;
}

// Arms the injection of one or two different bits below nbits (the same index twice would
// flip one bit only); returns INJ_MEM_BITS.
static uint32_t arm_mem(uint32_t target, uint32_t a, int two, uint32_t nbits) {
  fw(IB_FAULT_INJ_MEM_ADDR, a);
  uint32_t b0 = pick(nbits);
  uint32_t b1 = (b0 + 1 + pick(nbits - 1)) % nbits;
  uint32_t bits = (b1 << 8) | b0;
  fw(IB_FAULT_INJ_MEM_BITS, bits);
  fw(IB_FAULT_INJ_MEM_CTRL, IB_FAULT_INJ_MEM_ARM | (two ? IB_FAULT_INJ_MEM_TWO : 0) | target);
  return bits;
}

// The D-cache's data and tag injection must have been taken (ARM cleared by done).
static void expect_disarmed(uint32_t code) {
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM); i++) {
  }
  check((fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM) == 0, code);
}

// No transaction of the data master in flight: the next one takes INJ_AXI.
static void drain(void) {
  __asm__ volatile("fence" ::: "memory");
  spin(DRAIN_CYCLES);
}

static void tcm_fault(uint32_t kind) {
  int itcm = kind == KIND_ITCM_1 || kind == KIND_ITCM_2;
  int two = kind == KIND_DTCM_2 || kind == KIND_ITCM_2;
  uint32_t a = word_addr(itcm ? REGION_ITCM : REGION_DTCM, pick(WORDS));
  uint32_t syn = mb_call(MB_OP_INJECT_SYN, a, two ? 2 : 1, 0);
  uint32_t src = itcm ? IB_FAULT_SRC_ITCM_CORE : IB_FAULT_SRC_DTCM_CORE;
  expect(INFO(two ? CLASS_UNC : CLASS_CORR, src, syn, 0, 0, 0), INFO_ALL, a, ~0u);
  traps_clear();
  sink = load32(a);
  if (two) {
    check(trap_count == 1 && trap_cause == CAUSE_LOAD_ACCESS && trap_tval == a, 0x100 + kind);
    store32(a, rnd());
    // The store leaves the store buffer before the next load of the word (doc/fault.rst).
    __asm__ volatile("fence" ::: "memory");
  } else {
    check(trap_count == 0, 0x100 + kind);
  }
}

// A TCM word read through the AXI slave port by the test bench's host (AXI_READ, which checks
// the response: OKAY and the word for a single-bit error, SLVERR for a double-bit one). A
// double-bit word is then repaired by a full store of the core.
static void tcm_axi_fault(uint32_t kind) {
  int itcm = kind == KIND_ITCM_AXI_1 || kind == KIND_ITCM_AXI_2;
  int two = kind == KIND_DTCM_AXI_2 || kind == KIND_ITCM_AXI_2;
  uint32_t a = word_addr(itcm ? REGION_ITCM : REGION_DTCM, pick(WORDS));
  uint32_t v = load32(a);
  __asm__ volatile("fence" ::: "memory");
  uint32_t syn = mb_call(MB_OP_INJECT_SYN, a, two ? 2 : 1, 0);
  uint32_t src = itcm ? IB_FAULT_SRC_ITCM_AXI : IB_FAULT_SRC_DTCM_AXI;
  expect(INFO(two ? CLASS_UNC : CLASS_CORR, src, syn, 0, 0, 0), INFO_ALL, a, ~0u);
  check(mb_call(MB_OP_AXI_READ, a, two ? RESP_SLVERR : 0, v) == 0, 0x100 + kind);
  if (two) {
    store32(a, rnd());
    __asm__ volatile("fence" ::: "memory");
  }
}

// A parity error in the I-cache line of mem_fn (which two calls leave in the cache): a data
// word's (the word address) or the tag's (the line address), each a corrected event, the
// line fetched again; the function's result is checked. Syndrome 1 (parity, as the D-cache
// reports it); the way is not checked.
static void icache_fault(uint32_t kind) {
  uint32_t a = (uint32_t)(uintptr_t)&mem_fn;
  uint32_t x = rnd();
  expect_eq(mem_fn(x), x * 3u + 1u, 0x120);
  expect_eq(mem_fn(x + 1), (x + 1) * 3u + 1u, 0x121);
  spin(REFILL_CYCLES);
  if (kind == KIND_ICACHE_TAG) {
    (void)arm_mem(IB_FAULT_INJ_ICACHE_TAG, a, 0, TAG_BITS);
    expect(INFO(CLASS_CORR, IB_FAULT_SRC_ICACHE, 1, 0, 0, 0), INFO_NO_WAY, a, LINE_MASK);
  } else {
    (void)arm_mem(IB_FAULT_INJ_ICACHE_DATA, a, 0, ICACHE_WORD_BITS);
    expect(INFO(CLASS_CORR, IB_FAULT_SRC_ICACHE, 1, 0, 0, 0), INFO_NO_WAY, a, ~3u);
  }
  expect_eq(mem_fn(x + 2), (x + 2) * 3u + 1u, 0x122);
  expect_disarmed(0x100 + kind);
}

static void dcache_fault(uint32_t kind) {
  if (kind == KIND_DCACHE_TAG) {
    // A line that only this fault reads stays clean: a tag parity error on it is corrected
    // (the entry invalidated and the line fetched again), syndrome 1, the line's address. The
    // flipped bit is one of the tag's ({parity, valid, tag}: the tag in the low bits).
    uint32_t a = MEM_CLEAN_BASE + LINE_BYTES * pick(CLEAN_LINES);
    sink = load32(a);
    // The refill is over: the way of an active MSHR's victim is not checked (doc/dcache.rst).
    spin(REFILL_CYCLES);
    (void)arm_mem(IB_FAULT_INJ_DCACHE_TAG, a, 0, TAG_BITS);
    expect(INFO(CLASS_CORR, IB_FAULT_SRC_DCACHE, 1, 0, BE_WORD, 0), INFO_NO_WAY, a, LINE_MASK);
    sink = load32(a);
    expect_disarmed(0x100 + kind);
    return;
  }
  int two = kind == KIND_DCACHE_2;
  uint32_t a = word_addr(REGION_MEM, pick(WORDS));
  sink = load32(a);
  spin(REFILL_CYCLES);
  if (two) mb_call(MB_OP_POISON, a, 1, 0);
  uint32_t bits = arm_mem(IB_FAULT_INJ_DCACHE_DATA, a, two, CODE_BITS);
  uint32_t syn = mb_call(MB_OP_CODE_SYN, bits, two, 0);
  expect(INFO(two ? CLASS_UNC : CLASS_CORR, IB_FAULT_SRC_DCACHE, syn, 0, BE_WORD, 0), INFO_NO_WAY,
         a, ~0u);
  traps_clear();
  sink = load32(a);
  expect_disarmed(0x100 + kind);
  if (two) {
    check(trap_count == 1 && trap_tval == a, 0x110 + kind);
    store32(a, rnd());
    sink = load32(a);
  } else {
    check(trap_count == 0, 0x110 + kind);
  }
}

// Injection into an uncached load: INJ_AXI (the injected bit, the pin ID the test bench saw
// at the pins; a missing response is never sent, so it keeps the cache's ID 2) or the data
// agent's error response (its ID at the pins).
static void axi_read_fault(uint32_t kind) {
  uint32_t a = word_addr(REGION_UNC, pick(WORDS));
  uint32_t resp = (kind == KIND_AXI_RD_DECERR || kind == KIND_AXI_RD_AGENT_DECERR) ? RESP_DECERR :
                                                                                      RESP_SLVERR;
  drain();
  mb_call(MB_OP_POISON, a, 1, 0);
  if (kind == KIND_AXI_RD_AGENT_SLVERR || kind == KIND_AXI_RD_AGENT_DECERR) {
    mb_call(MB_OP_AXI_ERR, a, resp == RESP_DECERR, 0);
  } else if (kind == KIND_AXI_RD_NO_RESPONSE) {
    fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(IB_FAULT_INJ_AXI_NO_RESPONSE));
  } else {
    fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(resp == RESP_DECERR ? IB_FAULT_INJ_AXI_DECERR :
                                                                  IB_FAULT_INJ_AXI_SLVERR));
  }
  traps_clear();
  sink = load32(a);
  check(trap_count == 1 && trap_tval == a, 0x100 + kind);
  mb_call(MB_OP_POISON, a, 0, 0);
  if (kind == KIND_AXI_RD_NO_RESPONSE) {
    expect(INFO(CLASS_UNC, SRC_AXI_TIMEOUT, RESP_SLVERR | AXI_SYN_INJECTED | AXI_SYN_NOT_SENT,
                ID_UNC_LOAD, 0, 0),
           INFO_ALL, a, ~0u);
  } else if (kind == KIND_AXI_RD_AGENT_SLVERR || kind == KIND_AXI_RD_AGENT_DECERR) {
    expect(INFO(CLASS_UNC, SRC_AXI_READ, resp, mb_call(MB_OP_AXI_ID, 0, 0, 0), 0, 0), INFO_ALL, a,
           ~0u);
  } else {
    expect(INFO(CLASS_UNC, SRC_AXI_READ, resp | AXI_SYN_INJECTED, mb_call(MB_OP_PIN_ID, a, 0, 0),
                0, 0),
           INFO_ALL, a, ~0u);
  }
}

// Injection into a posted uncached store: the timeout unit's entry and the D-cache's fatal
// entry of the lost store (its byte address, byte enables, the cache's ID 8 and the response
// the cache got: SLVERR for a missing response completed at the limit), doc/dcache.rst.
static void axi_write_fault(uint32_t kind) {
  uint32_t a = word_addr(REGION_UNC, pick(WORDS));
  uint32_t resp = (kind == KIND_AXI_WR_DECERR || kind == KIND_AXI_WR_AGENT_DECERR) ? RESP_DECERR :
                                                                                      RESP_SLVERR;
  int agent = kind == KIND_AXI_WR_AGENT_SLVERR || kind == KIND_AXI_WR_AGENT_DECERR;
  drain();
  mb_call(MB_OP_POISON, a, 1, 0);
  if (agent) {
    mb_call(MB_OP_AXI_ERR, a, resp == RESP_DECERR, 0);
  } else if (kind == KIND_AXI_WR_NO_RESPONSE) {
    fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(IB_FAULT_INJ_AXI_NO_RESPONSE));
  } else {
    fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(resp == RESP_DECERR ? IB_FAULT_INJ_AXI_DECERR :
                                                                  IB_FAULT_INJ_AXI_SLVERR));
  }
  store32(a, rnd());
  spin(AXI_LIMIT + DRAIN_CYCLES);
  nmi_due++;
  if (kind == KIND_AXI_WR_NO_RESPONSE) {
    expect(INFO(CLASS_UNC, SRC_AXI_TIMEOUT,
                RESP_SLVERR | AXI_SYN_INJECTED | AXI_SYN_NOT_SENT | IB_FAULT_AXI_SYN_WRITE,
                ID_UNC_STORE, 0, 0),
           INFO_ALL, a, ~0u);
  } else if (agent) {
    expect(INFO(CLASS_UNC, SRC_AXI_WRITE, resp, mb_call(MB_OP_AXI_ID, 0, 0, 0), 0, 0), INFO_ALL,
           a, ~0u);
  } else {
    expect(INFO(CLASS_UNC, SRC_AXI_WRITE, resp | AXI_SYN_INJECTED, mb_call(MB_OP_PIN_ID, a, 1, 0),
                0, 0),
           INFO_ALL, a, ~0u);
  }
  uint32_t cache_resp = kind == KIND_AXI_WR_NO_RESPONSE ? RESP_SLVERR : resp;
  expect(INFO(CLASS_FATAL, SRC_AXI_WRITE, cache_resp, ID_UNC_STORE, BE_WORD, 0), INFO_ALL, a, ~0u);
}

// The word the store wrote or lost is rewritten without a fault once the entries are read,
// so that memory and model agree again.
static void axi_write_repair(uint32_t a) {
  mb_call(MB_OP_POISON, a, 0, 0);
  store32(a, rnd());
  drain();
}

static void periph_fault(uint32_t kind) {
  uint32_t a = word_addr(REGION_PP, pick(WORDS));
  switch (kind) {
    case KIND_PP_LD_ERROR:
    case KIND_PP_LD_TIMEOUT:
      mb_call(MB_OP_POISON, a, 1, 0);
      fw(IB_FAULT_INJ_PP, kind == KIND_PP_LD_ERROR ? IB_FAULT_INJ_PP_ERROR :
                                                     IB_FAULT_INJ_PP_TIMEOUT);
      traps_clear();
      sink = load32(a);
      check(trap_count == 1 && trap_tval == a, 0x100 + kind);
      mb_call(MB_OP_POISON, a, 0, 0);
      expect(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH,
                  (kind == KIND_PP_LD_ERROR ? PP_SYN_ERROR : PP_SYN_TIMEOUT) | PP_SYN_INJECTED, 0,
                  BE_WORD, 0),
             INFO_ALL, a, ~0u);
      return;
    case KIND_PP_ERR_WORD_LD:
      traps_clear();
      sink = load32(PERIPH_ERR_WORD);
      check(trap_count == 1 && trap_tval == PERIPH_ERR_WORD, 0x100 + kind);
      expect(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, PP_SYN_ERROR, 0, BE_WORD, 0), INFO_ALL,
             PERIPH_ERR_WORD, ~0u);
      return;
    default:
      store32(PERIPH_ERR_WORD, rnd());
      expect(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, PP_SYN_ERROR | PP_SYN_WRITE, 0, BE_WORD, 0),
             INFO_ALL, PERIPH_ERR_WORD, ~0u);
      expect(INFO(CLASS_UNC, IB_FAULT_SRC_PERIPH, 0, 0, BE_WORD, 0), INFO_ALL, PERIPH_ERR_WORD,
             ~0u);
      return;
  }
}

// The windowed watchdog runs all campaign long (window 0: every refresh is valid; a timeout
// far beyond the campaign's length). A bark: a valid refresh restarts the counter, WDT_BARK
// set to a few ticks gives one bark; the threshold is then cleared again.
static void wdt_fault(uint32_t kind) {
  if (kind == KIND_WDT_BAD_KEY) {
    uint32_t v = rnd();
    if (v == IB_FAULT_WDT_KEY1 || v == IB_FAULT_WDT_KEY2) v ^= 1;
    fw(IB_FAULT_WDT_REFRESH, v);
    expect(INFO(CLASS_UNC, IB_FAULT_SRC_WINDOW_WDT, IB_FAULT_WDT_SYN_BAD_KEY, 0, 0, 0), INFO_ALL, 0,
           ~0u);
    return;
  }
  ib_fault_wdt_refresh();
  fw(IB_FAULT_WDT_BARK, WDT_BARK_TICKS + pick(WDT_BARK_TICKS));
  expect(INFO(CLASS_UNC, IB_FAULT_SRC_WINDOW_WDT, IB_FAULT_WDT_SYN_EXPIRED, 0, 0, 0), INFO_ALL, 0,
         ~0u);
  for (uint32_t i = 0; i < WAIT_POLLS * 4; i++) {
    if (IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)) >= 1) break;
  }
  fw(IB_FAULT_WDT_BARK, 0);
  ib_fault_wdt_refresh();
}

// One fault of kind k, its expected entries queued; a word to repair after the check (0:
// none).
static uint32_t fault(uint32_t k) {
  switch (k) {
    case KIND_DTCM_1:
    case KIND_DTCM_2:
    case KIND_ITCM_1:
    case KIND_ITCM_2: tcm_fault(k); return 0;
    case KIND_DTCM_AXI_1:
    case KIND_DTCM_AXI_2:
    case KIND_ITCM_AXI_1:
    case KIND_ITCM_AXI_2: tcm_axi_fault(k); return 0;
    case KIND_DCACHE_1:
    case KIND_DCACHE_2:
    case KIND_DCACHE_TAG: dcache_fault(k); return 0;
    case KIND_ICACHE_DATA:
    case KIND_ICACHE_TAG: icache_fault(k); return 0;
    case KIND_AXI_RD_SLVERR:
    case KIND_AXI_RD_DECERR:
    case KIND_AXI_RD_NO_RESPONSE:
    case KIND_AXI_RD_AGENT_SLVERR:
    case KIND_AXI_RD_AGENT_DECERR: axi_read_fault(k); return 0;
    case KIND_AXI_WR_SLVERR:
    case KIND_AXI_WR_DECERR:
    case KIND_AXI_WR_NO_RESPONSE:
    case KIND_AXI_WR_AGENT_SLVERR:
    case KIND_AXI_WR_AGENT_DECERR: {
      axi_write_fault(k);
      return expq[0].addr;
    }
    case KIND_WDT_BARK:
    case KIND_WDT_BAD_KEY: wdt_fault(k); return 0;
    default: periph_fault(k); return 0;
  }
}

// A retire-watchdog expiry: an uncached load held by a late response; the watchdog fires once
// with the PC of the last retired instruction (the csrr just before the load, which issues
// alone). The fatal NMI is masked by then: an NMI taken while the load waits would restart it.
static void rwdt_fault(void) {
  const uint32_t a = word_addr(REGION_UNC, pick(WORDS));
  drain();
  fw(IB_FAULT_AXI_TMO_D, RWDT_AXI_LIMIT);
  fw(IB_FAULT_RWDT_LIMIT, RWDT_LIMIT);
  mb_call(MB_OP_AXI_LATE, a, RWDT_LATENCY + pick(RWDT_LATENCY), RWDT_AXI_LIMIT);
  uint32_t pc;
  uint32_t v;
  uint32_t scratch;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: csrr %2, mcycle\n"
      "lw %1, 0(%3)\n"
      : "=&r"(pc), "=&r"(v), "=&r"(scratch)
      : "r"(a)
      : "memory");
  sink = v;
  uint32_t verdict = mb_call(MB_OP_AXI_VERDICT, 0, 0, 0);
  check((verdict & (VERDICT_DECIDED | VERDICT_TIMED_OUT)) == VERDICT_DECIDED, 0x1f0);
  fw(IB_FAULT_RWDT_LIMIT, 0);
  fw(IB_FAULT_AXI_TMO_D, AXI_LIMIT);
  expect(INFO(CLASS_FATAL, IB_FAULT_SRC_RETIRE_WDT, 0, 0, 0, 0), INFO_ALL, pc, ~0u);
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_TMO_D, AXI_LIMIT);
  fw(IB_FAULT_PP_TMO, PP_LIMIT);
  fw(IB_FAULT_WDT_BARK, 0);
  ib_fault_wdt_start(WDT_TIMEOUT_TICKS, 0);
  rng = 0x9e3779b9u ^ (mb_call(MB_OP_SEED, 0, 0, 0) * 0x85ebca6bu);
  if (rng == 0) rng = 1;
  uint32_t faults = mb_call(MB_OP_FAULTS, 0, 0, 0);
  // The I-cache kinds (the last two) only with +campaign_icache (fault_campaign_icache_*).
  uint32_t kinds = mb_call(MB_OP_ICACHE, 0, 0, 0) ? KINDS : KINDS_NO_ICACHE;
  uint32_t rwdt_faults = faults / RWDT_SHARE;
  uint32_t main_faults = faults - rwdt_faults;
  for (uint32_t r = 0; r < REGIONS; r++) {
    for (uint32_t i = 0; i < WORDS; i++) store32(word_addr(r, i), rnd());
  }
  for (uint32_t i = 0; i < 200 && (fr(IB_FAULT_WDT_STATUS) & IB_FAULT_WDT_ENABLED) == 0; i++) {
  }
  check((fr(IB_FAULT_WDT_STATUS) & IB_FAULT_WDT_ENABLED) != 0, 0x301);
  uint32_t injected = 0;
  uint32_t logged = 0;
  for (uint32_t f = 0; f < main_faults; f++) {
    uint32_t n = pick(ACCESSES_MAX + 1);
    for (uint32_t j = 0; j < n; j++) plain_access();
    // Every kind once in the first faults, then at random.
    uint32_t k = f < kinds ? f : pick(kinds);
    injected++;
    injected_by_kind[k]++;
    uint32_t repair = fault(k);
    if (check_entries(k)) logged++;
    if (repair != 0) axi_write_repair(repair);
  }
  // The lost stores' fatal events each raised the NMI (acknowledged before the next one).
  expect_eq(nmi_count, nmi_due, 0x200);
  fw(IB_FAULT_NMI_EN, 0);
  for (uint32_t f = 0; f < rwdt_faults; f++) {
    injected++;
    rwdt_fault();
    if (check_entries(KINDS)) logged++;
  }
  expect_eq(nmi_count, nmi_due, 0x201);
  ib_puts("campaign: extra entries ");
  ib_puthex(extra_entries);
  ib_puts(", missing ");
  ib_puthex(missing);
  ib_putchar('\n');
  mb_call(MB_OP_REPORT, injected, logged, injected - logged);
  mb_call(MB_OP_REPORT_MORE, extra_entries, missing, lost_fatal);
  return 0;
}
