// ib_model_run.cc: standalone driver of the reference model.
//
// Runs a bare-metal ELF from the boot address until it writes an odd value to the low word of
// tohost (the end-of-test convention of doc/architecture.rst and Spike's HTIF) and writes a
// commit trace in Spike's --log-commits format, for dv/scripts/spike_compare.py. Stores to the
// console register print their low byte on stdout. The exit status is the test's code
// (tohost >> 1); 255 means the run did not end (instruction limit) or could not start.
//
//   ib_model_run [--itcm=BYTES] [--dtcm=BYTES] [--boot=ADDR] [--hartid=N] [--tohost=ADDR]
//                [--counters=N] [--max-instr=N] [--trace=FILE] [--print=SYM,...] PROGRAM.elf
//
// --counters sets the initial mcycle and minstret: 5 matches Spike, whose boot ROM retires
// five instructions before the program's first. --print prints the final value of the 32-bit
// words at the given symbols (for example bench_cycles,bench_instret) on stderr.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "ib_elf.h"
#include "ib_model.h"

namespace {

constexpr int kExitNoEnd = 255;
constexpr uint32_t kConsoleAddr = 0x40000000u;

bool ParseNumber(const char* text, uint64_t* value) {
  char* end = nullptr;
  const unsigned long long v = std::strtoull(text, &end, 0);
  if (end == text) return false;
  uint64_t scale = 1;
  if (*end == 'K' || *end == 'k') {
    scale = 1024;
    ++end;
  } else if (*end == 'M' || *end == 'm') {
    scale = 1024 * 1024;
    ++end;
  }
  if (*end != '\0') return false;
  *value = v * scale;
  return true;
}

int Usage() {
  std::fprintf(stderr,
               "usage: ib_model_run [--itcm=BYTES] [--dtcm=BYTES] [--boot=ADDR] [--hartid=N]\n"
               "                    [--tohost=ADDR] [--counters=N] [--max-instr=N] "
               "[--trace=FILE]\n                    [--print=SYM,...] PROGRAM.elf\n");
  return kExitNoEnd;
}

}  // namespace

int main(int argc, char** argv) {
  ib::ModelConfig cfg;
  cfg.zicbom = true;  // as Spike's ISA string (model.mk)
  cfg.smrnmi = true;  // likewise: the start-up code sets mnstatus.NMIE
  uint64_t boot = cfg.itcm_base;
  uint64_t tohost = 0;
  bool have_tohost = false;
  uint64_t counters = 0;
  uint64_t max_instr = 20000000;
  std::string trace_path;
  std::string print_syms;
  std::string elf_path;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    const char* eq = std::strchr(arg, '=');
    const std::string key = eq ? std::string(arg, eq - arg) : std::string(arg);
    uint64_t v = 0;
    if (arg[0] != '-') {
      elf_path = arg;
    } else if (key == "--trace" && eq) {
      trace_path = eq + 1;
    } else if (key == "--print" && eq) {
      print_syms = eq + 1;
    } else if (eq && ParseNumber(eq + 1, &v)) {
      if (key == "--itcm") cfg.itcm_bytes = static_cast<uint32_t>(v);
      else if (key == "--dtcm") cfg.dtcm_bytes = static_cast<uint32_t>(v);
      else if (key == "--boot") boot = v;
      else if (key == "--hartid") cfg.hart_id = static_cast<uint32_t>(v);
      else if (key == "--tohost") { tohost = v; have_tohost = true; }
      else if (key == "--counters") counters = v;
      else if (key == "--max-instr") max_instr = v;
      else return Usage();
    } else {
      return Usage();
    }
  }
  if (elf_path.empty()) return Usage();

  ib::ElfImage image;
  std::string error;
  if (!ib::LoadElf32(elf_path, &image, &error)) {
    std::fprintf(stderr, "ib_model_run: %s\n", error.c_str());
    return kExitNoEnd;
  }
  if (!have_tohost) {
    auto it = image.symbols.find("tohost");
    if (it == image.symbols.end()) {
      std::fprintf(stderr, "ib_model_run: %s has no symbol tohost; give --tohost\n",
                   elf_path.c_str());
      return kExitNoEnd;
    }
    tohost = it->second;
  }
  ib::IbModel model(cfg);
  for (const ib::ElfSegment& seg : image.segments) {
    if (!model.WriteMemory(seg.paddr, seg.data.data(), seg.data.size())) {
      std::fprintf(stderr, "ib_model_run: segment at 0x%08x lies outside the memory map\n",
                   seg.paddr);
      return kExitNoEnd;
    }
  }
  model.Reset(static_cast<uint32_t>(boot));
  model.SetCounters(counters, counters);

  FILE* trace = nullptr;
  if (!trace_path.empty()) {
    trace = std::fopen(trace_path.c_str(), "w");
    if (trace == nullptr) {
      std::fprintf(stderr, "ib_model_run: cannot write %s\n", trace_path.c_str());
      return kExitNoEnd;
    }
  }
  const uint32_t tohost_lo = static_cast<uint32_t>(tohost);
  uint64_t steps = 0;
  uint64_t traps = 0;
  int code = kExitNoEnd;
  while (steps < max_instr) {
    const ib::Retirement r = model.Step(nullptr);
    ++steps;
    if (r.trap) {
      ++traps;
      continue;
    }
    if (trace != nullptr) std::fprintf(trace, "%s\n", ib::FormatCommit(r).c_str());
    if (!r.mem_write) continue;
    if (r.mem_addr == kConsoleAddr) {
      std::fputc(static_cast<int>(r.store_value & 0xffu), stdout);
      continue;
    }
    if (r.mem_addr <= tohost_lo + 3 && r.mem_addr + r.mem_size > tohost_lo) {
      uint32_t word = 0;
      for (uint32_t i = 0; i < 4; ++i) {
        uint8_t b = 0;
        model.ReadMemoryByte(tohost_lo + i, &b);
        word |= static_cast<uint32_t>(b) << (8 * i);
      }
      if (word & 1u) {
        code = static_cast<int>(word >> 1);
        break;
      }
      if (word != 0) {
        std::fprintf(stderr, "ib_model_run: tohost = 0x%08x is not an exit request\n", word);
        break;
      }
    }
  }
  if (trace != nullptr) std::fclose(trace);
  std::fflush(stdout);
  for (size_t start = 0; start < print_syms.size();) {
    size_t end = print_syms.find(',', start);
    if (end == std::string::npos) end = print_syms.size();
    const std::string sym = print_syms.substr(start, end - start);
    start = end + 1;
    auto it = image.symbols.find(sym);
    if (it == image.symbols.end()) {
      std::fprintf(stderr, "ib_model_run: no symbol %s\n", sym.c_str());
      continue;
    }
    uint32_t word = 0;
    for (uint32_t i = 0; i < 4; ++i) {
      uint8_t b = 0;
      model.ReadMemoryByte(it->second + i, &b);
      word |= static_cast<uint32_t>(b) << (8 * i);
    }
    std::fprintf(stderr, "ib_model_run: %s = 0x%08x (%u)\n", sym.c_str(), word, word);
  }
  if (code == kExitNoEnd) {
    std::fprintf(stderr, "ib_model_run: %s did not end within %llu instructions (pc 0x%08x)\n",
                 elf_path.c_str(), static_cast<unsigned long long>(max_instr), model.pc());
  } else {
    std::fprintf(stderr, "ib_model_run: %s: exit code %d, %llu retired, %llu traps\n",
                 elf_path.c_str(), code, static_cast<unsigned long long>(model.retired()),
                 static_cast<unsigned long long>(traps));
  }
  return code > 254 ? kExitNoEnd - 1 : code;
}
