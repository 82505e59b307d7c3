// warm_reset.c: bus traffic of every kind on both masters, for resets at random cycles
// (ib_test_warm_reset). Each pass invalidates the I-cache and runs its work from Memory (demand
// refills and prefetches on the instruction master); stores one word into each of 64 lines of
// Memory that alias in eight sets (every allocation evicts a dirty line: refills and
// write-backs), cleans some of them by address, loads them back; stores and loads words of
// Uncached memory (posted uncached stores) and of the Device region, interleaved. Every word loaded was
// stored earlier in the same pass, so what a reset left in memory is never read; the reference
// model checks every fetch and load as well. warm_passes is set by the test bench before the
// core starts; the program then flushes the D-cache and ends. A fault NMI (a core reset may
// lose data, which is a logged fatal event) is counted, acknowledged in the fault collector
// and returned from, also one taken in the start-up code before main (the test bench points the
// start-up code's trap hook at warm_nmi_hook before the core starts: the hook's word is read
// before .bss is cleared).
#include <stdint.h>

#include "ib_drv.h"
#include "ib_regs.h"

#ifdef IB_CFG_CHANNEL
#define WAY_STRIDE 0x800u  // 4 KiB, 2 ways: the Memory bytes between two lines of one set
#else
#define WAY_STRIDE 0x2000u  // 32 KiB, 4 ways
#endif
#define LINE_BYTES 32u
#define SETS 8u
#define ALIASES 8u
#define CACHED_BASE (IB_MEM_BASE + 0x100000u)
#define UNCACHED_WORDS 16u
#define UNCACHED_BUF (IB_UNCACHED_BASE + 0x1000u)
#define DEVICE_WORDS 4u
#define DEVICE_BUF (IB_DEVICE_BASE + 0x200u)
#define MEM_TEXT __attribute__((section(".mem_text"), noinline))

volatile uint32_t warm_passes = 0x40000000u;
volatile uint32_t warm_done;
volatile uint32_t warm_nmis;

// Trap entry: an exception (mnstatus.NMIE = 1) goes to the start-up code's entry; the NMI
// counts, acknowledges the fault collector's NMI (NMI_ACK) and returns with mnret.
void warm_trap_entry(void);
__asm__(
    ".text\n"
    ".align 2\n"
    ".globl warm_trap_entry\n"
    "warm_trap_entry:\n"
    "  addi sp, sp, -16\n"
    "  sw t0, 0(sp)\n"
    "  sw t1, 4(sp)\n"
    "  csrr t0, 0x744\n"
    "  andi t0, t0, 8\n"
    "  beqz t0, 1f\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  j ib_trap_entry\n"
    "1:\n"
    "  la t0, warm_nmis\n"
    "  lw t1, 0(t0)\n"
    "  addi t1, t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  li t0, 0x5000209C\n"
    "  li t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  .word 0x70200073\n");

static inline void store32(uint32_t addr, uint32_t value) {
  *(volatile uint32_t *)(uintptr_t)addr = value;
}

static inline uint32_t load32(uint32_t addr) {
  return *(volatile uint32_t *)(uintptr_t)addr;
}

static uint32_t pattern(uint32_t pass, uint32_t n) {
  return (pass * 0x9E3779B9u) ^ (n * 0x85EBCA6Bu) ^ 0x5A5A0000u;
}

static MEM_TEXT uint32_t cached_addr(uint32_t pass, uint32_t set, uint32_t alias) {
  return CACHED_BASE + alias * WAY_STRIDE + set * LINE_BYTES + (pass & 7u) * 4u;
}

// One pass: for each line of Memory a store (an allocation that evicts a dirty line), a clean
// of every third line, an uncached store and, every eighth line, a device store; then the
// loads of all of them. Returns the number of wrong words.
static MEM_TEXT uint32_t pass_work(uint32_t pass) {
  uint32_t wrong = 0;
  for (uint32_t s = 0; s < SETS; s++) {
    for (uint32_t a = 0; a < ALIASES; a++) {
      uint32_t n = s * ALIASES + a;
      uint32_t addr = cached_addr(pass, s, a);
      store32(addr, pattern(pass, n));
      if (n % 3u == 0) __asm__ volatile("cbo.clean (%0)" : : "r"(addr) : "memory");
      store32(UNCACHED_BUF + 4u * (n % UNCACHED_WORDS), pattern(pass, 100u + n));
      if (n % 8u == 7u) store32(DEVICE_BUF + 4u * (s % DEVICE_WORDS), pattern(pass, 200u + s));
    }
  }
  for (uint32_t s = 0; s < SETS; s++) {
    for (uint32_t a = 0; a < ALIASES; a++) {
      uint32_t n = s * ALIASES + a;
      if (load32(cached_addr(pass, s, a)) != pattern(pass, n)) wrong++;
    }
  }
  // The last store to each uncached word was the one of line n = UNCACHED_WORDS * k + w with
  // the largest k; likewise for the device words.
  for (uint32_t w = 0; w < UNCACHED_WORDS; w++) {
    uint32_t n = SETS * ALIASES - UNCACHED_WORDS + w;
    if (load32(UNCACHED_BUF + 4u * w) != pattern(pass, 100u + n)) wrong++;
  }
  for (uint32_t w = 0; w < DEVICE_WORDS; w++) {
    uint32_t s = SETS - DEVICE_WORDS + w;
    if (load32(DEVICE_BUF + 4u * w) != pattern(pass, 200u + s)) wrong++;
  }
  return wrong;
}

// Trap hook of the start-up code: the fault NMI is acknowledged and returned from; any other
// trap ends the test with its cause.
uint32_t warm_nmi_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  (void)mtval;
  if ((mcause >> 31) == 0) ib_exit(IB_EXIT_TRAP_BASE + (mcause & IB_EXIT_CAUSE_MASK));
  warm_nmis++;
  store32(0x5000209Cu, 1u);
  return mepc;
}

int main(void) {
  uint32_t wrong = 0;
  __asm__ volatile("csrw mtvec, %0" : : "r"(warm_trap_entry));
  for (uint32_t pass = 0; pass < warm_passes; pass++) {
    __asm__ volatile("fence.i" : : : "memory");
    wrong += pass_work(pass);
    if (wrong != 0) return (int)(0x100u + (pass & 0xFFu));
  }
  store32(IB_DC_CMD, IB_DC_OP_FLUSH);
  while ((load32(IB_CACHE_STATUS) & IB_CACHE_STATUS_RUNNING) != 0) {
  }
  warm_done = 1;
  return 0;
}
