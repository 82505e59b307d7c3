// ib_trace.h: registers of the instruction trace encoder and its trace buffer (system-register
// block 4, doc/registers.rst "Trace", doc/trace.rst), in the layout of the RISC-V trace
// control interface, and a small driver: start, stop and dump.
#ifndef IB_TRACE_H
#define IB_TRACE_H

#include <stdint.h>

#include "ib_regs.h"

#define IB_TRACE_BASE (IB_SYSREG_BASE + 0x4000)

// Encoder (offsets from IB_TRACE_BASE)
#define IB_TRACE_TE_CONTROL 0x000
#define IB_TRACE_TE_IMPL 0x004
#define IB_TRACE_TE_INST_FEATURES 0x008
#define IB_TRACE_TE_INST_FILTERS 0x00C
#define IB_TRACE_TE_DROP_COUNT 0x0F0    // packets dropped (write: clear)
#define IB_TRACE_FILTER0_CONTROL 0x400
#define IB_TRACE_FILTER0_ADDR_LOW 0x408
#define IB_TRACE_FILTER0_ADDR_HIGH 0x410
// RAM sink
#define IB_TRACE_RAM_CONTROL 0x800
#define IB_TRACE_RAM_IMPL 0x804
#define IB_TRACE_RAM_START_LOW 0x810
#define IB_TRACE_RAM_START_HIGH 0x814
#define IB_TRACE_RAM_LIMIT_LOW 0x818
#define IB_TRACE_RAM_LIMIT_HIGH 0x81C
#define IB_TRACE_RAM_WP_LOW 0x820       // bit 0: trRamWrap
#define IB_TRACE_RAM_WP_HIGH 0x824
#define IB_TRACE_RAM_RP_LOW 0x828
#define IB_TRACE_RAM_RP_HIGH 0x82C
#define IB_TRACE_RAM_DATA 0x840         // read: the word at RP, RP advances

// trTeControl fields
#define IB_TRACE_TE_ACTIVE (1u << 0)
#define IB_TRACE_TE_ENABLE (1u << 1)
#define IB_TRACE_TE_INST_TRACING (1u << 2)
#define IB_TRACE_TE_EMPTY (1u << 3)        // read-only: no packet in flight
#define IB_TRACE_TE_INST_MODE_BRANCH (3u << 4)
#define IB_TRACE_TE_OVERFLOW (1u << 12)    // packets dropped; write 1 to clear
#define IB_TRACE_TE_SYNC_MODE_OFF (0u << 16)
#define IB_TRACE_TE_SYNC_MODE_PACKETS (1u << 16)
#define IB_TRACE_TE_SYNC_MAX(n) ((uint32_t)(n) << 20)  // a sync every 2**(n+4) packets
// trRamControl fields
#define IB_TRACE_RAM_ACTIVE (1u << 0)
#define IB_TRACE_RAM_ENABLE (1u << 1)
#define IB_TRACE_RAM_EMPTY (1u << 3)
#define IB_TRACE_RAM_STOP_ON_WRAP (1u << 8)
// Filter 0 control fields
#define IB_TRACE_FILTER_ENABLE (1u << 0)
#define IB_TRACE_FILTER_MATCH_PRIV (1u << 1)
#define IB_TRACE_FILTER_MATCH_ADDR (1u << 2)
#define IB_TRACE_FILTER_PRIV(p) (1u << (8 + (p)))  // admit privilege p (0 U, 3 M)

#if defined(IB_CFG_CHANNEL)
#define IB_TRACE_BUF_BYTES 1024u
#else
#define IB_TRACE_BUF_BYTES 4096u
#endif

static inline volatile uint32_t *ib_trace_reg(uint32_t offset) {
  return (volatile uint32_t *)(uintptr_t)(IB_TRACE_BASE + offset);
}

// Starts branch trace into the whole buffer: circular, or stopping when full with
// stop_on_wrap; a sync packet every 2**(sync_max+4) packets.
static inline void ib_trace_start(int stop_on_wrap, uint32_t sync_max) {
  *ib_trace_reg(IB_TRACE_RAM_START_LOW) = 0;
  *ib_trace_reg(IB_TRACE_RAM_LIMIT_LOW) = IB_TRACE_BUF_BYTES;
  *ib_trace_reg(IB_TRACE_RAM_WP_LOW) = 0;
  *ib_trace_reg(IB_TRACE_RAM_RP_LOW) = 0;
  *ib_trace_reg(IB_TRACE_TE_DROP_COUNT) = 0;
  *ib_trace_reg(IB_TRACE_RAM_CONTROL) =
      IB_TRACE_RAM_ACTIVE | IB_TRACE_RAM_ENABLE | (stop_on_wrap ? IB_TRACE_RAM_STOP_ON_WRAP : 0);
  *ib_trace_reg(IB_TRACE_TE_CONTROL) =
      IB_TRACE_TE_ACTIVE | IB_TRACE_TE_ENABLE | IB_TRACE_TE_INST_TRACING |
      IB_TRACE_TE_INST_MODE_BRANCH | IB_TRACE_TE_OVERFLOW | IB_TRACE_TE_SYNC_MODE_PACKETS |
      IB_TRACE_TE_SYNC_MAX(sync_max);
}

// Stops tracing and waits until the last packet is in the buffer. Returns 0, or -1 when the
// encoder does not drain within the bound.
static inline int ib_trace_stop(void) {
  uint32_t ctl = *ib_trace_reg(IB_TRACE_TE_CONTROL);
  *ib_trace_reg(IB_TRACE_TE_CONTROL) = ctl & ~(IB_TRACE_TE_ENABLE | IB_TRACE_TE_OVERFLOW);
  for (uint32_t i = 0; i < 1000; i++) {
    if (*ib_trace_reg(IB_TRACE_TE_CONTROL) & IB_TRACE_TE_EMPTY) return 0;
  }
  return -1;
}

// Copies the buffer, oldest word first, into dst (at most max_words words); returns the number
// of words copied. After a wrap the oldest word is the one at the write pointer.
static inline uint32_t ib_trace_dump(uint32_t *dst, uint32_t max_words) {
  uint32_t start = *ib_trace_reg(IB_TRACE_RAM_START_LOW);
  uint32_t limit = *ib_trace_reg(IB_TRACE_RAM_LIMIT_LOW);
  uint32_t wp = *ib_trace_reg(IB_TRACE_RAM_WP_LOW);
  uint32_t first = (wp & 1u) ? (wp & ~3u) : start;
  uint32_t words = (wp & 1u) ? (limit - start) / 4u : ((wp & ~3u) - start) / 4u;
  if (words > max_words) words = max_words;
  *ib_trace_reg(IB_TRACE_RAM_RP_LOW) = first;
  for (uint32_t i = 0; i < words; i++) dst[i] = *ib_trace_reg(IB_TRACE_RAM_DATA);
  return words;
}

#endif  // IB_TRACE_H
