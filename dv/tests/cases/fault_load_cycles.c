// fault_load_cycles.c: the cost of a TCM load whose word holds a single-bit error (run by
// ib_test_fault; doc/lsu.rst, "Loads from a word with an error"). A load followed by a
// dependent add is timed with mcycle, in DTCM and in ITCM: on a clean word, on the same word
// with one bit flipped by the test bench's ECC injector (the load answers one cycle later,
// with the corrected word), and on the word again (written back clean: the clean time).
// Each figure is printed as load_fix_cycles_<tcm>_<clean|single> (and the reload after the
// correction as load_fix_cycles_again); the single-error load must
// take exactly one cycle more than the clean one, and read the injected word's data; each
// injection gives one log entry.
#include "fault_mailbox.h"

static volatile uint32_t dwords[2] = {0x71717171u, 0x72727272u};
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[2] = {0x81818181u,
                                                                             0x82828282u};

static uint32_t timed_load(uint32_t a, uint32_t *value) {
  uint32_t t0;
  uint32_t t1;
  uint32_t v;
  __asm__ volatile(
      "fence\n"
      "csrr %0, mcycle\n"
      "lw %1, 0(%3)\n"
      "add %1, %1, zero\n"
      "csrr %2, mcycle\n"
      : "=&r"(t0), "=&r"(v), "=&r"(t1)
      : "r"(a)
      : "memory");
  *value = v;
  return t1 - t0;
}

static void print_figure(const char *name, uint32_t v) {
  ib_puts(name);
  ib_puts(": ");
  ib_puthex(v);
  ib_putchar('\n');
}

// Each figure is the least of Trials timed loads: an ITCM load can also wait one cycle for a
// fetch request on its bank (doc/tcm.rst, "Arbitration and the starvation bound"), which only
// adds cycles, so the least count is the load's own latency.
#define TRIALS 4u

static void measure(uint32_t a, uint32_t want, const char *clean_name, const char *single_name,
                    uint32_t code) {
  uint32_t v;
  uint32_t clean = ~0u;
  uint32_t single = ~0u;
  uint32_t again = ~0u;
  (void)timed_load(a, &v);
  for (uint32_t k = 0; k < TRIALS; k++) {
    uint32_t t = timed_load(a, &v);
    expect_eq(v, want, code);
    if (t < clean) clean = t;
  }
  for (uint32_t k = 0; k < TRIALS; k++) {
    uint32_t t;
    mb_call(MB_OP_INJECT_SYN, a, 1, 0);
    t = timed_load(a, &v);
    expect_eq(v, want, code + 1);
    if (t < single) single = t;
    spin(40);
    wait_log(1, code + 5);
    expect_count(1, code + 6);
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  for (uint32_t k = 0; k < TRIALS; k++) {
    uint32_t t = timed_load(a, &v);
    expect_eq(v, want, code + 2);
    if (t < again) again = t;
  }
  print_figure(clean_name, clean);
  print_figure(single_name, single);
  print_figure("load_fix_cycles_again", again);
  expect_eq(again, clean, code + 3);
  expect_eq(single, clean + 1, code + 4);
}

int main(void) {
  ib_set_trap_hook(fault_hook);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  measure((uint32_t)(uintptr_t)&dwords[1], 0x72727272u, "load_fix_cycles_dtcm_clean",
          "load_fix_cycles_dtcm_single", 0x100);
  measure((uint32_t)(uintptr_t)&iwords[1], 0x82828282u, "load_fix_cycles_itcm_clean",
          "load_fix_cycles_itcm_single", 0x200);
  return 0;
}
