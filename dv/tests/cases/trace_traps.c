// trace_traps.c: back-to-back traps in the trace (run by ib_test_trace_nmi with
// +trace_nmi_cause=11; doc/trace.rst, "Encoder"; the Efficient Trace specification gives each
// trap its packet, with thaddr = 0 for a trap taken before the previous trap's handler retired
// an instruction or at the target of an uninferable discontinuity, so that a decoder places
// both). Two sessions, no filter, M-mode, each dumped into ib_tr_buf and decoded with every
// exception's EPC compared:
// (0) a jalr to an illegal instruction (csrrw x0, cycle, x0: a write of a read-only CSR), so
//     that the exception is taken at the target of an uninferable jump with nothing retired
//     between; the hook resumes after it;
// (1) an ecall; the bench raises nmi_i when the ecall's trap is on the retire port, so that
//     the NMI is entered at the exception handler's first instruction with nothing retired
//     between the two traps. The NMI's hook stops the trace (the decoder does not follow
//     mnret) and returns; the ecall's handler then runs and resumes after the ecall.
#include <stdint.h>

#include "ib_drv.h"
#include "ib_trace.h"

#define SESSIONS 2u
#define BUF_WORDS (IB_TRACE_BUF_BYTES / 4u)
#define CAUSE_ILLEGAL 2u
#define CAUSE_ECALL_M 11u
#define MCAUSE_NMI 0x80000000u

uint32_t ib_tr_buf[SESSIONS * BUF_WORDS];
volatile uint32_t ib_tr_words[SESSIONS];
volatile uint32_t ib_tr_wp[SESSIONS];

static volatile uint32_t illegals;
static volatile uint32_t ecalls;
static volatile uint32_t nmis;
static volatile uint32_t other_traps;
static volatile uint32_t sink;

static uint32_t trap_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  (void)mtval;
  if (mcause == MCAUSE_NMI) {
    nmis++;
    (void)ib_trace_stop();
    return mepc;
  }
  if (mcause == CAUSE_ILLEGAL) {
    illegals++;
    return mepc + 4u;
  }
  if (mcause == CAUSE_ECALL_M) {
    ecalls++;
    return mepc + 4u;
  }
  other_traps++;
  return mepc + ib_instr_length(mepc);
}

__attribute__((noinline)) static uint32_t work(uint32_t n) {
  uint32_t acc = 3u;
  for (uint32_t i = 0; i < n; i++) acc = (acc << 1) ^ i;
  return acc;
}

// An uninferable jump (jalr) whose target is an illegal instruction.
__attribute__((noinline)) static void jalr_to_illegal(void) {
  __asm__ volatile(
      "  la t0, 1f\n"
      "  jalr zero, 0(t0)\n"
      "  nop\n"
      "1:\n"
      "  .word 0xc0001073\n"  // csrrw x0, cycle, x0
      "  addi t1, t1, 1\n"
      :
      :
      : "t0", "t1", "memory");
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
  ib_trace_start(0, 4);
  sink = work(5);
  jalr_to_illegal();
  sink = work(5);
  if (session_end(0) != 0) return 10;
  if (illegals != 1u) return 11;

  // (1)
  ib_trace_start(0, 4);
  sink = work(5);
  __asm__ volatile("ecall" ::: "memory");
  sink = work(5);
  if (session_end(1) != 0) return 12;
  if (ecalls != 1u) return 13;
  if (nmis != 1u) return 14;
  if (other_traps != 0) return 15;
  if (ib_tr_words[0] == 0 || ib_tr_words[1] == 0) return 16;
  return 0;
}
