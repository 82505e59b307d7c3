// fault_nmi.h: resumable NMIs (Smrnmi) for the C programs run by ib_test_fault. The entry
// nmi_aware_entry, installed in mtvec by nmi_entry_install(), acknowledges an NMI (mnstatus.NMIE
// = 0 in its handler) in the fault collector (NMI_ACK), counts it in fault_nmi_count and returns
// with mnret; an exception goes on to the
// start-up code's trap entry and its hook (fault_hook of fault_mailbox.h).
#ifndef FAULT_NMI_H
#define FAULT_NMI_H

#include "fault_mailbox.h"

volatile uint32_t fault_nmi_count;

__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl nmi_aware_entry\n"
    "nmi_aware_entry:\n"
    "  addi sp, sp, -8\n"
    "  sw t0, 0(sp)\n"
    "  csrr t0, mnstatus\n"
    "  andi t0, t0, 8\n"
    "  bnez t0, 1f\n"
    "  sw t1, 4(sp)\n"
    "  li t0, 0x5000209C\n"  // the fault collector's NMI_ACK: lower fault_nmi
    "  li t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  lw t1, 0(t0)\n"  // read back: the level is low before mnret
    "  la t1, fault_nmi_count\n"
    "  lw t0, 0(t1)\n"
    "  addi t0, t0, 1\n"
    "  sw t0, 0(t1)\n"
    "  lw t1, 4(sp)\n"
    "  lw t0, 0(sp)\n"
    "  addi sp, sp, 8\n"
    "  .word 0x70200073\n"  // mnret
    "1:\n"
    "  lw t0, 0(sp)\n"
    "  addi sp, sp, 8\n"
    "  j ib_trap_entry\n");
extern void nmi_aware_entry(void);

static inline void nmi_entry_install(void) {
  __asm__ volatile("csrw mtvec, %0" ::"r"(nmi_aware_entry));
}

// Waits (bounded) until n NMIs were counted, then requires exactly n.
static inline void wait_nmis(uint32_t n, uint32_t code) {
  for (uint32_t i = 0; i < 4000 && fault_nmi_count < n; i++) {
  }
  expect_eq(fault_nmi_count, n, code);
}

#endif  // FAULT_NMI_H
