// bus_order.c: posted uncached and device stores against later accesses, judged at the pins by
// the order monitor (ib_test_bus_fault +order_check; doc/dcache.rst, "Uncached and device
// paths"). Rounds of: a device store, then a peripheral write (a doorbell after a descriptor);
// an uncached store, then a peripheral read; an uncached store, fence iorw,iorw, an uncached
// store; a device store, fence iorw,iorw, a device load. Every load is checked by the model.
#include <stdint.h>

#include "ib_drv.h"
#include "ib_regs.h"

#define DEVICE_BASE 0x60000000u
#define UNCACHED_BASE 0xC0000000u

#define ROUNDS 20u
#define DEV_BUF (DEVICE_BASE + 0x800u)
#define UNC_BUF (UNCACHED_BASE + 0x800u)
#define DOORBELL (IB_SEQ_REG_BASE + 0x4u)

static volatile uint32_t sink;

static inline void store32(uint32_t addr, uint32_t v) { *(volatile uint32_t *)(uintptr_t)addr = v; }
static inline uint32_t load32(uint32_t addr) { return *(volatile uint32_t *)(uintptr_t)addr; }

static inline void fence_all(void) { __asm__ volatile("fence iorw, iorw" : : : "memory"); }

int main(void) {
  for (uint32_t r = 0; r < ROUNDS; r++) {
    uint32_t v = 0x1000u * r + 1u;
    store32(DEV_BUF + 4u * (r & 7u), v);
    store32(DOORBELL, v);
    store32(UNC_BUF + 4u * (r & 7u), v + 1u);
    sink = load32(DOORBELL);
    store32(UNC_BUF + 0x40u + 4u * (r & 7u), v + 2u);
    fence_all();
    store32(UNC_BUF + 0x80u + 4u * (r & 7u), v + 3u);
    store32(DEV_BUF + 0x40u, v + 4u);
    fence_all();
    sink = load32(DEV_BUF + 0x80u);
  }
  return 0;
}
