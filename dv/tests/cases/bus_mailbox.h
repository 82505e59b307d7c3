// bus_mailbox.h: C side of the mailbox operations of ib_test_bus_fault (lost responses, stalled
// channels, write-back counts) on top of fault_mailbox.h, and the checks of the bus programs.
//
// The registers of the AXI master adapters and the fault collector's NMI acknowledge are named
// as in ib_fault.h and doc/registers.rst; a tree whose ib_fault.h does not define them yet gets
// them here (offsets of the fault collector's register map).
#ifndef BUS_MAILBOX_H
#define BUS_MAILBOX_H

#include "fault_mailbox.h"

#ifndef IB_FAULT_AXI_ISO
#define IB_FAULT_AXI_ISO 0x0C0u
#define IB_FAULT_AXI_QUAR_I 0x0C4u
#define IB_FAULT_AXI_QUAR_D 0x0C8u
#define IB_FAULT_AXI_LATE 0x0CCu
#define IB_FAULT_AXI_HS_TMO 0x0D0u
#define IB_FAULT_AXI_ISO_I (1u << 0)
#define IB_FAULT_AXI_ISO_D (1u << 1)
#define IB_FAULT_AXI_SYN_NO_ADDR (1u << 4)
#define IB_FAULT_AXI_SYN_WRITE (1u << 5)
#define IB_FAULT_AXI_SYN_W_CHAN (1u << 6)
#endif

#define MB_OP_DROP_KIND 30u
#define MB_OP_STALL 31u
#define MB_OP_RELEASE 32u
#define MB_OP_DROPPED 33u
#define MB_OP_STALLED 34u
#define MB_OP_WB_ARM 35u
#define MB_OP_WB_COUNT 36u
#define MB_OP_OPEN 37u

#define MASTER_I 0u
#define MASTER_D 1u

// Transaction kinds of the memory agents (ib_axi_mem_agent)
#define KIND_REFILL 0u
#define KIND_PREFETCH 1u
#define KIND_UNCACHED_LOAD 2u
#define KIND_DEVICE_LOAD 3u
#define KIND_WRITE_BACK 4u
#define KIND_UNCACHED_STORE 5u

// Channels of MB_OP_STALL
#define CHAN_D_AR 0u
#define CHAN_D_AW 1u
#define CHAN_D_W 2u
#define CHAN_I_AR 3u

#define CAUSE_FETCH_ACCESS 1u

// Waits (bounded) until both memory agents have answered every burst they accepted.
static inline void wait_agents_answered(uint32_t code) {
  for (uint32_t i = 0; i < 1000; i++) {
    if (mb_call(MB_OP_OPEN, 0, 0, 0) == 0) return;
    spin(100);
  }
  ib_exit(code);
}
#define LINE_MASK 0xFFFFFFE0u

// Every log entry is popped; returns the number of entries of the AXI master adapters (sources
// AXI_TIMEOUT, AXI_READ, AXI_WRITE: a timeout, or a request refused while the master is
// isolated or has no free ID) whose address is in the 32-byte line of addr. Entries of other
// sources are counted in *others.
static inline uint32_t pop_axi_entries(uint32_t addr, uint32_t *others) {
  ib_fault_entry_t e;
  uint32_t found = 0;
  while (ib_fault_log_pop(&e)) {
    uint32_t src = IB_FAULT_LOG_SRC(e.info);
    if ((src == SRC_AXI_TIMEOUT || src == SRC_AXI_READ || src == SRC_AXI_WRITE) &&
        (e.addr & LINE_MASK) == (addr & LINE_MASK)) {
      found++;
    } else {
      (*others)++;
    }
  }
  return found;
}

// Waits (bounded) for the log to hold an entry; then checks that one entry of the AXI master
// adapters names the line of addr (fails with code + 1), and that no entry of another source
// came unless others_allowed (code + 2).
static inline void expect_timeout_entry(uint32_t addr, int others_allowed, uint32_t code) {
  uint32_t others = 0;
  wait_log(1, code);
  spin(200);
  uint32_t n = pop_axi_entries(addr, &others);
  expect_eq(n, 1, code + 1);
  if (!others_allowed) expect_eq(others, 0, code + 2);
}

// A write-back or posted store completed with an error by the data master's timeout unit: its
// retired data is lost, so two entries name the line, in either order: the timeout unit's
// (not fatal) and the D-cache's fatal ERR_SRC_AXI_WRITE entry of the lost data (doc/dcache.rst,
// "AXI4 data master"). Waits (bounded) for two entries, then pops every entry; fails with
// code + 1 unless exactly one unit entry names the line, code + 3 unless exactly one fatal
// entry does, and code + 2 on an entry of another source unless others_allowed.
static inline void expect_lost_write_entries(uint32_t addr, int others_allowed, uint32_t code) {
  ib_fault_entry_t e;
  uint32_t unit = 0;
  uint32_t lost = 0;
  uint32_t others = 0;
  wait_log(2, code);
  spin(200);
  while (ib_fault_log_pop(&e)) {
    uint32_t src = IB_FAULT_LOG_SRC(e.info);
    int in_line = (e.addr & LINE_MASK) == (addr & LINE_MASK);
    int adapter = src == SRC_AXI_TIMEOUT || src == SRC_AXI_READ || src == SRC_AXI_WRITE;
    if (in_line && src == SRC_AXI_WRITE && IB_FAULT_LOG_CLASS(e.info) == CLASS_FATAL) {
      lost++;
    } else if (in_line && adapter) {
      unit++;
    } else {
      others++;
    }
  }
  expect_eq(unit, 1, code + 1);
  expect_eq(lost, 1, code + 3);
  if (!others_allowed) expect_eq(others, 0, code + 2);
}

#endif
