// ib_irq_model.cc: the interrupt controller and the machine timer (doc/irq.rst).
#include "ib_irq_model.h"

#include <cstdio>

namespace ib {

namespace {

// Block 0 (controller) and block 1 (timer) offsets in the system-register window.
constexpr uint32_t kIsr = 0x000;
constexpr uint32_t kIpr = 0x008;
constexpr uint32_t kIer = 0x010;
constexpr uint32_t kIar = 0x018;
constexpr uint32_t kSie = 0x020;
constexpr uint32_t kCie = 0x028;
constexpr uint32_t kIsp = 0x030;
constexpr uint32_t kTrig = 0x038;
constexpr uint32_t kAct = 0x040;
constexpr uint32_t kIvr = 0x048;
constexpr uint32_t kMer = 0x04C;
constexpr uint32_t kLevel = 0x050;
constexpr uint32_t kThresh = 0x054;
constexpr uint32_t kWin = 0x058;
constexpr uint32_t kCprio = 0x060;
constexpr uint32_t kUguard = 0x064;
constexpr uint32_t kPrio = 0x080;
constexpr uint32_t kVec = 0x100;
constexpr uint32_t kVecEnd = 0x200;
constexpr uint32_t kTimer = 0x1000;
constexpr uint32_t kMtime = kTimer + 0x000;
constexpr uint32_t kMtimeh = kTimer + 0x004;
constexpr uint32_t kMtimecmp = kTimer + 0x008;
constexpr uint32_t kMtimecmph = kTimer + 0x00C;
constexpr uint32_t kMsip = kTimer + 0x010;
constexpr uint32_t kIvrNone = 0x80000000u;
constexpr uint32_t kMerMe = 1u;
constexpr uint32_t kMerHie = 2u;
constexpr uint32_t kMieMsie = 1u << 3;
constexpr uint32_t kMieMeie = 1u << 11;

std::string Fmt(const char* fmt, unsigned a = 0, unsigned b = 0, unsigned c = 0,
                unsigned d = 0) {
  char buf[240];
  std::snprintf(buf, sizeof buf, fmt, a, b, c, d);
  return buf;
}

// The pair register (two words, sources 0..31 and 32..63) that offset falls in, if any.
bool PairBase(uint32_t offset, uint32_t base) { return offset == base || offset == base + 4; }

}  // namespace

IrqModel::IrqModel(uint32_t sources, uint32_t prio_bits)
    : n_(sources > 64 ? 64 : sources), prio_bits_(prio_bits) {
  Reset();
}

void IrqModel::Reset() {
  src_.assign(n_, Source());
  vec_.assign(n_, 0);
  stack_.clear();
  mer_ = 0;
  thresh_ = 0;
  level_ = 0;
  cur_src_ = 0;
  cur_valid_ = false;
  cur_kind_ = kKindSource;
  timer_level_ = 1;
  soft_level_ = 1;
  uguard_ = 1;
  now_ = 0;
  changed_ = 0;
  mtime_known_ = false;
  mtime_off_ = 0;
  mtimecmp_ = ~0ull;
  msip_ = 0;
  msip_changed_ = 0;
}

bool IrqModel::Accepts(uint32_t offset, bool write, uint32_t be) const {
  if (write && be != 0xfu) return false;
  if (offset >= kTimer) return offset <= kMsip;
  const bool ro = offset <= kIpr + 4 || PairBase(offset, kAct) || offset == kIvr ||
                  offset == kLevel || offset == kWin;
  if (offset <= kWin || offset == kCprio || offset == kUguard) return !(write && ro);
  const uint32_t prio_words = (n_ + 7) / 8;
  if (offset >= kPrio && offset < kPrio + 4 * prio_words) return true;
  if (offset >= kVec && offset < kVec + 4 * n_) return true;
  return false;
}

uint32_t IrqModel::Word(uint32_t first, bool Source::*field) const {
  uint32_t v = 0;
  for (uint32_t k = 0; k < 32 && first + k < n_; ++k) {
    if (src_[first + k].*field) v |= 1u << k;
  }
  return v;
}

bool IrqModel::Read(uint32_t offset, uint32_t* value) const {
  const uint32_t first = (offset & 4u) ? 32 : 0;
  *value = 0;
  if (PairBase(offset, kIsr) || PairBase(offset, kIpr) || offset == kWin) return false;
  if (offset == kMtime || offset == kMtimeh) return false;
  if (PairBase(offset, kIer)) {
    *value = Word(first, &Source::ie);
  } else if (PairBase(offset, kTrig)) {
    *value = Word(first, &Source::edge);
  } else if (PairBase(offset, kAct)) {
    *value = Word(first, &Source::act);
  } else if (offset == kIvr) {
    *value = cur_valid_ ? (cur_src_ | (cur_kind_ << 8)) : kIvrNone;
  } else if (offset == kMer) {
    *value = mer_;
  } else if (offset == kLevel) {
    *value = level_ | (static_cast<uint32_t>(stack_.size()) << 8);
  } else if (offset == kThresh) {
    *value = thresh_;
  } else if (offset == kCprio) {
    *value = timer_level_ | (soft_level_ << 8);
  } else if (offset == kUguard) {
    *value = uguard_;
  } else if (offset >= kPrio && offset < kVec) {
    const uint32_t base = 8 * ((offset - kPrio) / 4);
    for (uint32_t j = 0; j < 8 && base + j < n_; ++j) *value |= src_[base + j].prio << (4 * j);
  } else if (offset >= kVec && offset < kVecEnd) {
    *value = vec_[(offset - kVec) / 4] & ~1u;
  } else if (offset == kMtimecmp) {
    *value = static_cast<uint32_t>(mtimecmp_);
  } else if (offset == kMtimecmph) {
    *value = static_cast<uint32_t>(mtimecmp_ >> 32);
  } else if (offset == kMsip) {
    *value = msip_;
  }
  // IAR, SIE, CIE and ISP are write-only: they read 0.
  return true;
}

std::string IrqModel::CheckTimedRead(uint32_t offset, uint32_t value) {
  const uint32_t first = (offset & 4u) ? 32 : 0;
  const uint32_t valid = first >= n_ ? 0u : (n_ - first >= 32 ? ~0u : (1u << (n_ - first)) - 1u);
  if ((PairBase(offset, kIsr) || PairBase(offset, kIpr)) && (value & ~valid) != 0) {
    return Fmt("bits of sources that do not exist are set (0x%08x)", value);
  }
  if (PairBase(offset, kIpr)) {
    // Bits that have held one value for kSettleCycles before the read are known.
    for (uint32_t k = 0; k < 32 && first + k < n_; ++k) {
      const Source& s = src_[first + k];
      const bool rtl = (value >> k) & 1u;
      if (s.ip && now_ - s.ip_since >= kSettleCycles && !rtl) {
        return Fmt("IPR bit %u is clear; source %u has been pending for %u cycles", k, first + k,
                   static_cast<unsigned>(now_ - s.ip_since));
      }
      if (!s.ip && (!s.ip_ever || now_ - s.ip_last >= kSettleCycles) && rtl) {
        return Fmt("IPR bit %u is set; source %u has not been pending", k, first + k);
      }
    }
  }
  if (offset == kWin && (value >> 31)) {
    const uint32_t id = value & 63u;
    const uint32_t prio = (value >> 8) & 15u;
    if (id >= n_) return Fmt("WIN names source %u of %u", id, n_);
    if (Since(changed_) >= kSettleCycles && prio != src_[id].prio) {
      return Fmt("WIN gives source %u priority %u, PRIO holds %u", id, prio, src_[id].prio);
    }
    if (Since(changed_) >= kSettleCycles && !src_[id].ie) {
      return Fmt("WIN names source %u, which is not enabled", id);
    }
  }
  if (offset == kMtime || offset == kMtimeh) {
    const bool high = offset == kMtimeh;
    const uint64_t est = MtimeAt(now_);
    if (!mtime_known_) {
      if (high) return "";
      if (static_cast<uint64_t>(value) > now_ + kTimeSlack) {
        return Fmt("first MTIME read 0x%08x exceeds the cycle count %u", value,
                   static_cast<unsigned>(now_));
      }
      mtime_known_ = true;
      mtime_off_ = static_cast<uint64_t>(value) - now_;
      return "";
    }
    const uint64_t lo = est - kTimeSlack;
    const uint64_t hi = est + kTimeSlack;
    if (high) {
      const uint32_t vl = static_cast<uint32_t>(lo >> 32);
      const uint32_t vh = static_cast<uint32_t>(hi >> 32);
      if (value != vl && value != vh) {
        return Fmt("MTIMEH 0x%08x, model 0x%08x..0x%08x", value, vl, vh);
      }
      return "";
    }
    const uint32_t d = value - static_cast<uint32_t>(lo);
    if (d > 2 * kTimeSlack) {
      return Fmt("MTIME 0x%08x, model 0x%08x +- %u", value, static_cast<uint32_t>(est),
                 static_cast<unsigned>(kTimeSlack));
    }
  }
  return "";
}

void IrqModel::SetIp(uint32_t i, bool v) {
  Source& s = src_[i];
  if (v && !s.ip) s.ip_since = now_;
  if (v || s.ip) {
    s.ip_last = now_;
    s.ip_ever = true;
  }
  s.ip = v;
  if (!v) s.sw = false;
}

void IrqModel::Write(uint32_t offset, uint32_t value) {
  const uint32_t first = (offset & 4u) ? 32 : 0;
  auto each = [&](auto fn) {
    for (uint32_t k = 0; k < 32 && first + k < n_; ++k) {
      if ((value >> k) & 1u) fn(src_[first + k], first + k);
    }
  };
  if (offset >= kTimer) {
    const uint64_t est = MtimeAt(now_);
    if (offset == kMtime) {
      mtime_off_ = ((est & 0xffffffff00000000ull) | value) - now_;
      mtime_known_ = true;
    } else if (offset == kMtimeh) {
      mtime_off_ = ((est & 0xffffffffull) | (static_cast<uint64_t>(value) << 32)) - now_;
      mtime_known_ = true;
    } else if (offset == kMtimecmp) {
      mtimecmp_ = (mtimecmp_ & 0xffffffff00000000ull) | value;
    } else if (offset == kMtimecmph) {
      mtimecmp_ = (mtimecmp_ & 0xffffffffull) | (static_cast<uint64_t>(value) << 32);
    } else if (offset == kMsip) {
      if ((value & 1u) != msip_) msip_changed_ = now_;
      msip_ = value & 1u;
    }
    return;
  }
  Changed();
  if (PairBase(offset, kIer)) {
    for (uint32_t k = 0; k < 32 && first + k < n_; ++k) src_[first + k].ie = (value >> k) & 1u;
  } else if (PairBase(offset, kIar)) {
    each([&](Source&, uint32_t i) { SetIp(i, false); });
  } else if (PairBase(offset, kSie)) {
    each([](Source& s, uint32_t) { s.ie = true; });
  } else if (PairBase(offset, kCie)) {
    each([](Source& s, uint32_t) { s.ie = false; });
  } else if (PairBase(offset, kIsp)) {
    each([&](Source& s, uint32_t i) {
      SetIp(i, true);
      s.sw = true;
    });
  } else if (PairBase(offset, kTrig)) {
    for (uint32_t k = 0; k < 32 && first + k < n_; ++k) src_[first + k].edge = (value >> k) & 1u;
  } else if (offset == kMer) {
    mer_ = value & (kMerMe | kMerHie);
  } else if (offset == kThresh) {
    thresh_ = value & ((1u << prio_bits_) - 1u);
  } else if (offset == kCprio) {
    timer_level_ = value & ((1u << prio_bits_) - 1u);
    soft_level_ = (value >> 8) & ((1u << prio_bits_) - 1u);
  } else if (offset == kUguard) {
    uguard_ = value & 0xfu;
  } else if (offset >= kPrio && offset < kVec) {
    const uint32_t base = 8 * ((offset - kPrio) / 4);
    for (uint32_t j = 0; j < 8 && base + j < n_; ++j) {
      src_[base + j].prio = (value >> (4 * j)) & ((1u << prio_bits_) - 1u);
    }
  } else if (offset >= kVec && offset < kVecEnd) {
    vec_[(offset - kVec) / 4] = value & ~1u;
  }
}

// The pending rules of doc/irq.rst at one clock edge, for the input changes; the register
// writes, the acknowledge and the pop are applied when they retire.
void IrqModel::Lines(uint64_t cycle, uint64_t lines) {
  if (cycle > now_) now_ = cycle;
  for (uint32_t i = 0; i < n_; ++i) {
    Source& s = src_[i];
    const bool in = (lines >> i) & 1u;
    if (s.edge) {
      if (in && !s.line) SetIp(i, true);
    } else if (in && !s.act && now_ > s.act_end) {
      SetIp(i, true);
    } else if (!in && !s.sw && s.ip) {
      SetIp(i, false);
    }
    if (s.ip) s.ip_last = now_;
    s.line = in;
    s.irq = in;
  }
}

bool IrqModel::Eligible(uint32_t i) const {
  const Source& s = src_[i];
  return s.ip && s.ie && s.prio > thresh_ && !s.act;
}

bool IrqModel::Outranks(uint32_t a, uint32_t b) const {
  if (src_[a].prio != src_[b].prio) return src_[a].prio > src_[b].prio;
  return a < b;
}

std::string IrqModel::CheckEntry(uint32_t id, uint32_t level) const {
  if (id >= n_) return Fmt("the RTL entered source %u of %u", id, n_);
  const Source& s = src_[id];
  if ((mer_ & (kMerMe | kMerHie)) != (kMerMe | kMerHie)) {
    return Fmt("MER is 0x%x: ME and HIE are not both set", mer_);
  }
  if (level != s.prio) return Fmt("offered priority %u, PRIO of source %u is %u", level, id, s.prio);
  if (!s.ie) return Fmt("source %u is not enabled", id);
  if (s.act) return Fmt("source %u is in service", id);
  if (s.prio <= thresh_) return Fmt("source %u: priority %u is not above THRESH %u", id, s.prio,
                                    thresh_);
  if (s.prio <= level_) return Fmt("source %u: priority %u is not above the current level %u",
                                   id, s.prio, level_);
  if (stack_.size() >= (1u << prio_bits_) - 1u) return "the nesting stack is full";
  if (!s.ip && !(s.ip_ever && now_ - s.ip_last <= kSettleCycles)) {
    return Fmt("source %u has not been pending", id);
  }
  // Too early: a pending bit set by its line is in the offer kOfferCycles later at the
  // earliest (a software request reaches the model at the retirement of its ISP write, after
  // the RTL has performed it, so it is not timed).
  if (s.ip && !s.sw && now_ - s.ip_since < kOfferCycles) {
    return Fmt("source %u entered %u cycles after its pending bit was set; the window is %u",
               id, static_cast<unsigned>(now_ - s.ip_since),
               static_cast<unsigned>(kOfferCycles));
  }
  if (Since(changed_) < kOfferCycles) return "";
  for (uint32_t c = 0; c < n_; ++c) {
    if (c == id || !Eligible(c) || src_[c].prio <= level_ || !Outranks(c, id)) continue;
    if (now_ - src_[c].ip_since >= kOfferCycles) {
      return Fmt("source %u (priority %u) outranks source %u and has been pending for %u cycles",
                 c, src_[c].prio, id, static_cast<unsigned>(now_ - src_[c].ip_since));
    }
  }
  return "";
}

void IrqModel::Enter(uint32_t id, const IrqCtx& ctx) {
  stack_.push_back(StackEntry{ctx, level_, cur_src_, cur_valid_, cur_kind_});
  Source& s = src_[id];
  level_ = s.prio;
  cur_src_ = id;
  cur_valid_ = true;
  cur_kind_ = kKindSource;
  s.act = true;
  // The controller applies the acknowledge in the cycle after the entry: edges sampled up to
  // and including the entry's cycle are merged into the request entered, and a rising edge
  // sampled in the next cycle (Lines, after this call) is a new request.
  SetIp(id, false);
  s.sw = false;
  ChangedNext();
}

void IrqModel::EnterCore(uint32_t code, const IrqCtx& ctx) {
  stack_.push_back(StackEntry{ctx, level_, cur_src_, cur_valid_, cur_kind_});
  level_ = CoreLevel(code);
  cur_src_ = 0;
  cur_valid_ = true;
  cur_kind_ = code == 7 ? kKindTimer : kKindSoft;
  ChangedNext();
}

void IrqModel::Pop() {
  if (stack_.empty()) return;
  if (cur_valid_ && cur_kind_ == kKindSource) {
    // act falls in the cycle after the pop's: a level line sets ip again one cycle later.
    src_[cur_src_].act = false;
    src_[cur_src_].act_end = now_ + 1;
  }
  const StackEntry e = stack_.back();
  stack_.pop_back();
  level_ = e.level;
  cur_src_ = e.src;
  cur_valid_ = e.src_valid;
  cur_kind_ = e.kind;
  ChangedNext();
}

std::string IrqModel::CheckCoreInterrupt(uint32_t cause, uint32_t mie) const {
  const uint32_t code = cause & 0x7fffffffu;
  const uint32_t lvl = CoreLevel(code);
  if (lvl <= level_) {
    return Fmt("cause %u at level %u taken at the current level %u (depth %u)", code, lvl,
               level_, static_cast<unsigned>(stack_.size()));
  }
  if (stack_.size() >= (1u << prio_bits_) - 1u) return "the nesting stack is full";
  if (code == 3 && !msip_) return "MSIP is clear";
  if (code == 7) {
    const uint64_t upper = (mtime_known_ ? MtimeAt(now_) : now_) + kTimeSlack;
    if (upper < mtimecmp_) return "mtime is below mtimecmp";
    if (msip_ && (mie & kMieMsie) && soft_level_ >= timer_level_ && soft_level_ > level_ &&
        now_ - msip_changed_ >= kSettleCycles) {
      return "the software interrupt is pending and ranks above the timer";
    }
  }
  if ((mie & kMieMeie) && (mer_ & (kMerMe | kMerHie)) == (kMerMe | kMerHie) &&
      Since(changed_) >= kSettleCycles) {
    for (uint32_t c = 0; c < n_; ++c) {
      if (Eligible(c) && src_[c].prio > level_ && src_[c].prio >= lvl &&
          now_ - src_[c].ip_since >= kSettleCycles) {
        return Fmt("controller source %u (priority %u) has been offered for %u cycles", c,
                   src_[c].prio, static_cast<unsigned>(now_ - src_[c].ip_since));
      }
    }
  }
  return "";
}

}  // namespace ib
