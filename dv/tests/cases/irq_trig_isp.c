// irq_trig_isp.c: a pending bit set by ISP survives changes of the source's trigger mode
// (doc/irq.rst, "Sources": the controller records whether the pending bit was set by ISP, the
// record is cleared with the pending bit; changing TRIG[i] does not change ip[i]; a level
// source's pending bit is cleared by a low line only when software did not set it). Source 0,
// its line irq_i[0] held low by the test bench and its enable off (nothing is taken):
// (1) level (the reset mode): ISP0 = 1, then TRIG0 = 1 (edge), then TRIG0 = 0 (level): IPR0
//     bit 0 reads 1 after each write and some cycles later; IAR0 = 1 clears it;
// (2) edge: ISP0 = 1, then TRIG0 = 0 (level): IPR0 bit 0 still reads 1; IAR0 clears it.
// A failed check ends the program with its code.
#include <stdint.h>

#include "ib_drv.h"
#include "ib_regs.h"

#define SRC0 1u

static inline uint32_t rd(uint32_t addr) { return *(volatile uint32_t *)(uintptr_t)addr; }
static inline void wr(uint32_t addr, uint32_t v) { *(volatile uint32_t *)(uintptr_t)addr = v; }

// IPR0 bit 0 must read want now and after about 20 cycles (the rules of the next cycles).
static uint32_t pending_is(uint32_t want) {
  if ((rd(IB_IRQC_IPR(0)) & SRC0) != want) return 1;
  uint32_t start = ib_read_cycle32();
  while (ib_read_cycle32() - start < 20u) {
  }
  return (rd(IB_IRQC_IPR(0)) & SRC0) != want;
}

int main(void) {
  wr(IB_IRQC_CIE(0), SRC0);
  if ((rd(IB_IRQC_TRIG(0)) & SRC0) != 0) return 0x10;  // level at reset
  if ((rd(IB_IRQC_ISR(0)) & SRC0) != 0) return 0x11;   // the line is low
  if (pending_is(0)) return 0x12;

  // (1) set while level
  wr(IB_IRQC_ISP(0), SRC0);
  if (pending_is(SRC0)) return 0x20;
  wr(IB_IRQC_TRIG(0), SRC0);
  if (pending_is(SRC0)) return 0x21;
  wr(IB_IRQC_TRIG(0), 0);
  if (pending_is(SRC0)) return 0x22;
  wr(IB_IRQC_IAR(0), SRC0);
  if (pending_is(0)) return 0x23;

  // (2) set while edge
  wr(IB_IRQC_TRIG(0), SRC0);
  wr(IB_IRQC_ISP(0), SRC0);
  if (pending_is(SRC0)) return 0x30;
  wr(IB_IRQC_TRIG(0), 0);
  if (pending_is(SRC0)) return 0x31;
  wr(IB_IRQC_IAR(0), SRC0);
  if (pending_is(0)) return 0x32;
  return 0;
}
