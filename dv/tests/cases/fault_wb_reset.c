// fault_wb_reset.c: a core reset that cuts a D-cache write-back on the data master is logged
// as a fatal event (ib_test_fault_wb_reset; doc/fault.rst, "AXI master adapters" rule 12, and
// doc/integration.rst, "What a core reset loses"). Run 0: no fatal event yet (CNT_FATAL 0,
// an empty log, fault_fatal_o low); a Memory line is made dirty; the bench's W channel stops
// accepting at the first beat of the line's next write burst; conflicting loads evict the
// line, and with its write-back held at the pins the bench asserts rst_ni (the memory agents
// stay on the power-on reset). Run 1: once both agents have answered every burst, the log
// holds exactly one entry: class fatal, source ERR_SRC_AXI_WRITE, syndrome bit 6 (W beats sent
// with WSTRB = 0), the burst's address and AWID at the pins, sent on the collector's input of
// the data master's adapter; CNT_FATAL = 1, STATUS.FATAL and fault_fatal_o set; one fault NMI (NMI_EN.FATAL is on at reset), taken in the start-up code
// (wb_nmi_hook) or later (fault_trap_entry).
#include "fault_rec.h"
#include "dcache_evict.h"

#define WB_LINE 0x80044000u  // a Memory line in no error window
#define LINE_WORDS 8u
#define MB_OP_WB_CUT_ARM 45u
#define MB_OP_WB_CUT 46u
#define MB_OP_WB_INFO 47u
#define INFO_ADDR 0u
#define INFO_ID 1u
#define INFO_BEATS 2u
#define INFO_FATAL_PIN 3u
#define INFO_DAXI_FATAL 4u
#define SYN_W_PADDED (1u << 6)

// NMIs taken before main: in .data, loaded by the bench, not cleared with .bss.
__attribute__((section(".data"))) volatile uint32_t wb_nmis = 0;

// The start-up code's trap hook until main installs its own: the fault NMI is acknowledged
// and returned from; any other trap ends the test with its cause.
uint32_t wb_nmi_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval) {
  (void)mtval;
  if ((mcause >> 31) == 0) ib_exit(IB_EXIT_TRAP_BASE + (mcause & IB_EXIT_CAUSE_MASK));
  wb_nmis++;
  fw(IB_FAULT_NMI_ACK, IB_FAULT_NMI_ACK_ACK);
  (void)fr(IB_FAULT_NMI_ACK);
  return mepc;
}

int main(void) {
  fault_traps_init();
  uint32_t run = mb_call(MB_OP_RUN_INDEX, 0, 0, 0);
  if (run == 0) {
    expect_eq(fr(IB_FAULT_CNT_FATAL), 0, 0x100);
    expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 0, 0x101);
    expect_eq(mb_call(MB_OP_WB_INFO, INFO_FATAL_PIN, 0, 0), 0, 0x102);
    for (uint32_t i = 0; i < LINE_WORDS; i++) store32(WB_LINE + 4u * i, 0x5A5A0000u | i);
    __asm__ volatile("fence" ::: "memory");
    mb_call(MB_OP_WB_CUT_ARM, WB_LINE, 0, 0);
    mb_call(MB_OP_WB_CUT, 0, 0, 0);
    evict_line(WB_LINE);
    for (;;) {
    }
  }
  expect_eq(run, 1, 0x200);
  wait_agents_answered(0x201);
  wait_log(1, 0x202);
  spin(200);
  expect_eq(IB_FAULT_STATUS_LOG_COUNT(fr(IB_FAULT_STATUS)), 1, 0x203);
  uint32_t info = fr(IB_FAULT_LOG_INFO);
  uint32_t addr = fr(IB_FAULT_LOG_ADDR);
  expect_eq(IB_FAULT_LOG_CLASS(info), CLASS_FATAL, 0x204);
  expect_eq(IB_FAULT_LOG_SRC(info), SRC_AXI_WRITE, 0x205);
  expect_eq(IB_FAULT_LOG_SYNDROME(info) & SYN_W_PADDED, SYN_W_PADDED, 0x206);
  expect_eq(addr & LINE_MASK, WB_LINE, 0x207);
  expect_eq(addr, mb_call(MB_OP_WB_INFO, INFO_ADDR, 0, 0), 0x208);
  expect_eq(IB_FAULT_LOG_ID(info), mb_call(MB_OP_WB_INFO, INFO_ID, 0, 0), 0x209);
  expect_eq(fr(IB_FAULT_CNT_FATAL), 1, 0x20A);
  expect_eq(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FATAL, IB_FAULT_STATUS_FATAL, 0x20B);
  expect_eq(mb_call(MB_OP_WB_INFO, INFO_FATAL_PIN, 0, 0), 1, 0x20C);
  check(mb_call(MB_OP_WB_INFO, INFO_DAXI_FATAL, 0, 0) != 0, 0x20E);
  expect_eq(wb_nmis + nmi_count, 1, 0x20D);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  mb_call(MB_OP_NMI_EXPECT, 1, 0, 0);
  return 0;
}
