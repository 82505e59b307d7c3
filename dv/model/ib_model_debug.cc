// ib_model_debug.cc: debug mode of the reference model (doc/debug.rst, "Run control", "Debug
// CSRs", "Triggers"): entry by ebreak with dcsr.ebreakm/ebreaku and by a trigger with action 1
// (from Step), the halts the model cannot know (halt request, halt-on-reset, the end of a
// single step) and the resume, told by the test bench; abstract register access while halted.
#include <cstdio>
#include <string>

#include "ib_model.h"

namespace ib {

namespace {

constexpr uint32_t kCsrDcsr = 0x7B0;
constexpr uint32_t kCsrDpc = 0x7B1;
constexpr uint32_t kCsrDscratch0 = 0x7B2;
constexpr uint32_t kCsrDscratch1 = 0x7B3;
constexpr uint32_t kCsrTdata1 = 0x7A1;
constexpr uint32_t kCsrTdata2 = 0x7A2;
constexpr uint32_t kCsrMip = 0x344;
constexpr uint32_t kCsrMcycle = 0xB00;
constexpr uint32_t kCsrMcycleh = 0xB80;
constexpr uint32_t kCsrCycle = 0xC00;
constexpr uint32_t kCsrCycleh = 0xC80;
constexpr uint32_t kCsrTime = 0xC01;
constexpr uint32_t kCsrTimeh = 0xC81;
constexpr uint32_t kMstatusMprv = 1u << 17;
// The dcsr fields a debugger write sets (cause is read-only, prv is WARL over U and M).
constexpr uint32_t kDcsrWritable =
    kDcsrEbreakm | kDcsrEbreaku | kDcsrStepie | kDcsrStopcount | kDcsrStoptime | kDcsrStep;

std::string Format(const char* fmt, uint32_t a, uint32_t b = 0, uint32_t c = 0) {
  char buf[240];
  std::snprintf(buf, sizeof buf, fmt, a, b, c);
  return buf;
}

uint32_t PrvOf(Priv p) { return p == Priv::kMachine ? 3u : 0u; }

}  // namespace

uint32_t IbModel::dcsr() const { return kDcsrDebugver | dcsr_; }

void IbModel::Ebreak() const {
  const bool enter = priv_ == Priv::kMachine ? (dcsr_ & kDcsrEbreakm) != 0
                                             : (dcsr_ & kDcsrEbreaku) != 0;
  if (enter) throw DebugSignal{kDebugCauseEbreak};
  const uint32_t tval = cfg_.ebreak_tval_pc ? cur_.pc : 0u;
  throw TrapSignal{kExcBreakpoint, tval};
}

// dpc = the instruction that did not execute (the next one to retire), dcsr.cause and
// dcsr.prv = the privilege; debug mode runs in M-mode.
void IbModel::EnterDebug(uint32_t cause) {
  dpc_ = pc_ & ~1u;
  dcsr_ = (dcsr_ & ~(kDcsrCause | kDcsrPrv)) | (cause << kDcsrCauseShift) | PrvOf(priv_);
  priv_ = Priv::kMachine;
  halted_ = true;
  step_armed_ = false;
  step_done_ = false;
}

uint32_t IbModel::DcsrWarl(uint32_t value) const {
  const uint32_t prv = (value & kDcsrPrv) == 3u ? 3u : 0u;
  return (value & kDcsrWritable) | (dcsr_ & kDcsrCause) | prv;
}

std::string IbModel::DebugHalt(uint32_t dpc, uint32_t cause, uint32_t prv) {
  if (halted_) return "a debug-mode entry while the model is in debug mode";
  if (cause == kDebugCauseEbreak || cause == kDebugCauseTrigger) {
    // The model decides these itself: its next instruction must enter debug mode so.
    IbModel next = *this;
    const Retirement r = next.Step(nullptr);
    if (!r.debug_entry) {
      return Format(r.trap ? "dcsr.cause %u, but the model's next instruction (pc 0x%08x) traps "
                             "with mcause %u"
                           : "dcsr.cause %u, but the model's next instruction (pc 0x%08x) "
                             "retires",
                    cause, pc_, r.cause);
    }
    if (r.debug_cause != cause) {
      return Format("dcsr.cause %u, but the model's next instruction (pc 0x%08x) enters debug "
                    "mode with cause %u",
                    cause, pc_, r.debug_cause);
    }
    if ((dpc & ~1u) != next.dpc_) {
      return Format("dpc 0x%08x, the model's 0x%08x", dpc, next.dpc_);
    }
    if (prv != (next.dcsr_ & kDcsrPrv)) {
      return Format("dcsr.prv %u, the model's %u", prv, next.dcsr_ & kDcsrPrv);
    }
    *this = next;
    return "";
  }
  if (cause == kDebugCauseStep) {
    if (step_armed_) return "a step halt before the stepped instruction's record";
    if (!step_done_) return "a step halt without a single step";
  } else if (cause != kDebugCauseHaltReq && cause != kDebugCauseResetHalt) {
    return Format("dcsr.cause %u is not a halt cause", cause);
  }
  if ((dpc & ~1u) != (pc_ & ~1u)) {
    return Format("dpc 0x%08x, the model's next instruction is at 0x%08x", dpc, pc_);
  }
  if (prv != PrvOf(priv_)) {
    return Format("dcsr.prv %u, the model's privilege %u", prv, PrvOf(priv_));
  }
  EnterDebug(cause);
  return "";
}

std::string IbModel::DebugResume() {
  if (!halted_) return "a resume while the model is not in debug mode";
  pc_ = dpc_;
  priv_ = (dcsr_ & kDcsrPrv) == 3u ? Priv::kMachine : Priv::kUser;
  // A resume to a privilege below M clears mstatus.MPRV (debug specification, dret).
  if (priv_ != Priv::kMachine) mstatus_ &= ~kMstatusMprv;
  halted_ = false;
  step_armed_ = (dcsr_ & kDcsrStep) != 0;
  step_done_ = false;
  return "";
}

std::string IbModel::DebugRecordError() const {
  if (halted_) return "a record while the core is in debug mode";
  if (step_done_) return "a second record after a single step, without the step's halt";
  return "";
}

void IbModel::DebugRecordDone() {
  if (step_armed_) {
    step_armed_ = false;
    step_done_ = true;
  }
}

std::string IbModel::DebugRegWrite(bool is_csr, uint32_t addr, uint32_t value) {
  if (!halted_) return "an abstract register write while the model is not in debug mode";
  if (!is_csr) {
    if (addr >= 32) return Format("no GPR %u", addr);
    if (addr != 0) x_[addr] = value;
    return "";
  }
  switch (addr) {
    case kCsrDcsr: dcsr_ = DcsrWarl(value); return "";
    case kCsrDpc: dpc_ = value & ~1u; return "";
    case kCsrDscratch0: dscratch_[0] = value; return "";
    case kCsrDscratch1: dscratch_[1] = value; return "";
    // The debugger may set dmode and action 1; its writes reach a trigger with dmode.
    case kCsrTdata1:
      // Sdtrig: a write that sets dmode behind a trigger with dmode 0 and chain 1 is ignored.
      if ((value & (1u << 27)) && tselect_ > 0 && !(tdata1_[tselect_ - 1] & (1u << 27)) &&
          (tdata1_[tselect_ - 1] & (1u << 11))) {
        return "";
      }
      tdata1_[tselect_] = TriggerWarl(tselect_, value, true);
      return "";
    case kCsrTdata2: tdata2_[tselect_] = value; return "";
    default: break;
  }
  if (!CsrExists(addr)) return Format("the model has no CSR 0x%03x", addr);
  if ((addr >> 10) == 3u) return Format("CSR 0x%03x is read-only", addr);
  try {
    CsrWrite(addr, value);
  } catch (const TrapSignal&) {
    return Format("the model refuses the write of CSR 0x%03x", addr);
  }
  return "";
}

std::string IbModel::DebugRegRead(bool is_csr, uint32_t addr, uint32_t value) const {
  if (!halted_) return "an abstract register read while the model is not in debug mode";
  uint32_t expected = 0;
  uint32_t mask = 0xffffffffu;
  if (!is_csr) {
    if (addr >= 32) return Format("no GPR %u", addr);
    expected = x_[addr];
  } else {
    switch (addr) {
      case kCsrDcsr:
        expected = dcsr();
        mask = ~kDcsrNmip;  // the RTL's pending NMI
        break;
      case kCsrDpc: expected = dpc_; break;
      case kCsrDscratch0: expected = dscratch_[0]; break;
      case kCsrDscratch1: expected = dscratch_[1]; break;
      // Values from outside the model: mip, the cycle counter and the timer.
      case kCsrMip:
      case kCsrMcycle:
      case kCsrMcycleh:
      case kCsrCycle:
      case kCsrCycleh:
      case kCsrTime:
      case kCsrTimeh:
        return "";
      default: {
        if (!CsrExists(addr)) return Format("the model has no CSR 0x%03x", addr);
        bool external = false;
        expected = CsrRead(addr, &external);
        break;
      }
    }
  }
  if ((value & mask) == (expected & mask)) return "";
  return Format(is_csr ? "CSR 0x%03x reads 0x%08x, the model's 0x%08x"
                       : "x%u reads 0x%08x, the model's 0x%08x",
                addr, value, expected);
}

}  // namespace ib
