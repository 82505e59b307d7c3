// fault_rec.h: mailbox operations of ib_test_fault_rec (resets and debug halts at the program's
// request) and the fault collector's registers of records, escalation and watchdogs, named as
// in ib_fault.h and doc/registers.rst; a tree whose ib_fault.h does not define them yet gets them
// here (offsets of the fault collector's register map).
#ifndef FAULT_REC_H
#define FAULT_REC_H

#include "bus_mailbox.h"

#ifndef IB_FAULT_FIRST_INFO
#define IB_FAULT_FIRST_INFO 0x090u
#define IB_FAULT_FIRST_ADDR 0x094u
#define IB_FAULT_FIRST_TIME 0x098u
#define IB_FAULT_NMI_ACK 0x09Cu
#define IB_FAULT_ESC_CTRL 0x0A0u
#define IB_FAULT_ESC_TIMEOUT 0x0A4u
#define IB_FAULT_DROP_CNT 0x0ACu
#define IB_FAULT_RST_REQ 0x0B0u
#define IB_FAULT_STATUS_RST_REQ (1u << 5)
#define IB_FAULT_STATUS_FIRST_VALID (1u << 7)
#define IB_FAULT_NMI_ACK_ACK (1u << 0)
#define IB_FAULT_ESC_TMR_EN (1u << 0)
#define IB_FAULT_ESC_RST_EN (1u << 1)
#define IB_FAULT_RST_REQ_REQ (1u << 0)
#define IB_FAULT_RST_CAUSE_ESC_TIMEOUT (1u << 8)
#define IB_FAULT_RST_CAUSE_MASK 0x3F00u
#define IB_FAULT_DROP_CORR(v) (((v) >> 0) & 0xFFFFu)
#define IB_FAULT_DROP_UNC(v) (((v) >> 16) & 0xFFu)
#define IB_FAULT_DROP_FATAL(v) (((v) >> 24) & 0xFFu)
#endif

#define MB_OP_CORE_RESET 40u
#define MB_OP_RUN_INDEX 41u
#define MB_OP_SAVED 42u
#define MB_OP_HALT 43u
#define MB_OP_WDT_RESET 44u

#define RESET_CORE 0u
#define RESET_NDM 1u

// Asks the bench for a reset of the core; the program starts again from its entry.
static inline void core_reset(uint32_t kind, uint32_t keep0, uint32_t keep1) {
  mb_call(MB_OP_CORE_RESET, kind, keep0, keep1);
  for (;;) {
  }
}

// A byte store into a DTCM word with two flipped bits: its read-modify-write finds the
// double-bit error and loses the store, a fatal ERR_SRC_TCM_RMW event (doc/tcm.rst). Returns the
// syndrome the bench injected.
static inline uint32_t lost_byte_store(uint32_t a) {
  uint32_t syn = mb_call(MB_OP_INJECT_SYN, a, 2, 0);
  *(volatile uint8_t *)(uintptr_t)(a + 1) = 0x5au;
  __asm__ volatile("fence" ::: "memory");
  return syn;
}

#define RMW_INFO(syn) INFO(CLASS_FATAL, IB_FAULT_SRC_TCM_RMW, syn, 0, 0x2u, 0)

#endif
