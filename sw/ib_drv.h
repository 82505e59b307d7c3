// ib_drv.h: a small bare-metal driver for the Ibadan-CPU core complex.
//
// Console output through the peripheral window's console register, the cycle and
// instructions-retired counters, the trap-handler hook called by the start-up code
// (sw/crt0.S), the end-of-test call, and the measurement-window markers that the test bench
// reads to time a kernel.
#ifndef IB_DRV_H
#define IB_DRV_H

#include <stdint.h>

#include "ib_regs.h"

// Trap hook: called by the start-up code's trap entry with mcause, mepc and mtval (for the NMI,
// which enters there with mnstatus.NMIE = 0: mncause, mnepc and 0); returns the address to
// resume at (mepc, or mnepc for the NMI). With no hook installed an exception ends the test
// with IB_EXIT_TRAP_BASE + mcause (sw/include/ib_regs.h).
typedef uint32_t (*ib_trap_hook_t)(uint32_t mcause, uint32_t mepc, uint32_t mtval);

extern volatile ib_trap_hook_t ib_trap_hook;
extern volatile uint64_t tohost;

void ib_set_trap_hook(ib_trap_hook_t hook);

// Console.
void ib_putchar(char c);
void ib_puts(const char *s);
void ib_puthex(uint32_t value);

// Counters (64-bit reads, high word read twice so that a carry between the halves is seen).
uint64_t ib_read_cycle(void);
uint64_t ib_read_instret(void);

static inline uint32_t ib_read_cycle32(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mcycle" : "=r"(value));
  return value;
}

static inline uint32_t ib_read_instret32(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, minstret" : "=r"(value));
  return value;
}

// Length in bytes of the instruction at addr (2 for a compressed instruction, else 4).
uint32_t ib_instr_length(uint32_t addr);

// Measurement window: ib_bench_begin() marks its start; ib_bench_end() marks its end and reports
// the mcycle and minstret deltas to the test bench (IB_BENCH_CYCLES, IB_BENCH_INSTRET).
void ib_bench_begin(void);
void ib_bench_end(void);

// Interrupt controller (doc/irq.rst). Sources are 0..IrqSources-1; a handler entered through
// the controller runs with mstatus.MIE set and returns with mret, which pops the controller's
// nesting stack. ib_irq_setup programs one source (trigger, priority, handler address) without
// enabling it.
void ib_irq_setup(uint32_t source, int edge, uint32_t priority, void (*handler)(void));
void ib_irq_enable(uint32_t source);
void ib_irq_disable(uint32_t source);
void ib_irq_set_pending(uint32_t source);
void ib_irq_clear_pending(uint32_t source);
void ib_irq_set_threshold(uint32_t threshold);
// ME and HIE of MER; with hardware = 0 the controller is polled (no entries).
void ib_irq_master_enable(int enable, int hardware);
// The source in service, or -1 when no handler is in service, -2 when the machine timer's and
// -3 when the machine software interrupt's handler is the one in service.
int32_t ib_irq_current(void);
// Levels of the machine timer and software interrupts in the controller's ranking (CPRIO; 0:
// never taken), and the instructions a handler entered from U-mode retires before any other
// interrupt enters (UGUARD: its stack switch, doc/irq.rst).
void ib_irq_set_core_levels(uint32_t timer_level, uint32_t soft_level);
void ib_irq_set_user_guard(uint32_t instructions);

// Machine timer: 64-bit mtime (read high, low, high), mtimecmp (written so that no spurious
// compare happens between the halves), msip.
uint64_t ib_timer_read(void);
void ib_timer_set_compare(uint64_t compare);
void ib_timer_set_soft(int pending);

// Ends the test with code (0 = pass); never returns.
void ib_exit(uint32_t code) __attribute__((noreturn));

#endif  // IB_DRV_H
