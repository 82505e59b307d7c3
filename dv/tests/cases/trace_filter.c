// trace_filter.c: trace filter 0 across traps into a handler that it does not admit (run by
// ib_test_trace with the decoder's check that every start packet after the first follows a
// support packet that ended the stretch before it; doc/trace.rst, "Encoder"; the Efficient
// Trace specification sends a support packet whenever tracing ceases, loss of filter
// qualification included). Two sessions, each dumped into ib_tr_buf and decoded:
// (0) filter 0 on the address range of flt_loop (M-mode): li s2, 4, then four rounds of
//     addi; addi; ecall; addi; addi; bnez (32-bit instructions); the ecall's handler (the
//     start-up code's trap entry and the hook) is outside the range and its mret returns into
//     it. Each round is a stretch from a start packet to a support packet (qualification
//     ended), the ecall reported as a trap, never followed as if it retired;
// (1) filter 0 on privilege, U-mode only: a U-mode loop of four rounds with an ecall each
//     (entered with mret; PMP region 0 lets U-mode fetch from ITCM), whose traps go to the
//     M-mode hook and return to U-mode; a fifth ecall returns to M-mode.
#include <stdint.h>

#include "ib_drv.h"
#include "ib_trace.h"

#define SESSIONS 2u
#define BUF_WORDS (IB_TRACE_BUF_BYTES / 4u)
#define ROUNDS 4u
#define MSTATUS_MPP (3u << 11)
#define PMP_NAPOT_RX 0x1Du  // A = NAPOT, X, R
#define CAUSE_ECALL_U 8u
#define CAUSE_ECALL_M 11u

uint32_t ib_tr_buf[SESSIONS * BUF_WORDS];
volatile uint32_t ib_tr_words[SESSIONS];
volatile uint32_t ib_tr_wp[SESSIONS];

static volatile uint32_t m_ecalls;
static volatile uint32_t u_ecalls;
static volatile uint32_t user_resume;  // M-mode address after the U-mode loop's last ecall
static volatile uint32_t other_traps;

extern char flt_lo[];
extern char flt_hi[];

static uint32_t trap_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  (void)mtval;
  if (mcause == CAUSE_ECALL_M) {
    m_ecalls++;
    return mepc + 4u;
  }
  if (mcause == CAUSE_ECALL_U) {
    if (++u_ecalls <= ROUNDS) return mepc + 4u;  // back to U-mode (MPP is U)
    __asm__ volatile("csrs mstatus, %0" ::"r"(MSTATUS_MPP));
    return user_resume;
  }
  other_traps++;
  return mepc + ib_instr_length(mepc);
}

// The filtered code: flt_lo up to the last halfword before flt_hi.
__attribute__((noinline)) static void flt_loop(void) {
  __asm__ volatile(
      "  .option push\n"
      "  .option norvc\n"
      "  .globl flt_lo\n"
      "flt_lo:\n"
      "  li s2, %0\n"
      "1:\n"
      "  addi s3, s3, 1\n"
      "  addi s3, s3, 2\n"
      "  ecall\n"
      "  addi s3, s3, 3\n"
      "  addi s2, s2, -1\n"
      "  bnez s2, 1b\n"
      "  .globl flt_hi\n"
      "flt_hi:\n"
      "  nop\n"
      "  .option pop\n"
      :
      : "i"(ROUNDS)
      : "s2", "s3", "memory");
}

// A U-mode loop of ROUNDS rounds with an ecall each, entered with mret; its last ecall comes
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
      "  li t1, %2\n"
      "3:\n"
      "  addi t2, t1, 1\n"
      "  addi t2, t2, 2\n"
      "  ecall\n"
      "  addi t2, t2, 3\n"
      "  addi t1, t1, -1\n"
      "  bnez t1, 3b\n"
      "  ecall\n"
      "1:\n"
      : "=m"(user_resume)
      : "i"(MSTATUS_MPP), "i"(ROUNDS)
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

  // (0)
  *ib_trace_reg(IB_TRACE_FILTER0_ADDR_LOW) = (uint32_t)(uintptr_t)flt_lo;
  *ib_trace_reg(IB_TRACE_FILTER0_ADDR_HIGH) = (uint32_t)(uintptr_t)flt_hi - 2u;
  *ib_trace_reg(IB_TRACE_FILTER0_CONTROL) = IB_TRACE_FILTER_ENABLE | IB_TRACE_FILTER_MATCH_ADDR;
  *ib_trace_reg(IB_TRACE_TE_INST_FILTERS) = 1u;
  ib_trace_start(0, 4);
  flt_loop();
  if (session_end(0) != 0) return 10;
  if (m_ecalls != ROUNDS) return 11;
  if (ib_tr_words[0] == 0 || (ib_tr_wp[0] & 1u) != 0) return 12;

  // (1)
  const uint32_t itcm_napot = (IB_ITCM_BASE | (IB_ITCM_BYTES / 2u - 1u)) >> 2;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(itcm_napot));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(PMP_NAPOT_RX));
  *ib_trace_reg(IB_TRACE_FILTER0_CONTROL) =
      IB_TRACE_FILTER_ENABLE | IB_TRACE_FILTER_MATCH_PRIV | IB_TRACE_FILTER_PRIV(0);
  ib_trace_start(0, 4);
  run_user();
  if (session_end(1) != 0) return 13;
  *ib_trace_reg(IB_TRACE_TE_INST_FILTERS) = 0;
  if (u_ecalls != ROUNDS + 1u) return 14;
  if (ib_tr_words[1] == 0 || (ib_tr_wp[1] & 1u) != 0) return 15;
  if (other_traps != 0) return 16;
  return 0;
}
