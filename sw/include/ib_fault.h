// ib_fault.h: registers of the fault collector (system-register block 2) and driver calls.
//
// Offsets, fields and rules are those of doc/fault.rst, "Register map". Every access is a
// 32-bit word access in M-mode; others raise an access fault.
#ifndef IB_FAULT_H
#define IB_FAULT_H

#include <stdint.h>

#define IB_FAULT_BASE 0x50002000u

// Register offsets
#define IB_FAULT_STATUS 0x000u
#define IB_FAULT_CTRL 0x004u
#define IB_FAULT_NMI_EN 0x008u
#define IB_FAULT_SAFE_EN 0x00Cu
#define IB_FAULT_CNT_CORR 0x010u
#define IB_FAULT_CNT_UNC 0x014u
#define IB_FAULT_CNT_FATAL 0x018u
#define IB_FAULT_CNT_OVF 0x01Cu
#define IB_FAULT_LOG_INFO 0x020u
#define IB_FAULT_LOG_ADDR 0x024u
#define IB_FAULT_LOG_TIME 0x028u
#define IB_FAULT_LOG_CTRL 0x02Cu
#define IB_FAULT_TIME 0x030u
#define IB_FAULT_AXI_TMO_I 0x040u
#define IB_FAULT_AXI_TMO_D 0x044u
#define IB_FAULT_PP_TMO 0x048u
#define IB_FAULT_RWDT_LIMIT 0x04Cu
#define IB_FAULT_WDT_CTRL 0x050u
#define IB_FAULT_WDT_TIMEOUT 0x054u
#define IB_FAULT_WDT_WINDOW 0x058u
#define IB_FAULT_WDT_REFRESH 0x05Cu
#define IB_FAULT_WDT_STATUS 0x060u
#define IB_FAULT_INJ_AXI 0x070u
#define IB_FAULT_INJ_PP 0x074u
#define IB_FAULT_INJ_MEM_CTRL 0x078u
#define IB_FAULT_INJ_MEM_ADDR 0x07Cu
#define IB_FAULT_INJ_MEM_BITS 0x080u
#define IB_FAULT_SCRUB_INTVL 0x084u
// AXI master adapters (0x0C0 to 0x0DF; doc/registers.rst, "AXI master registers")
#define IB_FAULT_AXI_ISO 0x0C0u
#define IB_FAULT_AXI_QUAR_I 0x0C4u
#define IB_FAULT_AXI_QUAR_D 0x0C8u
#define IB_FAULT_AXI_LATE 0x0CCu
#define IB_FAULT_AXI_HS_TMO 0x0D0u

// Records, escalation and watchdog protection. FIRST_*, DROP_CNT, RST_REQ.CAUSE, the log, the
// counters, TIME and the safe state are kept across a core reset and ndmreset (power-on reset
// only); the configuration registers reset with the core.
#define IB_FAULT_FIRST_INFO 0x090u     // first uncorrected or fatal event since power-on
#define IB_FAULT_FIRST_ADDR 0x094u     // its address
#define IB_FAULT_FIRST_TIME 0x098u     // its arrival time (TIME)
#define IB_FAULT_NMI_ACK 0x09Cu        // acknowledges the fault NMI
#define IB_FAULT_ESC_CTRL 0x0A0u       // escalation timer enable, reset-request enable
#define IB_FAULT_ESC_TIMEOUT 0x0A4u    // cycles an NMI may stay unacknowledged
#define IB_FAULT_CLASS_THRESH 0x0A8u   // per-class accumulation thresholds
#define IB_FAULT_DROP_CNT 0x0ACu       // events not kept in the log, per class
#define IB_FAULT_RST_REQ 0x0B0u        // reset request state and cause
#define IB_FAULT_WDT_BARK 0x0B4u       // windowed watchdog's NMI threshold (bite: WDT_TIMEOUT)
#define IB_FAULT_WDT_LOCK 0x0B8u       // locks the windowed watchdog's configuration

// STATUS
#define IB_FAULT_STATUS_FAULT (1u << 0)
#define IB_FAULT_STATUS_FATAL (1u << 1)
#define IB_FAULT_STATUS_SAFE (1u << 2)
#define IB_FAULT_STATUS_LOCKED (1u << 3)
#define IB_FAULT_STATUS_NMI_PENDING (1u << 4)  // fault_nmi (held until NMI_ACK)
#define IB_FAULT_STATUS_RST_REQ (1u << 5)      // rst_req_o
#define IB_FAULT_STATUS_ESC_RUN (1u << 6)      // the escalation timer runs
#define IB_FAULT_STATUS_FIRST_VALID (1u << 7)  // FIRST_* hold an event
#define IB_FAULT_STATUS_LOG_COUNT(v) (((v) >> 8) & 0xFFu)

// CTRL
#define IB_FAULT_CTRL_LOCK (1u << 0)
#define IB_FAULT_CTRL_SAFE_FORCE (1u << 1)

// NMI_EN and SAFE_EN. NMI_EN resets to UNC | FATAL | WDT; UNC and FATAL can be cleared
// (masked) by a write of 0 but not set again by a write of 1 before the next core reset.
#define IB_FAULT_EN_CORR (1u << 0)
#define IB_FAULT_EN_UNC (1u << 1)
#define IB_FAULT_EN_FATAL (1u << 2)
#define IB_FAULT_EN_WDT (1u << 3)  // NMI_EN only: the windowed watchdog's uncorrected events
#define IB_FAULT_NMI_EN_RESET 0xEu

// LOG_INFO
#define IB_FAULT_LOG_VALID (1u << 31)
#define IB_FAULT_LOG_CLASS(v) (((v) >> 28) & 0x3u)  // 1 corrected, 2 uncorrected, 3 fatal
#define IB_FAULT_LOG_SRC(v) (((v) >> 24) & 0xFu)
#define IB_FAULT_LOG_SYNDROME(v) (((v) >> 16) & 0x7Fu)
#define IB_FAULT_LOG_ID(v) (((v) >> 12) & 0xFu)
#define IB_FAULT_LOG_BE(v) (((v) >> 8) & 0xFu)
#define IB_FAULT_LOG_WAY(v) (((v) >> 4) & 0x3u)
#define IB_FAULT_LOG_MASTER(v) ((v) & 0x1u)

// Event sources (LOG_INFO.SRC)
#define IB_FAULT_SRC_ITCM_FETCH 0u
#define IB_FAULT_SRC_ITCM_CORE 1u
#define IB_FAULT_SRC_ITCM_AXI 2u
#define IB_FAULT_SRC_ITCM_SCRUB 3u
#define IB_FAULT_SRC_DTCM_CORE 4u
#define IB_FAULT_SRC_DTCM_AXI 5u
#define IB_FAULT_SRC_DTCM_SCRUB 6u
#define IB_FAULT_SRC_ICACHE 7u
#define IB_FAULT_SRC_DCACHE 8u
#define IB_FAULT_SRC_AXI_TIMEOUT 9u
#define IB_FAULT_SRC_PERIPH 10u
#define IB_FAULT_SRC_RETIRE_WDT 11u
#define IB_FAULT_SRC_WINDOW_WDT 12u
#define IB_FAULT_SRC_AXI_WRITE 13u
#define IB_FAULT_SRC_TCM_RMW 14u
#define IB_FAULT_SRC_AXI_READ 15u

// LOG_CTRL
#define IB_FAULT_LOG_POP (1u << 0)
#define IB_FAULT_LOG_CLEAR (1u << 1)

// WDT_STATUS
#define IB_FAULT_WDT_ENABLED (1u << 0)
#define IB_FAULT_WDT_BARKED (1u << 1)  // bark sent since the last valid refresh
#define IB_FAULT_WDT_CFG_BUSY (1u << 2)
#define IB_FAULT_WDT_BITTEN (1u << 3)  // bite sent; the counter stops until EN is written
#define IB_FAULT_WDT_LOCKED (1u << 4)  // WDT_LOCK set
// Windowed-watchdog event syndrome (LOG_INFO.SYNDROME of SRC_WINDOW_WDT)
#define IB_FAULT_WDT_SYN_EXPIRED (1u << 0)  // the counter reached WDT_BARK or WDT_TIMEOUT
#define IB_FAULT_WDT_SYN_EARLY (1u << 1)    // refresh before the window opened
#define IB_FAULT_WDT_SYN_BAD_KEY (1u << 2)  // wrong key
#define IB_FAULT_WDT_SYN_BITE (1u << 3)     // bite (fatal): the counter reached WDT_TIMEOUT
#define IB_FAULT_WDT_KEY1 0x5555AAAAu
#define IB_FAULT_WDT_KEY2 0xAAAA5555u

// INJ_AXI fields (instruction master in [1:0], data master in [5:4]) and INJ_PP
#define IB_FAULT_INJ_AXI_SLVERR 1u
#define IB_FAULT_INJ_AXI_DECERR 2u
#define IB_FAULT_INJ_AXI_NO_RESPONSE 3u
#define IB_FAULT_INJ_AXI_I(mode) ((mode) << 0)
#define IB_FAULT_INJ_AXI_D(mode) ((mode) << 4)
#define IB_FAULT_INJ_PP_ERROR 1u
#define IB_FAULT_INJ_PP_TIMEOUT 2u

// INJ_MEM_CTRL
#define IB_FAULT_INJ_MEM_ARM (1u << 31)
#define IB_FAULT_INJ_MEM_TWO (1u << 8)
#define IB_FAULT_INJ_MEM_ON_WRITE (1u << 4)
#define IB_FAULT_INJ_ITCM 0u
#define IB_FAULT_INJ_DTCM 1u
#define IB_FAULT_INJ_ICACHE_DATA 2u
#define IB_FAULT_INJ_ICACHE_TAG 3u
#define IB_FAULT_INJ_DCACHE_DATA 4u
#define IB_FAULT_INJ_DCACHE_TAG 5u

// FIRST_INFO: as LOG_INFO (IB_FAULT_LOG_* fields); [31] VALID.

// NMI_ACK: write IB_FAULT_NMI_ACK_ACK to lower fault_nmi and stop the escalation timer;
// reads [0] = fault_nmi.
#define IB_FAULT_NMI_ACK_ACK (1u << 0)

// ESC_CTRL (lockable). Reset: RST_EN set, TMR_EN clear.
#define IB_FAULT_ESC_TMR_EN (1u << 0)  // an NMI unacknowledged for ESC_TIMEOUT cycles escalates
#define IB_FAULT_ESC_RST_EN (1u << 1)  // escalation also raises rst_req_o (else safe state only)
#define IB_FAULT_ESC_CTRL_RESET 0x2u
#define IB_FAULT_ESC_TIMEOUT_RESET 0x10000u  // [23:0], cycles of clk_i

// CLASS_THRESH (lockable): escalation when CNT_<class> >= threshold; 0 disables. Reset 0.
#define IB_FAULT_THRESH_CORR(v) (((v) & 0xFFu) << 0)
#define IB_FAULT_THRESH_UNC(v) (((v) & 0xFFu) << 8)
#define IB_FAULT_THRESH_FATAL(v) (((v) & 0xFFu) << 16)

// DROP_CNT: saturating per-class counts of events that arrived but are not in the log (lost at
// the event queue, not stored at a full log, or evicted from it); any write clears all three.
#define IB_FAULT_DROP_CORR(v) (((v) >> 0) & 0xFFFFu)
#define IB_FAULT_DROP_UNC(v) (((v) >> 16) & 0xFFu)
#define IB_FAULT_DROP_FATAL(v) (((v) >> 24) & 0xFFu)

// RST_REQ: [0] REQ (rst_req_o, read only; falls once the core reset is seen); [13:8] CAUSE, sticky
// until power-on, write 1 to clear; write [31] = 1 to request a reset (cause SOFTWARE).
#define IB_FAULT_RST_REQ_REQ (1u << 0)
#define IB_FAULT_RST_CAUSE_ESC_TIMEOUT (1u << 8)   // NMI not acknowledged within ESC_TIMEOUT
#define IB_FAULT_RST_CAUSE_THRESH_CORR (1u << 9)   // CNT_CORR reached its threshold
#define IB_FAULT_RST_CAUSE_THRESH_UNC (1u << 10)   // CNT_UNC reached its threshold
#define IB_FAULT_RST_CAUSE_THRESH_FATAL (1u << 11) // CNT_FATAL reached its threshold
#define IB_FAULT_RST_CAUSE_WDT_BITE (1u << 12)     // windowed watchdog bite
#define IB_FAULT_RST_CAUSE_SOFTWARE (1u << 13)     // RST_REQ write with [31] set
#define IB_FAULT_RST_CAUSE_MASK 0x3F00u
#define IB_FAULT_RST_REQ_SW (1u << 31)

// WDT_BARK (lockable, and by WDT_LOCK): [23:0] bark threshold, wdt_clk_i cycles, 0 = no bark.
// WDT_LOCK: write [0] = 1 to lock WDT_CTRL, WDT_TIMEOUT, WDT_WINDOW and WDT_BARK until the
// core reset (writes then answer err); reads [0] = locked.
#define IB_FAULT_WDT_LOCK_LOCK (1u << 0)

// AXI_ISO: read 1 = isolated, write 1 = release; HELD (read only): an address or a W beat of
// that master is still presented at its pins and not yet accepted
#define IB_FAULT_AXI_ISO_I (1u << 0)
#define IB_FAULT_AXI_ISO_D (1u << 1)
#define IB_FAULT_AXI_HELD_I (1u << 8)
#define IB_FAULT_AXI_HELD_D (1u << 9)

// AXI_QUAR_I and AXI_QUAR_D: bit n = pin ID n quarantined (read); write 1 to bit n releases it
#define IB_FAULT_AXI_QUAR_ID(n) (1u << (n))

// AXI_LATE: late responses dropped, saturating; any write clears both
#define IB_FAULT_AXI_LATE_I(v) ((v) & 0xFFFFu)
#define IB_FAULT_AXI_LATE_D(v) (((v) >> 16) & 0xFFFFu)

// AXI_HS_TMO: [15:0] handshake limit of AR, AW and W of both masters, cycles, 0 off
#define IB_FAULT_AXI_HS_TMO_RESET 0x400u

// Syndrome bits of the AXI events (sources AXI_TIMEOUT, AXI_READ, AXI_WRITE; LOG_INFO.ID is
// the pin ID, which is the cache's own ID unless that one was busy; LOG_ADDR the address)
#define IB_FAULT_AXI_SYN_RESP(v) ((v) & 0x3u)  // response given to the cache: 2 SLVERR, 3 DECERR
#define IB_FAULT_AXI_SYN_INJECTED (1u << 2)    // forced by INJ_AXI
#define IB_FAULT_AXI_SYN_STRAY (1u << 3)       // R or B whose ID has no transaction
#define IB_FAULT_AXI_SYN_NO_ADDR (1u << 4)     // address not accepted by the port (timeout) or
                                               // never sent (refused: isolated, no free slot)
#define IB_FAULT_AXI_SYN_WRITE (1u << 5)       // AXI_TIMEOUT: of a write (0: of a read)
#define IB_FAULT_AXI_SYN_W_CHAN (1u << 6)      // AXI_TIMEOUT: a W beat was not accepted
#define IB_FAULT_AXI_SYN_BURST (1u << 6)       // AXI_READ: RLAST early or missing;
                                               // AXI_WRITE: burst cut by a core reset (fatal)

// One logged event.
typedef struct {
  uint32_t info;  // LOG_INFO; 0 when the log was empty
  uint32_t addr;
  uint32_t time;
} ib_fault_entry_t;

static inline uint32_t ib_fault_read(uint32_t offset) {
  return *(volatile uint32_t *)(uintptr_t)(IB_FAULT_BASE + offset);
}

static inline void ib_fault_write(uint32_t offset, uint32_t value) {
  *(volatile uint32_t *)(uintptr_t)(IB_FAULT_BASE + offset) = value;
}

// Reads and removes the oldest log entry; returns 0 when the log was empty.
static inline int ib_fault_log_pop(ib_fault_entry_t *entry) {
  entry->info = ib_fault_read(IB_FAULT_LOG_INFO);
  if ((entry->info & IB_FAULT_LOG_VALID) == 0) return 0;
  entry->addr = ib_fault_read(IB_FAULT_LOG_ADDR);
  entry->time = ib_fault_read(IB_FAULT_LOG_TIME);
  ib_fault_write(IB_FAULT_LOG_CTRL, IB_FAULT_LOG_POP);
  return 1;
}

// Releases the isolation of the masters in mask (IB_FAULT_AXI_ISO_I, _D) and every quarantined
// ID of both; call after the downstream slave has been reset.
static inline void ib_fault_axi_release(uint32_t mask) {
  ib_fault_write(IB_FAULT_AXI_QUAR_I, 0xFFFFu);
  ib_fault_write(IB_FAULT_AXI_QUAR_D, 0xFFFFu);
  ib_fault_write(IB_FAULT_AXI_ISO, mask);
}

// Starts the windowed watchdog: timeout and window in watchdog-clock cycles.
static inline void ib_fault_wdt_start(uint32_t timeout, uint32_t window) {
  ib_fault_write(IB_FAULT_WDT_TIMEOUT, timeout);
  ib_fault_write(IB_FAULT_WDT_WINDOW, window);
  ib_fault_write(IB_FAULT_WDT_CTRL, 1u);
}

// Refreshes the windowed watchdog with the two-key sequence.
static inline void ib_fault_wdt_refresh(void) {
  ib_fault_write(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY1);
  ib_fault_write(IB_FAULT_WDT_REFRESH, IB_FAULT_WDT_KEY2);
}

// Acknowledges the fault NMI (call from the NMI handler once the log has been read).
static inline void ib_fault_nmi_ack(void) {
  ib_fault_write(IB_FAULT_NMI_ACK, IB_FAULT_NMI_ACK_ACK);
}

// Reads the first uncorrected or fatal event since power-on; returns 0 when there is none.
static inline int ib_fault_first(ib_fault_entry_t *entry) {
  entry->info = ib_fault_read(IB_FAULT_FIRST_INFO);
  entry->addr = ib_fault_read(IB_FAULT_FIRST_ADDR);
  entry->time = ib_fault_read(IB_FAULT_FIRST_TIME);
  return (entry->info & IB_FAULT_LOG_VALID) != 0;
}

// Freezes the lockable registers until reset.
static inline void ib_fault_lock(void) { ib_fault_write(IB_FAULT_CTRL, IB_FAULT_CTRL_LOCK); }

#endif  // IB_FAULT_H
