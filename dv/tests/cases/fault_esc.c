// fault_esc.c: an NMI that software does not acknowledge escalates (ib_test_bus_fault;
// doc/fault.rst, escalation). The safe state of fatal events is masked (SAFE_EN = 0) so that
// only the escalation can set it; the escalation timer is on with a 2,000-cycle limit and the
// reset request enabled. A fatal event (a lost read-modify-write store) raises the fault NMI;
// the handler does not acknowledge it but polls STATUS until the safe state comes, records
// STATUS and RST_REQ, then acknowledges and returns. The safe state, the reset request and its
// cause ESC_TIMEOUT must have come, the escalation no earlier than its limit.
#include "fault_rec.h"

#define ESC_LIMIT 2000u
#define POLLS 20000u

static volatile uint32_t dword = 0x81818181u;
static volatile uint32_t esc_status;
static volatile uint32_t esc_rst_req;
static volatile uint32_t esc_cycles;
static volatile uint32_t esc_nmis;

void esc_nmi_handler(void) {
  uint32_t start = ib_read_cycle32();
  uint32_t s = 0;
  for (uint32_t n = 0; n < POLLS; n++) {
    s = fr(IB_FAULT_STATUS);
    if (s & IB_FAULT_STATUS_SAFE) break;
  }
  esc_cycles = ib_read_cycle32() - start;
  esc_status = s;
  esc_rst_req = fr(IB_FAULT_RST_REQ);
  esc_nmis++;
  fw(IB_FAULT_NMI_ACK, IB_FAULT_NMI_ACK_ACK);
}

// Trap entry: an exception goes to the start-up code's entry; the NMI (mnstatus.NMIE = 0) calls
// esc_nmi_handler with the caller-saved registers saved, then returns with mnret.
void esc_trap_entry(void);
__asm__(
    ".text\n"
    ".align 2\n"
    ".globl esc_trap_entry\n"
    "esc_trap_entry:\n"
    "  addi sp, sp, -64\n"
    "  sw t0, 0(sp)\n"
    "  csrr t0, 0x744\n"
    "  andi t0, t0, 8\n"
    "  beqz t0, 1f\n"
    "  lw t0, 0(sp)\n"
    "  addi sp, sp, 64\n"
    "  j ib_trap_entry\n"
    "1:\n"
    "  sw ra, 4(sp)\n"
    "  sw t1, 8(sp)\n"
    "  sw t2, 12(sp)\n"
    "  sw a0, 16(sp)\n"
    "  sw a1, 20(sp)\n"
    "  sw a2, 24(sp)\n"
    "  sw a3, 28(sp)\n"
    "  sw a4, 32(sp)\n"
    "  sw a5, 36(sp)\n"
    "  sw a6, 40(sp)\n"
    "  sw a7, 44(sp)\n"
    "  sw t3, 48(sp)\n"
    "  sw t4, 52(sp)\n"
    "  sw t5, 56(sp)\n"
    "  sw t6, 60(sp)\n"
    "  call esc_nmi_handler\n"
    "  lw ra, 4(sp)\n"
    "  lw t1, 8(sp)\n"
    "  lw t2, 12(sp)\n"
    "  lw a0, 16(sp)\n"
    "  lw a1, 20(sp)\n"
    "  lw a2, 24(sp)\n"
    "  lw a3, 28(sp)\n"
    "  lw a4, 32(sp)\n"
    "  lw a5, 36(sp)\n"
    "  lw a6, 40(sp)\n"
    "  lw a7, 44(sp)\n"
    "  lw t3, 48(sp)\n"
    "  lw t4, 52(sp)\n"
    "  lw t5, 56(sp)\n"
    "  lw t6, 60(sp)\n"
    "  lw t0, 0(sp)\n"
    "  addi sp, sp, 64\n"
    "  .word 0x70200073\n");

int main(void) {
  ib_set_trap_hook(0);
  __asm__ volatile("csrw mtvec, %0" : : "r"(esc_trap_entry));
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_SAFE_EN, 0);
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL);
  fw(IB_FAULT_ESC_TIMEOUT, ESC_LIMIT);
  fw(IB_FAULT_ESC_CTRL, IB_FAULT_ESC_TMR_EN | IB_FAULT_ESC_RST_EN);
  mb_call(MB_OP_NMI_EXPECT, 1, 0, 0);
  (void)lost_byte_store((uint32_t)(uintptr_t)&dword);
  spin(ESC_LIMIT + 4000u);
  expect_eq(esc_nmis, 1, 0x100);
  expect_eq(esc_status & IB_FAULT_STATUS_SAFE, IB_FAULT_STATUS_SAFE, 0x101);
  expect_eq(esc_status & IB_FAULT_STATUS_RST_REQ, IB_FAULT_STATUS_RST_REQ, 0x102);
  expect_eq(esc_rst_req & (IB_FAULT_RST_REQ_REQ | IB_FAULT_RST_CAUSE_MASK),
            IB_FAULT_RST_REQ_REQ | IB_FAULT_RST_CAUSE_ESC_TIMEOUT, 0x103);
  check(esc_cycles + 100u >= ESC_LIMIT, 0x104);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_NMI_PENDING, 0, 0x105);
  return 0;
}
