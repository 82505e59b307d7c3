// ib_irq_drv.c: interrupt controller and machine timer calls of the driver (sw/ib_drv.h,
// doc/irq.rst). Linked after the program, so that adding these calls moves no program code.
#include "ib_drv.h"

#define IB_REG32(addr) (*(volatile uint32_t *)(uintptr_t)(addr))

// ------------------------------------------------------------------------------------------------
// Interrupt controller and machine timer
// ------------------------------------------------------------------------------------------------
static inline void ib_reg_write(uint32_t addr, uint32_t value) { IB_REG32(addr) = value; }

static inline uint32_t ib_reg_read(uint32_t addr) { return IB_REG32(addr); }

void ib_irq_setup(uint32_t source, int edge, uint32_t priority, void (*handler)(void)) {
  const uint32_t word = source / 32;
  const uint32_t bit = 1u << (source % 32);
  uint32_t trig = ib_reg_read(IB_IRQC_TRIG(word));
  trig = edge ? (trig | bit) : (trig & ~bit);
  ib_reg_write(IB_IRQC_TRIG(word), trig);
  uint32_t prio = ib_reg_read(IB_IRQC_PRIO(source));
  prio &= ~(0xfu << IB_IRQC_PRIO_SHIFT(source));
  prio |= (priority & 0xfu) << IB_IRQC_PRIO_SHIFT(source);
  ib_reg_write(IB_IRQC_PRIO(source), prio);
  ib_reg_write(IB_IRQC_VEC(source), (uint32_t)(uintptr_t)handler);
}

void ib_irq_enable(uint32_t source) { ib_reg_write(IB_IRQC_SIE(source / 32), 1u << (source % 32)); }

void ib_irq_disable(uint32_t source) {
  ib_reg_write(IB_IRQC_CIE(source / 32), 1u << (source % 32));
}

void ib_irq_set_pending(uint32_t source) {
  ib_reg_write(IB_IRQC_ISP(source / 32), 1u << (source % 32));
}

void ib_irq_clear_pending(uint32_t source) {
  ib_reg_write(IB_IRQC_IAR(source / 32), 1u << (source % 32));
}

void ib_irq_set_threshold(uint32_t threshold) { ib_reg_write(IB_IRQC_THRESH, threshold); }

void ib_irq_master_enable(int enable, int hardware) {
  ib_reg_write(IB_IRQC_MER, (enable ? IB_IRQC_MER_ME : 0u) | (hardware ? IB_IRQC_MER_HIE : 0u));
}

int32_t ib_irq_current(void) {
  const uint32_t ivr = ib_reg_read(IB_IRQC_IVR);
  if (ivr & IB_IRQC_IVR_NONE) return -1;
  if (ivr & IB_IRQC_IVR_KIND_TIMER) return -2;
  if (ivr & IB_IRQC_IVR_KIND_SOFT) return -3;
  return (int32_t)(ivr & 0x3fu);
}

void ib_irq_set_core_levels(uint32_t timer_level, uint32_t soft_level) {
  ib_reg_write(IB_IRQC_CPRIO, (timer_level << IB_IRQC_CPRIO_TIMER_SHIFT) |
                                  (soft_level << IB_IRQC_CPRIO_SOFT_SHIFT));
}

void ib_irq_set_user_guard(uint32_t instructions) { ib_reg_write(IB_IRQC_UGUARD, instructions); }

uint64_t ib_timer_read(void) {
  uint32_t hi;
  uint32_t lo;
  do {
    hi = ib_reg_read(IB_MTIMEH);
    lo = ib_reg_read(IB_MTIME);
  } while (ib_reg_read(IB_MTIMEH) != hi);
  return ((uint64_t)hi << 32) | lo;
}

void ib_timer_set_compare(uint64_t compare) {
  ib_reg_write(IB_MTIMECMP, 0xffffffffu);
  ib_reg_write(IB_MTIMECMPH, (uint32_t)(compare >> 32));
  ib_reg_write(IB_MTIMECMP, (uint32_t)compare);
}

void ib_timer_set_soft(int pending) { ib_reg_write(IB_MSIP, pending ? 1u : 0u); }
