// bus_dead_w_refuse.c: a write refused while the data master's W channel is dead
// (ib_test_bus_fault; doc/fault.rst, "AXI master adapters" rules 4 to 8 and 10, "Reset
// domains"; doc/dcache.rst, "Write-back buffer"). AXI_HS_TMO = 80, NMI_EN = 0.
// (1) A store makes a line in Memory dirty and cbo.flush writes it back. The data agent
//     accepts the write-back's AW and from its first W beat on holds WREADY low for good
//     (STALL on the W channel, never released before the checks). After the handshake limit
//     the write-back is completed toward the cache with SLVERR: two entries in either order,
//     the unit's uncorrected ERR_SRC_AXI_TIMEOUT (syndrome SLVERR, write, W beat not
//     accepted: 0x62; the AW's pin ID; the line address; be 0; master 0) and the D-cache's
//     fatal ERR_SRC_AXI_WRITE of the lost write-back (syndrome SLVERR; the same ID, which is
//     the cache's own write-back ID 4 + e, as no other slot holds it; the line address; be 0).
//     AXI_ISO reads ISO_D | HELD_D (the padded W beats stay presented at the pins).
// (2) A store to Uncached memory, then fence: the isolated master refuses the store at once
//     (its W beat taken and dropped, one SLVERR B), so the fence completes. Two entries in
//     either order: the refusal, uncorrected ERR_SRC_AXI_WRITE with syndrome SLVERR and bit 4
//     (0x12), the store's address, be 0, master 0 (the ID of a refused request, which has no
//     pin ID, is not specified and not compared), and the D-cache's fatal ERR_SRC_AXI_WRITE of
//     the lost store (syndrome SLVERR, ID 8, the store's address, be 0xF). No AW of the store
//     reached the pins, no trap, AXI_ISO still ISO_D | HELD_D.
// (3) A load from Uncached memory through the isolated master: refused at once, a precise load
//     access fault; at most one refusal entry of it follows (ERR_SRC_AXI_READ, 0x12, its
//     address), whether a run of refusals is counted per direction being open.
// (4) The bench accepts again, software releases the quarantined IDs and the isolation, and an
//     uncached store and load complete. A hang anywhere is ended by the test bench's cycle
//     watchdog (+timeout of dv/dv.mk) and fails the test.
// With DEAD_AW (bus_dead_aw_refuse.c) the agent never accepts the write-back's AW instead: the
// timeout entry has syndrome bit 4 as well (0x72), no AW handshake is seen at the pins, and
// both entries carry one write-back ID; the rest is the same.
#include "bus_mailbox.h"

#define HS_TMO 80u
#define WB_WORD 0x80107108u
#define WB_LINE (WB_WORD & LINE_MASK)
#define UNC_WORD 0xC0100700u
#define LOAD_WORD (UNC_WORD + 0x20u)
#define FREE_WORD (UNC_WORD + 0x40u)
#define WB_ID_FIRST 4u
#define WB_ID_LAST 7u
#define STORE_ID 8u
#define SYN_SLVERR 2u
#ifdef DEAD_AW
// bus_dead_aw_refuse: the write-back's AW is never accepted either (its W beats, presented at
// the pins beside it, are not taken before their address), so the timeout names the address
#define STALL_WORD WB_LINE
#define STALL_CHAN CHAN_D_AW
#define SYN_WB_TMO \
  (SYN_SLVERR | IB_FAULT_AXI_SYN_NO_ADDR | IB_FAULT_AXI_SYN_WRITE | IB_FAULT_AXI_SYN_W_CHAN)
#else
#define STALL_WORD WB_WORD
#define STALL_CHAN CHAN_D_W
#define SYN_WB_TMO (SYN_SLVERR | IB_FAULT_AXI_SYN_WRITE | IB_FAULT_AXI_SYN_W_CHAN)
#endif
#define SYN_REFUSED (SYN_SLVERR | IB_FAULT_AXI_SYN_NO_ADDR)
#define NO_PIN_ID 0xFFu
#define ID_MASK (0xFu << 12)
// ib_test_fault's PIN_ID: ARG0 address, ARG1 1 (write): RESULT = the ID of the last AW seen at
// the data master's pins at that address, 0xFF if none since the last PIN_ID
#define MB_OP_PIN_ID 27u

static volatile uint32_t sink;

// The two oldest entries, an uncorrected one (want_unc under mask_unc) and a fatal one
// (want_fatal, every field), in either order, both at addr; then pops them. Fails with code
// (an entry that is neither), code + 1 (not one of each) or code + 2 (the log count).
static void expect_pair(uint32_t want_unc, uint32_t mask_unc, uint32_t want_fatal,
                        uint32_t addr, uint32_t code) {
  uint32_t seen_unc = 0;
  uint32_t seen_fatal = 0;
  wait_log(2, code + 2);
  expect_count(2, code + 2);
  for (uint32_t i = 0; i < 2; i++) {
    uint32_t info = fr(IB_FAULT_LOG_INFO);
    uint32_t a = fr(IB_FAULT_LOG_ADDR);
    if ((info & INFO_ALL) == (want_fatal & INFO_ALL) && a == addr) {
      seen_fatal++;
    } else if ((info & mask_unc) == (want_unc & mask_unc) && a == addr) {
      seen_unc++;
    } else {
      ib_puts("unexpected entry: info ");
      ib_puthex(info);
      ib_puts(" addr ");
      ib_puthex(a);
      ib_putchar('\n');
      ib_exit(code);
    }
    fw(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  }
  if (seen_unc != 1 || seen_fatal != 1) ib_exit(code + 1);
}

int main(void) {
  fault_traps_init();
  fw(IB_FAULT_NMI_EN, 0);
  fw(IB_FAULT_SCRUB_INTVL, 0);
  fw(IB_FAULT_AXI_HS_TMO, HS_TMO);
  expect_eq(fr(IB_FAULT_AXI_HS_TMO), HS_TMO, 0x100);
  ib_fault_write(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);

  // (1) The dirty line and its write-back into a dead W channel. The store's data is lost
  // with the write-back: the word is marked in the model, so the end-of-test compare skips it.
  traps_clear();
  store32(WB_WORD, 0x5EED1234u);
  __asm__ volatile("fence rw, rw" : : : "memory");
  mb_call(MB_OP_POISON, WB_WORD, 1, 0);
  mb_call(MB_OP_STALL, STALL_WORD, STALL_CHAN, 0);
  (void)mb_call(MB_OP_PIN_ID, 0, 1, 0);  // forgets the AWs seen so far
  __asm__ volatile("cbo.flush (%0)" : : "r"(WB_LINE) : "memory");
  wait_log(2, 0x110);
  uint32_t wb_id = mb_call(MB_OP_PIN_ID, WB_LINE, 1, 0);
#ifdef DEAD_AW
  // No AW handshake at the pins: the ID is the one both entries give, the cache's own.
  expect_eq(wb_id, NO_PIN_ID, 0x112);
  wb_id = IB_FAULT_LOG_ID(fr(IB_FAULT_LOG_INFO));
#endif
  check(wb_id >= WB_ID_FIRST && wb_id <= WB_ID_LAST, 0x111);
  expect_pair(INFO(CLASS_UNC, SRC_AXI_TIMEOUT, SYN_WB_TMO, wb_id, 0, 0), INFO_ALL,
              INFO(CLASS_FATAL, SRC_AXI_WRITE, SYN_SLVERR, wb_id, 0, 0), WB_LINE, 0x120);
  expect_eq(fr(IB_FAULT_AXI_ISO), IB_FAULT_AXI_ISO_D | IB_FAULT_AXI_HELD_D, 0x130);
  expect_eq(mb_call(MB_OP_STALLED, MASTER_D, 0, 0), 1, 0x131);
  expect_no_trap(0x132);

  // (2) A store through the isolated master, then fence. The model keeps nothing of it.
  mb_call(MB_OP_POISON, UNC_WORD, 1, 0);
  spin(100);
  store32(UNC_WORD, 0x77777777u);
  __asm__ volatile("fence rw, rw" : : : "memory");
  expect_pair(INFO(CLASS_UNC, SRC_AXI_WRITE, SYN_REFUSED, 0, 0, 0), INFO_ALL & ~ID_MASK,
              INFO(CLASS_FATAL, SRC_AXI_WRITE, SYN_SLVERR, STORE_ID, 0xFu, 0), UNC_WORD, 0x200);
  expect_eq(mb_call(MB_OP_PIN_ID, UNC_WORD, 1, 0), NO_PIN_ID, 0x210);
  expect_eq(fr(IB_FAULT_AXI_ISO), IB_FAULT_AXI_ISO_D | IB_FAULT_AXI_HELD_D, 0x211);
  expect_no_trap(0x212);

  // (3) A load through the isolated master: refused at once, a precise access fault.
  mb_call(MB_OP_POISON, LOAD_WORD, 1, 0);
  traps_clear();
  sink = load32(LOAD_WORD);
  expect_trap(CAUSE_LOAD_ACCESS, LOAD_WORD, 0x300);
  mb_call(MB_OP_POISON, LOAD_WORD, 0, 0);
  spin(200);
  ib_fault_entry_t e;
  uint32_t load_entries = 0;
  while (ib_fault_log_pop(&e)) {
    expect_eq(e.info & INFO_ALL & ~ID_MASK,
              INFO(CLASS_UNC, SRC_AXI_READ, SYN_REFUSED, 0, 0, 0) & INFO_ALL & ~ID_MASK, 0x310);
    expect_eq(e.addr, LOAD_WORD, 0x311);
    load_entries++;
  }
  check(load_entries <= 1, 0x312);

  // (4) Release: the bench accepts the held W beats again (the downstream reset), the IDs and
  // the isolation are released, and an uncached store and load complete.
  mb_call(MB_OP_RELEASE, 0, 0, 0);
  wait_agents_answered(0x400);
  spin(200);
  fw(IB_FAULT_AXI_QUAR_D, 0xFFFFu);
  fw(IB_FAULT_AXI_ISO, IB_FAULT_AXI_ISO_D);
  expect_eq(fr(IB_FAULT_AXI_ISO), 0, 0x410);
  ib_fault_write(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_CLEAR);
  traps_clear();
  store32(FREE_WORD, 0x44444444u);
  __asm__ volatile("fence rw, rw" : : : "memory");
  sink = load32(FREE_WORD);
  expect_eq(sink, 0x44444444u, 0x420);
  expect_no_trap(0x421);
  return 0;
}
