// fault_campaign.c: a fault campaign on a fixed seed (run by ib_test_fault; the seed comes
// from the test bench, +campaign_seed). A random sequence of plain loads and stores over
// DTCM, ITCM data, Memory (D-cache), Uncached memory and peripheral words, with a random fault
// of a random kind injected every few accesses:
//   0 DTCM single-bit, 1 DTCM double-bit, 2 ITCM single-bit (the test bench's ECC injector:
//     the TCMs take no injection from the registers yet),
//   3 D-cache data single-bit, 4 D-cache data double-bit (INJ_MEM_*),
//   5 SLVERR, 6 missing response on an uncached load (INJ_AXI),
//   7 error, 8 timeout on a peripheral load (INJ_PP),
//   9 SLVERR from the data agent on a posted uncached store, 10 the peripheral error word
//     stored.
// Each injected fault must appear in the log with its source and address (other entries, for
// example the D-cache's own report of an AXI error, are counted apart); the reference model
// checks every retirement, so no corrupted value is consumed unflagged; the test bench's cycle
// watchdog judges hangs. The figures go to the test bench (REPORT): fault_campaign_injected,
// _logged and _silent (faults without an entry).
#include "fault_mailbox.h"

#define MB_OP_SEED 22u
#define MB_OP_REPORT 23u
#define KINDS 11u
#define FAULTS 120u
#define ACCESSES_MAX 6u
#define WORDS 32u
#define MEM_BASE (0x80000000u + 0x4000u)
#define UNC_BASE (UNCACHED_BASE + 0x8000u)
#define PP_BASE (PERIPH_SLOW_BASE + 0x100u)
#define AXI_LIMIT 64u
#define PP_LIMIT 32u

static volatile uint32_t dwords[WORDS];
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[WORDS] = {1, 2, 3, 4};
static volatile uint32_t sink;
static uint32_t rng;
static uint32_t injected_by_kind[KINDS];
static uint32_t extra_entries;

static uint32_t rnd(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static uint32_t pick(uint32_t n) { return rnd() % n; }

static uint32_t word_addr(uint32_t region, uint32_t i) {
  switch (region) {
    case 0: return (uint32_t)(uintptr_t)&dwords[i];
    case 1: return (uint32_t)(uintptr_t)&iwords[i];
    case 2: return MEM_BASE + 4 * i;
    case 3: return UNC_BASE + 4 * i;
    default: return PP_BASE + 4 * i;
  }
}

// A plain access: a load (its value checked by the model) or a full-word store.
static void plain_access(void) {
  uint32_t a = word_addr(pick(5), pick(WORDS));
  if (pick(2)) {
    sink = load32(a);
  } else {
    store32(a, rnd());
  }
}

// Looks for an entry of source src at address a (within the 8-byte beat when near is set)
// among all entries of the log, which it empties; returns 1 when found.
static int find_entry(uint32_t src, uint32_t a, int near) {
  int found = 0;
  spin(80);
  for (uint32_t k = 0; k < 16; k++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    if ((info & IB_FAULT_LOG_VALID) == 0) break;
    uint32_t addr = fr(IB_FAULT_LOG_ADDR);
    if (!found && IB_FAULT_LOG_SRC(info) == src && (near ? a - addr < 8 : a == addr)) {
      found = 1;
    } else {
      extra_entries++;
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  return found;
}

static void arm_mem(uint32_t target, uint32_t a, int two) {
  fw(IB_FAULT_INJ_MEM_ADDR, a);
  // Two different codeword bits (0..38): the same index twice would flip one bit only.
  uint32_t b0 = pick(39);
  uint32_t b1 = (b0 + 1 + pick(38)) % 39;
  fw(IB_FAULT_INJ_MEM_BITS, (b1 << 8) | b0);
  fw(IB_FAULT_INJ_MEM_CTRL, IB_FAULT_INJ_MEM_ARM | (two ? IB_FAULT_INJ_MEM_TWO : 0) | target);
}

// Makes sure a line of Memory is in the D-cache, so that a data injection on read finds it.
static void touch(uint32_t a) { sink = load32(a); }

// One fault of kind k; returns 1 when its entry was found.
static int fault(uint32_t k) {
  uint32_t i = pick(WORDS);
  uint32_t a;
  switch (k) {
    case 0:
    case 2:
      a = word_addr(k == 0 ? 0 : 1, i);
      mb_call(MB_OP_INJECT_SYN, a, 1, 0);
      sink = load32(a);
      return find_entry(k == 0 ? IB_FAULT_SRC_DTCM_CORE : IB_FAULT_SRC_ITCM_CORE, a, 0);
    case 1:
      a = word_addr(0, i);
      mb_call(MB_OP_INJECT_SYN, a, 2, 0);
      traps_clear();
      sink = load32(a);
      check(trap_count == 1 && trap_tval == a, 0x100 + k);
      store32(a, rnd());
      __asm__ volatile("fence" ::: "memory");
      return find_entry(IB_FAULT_SRC_DTCM_CORE, a, 0);
    case 3:
    case 4:
      a = word_addr(2, i);
      touch(a);
      if (k == 4) mb_call(MB_OP_POISON, a, 1, 0);
      arm_mem(IB_FAULT_INJ_DCACHE_DATA, a, k == 4);
      traps_clear();
      sink = load32(a);
      check((fr(IB_FAULT_INJ_MEM_CTRL) & IB_FAULT_INJ_MEM_ARM) == 0, 0x100 + k);
      if (k == 4) {
        check(trap_count == 1 && trap_tval == a, 0x110 + k);
        store32(a, rnd());
        sink = load32(a);
      }
      return find_entry(IB_FAULT_SRC_DCACHE, a, 0);
    case 5:
    case 6:
      a = word_addr(3, i);
      mb_call(MB_OP_POISON, a, 1, 0);
      fw(IB_FAULT_INJ_AXI, IB_FAULT_INJ_AXI_D(k == 5 ? IB_FAULT_INJ_AXI_SLVERR :
                                                        IB_FAULT_INJ_AXI_NO_RESPONSE));
      traps_clear();
      sink = load32(a);
      check(trap_count == 1 && trap_tval == a, 0x100 + k);
      mb_call(MB_OP_POISON, a, 0, 0);
      return find_entry(k == 5 ? SRC_AXI_READ : SRC_AXI_TIMEOUT, a, 1);
    case 7:
    case 8:
      a = word_addr(4, i);
      mb_call(MB_OP_POISON, a, 1, 0);
      fw(IB_FAULT_INJ_PP, k == 7 ? IB_FAULT_INJ_PP_ERROR : IB_FAULT_INJ_PP_TIMEOUT);
      traps_clear();
      sink = load32(a);
      check(trap_count == 1 && trap_tval == a, 0x100 + k);
      mb_call(MB_OP_POISON, a, 0, 0);
      return find_entry(IB_FAULT_SRC_PERIPH, a, 0);
    case 9:
      a = word_addr(3, i);
      mb_call(MB_OP_AXI_ERR, a, 0, 0);
      store32(a, rnd());
      spin(100);
      mb_call(MB_OP_POISON, a, 0, 0);
      return find_entry(SRC_AXI_WRITE, a, 1);
    default:
      store32(PERIPH_ERR_WORD, rnd());
      return find_entry(IB_FAULT_SRC_PERIPH, PERIPH_ERR_WORD, 0);
  }
}

int main(void) {
  fault_traps_init();
  // NMI_EN.UNC is on at reset; this program counts no NMI for its uncorrected events.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_TMO_D, AXI_LIMIT);
  fw(IB_FAULT_PP_TMO, PP_LIMIT);
  rng = 0x9e3779b9u ^ (mb_call(MB_OP_SEED, 0, 0, 0) * 0x85ebca6bu);
  if (rng == 0) rng = 1;
  for (uint32_t r = 0; r < 5; r++) {
    for (uint32_t i = 0; i < WORDS; i++) store32(word_addr(r, i), rnd());
  }
  uint32_t injected = 0;
  uint32_t logged = 0;
  for (uint32_t f = 0; f < FAULTS; f++) {
    uint32_t n = pick(ACCESSES_MAX + 1);
    for (uint32_t j = 0; j < n; j++) plain_access();
    // Every kind once in the first KINDS faults, then at random.
    uint32_t k = f < KINDS ? f : pick(KINDS);
    injected++;
    injected_by_kind[k]++;
    if (fault(k)) {
      logged++;
    } else {
      ib_puts("campaign: fault of kind ");
      ib_puthex(k);
      ib_puts(" not logged\n");
    }
  }
  ib_puts("campaign: entries besides the injected faults' ");
  ib_puthex(extra_entries);
  ib_putchar('\n');
  mb_call(MB_OP_REPORT, injected, logged, injected - logged);
  // A posted store lost to SLVERR (kind 9) is a fatal event, which raises the NMI; nothing
  // else does here.
  expect_eq(nmi_count, injected_by_kind[9], 0x200);
  return 0;
}
