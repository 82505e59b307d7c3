// ib_drv.c: console, counters, trap hook, measurement window and end of test
// (sw/ib_drv.h).
#include "ib_drv.h"

#define IB_REG32(addr) (*(volatile uint32_t *)(uintptr_t)(addr))

void ib_set_trap_hook(ib_trap_hook_t hook) { ib_trap_hook = hook; }

void ib_putchar(char c) { IB_REG32(IB_CONSOLE) = (uint8_t)c; }

void ib_puts(const char *s) {
  while (*s != '\0') {
    ib_putchar(*s++);
  }
}

void ib_puthex(uint32_t value) {
  static const char digits[] = "0123456789abcdef";
  for (int shift = 28; shift >= 0; shift -= 4) {
    ib_putchar(digits[(value >> shift) & 0xf]);
  }
}

uint64_t ib_read_cycle(void) {
  uint32_t hi;
  uint32_t lo;
  uint32_t hi2;
  do {
    __asm__ volatile("csrr %0, mcycleh" : "=r"(hi));
    __asm__ volatile("csrr %0, mcycle" : "=r"(lo));
    __asm__ volatile("csrr %0, mcycleh" : "=r"(hi2));
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

uint64_t ib_read_instret(void) {
  uint32_t hi;
  uint32_t lo;
  uint32_t hi2;
  do {
    __asm__ volatile("csrr %0, minstreth" : "=r"(hi));
    __asm__ volatile("csrr %0, minstret" : "=r"(lo));
    __asm__ volatile("csrr %0, minstreth" : "=r"(hi2));
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

uint32_t ib_instr_length(uint32_t addr) {
  uint16_t low = *(volatile uint16_t *)(uintptr_t)addr;
  return ((low & 3) == 3) ? 4 : 2;
}

static uint32_t bench_cycle_start;
static uint32_t bench_instret_start;

void ib_bench_begin(void) {
  IB_REG32(IB_BENCH_CTRL) = IB_BENCH_START;
  bench_cycle_start = ib_read_cycle32();
  bench_instret_start = ib_read_instret32();
}

void ib_bench_end(void) {
  uint32_t cycles = ib_read_cycle32() - bench_cycle_start;
  uint32_t instret = ib_read_instret32() - bench_instret_start;
  IB_REG32(IB_BENCH_CTRL) = IB_BENCH_STOP;
  IB_REG32(IB_BENCH_CYCLES) = cycles;
  IB_REG32(IB_BENCH_INSTRET) = instret;
}

void ib_exit(uint32_t code) {
  volatile uint32_t *word = (volatile uint32_t *)&tohost;
  word[1] = 0;
  word[0] = (code << 1) | 1;
  for (;;) {
  }
}
