// ib_model_dpi.cc: DPI-C checker of the reference model (dv/env/ib_model_dpi.svh).
//
// The test bench hands every retirement record of the RTL, in program order, to
// ib_model_retire. The model steps one instruction and compares PC, instruction bits,
// destination register and value, memory effect (a load's address; a write's word address,
// byte enables and the data in the enabled lanes), and trap with cause and mtval; where the
// record carries them (ib_model_retire_ext), the privilege and the CSR write. A mismatch
// prints both sides field by field and returns nonzero. A peripheral load takes its bytes from
// the word the test bench's peripheral agent answered (ib_model_bus_word). Other reads the
// model cannot know take the RTL's value: loads from a volatile range (ib_model_add_volatile)
// and the core-local registers, and CSR reads of mcycle, mcycleh, cycle, cycleh, time,
// timeh and mip; the counter reads must stay within the bounds of the cycles that passed
// (ib_model_cycle), and mip reads 0 outside MSIP, MTIP and MEIP.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "ib_elf.h"
#include "ib_model.h"

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define IB_MODEL_HAVE_SVDPI 1
#endif
#endif
#ifndef IB_MODEL_HAVE_SVDPI
typedef unsigned char svBit;
#endif

namespace {

std::unique_ptr<ib::IbModel> g_model;
// The optional fields of the next record (ib_model_retire_ext), consumed by ib_model_retire.
struct RtlRecordExt {
  bool has_priv = false;
  uint32_t priv = 0;
  bool has_csr = false;
  bool csr_we = false;
  uint32_t csr_addr = 0;
  uint32_t csr_wdata = 0;
};
RtlRecordExt g_ext;

// The peripheral port's word for the next record (ib_model_bus_word).
bool g_has_bus_word = false;
uint32_t g_bus_word = 0;

// The cycle of the next record (ib_model_cycle), and the bounds of the counters whose reads
// the model cannot know: a read of the cycle counter (mcycle, cycle and their high halves) or
// of time must not fall below the previous value and may grow by at most the cycles between
// the two records plus kCounterSlack (the read happens in execute, the record comes at
// retirement); the first read is at most the cycle count since time zero plus the slack. Both
// count every core cycle (mcycle, doc/registers.rst; mtime, doc/irq.rst), so while nothing
// stopped the counter since the previous read (running) a read must also have grown by at
// least the cycles between the two records minus the slack. A debug-mode entry (stopcount,
// stoptime), a write of mcountinhibit (mcycle) and a store to the machine timer's block
// (time) end running until the next read. A write of mcycle or mcycleh sets the counter's
// known value.
constexpr uint64_t kCounterSlack = 64;
constexpr uint32_t kMipDefined = (1u << 3) | (1u << 7) | (1u << 11);  // MSIP, MTIP, MEIP
constexpr uint32_t kMtimerBlock = 0x50001000u;
constexpr uint32_t kMtimerBytes = 0x1000u;
uint64_t g_cycle = 0;
bool g_have_cycle = false;
struct CounterBound {
  bool have = false;
  bool running = false;
  uint64_t value = 0;
  uint64_t cycle = 0;
};
CounterBound g_cycle_bound;
CounterBound g_time_bound;

// Checks one read of a bounded counter; returns "" or the reason it is out of bounds.
std::string CheckCounterRead(CounterBound* b, bool high, uint32_t v) {
  char buf[200];
  if (!b->have) {
    if (!high && static_cast<uint64_t>(v) > g_cycle + kCounterSlack) {
      std::snprintf(buf, sizeof buf, "first read 0x%08x exceeds the cycle count %llu", v,
                    static_cast<unsigned long long>(g_cycle));
      return buf;
    }
    if (!high) {
      b->have = true;
      b->running = true;
      b->value = v;
      b->cycle = g_cycle;
    }
    return "";
  }
  const uint64_t elapsed = g_cycle - b->cycle;
  const uint64_t hi = b->value + elapsed + kCounterSlack;
  // While the counter ran, it grew by the cycles that passed (less the slack).
  const uint64_t lo =
      (b->running && elapsed > kCounterSlack) ? b->value + elapsed - kCounterSlack : b->value;
  if (high) {
    if (v < (lo >> 32) || v > (hi >> 32)) {
      std::snprintf(buf, sizeof buf, "high half 0x%08x outside 0x%08x..0x%08x", v,
                    static_cast<uint32_t>(lo >> 32), static_cast<uint32_t>(hi >> 32));
      return buf;
    }
    return "";
  }
  if ((lo >> 32) != (hi >> 32)) return "";  // the low half may wrap: no bound
  if (v < static_cast<uint32_t>(lo) || v > static_cast<uint32_t>(hi)) {
    std::snprintf(buf, sizeof buf,
                  "0x%08x outside 0x%08x..0x%08x (previous read %llu cycles earlier)", v, static_cast<uint32_t>(lo), static_cast<uint32_t>(hi),
                  static_cast<unsigned long long>(g_cycle - b->cycle));
    return buf;
  }
  b->value = (b->value & 0xffffffff00000000ull) | v;
  b->cycle = g_cycle;
  b->running = true;
  return "";
}
ib::ModelConfig g_config;  // the settings of ib_model_configure, applied by ib_model_init
ib::ElfImage g_image;
uint64_t g_records = 0;

// The RTL's side of one record, normalized: a write of x0 is no write.
struct RtlRecord {
  uint32_t pc;
  uint32_t raw;
  bool rvc;
  bool rd_we;
  uint32_t rd;
  uint32_t rd_wdata;
  bool mem_valid;
  bool mem_we;
  uint32_t mem_addr;
  uint32_t mem_be;
  uint32_t mem_wdata;
  bool trap;
  uint32_t cause;
  uint32_t tval;
};

uint32_t ByteMask(uint32_t be) {
  uint32_t m = 0;
  for (int i = 0; i < 4; ++i) {
    if ((be >> i) & 1u) m |= 0xffu << (8 * i);
  }
  return m;
}

class Report {
 public:
  void Row(const char* field, const std::string& rtl, const std::string& model, bool differs) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "    %-10s %-12s %-12s%s\n", field, rtl.c_str(), model.c_str(),
                  differs ? "  <-- differs" : "");
    text_ += buf;
    if (differs) mismatch_ = true;
  }
  bool mismatch() const { return mismatch_; }
  const std::string& text() const { return text_; }

 private:
  std::string text_;
  bool mismatch_ = false;
};

std::string Hex(uint32_t v) {
  char buf[16];
  std::snprintf(buf, sizeof buf, "0x%08x", v);
  return buf;
}

std::string Dec(uint32_t v) { return std::to_string(v); }

std::string Reg(bool we, uint32_t rd) { return we ? "x" + std::to_string(rd) : "-"; }

const char* PrivName(ib::Priv p) { return p == ib::Priv::kMachine ? "M" : "U"; }

}  // namespace

// One setting of the model's configuration for the next ib_model_init: which regions of the
// memory map are built (sysreg, device, mem, uncached) and what the RTL implements (zicbom,
// pmp_regions, pmp_granularity, smrnmi, rnmi_handler and rnmi_exc_handler with 0xffffffff for
// the mtvec base, time, mseccfg, triggers). Returns 0, or 1 for an unknown key (after printing it).
extern "C" int ib_model_configure(const char* key, unsigned int value) {
  const std::string k = key;
  const bool on = value != 0;
  if (k == "sysreg") {
    g_config.sysreg_built = on;
  } else if (k == "device") {
    g_config.device_built = on;
  } else if (k == "mem") {
    g_config.mem_built = on;
  } else if (k == "uncached") {
    g_config.uncached_built = on;
  } else if (k == "zicbom") {
    g_config.zicbom = on;
  } else if (k == "pmp_regions") {
    g_config.pmp_regions = value;
  } else if (k == "pmp_granularity") {
    g_config.pmp_granularity = value;
  } else if (k == "smrnmi") {
    g_config.smrnmi = on;
  } else if (k == "rnmi_handler") {
    g_config.rnmi_handler = value;
  } else if (k == "rnmi_exc_handler") {
    g_config.rnmi_exc_handler = value;
  } else if (k == "time") {
    g_config.time_csr = on;
  } else if (k == "mseccfg") {
    g_config.mseccfg = on;
  } else if (k == "irq_ctrl") {
    g_config.irq_ctrl = on;
  } else if (k == "irq_sources") {
    g_config.irq_sources = value;
  } else if (k == "triggers") {
    g_config.triggers = value;
  } else {
    std::fprintf(stderr, "ib_model: ib_model_configure: unknown key %s\n", key);
    return 1;
  }
  return 0;
}

extern "C" int ib_model_init(const char* elf_path, unsigned int boot_addr, unsigned int hart_id,
                             unsigned int itcm_bytes, unsigned int dtcm_bytes) {
  ib::ModelConfig cfg = g_config;
  cfg.itcm_bytes = itcm_bytes;
  cfg.dtcm_bytes = dtcm_bytes;
  cfg.hart_id = hart_id;
  g_model.reset(new ib::IbModel(cfg));
  g_records = 0;
  g_ext = RtlRecordExt();
  g_has_bus_word = false;
  g_have_cycle = false;
  g_cycle_bound = CounterBound();
  g_time_bound = CounterBound();
  std::string error;
  if (!ib::LoadElf32(elf_path, &g_image, &error)) {
    std::fprintf(stderr, "ib_model: %s\n", error.c_str());
    g_image = ib::ElfImage();
    return 1;
  }
  for (const ib::ElfSegment& seg : g_image.segments) {
    if (!g_model->WriteMemory(seg.paddr, seg.data.data(), seg.data.size())) {
      std::fprintf(stderr,
                   "ib_model: %s: segment at 0x%08x (%zu bytes) lies outside the memory map\n",
                   elf_path, seg.paddr, seg.data.size());
      return 1;
    }
  }
  g_model->Reset(boot_addr);
  return 0;
}

// Segments with file bytes, in ELF order; zero-filled memory (.bss) is left to the start-up code.
extern "C" int ib_model_image_range(unsigned int idx, unsigned int* base, unsigned int* bytes) {
  unsigned int n = 0;
  for (const ib::ElfSegment& seg : g_image.segments) {
    if (seg.data.empty()) continue;
    if (n++ == idx) {
      *base = seg.paddr;
      *bytes = static_cast<unsigned int>(seg.data.size());
      return 1;
    }
  }
  return 0;
}

extern "C" unsigned int ib_model_image_read(unsigned int addr) {
  uint32_t v = 0;
  for (uint32_t i = 0; i < 4; ++i) {
    const uint32_t a = addr + i;
    for (const ib::ElfSegment& seg : g_image.segments) {
      if (a - seg.paddr < seg.data.size()) {
        v |= static_cast<uint32_t>(seg.data[a - seg.paddr]) << (8 * i);
        break;
      }
    }
  }
  return v;
}

extern "C" int ib_model_retire(unsigned int pc, unsigned int raw, svBit rvc, svBit rd_we,
                               unsigned int rd, unsigned int rd_wdata, svBit mem_valid,
                               svBit mem_we, unsigned int mem_addr, unsigned int mem_be,
                               unsigned int mem_wdata, svBit trap, unsigned int cause,
                               unsigned int tval) {
  if (!g_model) {
    std::fprintf(stderr, "ib_model: ib_model_retire called before ib_model_init\n");
    return 1;
  }
  const RtlRecord rtl = {pc,         raw,      rvc != 0,      rd_we != 0 && (rd & 31u) != 0,
                         rd & 31u,   rd_wdata, mem_valid != 0, mem_we != 0,
                         mem_addr,   mem_be & 0xfu, mem_wdata, trap != 0,
                         cause,      tval};
  const ib::Priv priv = g_model->priv();
  const uint64_t index = g_records++;
  const std::string debug_error = g_model->DebugRecordError();
  if (!debug_error.empty()) {
    std::fprintf(stderr, "ib_model: MISMATCH at record %llu (pc 0x%08x): %s\n",
                 static_cast<unsigned long long>(index), pc, debug_error.c_str());
    g_ext = RtlRecordExt();
    g_has_bus_word = false;
    return 1;
  }
  const uint32_t external = rd_wdata;
  const ib::Retirement m = g_model->Step(&external, g_has_bus_word ? &g_bus_word : nullptr);
  const RtlRecordExt ext = g_ext;
  g_ext = RtlRecordExt();
  g_has_bus_word = false;
  if (m.debug_entry) {
    std::fprintf(stderr,
                 "ib_model: MISMATCH at record %llu (pc 0x%08x): the model enters debug mode "
                 "with dcsr.cause %u at pc 0x%08x instead, the RTL %s\n",
                 static_cast<unsigned long long>(index), pc, m.debug_cause, m.pc,
                 rtl.trap ? "traps" : "retires");
    return 1;
  }
  g_model->DebugRecordDone();

  Report rep;
  rep.Row("pc", Hex(rtl.pc), Hex(m.pc), rtl.pc != m.pc);
  if (ext.has_priv) {
    const uint32_t mp = static_cast<uint32_t>(m.priv);
    rep.Row("priv", Dec(ext.priv), Dec(mp), ext.priv != mp);
  }
  rep.Row("trap", Dec(rtl.trap), Dec(m.trap), rtl.trap != m.trap);
  // The instruction bits are compared unless the fetch itself faulted in the model.
  if (m.fetched) {
    const uint32_t rtl_raw = rtl.rvc ? (rtl.raw & 0xffffu) : rtl.raw;
    rep.Row("raw", Hex(rtl_raw), Hex(m.raw), rtl_raw != m.raw);
    rep.Row("rvc", Dec(rtl.rvc), Dec(m.rvc), rtl.rvc != m.rvc);
  } else {
    rep.Row("raw", Hex(rtl.raw), "(no fetch)", false);
  }
  if (rtl.trap || m.trap) {
    rep.Row("cause", Hex(rtl.cause), m.trap ? Hex(m.cause) : "-",
            !(rtl.trap && m.trap && rtl.cause == m.cause));
    rep.Row("tval", Hex(rtl.tval), m.trap ? Hex(m.tval) : "-",
            !(rtl.trap && m.trap && rtl.tval == m.tval));
  }
  // A CSR write: the address and the value, either as written or as the CSR holds it (the
  // record's field may carry either); a trapped instruction writes none.
  if (ext.has_csr && (ext.csr_we || (m.csr_write && !m.trap))) {
    const bool m_we = m.csr_write && !m.trap;
    rep.Row("csr_we", Dec(ext.csr_we), Dec(m_we), ext.csr_we != m_we);
    if (ext.csr_we && m_we) {
      rep.Row("csr_addr", Hex(ext.csr_addr), Hex(m.csr), (ext.csr_addr & 0xfffu) != m.csr);
      const bool value_ok = ext.csr_wdata == m.csr_value || ext.csr_wdata == m.csr_wdata;
      rep.Row("csr_wdata", Hex(ext.csr_wdata), Hex(m.csr_value), !value_ok);
    }
  }
  // Counter reads that take the RTL's value: within their bounds.
  if (!m.trap && m.csr_access && g_have_cycle) {
    const uint32_t csr = m.csr;
    const bool cycle_csr = csr == 0xB00 || csr == 0xC00 || csr == 0xB80 || csr == 0xC80;
    const bool time_csr = csr == 0xC01 || csr == 0xC81;
    const bool high = csr == 0xB80 || csr == 0xC80 || csr == 0xC81;
    if ((cycle_csr || time_csr) && m.rd_we && m.external_value) {
      const std::string why =
          CheckCounterRead(cycle_csr ? &g_cycle_bound : &g_time_bound, high, m.rd_wdata);
      rep.Row("counter", Hex(m.rd_wdata), why.empty() ? "in bounds" : why, !why.empty());
    }
    // mip: the bits other than MSIP, MTIP and MEIP are zero (no supervisor mode, no
    // platform-defined local interrupts).
    if (csr == 0x344 && m.rd_we && m.external_value) {
      const bool mip_ok = (m.rd_wdata & ~kMipDefined) == 0;
      rep.Row("mip", Hex(m.rd_wdata), mip_ok ? "defined bits" : "bits outside 0x888 set",
              !mip_ok);
    }
    if (m.csr_write && (csr == 0xB00 || csr == 0xB80)) {
      const uint64_t v = m.csr_value;
      g_cycle_bound.value = csr == 0xB00 ? (g_cycle_bound.value & 0xffffffff00000000ull) | v
                                         : (g_cycle_bound.value & 0xffffffffull) | (v << 32);
      g_cycle_bound.have = true;
      g_cycle_bound.cycle = g_cycle;
    }
    if (m.csr_write && csr == 0x320) g_cycle_bound.running = false;  // mcountinhibit
  }
  if (!m.trap && m.mem_write && m.mem_addr - kMtimerBlock < kMtimerBytes) {
    g_time_bound.running = false;  // mtime or mtimecmp written
  }
  // A read of a controller or timer register that takes the RTL's value: possible.
  if (!g_model->irq_error().empty()) {
    rep.Row("irq_reg", Hex(rtl.rd_wdata), g_model->irq_error(), true);
  }
  if (!rtl.trap && !m.trap) {
    rep.Row("rd", Reg(rtl.rd_we, rtl.rd), Reg(m.rd_we, m.rd),
            rtl.rd_we != m.rd_we || (rtl.rd_we && rtl.rd != m.rd));
    if (rtl.rd_we || m.rd_we) {
      rep.Row("rd_wdata", rtl.rd_we ? Hex(rtl.rd_wdata) : "-",
              m.rd_we ? Hex(m.rd_wdata) + (m.external_value ? "*" : "") : "-",
              !(rtl.rd_we && m.rd_we && rtl.rd_wdata == m.rd_wdata));
    }
    const bool m_valid = m.mem_read || m.mem_write;
    // A failed SC has no memory effect; an RTL that flags its access as a read is accepted,
    // and so is a cache-block operation flagged as a read of its address.
    const bool sc_fail = !m_valid && (m.raw & 0xf800707fu) == 0x1800202fu;
    const bool no_data_ok = sc_fail || m.cbo;
    const bool valid_ok =
        rtl.mem_valid == m_valid || (no_data_ok && rtl.mem_valid && !rtl.mem_we);
    rep.Row("mem_valid", Dec(rtl.mem_valid), Dec(m_valid), !valid_ok);
    if (rtl.mem_valid || m_valid) {
      rep.Row("mem_we", Dec(rtl.mem_we), Dec(m.mem_write), rtl.mem_we != m.mem_write);
      // A load's byte address; a write's word address (its byte lanes are in mem_be).
      if (m_valid || (m.cbo && rtl.mem_valid)) {
        const uint32_t mask = m.mem_write ? ~3u : ~0u;
        rep.Row("mem_addr", Hex(rtl.mem_addr), Hex(m.mem_addr),
                (rtl.mem_addr & mask) != (m.mem_addr & mask));
      }
      if (rtl.mem_we || m.mem_write) {
        rep.Row("mem_be", Hex(rtl.mem_be), Hex(m.mem_be), rtl.mem_be != m.mem_be);
        const uint32_t mask = ByteMask(m.mem_be);
        rep.Row("mem_wdata", Hex(rtl.mem_wdata & mask), Hex(m.mem_wdata & mask),
                (rtl.mem_wdata & mask) != (m.mem_wdata & mask));
      }
    }
  }
  if (!rep.mismatch()) return 0;
  std::fprintf(stderr,
               "ib_model: MISMATCH at record %llu (%llu instructions retired before it), "
               "%s-mode\n    %-10s %-12s %-12s\n%s",
               static_cast<unsigned long long>(index),
               static_cast<unsigned long long>(g_model->retired() - (m.trap ? 0 : 1)),
               PrivName(priv), "field", "rtl", "model", rep.text().c_str());
  std::fprintf(stderr, "    (* = value from outside the model: the RTL or the peripheral agent)\n");
  return 1;
}

// The fields of the next record that the retire port carries only in some trees: the privilege
// the instruction ran in (has_priv) and its CSR write (has_csr: csr_we, address, value).
extern "C" void ib_model_retire_ext(svBit has_priv, unsigned int priv, svBit has_csr,
                                    svBit csr_we, unsigned int csr_addr,
                                    unsigned int csr_wdata) {
  g_ext.has_priv = has_priv != 0;
  g_ext.priv = priv & 3u;
  g_ext.has_csr = has_csr != 0;
  g_ext.csr_we = csr_we != 0;
  g_ext.csr_addr = csr_addr;
  g_ext.csr_wdata = csr_wdata;
}

// The word the peripheral port returned for the load of the next record, from the test bench's
// peripheral model: the model takes the load's bytes from it instead of the RTL's result.
extern "C" void ib_model_bus_word(unsigned int word) {
  g_has_bus_word = true;
  g_bus_word = word;
}

// The core clock cycle of the next record, for the bounds of the counter reads.
extern "C" void ib_model_cycle(unsigned long long cycle) {
  g_cycle = cycle;
  g_have_cycle = true;
  if (g_model) g_model->IrqCycle(cycle);
}

// The interrupt inputs as the controller captures them at the edge of cycle.
extern "C" void ib_model_irq_lines(unsigned long long cycle, unsigned long long lines) {
  if (g_model) g_model->IrqLines(cycle, lines);
}

// A controller entry of the RTL (the interrupt record with mcause 0x8000_000B) before the
// instruction at mepc, of the source id offered with priority level at the acknowledge.
extern "C" int ib_model_irq_entry(unsigned int mepc, unsigned int id, unsigned int level) {
  if (!g_model) {
    std::fprintf(stderr, "ib_model: ib_model_irq_entry called before ib_model_init\n");
    return 1;
  }
  ++g_records;
  if (!g_model->DebugRecordError().empty()) {
    std::fprintf(stderr, "ib_model: MISMATCH controller entry of source %u: %s\n", id,
                 g_model->DebugRecordError().c_str());
    return 1;
  }
  if (mepc != g_model->pc()) {
    std::fprintf(stderr,
                 "ib_model: MISMATCH controller entry of source %u: rtl mepc 0x%08x, model next "
                 "pc 0x%08x\n",
                 id, mepc, g_model->pc());
    return 1;
  }
  const std::string reason = g_model->TakeControllerInterrupt(id, level);
  if (!reason.empty()) {
    std::fprintf(stderr,
                 "ib_model: MISMATCH controller entry of source %u (priority %u, mepc 0x%08x): "
                 "%s\n",
                 id, level, mepc, reason.c_str());
    return 1;
  }
  g_model->DebugRecordDone();
  return 0;
}

// The trigger (1: edge) of source id and the nesting depth, for the entry's coverage.
extern "C" void ib_model_irq_info(unsigned int id, unsigned int* edge, unsigned int* depth) {
  *edge = 0;
  *depth = 0;
  if (!g_model) return;
  *edge = g_model->irq().edge(id) ? 1u : 0u;
  *depth = g_model->irq().depth();
}

// Pops of the controller's nesting stack by mret since the last ib_model_init.
extern "C" unsigned long long ib_model_irq_pops() {
  return g_model ? static_cast<unsigned long long>(g_model->irq_pops()) : 0ull;
}

extern "C" int ib_model_interrupt(unsigned int cause, unsigned int mepc) {
  if (!g_model) {
    std::fprintf(stderr, "ib_model: ib_model_interrupt called before ib_model_init\n");
    return 1;
  }
  ++g_records;
  if (!g_model->DebugRecordError().empty()) {
    std::fprintf(stderr, "ib_model: MISMATCH interrupt (mcause 0x%08x, mepc 0x%08x): %s\n",
                 cause, mepc, g_model->DebugRecordError().c_str());
    return 1;
  }
  if (mepc != g_model->pc()) {
    std::fprintf(stderr,
                 "ib_model: MISMATCH interrupt (mcause 0x%08x): rtl mepc 0x%08x, model next pc "
                 "0x%08x\n",
                 cause, mepc, g_model->pc());
    return 1;
  }
  std::string reason;
  if (!g_model->InterruptEnabled(cause, &reason)) {
    std::fprintf(stderr,
                 "ib_model: MISMATCH interrupt (mcause 0x%08x, mepc 0x%08x) not enabled in the "
                 "model: %s\n",
                 cause, mepc, reason.c_str());
    return 1;
  }
  g_model->TakeInterrupt(cause);
  g_model->DebugRecordDone();
  return 0;
}

// Debug mode (doc/debug.rst): the RTL entered debug mode with dpc and dcsr (cause [8:6], prv
// [1:0]); 0 when the model agrees and enters it too.
extern "C" int ib_model_debug_halt(unsigned int dpc, unsigned int dcsr) {
  if (!g_model) return 1;
  const uint32_t cause = (dcsr & ib::kDcsrCause) >> ib::kDcsrCauseShift;
  const std::string reason = g_model->DebugHalt(dpc, cause, dcsr & ib::kDcsrPrv);
  // dcsr.stopcount and stoptime may hold the counters in debug mode.
  g_cycle_bound.running = false;
  g_time_bound.running = false;
  if (reason.empty()) return 0;
  std::fprintf(stderr,
               "ib_model: MISMATCH debug-mode entry (dpc 0x%08x, dcsr 0x%08x) after %llu "
               "records: %s\n",
               dpc, dcsr, static_cast<unsigned long long>(g_records), reason.c_str());
  return 1;
}

// The RTL left debug mode; 0 when the model was in it.
extern "C" int ib_model_debug_resume() {
  if (!g_model) return 1;
  const std::string reason = g_model->DebugResume();
  if (reason.empty()) return 0;
  std::fprintf(stderr, "ib_model: MISMATCH resume: %s\n", reason.c_str());
  return 1;
}

// An abstract register access that the RTL answered without error: a write (we) is applied,
// a read is compared with data; 0 when the model agrees.
extern "C" int ib_model_debug_reg(svBit we, svBit is_csr, unsigned int addr, unsigned int data) {
  if (!g_model) return 1;
  const std::string reason = we ? g_model->DebugRegWrite(is_csr != 0, addr, data)
                                : g_model->DebugRegRead(is_csr != 0, addr, data);
  if (reason.empty()) return 0;
  std::fprintf(stderr, "ib_model: MISMATCH abstract register %s of %s 0x%03x (0x%08x): %s\n",
               we ? "write" : "read", is_csr ? "CSR" : "GPR", addr, data, reason.c_str());
  return 1;
}

extern "C" void ib_model_mem_write(unsigned int addr, unsigned int data, unsigned int be) {
  if (g_model) g_model->ExternalWrite(addr, data, be);
}

extern "C" void ib_model_poison(unsigned int addr, svBit poisoned) {
  if (!g_model) {
    std::fprintf(stderr, "ib_model: ib_model_poison called before ib_model_init\n");
    return;
  }
  if (!g_model->SetPoison(addr, poisoned != 0)) {
    std::fprintf(stderr,
                 "ib_model: ib_model_poison: 0x%08x lies outside ITCM, DTCM, the peripheral "
                 "window and the regions of the AXI data master\n",
                 addr);
  }
}

extern "C" void ib_model_add_volatile(unsigned int base, unsigned int bytes) {
  if (g_model) g_model->AddVolatile(base, bytes);
}

// The model's current word at addr (plain memory: ITCM, DTCM, Memory, Uncached memory);
// returns 0 outside them.
extern "C" int ib_model_read_word(unsigned int addr, unsigned int* value) {
  *value = 0;
  if (!g_model || !g_model->IsPlainMemory(addr) || !g_model->IsPlainMemory(addr + 3)) return 0;
  uint32_t v = 0;
  for (uint32_t i = 0; i < 4; ++i) {
    uint8_t b = 0;
    g_model->ReadMemoryByte(addr + i, &b);
    v |= static_cast<uint32_t>(b) << (8 * i);
  }
  *value = v;
  return 1;
}

extern "C" int ib_model_is_poisoned(unsigned int addr) {
  return g_model && g_model->IsPoisoned(addr) ? 1 : 0;
}

// The base of the idx-th 4 KiB page of Memory and Uncached memory that the model holds; 0 when
// idx is past the last one.
extern "C" int ib_model_page(unsigned int idx, unsigned int* base) {
  if (!g_model) return 0;
  const std::vector<uint32_t> bases = g_model->PageBases();
  if (idx >= bases.size()) return 0;
  *base = bases[idx];
  return 1;
}

// The address of the idx-th symbol of the program (in name order) whose name starts with
// prefix; 0 when idx is past the last one. Programs name with such symbols the instructions
// whose retire slot a test checks.
extern "C" int ib_model_symbol_prefix(const char* prefix, unsigned int idx, unsigned int* addr) {
  const std::string p = prefix;
  unsigned int n = 0;
  for (const auto& sym : g_image.symbols) {
    if (sym.first.compare(0, p.size(), p) != 0) continue;
    if (n++ == idx) {
      *addr = sym.second;
      return 1;
    }
  }
  return 0;
}

extern "C" unsigned long long ib_model_retired() {
  return g_model ? static_cast<unsigned long long>(g_model->retired()) : 0ull;
}
