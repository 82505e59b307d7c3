// dcache_evict.h: the D-cache geometry of the configuration (doc/architecture.rst) and the
// eviction of a line by loads of conflicting lines, for the C programs that test write-backs.
#ifndef DCACHE_EVICT_H
#define DCACHE_EVICT_H

#include <stdint.h>

#ifdef IB_CFG_CHANNEL
#define DC_WAYS 2u
#define DC_SET_STRIDE 0x800u  // 4 KiB, 2 ways
#else
#define DC_WAYS 4u
#define DC_SET_STRIDE 0x2000u  // 32 KiB, 4 ways
#endif

// Loads twice as many other lines of the set of line as it has ways: line is evicted.
static inline void evict_line(uint32_t line) {
  for (uint32_t k = 1; k <= 2 * DC_WAYS; k++) {
    (void)*(volatile uint32_t *)(uintptr_t)(line + k * DC_SET_STRIDE);
  }
}

#endif  // DCACHE_EVICT_H
