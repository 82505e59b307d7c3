// ib_irq_model.h: transaction-level model of the interrupt controller (block 0 of the
// system-register window) and of the machine timer (block 1), written from doc/irq.rst.
//
// The model holds every register of both blocks, the pending and in-service bits, the current
// level, the source in service and the nesting stack. It is advanced by two kinds of events:
// the sampled interrupt inputs of every core cycle (Lines), which apply the level and edge
// pending rules, and the architectural events that IbModel reports at retirement (register
// writes, a controller entry, the pop of an mret). CheckEntry decides whether an entry that
// the RTL took may be taken (the source is pending, enabled, above the threshold and the
// current level, not in service), whether it comes inside the documented window (no earlier
// than kOfferCycles after a line set its pending bit: the input register, the two tree stages
// and the offer register of doc/irq.rst, "Latency") and whether it is the winner: no eligible
// source of higher rank (higher priority, then the lower number) has been pending for
// kOfferCycles, with no register write in that window and no entry or pop in the window from
// the cycle after it (the controller applies those one cycle after the core's record).
// Register writes reach the model when they retire, after the RTL has performed them, so the
// window after one is measured from its retirement (later than the RTL's write: never a false
// winner). Registers
// whose value depends on the cycle of the read (ISR, IPR, WIN, MTIME, MTIMEH) take the RTL's
// value, within bounds.
// The pop: the mret that ends a pushed handler pops the stack, whatever mcause holds; the
// model's count of exceptions open since the entry decides it (IbModel, doc/irq.rst, Return).
#ifndef IB_IRQ_MODEL_H
#define IB_IRQ_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

namespace ib {

// Context that the core hands to the controller on an entry and takes back on the pop.
struct IrqCtx {
  uint32_t mepc = 0;
  uint32_t mcause = 0;
  uint32_t mpie = 0;
  uint32_t mpp = 0;
  uint32_t exc = 0;  // exceptions open at the entry, restored by the pop
};

class IrqModel {
 public:
  // Cycles after which a change of the controller's state is visible in the offer (the two
  // tree stages, the offer register and the settling, with margin for the cycles between the
  // memory stage and retirement).
  static constexpr uint64_t kSettleCycles = 12;
  // Cycles from the clock edge that sets a pending bit from a line to the first cycle in which
  // the core can take that source, in the cycles of the retire stream (doc/irq.rst, Latency:
  // the input register and pending bit, tree stage 1, WIN, the offer; the core takes the offer
  // in the cycle after it). A source pending for this long is in the offer.
  static constexpr uint64_t kOfferCycles = 4;
  // Tolerance of an MTIME read against the model's estimate: the read happens in the memory
  // stage, the record comes at retirement.
  static constexpr uint64_t kTimeSlack = 64;
  static constexpr uint32_t kCauseExternal = 0x8000000Bu;

  IrqModel(uint32_t sources, uint32_t prio_bits);
  void Reset();

  // Register access of one word at offset (in the 64 KiB window) by a word request; block 0 is
  // the controller, block 1 the timer. Accepts: the access is answered without err (the offset
  // has a register, a write is not to a read-only register and has be = 1111; U-mode is
  // checked by the caller).
  bool Accepts(uint32_t offset, bool write, uint32_t be) const;
  // The value of a read; false when the register's value depends on the cycle of the read
  // (the caller takes the RTL's value and calls CheckTimedRead).
  bool Read(uint32_t offset, uint32_t* value) const;
  // A timed register's value as the RTL read it: "" or why it is impossible.
  std::string CheckTimedRead(uint32_t offset, uint32_t value);
  void Write(uint32_t offset, uint32_t value);

  // The interrupt inputs irq_i as the controller captures them at the edge of cycle.
  void Lines(uint64_t cycle, uint64_t lines);
  // The cycle of the record being stepped (retirement or entry).
  void SetCycle(uint64_t cycle) {
    if (cycle > now_) now_ = cycle;
  }

  // Controller entry of source id with the priority the RTL offered; "" when the model agrees
  // that it may be taken now and that id wins.
  std::string CheckEntry(uint32_t id, uint32_t level) const;
  uint32_t Vector(uint32_t id) const { return vec_[id] & ~1u; }
  void Enter(uint32_t id, const IrqCtx& ctx);
  // Entry of the machine software (code 3) or timer (code 7) interrupt at its CPRIO level.
  void EnterCore(uint32_t code, const IrqCtx& ctx);
  uint32_t CoreLevel(uint32_t code) const { return code == 7 ? timer_level_ : soft_level_; }
  bool StackValid() const { return !stack_.empty(); }
  const IrqCtx& Top() const { return stack_.back().ctx; }
  void Pop();

  // Machine software and timer interrupts: "" when an entry of cause (3 or 7) may be taken
  // now (the request present, its level above the current level, no controller source or
  // other request of a higher rank).
  std::string CheckCoreInterrupt(uint32_t cause, uint32_t mie) const;
  bool Msip() const { return msip_ != 0; }

  // Probes for the tests and the self-test.
  uint32_t level() const { return level_; }
  uint32_t depth() const { return static_cast<uint32_t>(stack_.size()); }
  bool pending(uint32_t i) const { return src_[i].ip; }
  bool active(uint32_t i) const { return src_[i].act; }
  bool edge(uint32_t i) const { return i < n_ && src_[i].edge; }

 private:
  struct Source {
    bool ip = false;
    bool sw = false;          // the pending bit was set by ISP
    bool act = false;
    bool ie = false;
    bool edge = false;        // TRIG
    uint32_t prio = 0;
    bool line = false;        // irq_i registered once
    bool irq = false;         // irq_i at the last sampled edge
    uint64_t ip_since = 0;    // cycle from which ip has been set without a break
    uint64_t ip_last = 0;     // last cycle in which ip was set
    bool ip_ever = false;
    uint64_t act_end = 0;     // last cycle in which the popped act still holds the line off
  };
  struct StackEntry {
    IrqCtx ctx;
    uint32_t level;
    uint32_t src;
    bool src_valid;
    uint32_t kind;
  };
  static constexpr uint32_t kKindSource = 0;
  static constexpr uint32_t kKindTimer = 1;
  static constexpr uint32_t kKindSoft = 2;

  uint32_t Word(uint32_t first, bool Source::*field) const;  // bitmap word of sources
  void SetIp(uint32_t i, bool v);
  bool Eligible(uint32_t i) const;
  // Higher rank: higher priority, then the lower source number.
  bool Outranks(uint32_t a, uint32_t b) const;
  uint64_t MtimeAt(uint64_t cycle) const { return mtime_off_ + cycle; }
  // A register write, known at its retirement (after the RTL has performed it).
  void Changed() { changed_ = now_; }
  // An entry or a pop: the controller applies it in the next cycle, so its state holds from
  // two cycles after the record and reaches the offer kOfferCycles + 1 cycles after it.
  void ChangedNext() { changed_ = now_ + 1; }
  // Cycles since cycle c (0 while c is still ahead).
  uint64_t Since(uint64_t c) const { return now_ > c ? now_ - c : 0; }

  uint32_t n_;
  uint32_t prio_bits_;
  std::vector<Source> src_;
  std::vector<uint32_t> vec_;
  std::vector<StackEntry> stack_;
  uint32_t mer_ = 0;
  uint32_t thresh_ = 0;
  uint32_t level_ = 0;
  uint32_t cur_src_ = 0;
  bool cur_valid_ = false;
  uint32_t cur_kind_ = 0;
  uint32_t timer_level_ = 1;  // CPRIO
  uint32_t soft_level_ = 1;
  uint32_t uguard_ = 1;       // UGUARD
  uint64_t now_ = 0;
  uint64_t changed_ = 0;  // cycle of the last register write, or the cycle after an entry or pop

  // Timer: mtime = mtime_off_ + cycle (modulo 2^64) once known from a read or a write.
  bool mtime_known_ = false;
  uint64_t mtime_off_ = 0;
  uint64_t mtimecmp_ = ~0ull;
  uint32_t msip_ = 0;
  uint64_t msip_changed_ = 0;
};

}  // namespace ib

#endif  // IB_IRQ_MODEL_H
