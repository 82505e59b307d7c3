// icache_inval_status.c: the I-cache invalidate-all of IB_IC_CMD is reported running until its
// walk has cleared every set (doc/icache.rst, maintenance: the walk takes Sets cycles and done
// pulses in the cycle after its last set). Three invalidations, each timed with mcycle from the
// command's store to the first poll of IB_CACHE_STATUS that finds no operation running: each
// must take at least Sets cycles (64 on channel, 256 on ftl). Code and data are in the TCMs, so
// the walk stalls nothing the program waits for.
#include "fault_mailbox.h"

#ifdef IB_CFG_CHANNEL
#define IC_SETS 64u  // 4 KiB, 2 ways, 32-byte lines
#else
#define IC_SETS 256u  // 32 KiB, 4 ways, 32-byte lines
#endif
#define ROUNDS 3u

static inline uint32_t read_mcycle(void) {
  uint32_t c;
  __asm__ volatile("csrr %0, mcycle" : "=r"(c));
  return c;
}

int main(void) {
  for (uint32_t k = 0; k < ROUNDS; k++) {
    uint32_t start = read_mcycle();
    store32(IB_IC_CMD, 1u);
    while ((load32(IB_CACHE_STATUS) & IB_CACHE_STATUS_RUNNING) != 0) {
    }
    uint32_t cycles = read_mcycle() - start;
    check(cycles >= IC_SETS, 0x100u + k);
  }
  return 0;
}
