// fault_rmw_lost.c: a byte or halfword store whose read-modify-write in a TCM finds a
// double-bit error (run by ib_test_fault, doc/tcm.rst, "Read-modify-write"; doc/fault.rst).
// For a DTCM byte store and an ITCM halfword store into a word with two flipped bits: the
// store writes nothing; the log holds one fatal ERR_SRC_TCM_RMW entry with the word's
// address, the injected syndrome and the store's byte enables; CNT_FATAL and STATUS.FATAL
// count it; the NMI (NMI_EN.FATAL at reset) is taken once; a later load of the word still
// faults (its uncorrected entry follows); a full-word store repairs the word. The program's
// own trap entry counts the NMI and returns with mnret.
#include "fault_mailbox.h"

static volatile uint32_t dwords[4] = {0x51515151u, 0x52525252u, 0x53535353u, 0x54545454u};
__attribute__((section(".itcm_data"))) static volatile uint32_t iwords[2] = {0x61616161u,
                                                                             0x62626262u};
static volatile uint32_t sink;

// Trap entry of this program: an NMI (mnstatus.NMIE cleared by its entry, Smrnmi) is counted
// and returns with mnret; every other trap goes to the default entry (sw/crt0.S).
void rmw_trap_entry(void);
__asm__(
    ".text\n"
    ".align 2\n"
    ".globl rmw_trap_entry\n"
    "rmw_trap_entry:\n"
    "  addi sp, sp, -16\n"
    "  sw t0, 0(sp)\n"
    "  sw t1, 4(sp)\n"
    "  csrr t0, 0x744\n"
    "  andi t0, t0, 8\n"
    "  bnez t0, 1f\n"
    "  li t0, 0x5000209C\n"  // the fault collector's NMI_ACK: lower fault_nmi
    "  li t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  lw t1, 0(t0)\n"  // read back: the level is low before mnret
    "  la t0, nmi_count\n"
    "  lw t1, 0(t0)\n"
    "  addi t1, t1, 1\n"
    "  sw t1, 0(t0)\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  .word 0x70200073\n"
    "1:\n"
    "  lw t0, 0(sp)\n"
    "  lw t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  j ib_trap_entry\n");

static void lost_store(uint32_t a, uint32_t half, uint32_t load_src, uint32_t code) {
  uint32_t syn = mb_call(MB_OP_INJECT_SYN, a, 2, 0);
  uint32_t fatal = fr(IB_FAULT_CNT_FATAL);
  uint32_t nmi0 = nmi_count;
  uint32_t be;
  if (half) {
    *(volatile uint16_t *)(uintptr_t)(a + 2) = 0xbeefu;
    be = 0xCu;
  } else {
    *(volatile uint8_t *)(uintptr_t)(a + 1) = 0x5au;
    be = 0x2u;
  }
  __asm__ volatile("fence" ::: "memory");
  wait_log(1, code);
  expect_count(1, code + 1);
  expect_entry(INFO(CLASS_FATAL, IB_FAULT_SRC_TCM_RMW, syn, 0, be, 0), INFO_ALL, a, code + 2);
  expect_eq(fr(IB_FAULT_CNT_FATAL), fatal + 1, code + 4);
  check((fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FATAL) != 0, code + 5);
  for (uint32_t i = 0; i < 200 && nmi_count == nmi0; i++) {
  }
  expect_eq(nmi_count, nmi0 + 1, code + 6);
  // The word keeps its uncorrectable codeword: a load of it faults and is logged.
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, code + 7);
  wait_log(1, code + 10);
  expect_count(1, code + 11);
  expect_entry(INFO(CLASS_UNC, load_src, syn, 0, 0, 0), INFO_ALL, a, code + 12);
  // A full-word store replaces it (drained first: a load that a buffered store covers still
  // reads the TCM word, doc/known-issues.rst).
  store32(a, 0x600d0000u | code);
  __asm__ volatile("fence" ::: "memory");
  expect_eq(load32(a), 0x600d0000u | code, code + 14);
  expect_count(0, code + 15);
}

int main(void) {
  ib_set_trap_hook(fault_hook);
  __asm__ volatile("csrw mtvec, %0" ::"r"(&rmw_trap_entry));
  fw(IB_FAULT_SCRUB_INTVL, 0);
  // The NMI of the later loads' uncorrected events (on at reset) is masked: the program counts
  // the fatal events' NMIs.
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  mb_call(MB_OP_NMI_EXPECT, 2, 0, 0);
  lost_store((uint32_t)(uintptr_t)&dwords[1], 0, IB_FAULT_SRC_DTCM_CORE, 0x100);
  lost_store((uint32_t)(uintptr_t)&iwords[1], 1, IB_FAULT_SRC_ITCM_CORE, 0x200);
  expect_eq(dwords[0], 0x51515151u, 0x300);
  expect_eq(dwords[2], 0x53535353u, 0x301);
  expect_eq(iwords[0], 0x61616161u, 0x302);
  return 0;
}
