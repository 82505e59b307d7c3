// dcache_wb_err.c: errors on the D-cache's writes and on a refill under a merged store (run
// by ib_test_fault with the data agent's write-only and read-only error windows of dv/dv.mk;
// doc/dcache.rst, "MSHRs, refill and install" and "Write-back buffer"; doc/fault.rst). An
// error response to a write loses retired stores: the D-cache reports a fatal event beside
// the timeout unit's uncorrected entry. NMI_EN = FATAL only, so that each error raises one NMI:
// (1) A line of the write-only SLVERR window is read (the refill answers OKAY: no trap),
//     made dirty and evicted by loads of conflicting lines: the write-back answers SLVERR. No
//     trap; two entries in either order: the timeout unit's uncorrected one (ERR_SRC_AXI_WRITE,
//     syndrome SLVERR, a write-back ID 4 or 5, the line address, be 0, master 0) and the
//     D-cache's fatal one (the same fields); one NMI.
// (2) A word of the write-only DECERR window in Uncached memory is read (OKAY) and stored
//     (posted): the store answers DECERR. No trap; two entries in either order: uncorrected
//     and fatal (ERR_SRC_AXI_WRITE, syndrome DECERR, ID 8, the store's address); one NMI.
// (3) A store into a line of the read-only SLVERR window misses and is
//     merged into the line's refill, which ends with SLVERR: the line is not installed and the
//     store is lost. Two entries in either order: the timeout unit's uncorrected
//     ERR_SRC_AXI_READ (syndrome SLVERR, ID 0 or 1, the critical word's beat address) and the
//     D-cache's fatal event (source ERR_SRC_AXI_READ, an address in the line); one NMI, from
//     the fatal event; STATUS.FATAL. A load of the stored word then misses again and takes a
//     precise load access fault (the line was not installed with the store).
// The NMI handler at the mtvec base counts and returns with mnret (Smrnmi); exceptions go on
// to the start-up code's trap entry and its hook. dcache_wb_decerr.c swaps the two write
// errors (WB_SYN, POSTED_SYN).
#include "fault_nmi.h"
#include "dcache_evict.h"

#ifndef WB_SYN
#define WB_SYN 2u      // SLVERR on the write-back
#define POSTED_SYN 3u  // DECERR on the posted store
#endif

// The windows of dv/dv.mk (TB_ARGS_dcache_wb_err)
#define WB_LINE 0x80040000u
#define POSTED_WORD 0xC0000300u
#define REFILL_LINE 0x80060000u
#define LINE_MASK 0xFFFFFFE0u
#define ID_MASK (0xFu << 12)
#define BE_MASK (0xFu << 8)

static volatile uint32_t sink;

// The two oldest entries, an uncorrected and a fatal one in either order: LOG_INFO against
// want with the class of each (every field but the ID and the byte enables), the ID within
// [id_lo, id_hi], LOG_ADDR against addr; then pops them.
static void expect_write_entries(uint32_t want_unc, uint32_t want_fatal, uint32_t id_lo,
                                 uint32_t id_hi, uint32_t addr, uint32_t code) {
  uint32_t seen_unc = 0;
  uint32_t seen_fatal = 0;
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    uint32_t id = IB_FAULT_LOG_ID(info);
    uint32_t want = (IB_FAULT_LOG_CLASS(info) == CLASS_FATAL) ? want_fatal : want_unc;
    if (IB_FAULT_LOG_CLASS(info) == CLASS_FATAL) seen_fatal++;
    else seen_unc++;
    expect_eq(info & INFO_ALL & ~ID_MASK & ~BE_MASK, want & INFO_ALL & ~ID_MASK & ~BE_MASK, code);
    check(id >= id_lo && id <= id_hi, code + 1);
    expect_eq(fr(IB_FAULT_LOG_ADDR), addr, code + 2);
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  expect_eq(seen_unc, 1, code + 3);
  expect_eq(seen_fatal, 1, code + 4);
}

static void write_back_error(void) {
  traps_clear();
  sink = load32(WB_LINE);  // the refill reads: OKAY
  expect_no_trap(0x100);
  store32(WB_LINE + 4, 0xA5A5A5A5u);
  __asm__ volatile("fence" ::: "memory");
  evict_line(WB_LINE);
  wait_log(2, 0x101);
  expect_count(2, 0x102);
  expect_write_entries(INFO(CLASS_UNC, SRC_AXI_WRITE, WB_SYN, 0, 0, 0),
                       INFO(CLASS_FATAL, SRC_AXI_WRITE, WB_SYN, 0, 0, 0), 4, 5, WB_LINE, 0x110);
  wait_nmis(1, 0x103);
  expect_no_trap(0x104);
}

static void posted_store_error(void) {
  traps_clear();
  sink = load32(POSTED_WORD);  // the read: OKAY
  expect_no_trap(0x200);
  store32(POSTED_WORD, 0x5A5A5A5Au);
  wait_log(2, 0x201);
  expect_count(2, 0x202);
  expect_write_entries(INFO(CLASS_UNC, SRC_AXI_WRITE, POSTED_SYN, 8, 0, 0),
                       INFO(CLASS_FATAL, SRC_AXI_WRITE, POSTED_SYN, 8, 0, 0), 8, 8, POSTED_WORD,
                       0x210);
  wait_nmis(2, 0x203);
  expect_no_trap(0x204);
}

static void merged_store_refill_error(void) {
  const uint32_t a = REFILL_LINE + 8;
  uint32_t seen_unc = 0;
  uint32_t seen_fatal = 0;
  traps_clear();
  store32(a, 0x12345678u);
  __asm__ volatile("fence" ::: "memory");
  wait_log(2, 0x300);
  expect_count(2, 0x301);
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    uint32_t addr = fr(IB_FAULT_LOG_ADDR);
    if (IB_FAULT_LOG_CLASS(info) == CLASS_UNC) {
      seen_unc++;
      expect_eq(info & INFO_ALL & ~ID_MASK,
                INFO(CLASS_UNC, SRC_AXI_READ, 2, 0, 0, 0) & INFO_ALL & ~ID_MASK, 0x310);
      check(IB_FAULT_LOG_ID(info) <= 1, 0x311);
      expect_eq(addr & ~7u, a & ~7u, 0x312);
    } else {
      seen_fatal++;
      expect_eq(IB_FAULT_LOG_CLASS(info), CLASS_FATAL, 0x320);
      expect_eq(IB_FAULT_LOG_SRC(info), SRC_AXI_READ, 0x321);
      expect_eq(addr & LINE_MASK, REFILL_LINE, 0x322);
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  expect_eq(seen_unc, 1, 0x330);
  expect_eq(seen_fatal, 1, 0x331);
  check(fr(IB_FAULT_STATUS) & IB_FAULT_STATUS_FATAL, 0x332);
  wait_nmis(3, 0x333);
  expect_no_trap(0x334);
  // The line was not installed: the load misses, and its refill fails again.
  traps_clear();
  sink = load32(a);
  expect_trap(CAUSE_LOAD_ACCESS, a, 0x340);
  wait_log(1, 0x343);
  expect_count(1, 0x344);
  fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  expect_eq(fault_nmi_count, 3, 0x345);
}

int main(void) {
  ib_set_trap_hook(fault_hook);
  nmi_entry_install();
  mb_call(MB_OP_NMI_EXPECT, 3, 0, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_NMI_EN, IB_FAULT_EN_FATAL | IB_FAULT_EN_WDT);
  write_back_error();
  posted_store_error();
  merged_store_refill_error();
  return 0;
}
