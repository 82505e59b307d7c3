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
// kOfferCycles, with no register write, entry or pop in that window. Register writes reach the
// model when they retire, after the RTL has performed them, so the window after one is
// measured from its retirement (later than the RTL's write: never a false winner). Registers
// whose value depends on the cycle of the read (ISR, IPR, WIN, MTIME, MTIMEH) take the RTL's
// value, within bounds.
// The pop: the mret that ends a handler entered through the controller pops the stack
// (MretPops), whatever mcause holds; the mret of an exception, timer or software handler taken
// inside it does not (NoteTrap counts those traps since the innermost controller entry).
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
  bool StackValid() const { return !stack_.empty(); }
  const IrqCtx& Top() const { return stack_.back().ctx; }
  void Pop();
  // A trap other than a controller entry (an exception, a timer or software interrupt), whose
  // handler returns with mret.
  void NoteTrap() { ++other_traps_; }
  // An mret retires: true when it ends the innermost controller handler (then the caller
  // restores the context of Top() and calls Pop()), false when it ends a trap counted by
  // NoteTrap or no controller handler is in service.
  bool MretPops();

  // Machine software and timer interrupts: "" when an entry of cause (3 or 7) may be taken
  // now (the request present, no higher-ranked request). Their priorities come from TLEVEL
  // (block 0, 0x060: [P-1:0] the timer's, [8+P-1:8] the software interrupt's; reset 0), a
  // register layout assumed from the specification's words ("machine timer and software
  // interrupts take part in the priority order and can preempt a controller handler by
  // priority") until doc/irq.rst defines it: with priority 0 the interrupt is taken only
  // while the stack is empty and below every controller source (doc/irq.rst, Ranking); with
  // priority p it is taken when p is above the current level, and a controller source wins
  // over it only with a priority of at least p.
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
    uint64_t edge_cycle = 0;  // last cycle with a rising edge
  };
  struct StackEntry {
    IrqCtx ctx;
    uint32_t level;
    uint32_t src;
    bool src_valid;
    uint32_t other_traps;  // NoteTrap count of the interrupted context
  };

  uint32_t Word(uint32_t first, bool Source::*field) const;  // bitmap word of sources
  void SetIp(uint32_t i, bool v);
  bool Eligible(uint32_t i) const;
  // Higher rank: higher priority, then the lower source number.
  bool Outranks(uint32_t a, uint32_t b) const;
  uint64_t MtimeAt(uint64_t cycle) const { return mtime_off_ + cycle; }
  void Changed() { changed_ = now_; }

  uint32_t n_;
  uint32_t prio_bits_;
  std::vector<Source> src_;
  std::vector<uint32_t> vec_;
  std::vector<StackEntry> stack_;
  uint32_t mer_ = 0;
  uint32_t thresh_ = 0;
  uint32_t tlevel_ = 0;   // TLEVEL (assumed layout, CheckCoreInterrupt)
  uint32_t level_ = 0;
  uint32_t cur_src_ = 0;
  bool cur_valid_ = false;
  uint64_t now_ = 0;
  uint64_t changed_ = 0;  // cycle of the last register write, entry or pop
  uint32_t other_traps_ = 0;  // traps since the innermost controller entry, not yet returned

  // Timer: mtime = mtime_off_ + cycle (modulo 2^64) once known from a read or a write.
  bool mtime_known_ = false;
  uint64_t mtime_off_ = 0;
  uint64_t mtimecmp_ = ~0ull;
  uint32_t msip_ = 0;
  uint64_t msip_changed_ = 0;
};

}  // namespace ib

#endif  // IB_IRQ_MODEL_H
