// trace_basic.c: the instruction trace encoder and trace buffer through their registers (run
// by ib_test_trace, doc/trace.rst). Three trace sessions, each dumped into ib_tr_buf with the
// driver's dump routine (sw/include/ib_trace.h) and decoded by the test bench:
// (0) every instruction type: taken and not-taken branches (32-bit and compressed), direct
//     calls and returns, indirect calls through a table, a loop long enough to fill the branch
//     map, an ecall, a load access fault (tval), the machine-timer interrupt taken in a loop,
//     each trap returning with mret; circular buffer, no wrap (checked);
// (1) a workload several times the buffer's size in circular mode: the buffer wraps (checked),
//     resynchronization every 2**(2+4) packets;
// (2) packet loss: the sink disabled while the encoder runs, so that its FIFO fills; the drop
//     counter and the overflow flag must be set; then the sink again, and the encoder's support
//     packet (trace lost) and a new start packet;
// (3) filter 0 on an address range (leaf_mix and leaf_sel): each call traced from a start
//     packet to its return, which is followed by a support packet (qualification ended);
// (4) privilege changes: mret into a U-mode loop (PMP region 0 lets U-mode fetch from ITCM),
//     which ends with ecall from U-mode; the hook returns to M-mode.
#include <stdint.h>

#include "ib_drv.h"
#include "ib_trace.h"

#define SESSIONS 5u
#define BUF_WORDS (IB_TRACE_BUF_BYTES / 4u)
#define UNMAPPED 0x30000000u

uint32_t ib_tr_buf[SESSIONS * BUF_WORDS];
volatile uint32_t ib_tr_words[SESSIONS];
volatile uint32_t ib_tr_wp[SESSIONS];

static volatile uint32_t traps;
static volatile uint32_t timer_irqs;
static volatile uint32_t sink;
static volatile uint32_t user_resume;  // M-mode address after the U-mode loop's ecall
static volatile uint32_t user_ecalls;

#define MSTATUS_MPP (3u << 11)
#define PMP_NAPOT_RX 0x1Du  // A = NAPOT, X, R

static uint32_t trap_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  (void)mtval;
  if (mcause == 8u) {  // ecall from U-mode: back to M-mode after the U-mode loop
    __asm__ volatile("csrs mstatus, %0" ::"r"(MSTATUS_MPP));
    user_ecalls++;
    return user_resume;
  }
  if (mcause == (IB_MCAUSE_INTERRUPT | 7u)) {
    ib_timer_set_compare(~0ull);
    timer_irqs++;
    return mepc;
  }
  traps++;
  return mepc + ib_instr_length(mepc);
}

__attribute__((noinline)) static uint32_t leaf_add(uint32_t a, uint32_t b) {
  return a + b;
}

__attribute__((noinline)) static uint32_t leaf_mix(uint32_t a, uint32_t b) {
  return (a ^ (b << 3)) + 7u;
}

__attribute__((noinline)) static uint32_t leaf_sel(uint32_t a, uint32_t b) {
  return (a & 1u) ? a - b : b - a;
}

typedef uint32_t (*leaf_t)(uint32_t, uint32_t);
static leaf_t const volatile leaves[3] = {leaf_add, leaf_mix, leaf_sel};

// Branches both ways, calls and indirect calls; n rounds.
__attribute__((noinline)) static uint32_t workload(uint32_t n) {
  uint32_t acc = 1u;
  for (uint32_t i = 0; i < n; i++) {
    if (i & 1u) {
      acc = leaf_add(acc, i);
    } else if (i % 3u == 0) {
      acc = leaf_mix(acc, i);
    }
    if (acc == 0) acc = 5u;
    acc = leaves[i % 3u](acc, i);
  }
  return acc;
}

// A loop of 40 not-taken branches and its backward branch: the branch map fills.
__attribute__((noinline)) static uint32_t branch_run(uint32_t seed) {
  uint32_t acc = seed;
  for (uint32_t i = 0; i < 40u; i++) {
    __asm__ volatile("bltz %0, 1f\n\taddi %0, %0, 3\n1:" : "+r"(acc));
  }
  return acc;
}

// Runs a U-mode loop of 24 rounds with a branch each way, entered with mret; its ecall comes
// back to label 1 in M-mode. The loop uses t1 and t2 only.
static void run_user(void) {
  __asm__ volatile(
      "  la t0, 1f\n"
      "  sw t0, %0\n"
      "  la t0, 2f\n"
      "  csrw mepc, t0\n"
      "  li t0, %1\n"
      "  csrc mstatus, t0\n"
      "  mret\n"
      "2:\n"
      "  li t1, 24\n"
      "3:\n"
      "  addi t1, t1, -1\n"
      "  andi t2, t1, 1\n"
      "  beqz t2, 4f\n"
      "  addi t2, t2, 5\n"
      "4:\n"
      "  bnez t1, 3b\n"
      "  ecall\n"
      "1:\n"
      : "=m"(user_resume)
      : "i"(MSTATUS_MPP)
      : "t0", "t1", "t2", "memory");
}

static int session_end(uint32_t k) {
  if (ib_trace_stop() != 0) return 1;
  ib_tr_wp[k] = *ib_trace_reg(IB_TRACE_RAM_WP_LOW);
  ib_tr_words[k] = ib_trace_dump(&ib_tr_buf[k * BUF_WORDS], BUF_WORDS);
  return 0;
}

int main(void) {
  ib_set_trap_hook(trap_hook);
  __asm__ volatile("csrsi 0x744, 8");  // mnstatus.NMIE: interrupts can be taken
  if ((*ib_trace_reg(IB_TRACE_TE_CONTROL) & IB_TRACE_TE_EMPTY) == 0) return 10;
  if (*ib_trace_reg(IB_TRACE_RAM_LIMIT_LOW) != IB_TRACE_BUF_BYTES) return 11;

  // (0)
  ib_trace_start(0, 4);
  sink = workload(12);
  sink = branch_run(sink);
  __asm__ volatile("ecall");
  sink = *(volatile uint32_t *)(uintptr_t)UNMAPPED;
  if (traps != 2u) return 12;
  ib_timer_set_compare(ib_timer_read() + 40u);
  __asm__ volatile("csrs mie, %0" ::"r"(IB_MIE_MTIE));
  __asm__ volatile("csrs mstatus, %0" ::"r"(IB_MSTATUS_MIE));
  for (uint32_t i = 0; i < 2000u && timer_irqs == 0; i++) sink = leaf_add(sink, i);
  __asm__ volatile("csrc mstatus, %0" ::"r"(IB_MSTATUS_MIE));
  if (timer_irqs != 1u) return 13;
  sink = workload(6);
  if (session_end(0) != 0) return 14;
  if (ib_tr_wp[0] & 1u) return 15;  // no wrap in session 0
  if (ib_tr_words[0] < 8u) return 16;

  // (1)
  ib_trace_start(0, 2);
  for (uint32_t r = 0; r < 24u; r++) sink = workload(40);
  if (session_end(1) != 0) return 17;
  if ((ib_tr_wp[1] & 1u) == 0) return 18;  // wrapped

  // (2)
  ib_trace_start(0, 4);
  sink = workload(4);
  *ib_trace_reg(IB_TRACE_RAM_CONTROL) = IB_TRACE_RAM_ACTIVE;  // the sink takes nothing
  sink = workload(30);
  if (*ib_trace_reg(IB_TRACE_TE_DROP_COUNT) == 0) return 19;
  if ((*ib_trace_reg(IB_TRACE_TE_CONTROL) & IB_TRACE_TE_OVERFLOW) == 0) return 20;
  *ib_trace_reg(IB_TRACE_RAM_CONTROL) = IB_TRACE_RAM_ACTIVE | IB_TRACE_RAM_ENABLE;
  sink = workload(8);
  if (session_end(2) != 0) return 21;

  // (3)
  const uint32_t lo = (uint32_t)(uintptr_t)leaf_mix;
  const uint32_t hi = (uint32_t)(uintptr_t)workload - 2u;  // leaf_sel's last halfword
  if (!(lo < (uint32_t)(uintptr_t)leaf_sel && (uint32_t)(uintptr_t)leaf_sel < hi)) return 22;
  *ib_trace_reg(IB_TRACE_FILTER0_ADDR_LOW) = lo;
  *ib_trace_reg(IB_TRACE_FILTER0_ADDR_HIGH) = hi;
  *ib_trace_reg(IB_TRACE_FILTER0_CONTROL) = IB_TRACE_FILTER_ENABLE | IB_TRACE_FILTER_MATCH_ADDR;
  *ib_trace_reg(IB_TRACE_TE_INST_FILTERS) = 1u;
  ib_trace_start(0, 4);
  sink = workload(9);
  if (session_end(3) != 0) return 23;
  *ib_trace_reg(IB_TRACE_TE_INST_FILTERS) = 0;

  // (4)
  const uint32_t itcm_napot = (IB_ITCM_BASE | (IB_ITCM_BYTES / 2u - 1u)) >> 2;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(itcm_napot));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(PMP_NAPOT_RX));
  ib_trace_start(0, 4);
  sink = workload(3);
  run_user();
  sink = workload(3);
  if (session_end(4) != 0) return 24;
  if (user_ecalls != 1u) return 25;
  return 0;
}
