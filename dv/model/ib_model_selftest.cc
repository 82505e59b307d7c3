// ib_model_selftest.cc: checks of the reference model that Spike cannot make, and of its DPI
// checker without the RTL.
//
// 1. Replay: for each ELF given, a second model plays the RTL; each of its records goes
//    through ib_model_retire and must match, to the end of the test.
// 2. Detection: the same replay with one field of one record changed (pc, instruction bits,
//    register value, store data, trap flag, cause) must be reported as a mismatch.
// 3. Platform choices where Spike differs (doc/model.rst): marchid 0, misa, mcountinhibit,
//    hpm counters read as zero, no time CSR, LR/AMO only in DTCM, fetch only from ITCM; the
//    RTL's value for peripheral loads and mcycle reads; a DMA write between LR and SC; the
//    interrupt check and vectored entry; U-mode wfi with mstatus.TW; uncorrectable-error
//    marks (ib_model_poison) on loads, LR, AMO, SC, stores, slave writes and fetch; the 8-byte
//    block of a slave write that clears the reservation; the NMI; the regions of the memory
//    map built and not built, Zicbom and menvcfg; the PMP; Smrnmi; time and mcounteren.TM;
//    mseccfg; debug mode (halts, resume, step, ebreak with ebreakm, triggers with action 1,
//    abstract register access).
// 4. The interrupt controller and timer model (IrqModel) against doc/irq.rst: err answers,
//    the edge and level pending rules, selection and its ranking, the threshold, entry, the
//    pop and the timer's bounds.
// Usage: ib_model_selftest SCRATCH.elf PROGRAM.elf... (SCRATCH.elf is written: the program of
// the checks of part 3). Prints one line per failed check, then "PASS model_selftest" or
// "FAIL model_selftest".
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "ib_elf.h"
#include "ib_model.h"

typedef unsigned char svBit;
extern "C" {
int ib_model_configure(const char* key, unsigned int value);
int ib_model_init(const char* elf_path, unsigned int boot_addr, unsigned int hart_id,
                  unsigned int itcm_bytes, unsigned int dtcm_bytes);
int ib_model_retire(unsigned int pc, unsigned int raw, svBit rvc, svBit rd_we, unsigned int rd,
                    unsigned int rd_wdata, svBit mem_valid, svBit mem_we, unsigned int mem_addr,
                    unsigned int mem_be, unsigned int mem_wdata, svBit trap, unsigned int cause,
                    unsigned int tval);
int ib_model_interrupt(unsigned int cause, unsigned int mepc);
void ib_model_bus_word(unsigned int word);
void ib_model_cycle(unsigned long long cycle);
void ib_model_retire_ext(svBit has_priv, unsigned int priv, svBit has_csr, svBit csr_we,
                         unsigned int csr_addr, unsigned int csr_wdata);
void ib_model_mem_write(unsigned int addr, unsigned int data, unsigned int be);
void ib_model_add_volatile(unsigned int base, unsigned int bytes);
void ib_model_poison(unsigned int addr, svBit poisoned);
unsigned long long ib_model_retired();
}

namespace {

int g_failures = 0;

void Expect(bool ok, const std::string& what) {
  if (!ok) {
    ++g_failures;
    std::printf("selftest: FAILED %s\n", what.c_str());
  }
}

// Instruction encoders (base formats of the unprivileged specification).
uint32_t EncR(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}
uint32_t EncI(int32_t imm, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return (static_cast<uint32_t>(imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}
uint32_t EncU(uint32_t imm20, uint32_t rd, uint32_t op) { return (imm20 << 12) | (rd << 7) | op; }
uint32_t Lui(uint32_t rd, uint32_t imm20) { return EncU(imm20, rd, 0x37); }
uint32_t Sext12(uint32_t v) { return (v & 0x800u) ? (v | 0xfffff000u) : v; }
uint32_t Addi(uint32_t rd, uint32_t rs1, int32_t imm) { return EncI(imm, rs1, 0, rd, 0x13); }
uint32_t Lw(uint32_t rd, uint32_t rs1, int32_t imm) { return EncI(imm, rs1, 2, rd, 0x03); }
uint32_t Csrrw(uint32_t rd, uint32_t csr, uint32_t rs1) { return EncI(csr, rs1, 1, rd, 0x73); }
uint32_t Csrrs(uint32_t rd, uint32_t csr, uint32_t rs1) { return EncI(csr, rs1, 2, rd, 0x73); }
uint32_t LrW(uint32_t rd, uint32_t rs1) { return EncR(0x02 << 2, 0, rs1, 2, rd, 0x2f); }
uint32_t ScW(uint32_t rd, uint32_t rs2, uint32_t rs1) {
  return EncR(0x03 << 2, rs2, rs1, 2, rd, 0x2f);
}
uint32_t EncS(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3) {
  const uint32_t u = static_cast<uint32_t>(imm & 0xfff);
  return ((u >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | ((u & 31u) << 7) | 0x23;
}
uint32_t Sw(uint32_t rs2, uint32_t rs1, int32_t imm) { return EncS(imm, rs2, rs1, 2); }
uint32_t Sb(uint32_t rs2, uint32_t rs1, int32_t imm) { return EncS(imm, rs2, rs1, 0); }
uint32_t Lb(uint32_t rd, uint32_t rs1, int32_t imm) { return EncI(imm, rs1, 0, rd, 0x03); }
uint32_t AmoAdd(uint32_t rd, uint32_t rs2, uint32_t rs1) { return EncR(0, rs2, rs1, 2, rd, 0x2f); }
constexpr uint32_t kMret = 0x30200073;
using ib::kMtvecBase;
constexpr uint32_t kWfi = 0x10500073;
constexpr uint32_t kItcm = 0x10000000;
constexpr uint32_t kDtcm = 0x20000000;

// A model with the program at the ITCM base, reset there.
ib::IbModel Program(const std::vector<uint32_t>& words,
                    const ib::ModelConfig& cfg = ib::ModelConfig()) {
  ib::IbModel m{cfg};
  std::vector<uint8_t> bytes;
  for (uint32_t w : words) {
    for (int i = 0; i < 4; ++i) bytes.push_back(static_cast<uint8_t>(w >> (8 * i)));
  }
  m.WriteMemory(kItcm, bytes.data(), bytes.size());
  m.Reset(kItcm);
  return m;
}

ib::Retirement StepN(ib::IbModel& m, int n) {
  ib::Retirement r;
  for (int i = 0; i < n; ++i) r = m.Step(nullptr);
  return r;
}

int Retire(const ib::Retirement& r) {
  return ib_model_retire(r.pc, r.raw, r.rvc, r.rd_we, r.rd, r.rd_wdata,
                         r.mem_read || r.mem_write, r.mem_write, r.mem_addr, r.mem_be,
                         r.mem_wdata, r.trap, r.cause, r.tval);
}

// The ISA options of the replays: the start-up code sets mnstatus.NMIE, which is illegal
// without Smrnmi (the program would end in its first trap, before most records exist).
ib::ModelConfig ReplayConfig() {
  ib::ModelConfig c;
  c.smrnmi = true;
  return c;
}

// Runs the ELF in a second model and replays its records; corrupt >= 0 changes field
// `corrupt` of the first record where that field applies. Returns the number of the first
// record the checker rejected, -1 when every record matched and the program passed (tohost
// = 1), or -2 on any other end (the program failed, did not end, or the changed field never
// applied).
long Replay(const std::string& elf, int corrupt) {
  ib::ElfImage image;
  std::string error;
  if (!ib::LoadElf32(elf, &image, &error) || image.symbols.count("tohost") == 0) {
    Expect(false, "load " + elf + ": " + error);
    return -2;
  }
  ib_model_configure("smrnmi", 1);
  const int init = ib_model_init(elf.c_str(), kItcm, 0, 0x20000, 0x20000);
  ib_model_configure("smrnmi", 0);
  if (init != 0) {
    Expect(false, "ib_model_init " + elf);
    return -2;
  }
  ib::IbModel rtl{ReplayConfig()};
  for (const ib::ElfSegment& s : image.segments) {
    rtl.WriteMemory(s.paddr, s.data.data(), s.data.size());
  }
  rtl.Reset(kItcm);
  const uint32_t tohost = image.symbols["tohost"];
  bool corrupted = false;
  for (long n = 0; n < 5000000; ++n) {
    ib::Retirement r = rtl.Step(nullptr);
    if (!corrupted) {
      switch (corrupt) {
        case 0:
          r.pc ^= 4;
          corrupted = true;
          break;
        case 1:
          corrupted = !r.trap;
          if (corrupted) r.raw ^= 0x100;
          break;
        case 2:
          corrupted = r.rd_we && n > 100;
          if (corrupted) r.rd_wdata ^= 1;
          break;
        case 3:  // one bit of the written lanes
          corrupted = r.mem_write;
          if (corrupted) r.mem_wdata ^= 1u << (8 * (r.mem_addr & 3u));
          break;
        case 4:
          corrupted = r.trap;
          if (corrupted) r.trap = false;
          break;
        case 5:
          corrupted = r.trap;
          if (corrupted) r.cause ^= 1;
          break;
        default:
          break;
      }
    }
    if (Retire(r) != 0) return n;
    if (!r.trap && r.mem_write && r.mem_addr == tohost && (r.store_value & 1u)) {
      Expect(ib_model_retired() == rtl.retired(), "retired count of " + elf);
      if (corrupt >= 0 && !corrupted) {
        Expect(false, elf + ": no record to change for field " + std::to_string(corrupt));
        return -2;
      }
      if (corrupt < 0) Expect(r.store_value == 1u, elf + " passes in the replay");
      return -1;
    }
  }
  Expect(false, elf + " did not end");
  return -2;
}

void CheckPlatform() {
  // Identification, misa, hpm counters, time
  {
    ib::IbModel m = Program({Csrrs(10, 0xF12, 0), Csrrs(11, 0x301, 0), Csrrw(0, 0xB03, 11),
                             Csrrs(12, 0xB03, 0), Csrrs(13, 0x323, 0), Csrrs(14, 0xC01, 0)});
    ib::Retirement r = StepN(m, 1);
    Expect(r.rd_we && r.rd_wdata == 0, "marchid reads 0");
    r = StepN(m, 1);
    Expect(r.rd_wdata == 0x40101107u, "misa is RV32 IMAC + B + U");
    r = StepN(m, 2);
    Expect(!r.trap && r.rd_wdata == 0, "mhpmcounter3 is read-only zero");
    r = StepN(m, 1);
    Expect(!r.trap && r.rd_we && r.rd_wdata == 0, "mhpmevent3 reads zero");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "time is not implemented");
  }
  // mcountinhibit.IR stops minstret
  {
    ib::IbModel m = Program({Addi(5, 0, 5), Csrrw(0, 0x320, 5), Csrrs(10, 0xB02, 0), Addi(0, 0, 0),
                             Csrrs(11, 0xB02, 0), Csrrs(12, 0x320, 0), Csrrw(0, 0x320, 0),
                             Csrrs(13, 0xB02, 0), Csrrs(14, 0xB02, 0)});
    StepN(m, 3);
    const uint32_t a = m.xreg(10);
    StepN(m, 2);
    Expect(m.xreg(11) == a, "minstret holds while mcountinhibit.IR is set");
    StepN(m, 1);
    Expect(m.xreg(12) == 5, "mcountinhibit has CY and IR");
    StepN(m, 3);
    Expect(m.xreg(14) == m.xreg(13) + 1, "minstret counts again");
  }
  // LR and AMO outside DTCM, fetch outside ITCM (each from reset: mtvec is 0)
  {
    ib::IbModel m = Program({Lui(10, kItcm >> 12), LrW(11, 10)});
    ib::Retirement r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == kItcm, "LR in ITCM faults (5)");
  }
  {
    ib::IbModel m = Program({Lui(12, 0x40000), AmoAdd(13, 0, 12)});
    ib::Retirement r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "AMO in the peripheral window faults (7)");
  }
  {
    ib::IbModel m = Program({Lui(14, kDtcm >> 12), EncI(0, 14, 0, 0, 0x67)});
    ib::Retirement r = StepN(m, 3);
    Expect(r.trap && r.cause == ib::kExcInstrAccess && r.tval == kDtcm && r.pc == kDtcm,
           "fetch from DTCM faults (1)");
  }
  // U-mode: wfi with mstatus.TW is illegal, without it retires; mret is illegal
  {
    // mepc = word 5, an mret: the first mret enters U-mode there, the second is illegal
    ib::IbModel m = Program({Lui(5, 0x200), Csrrw(0, 0x300, 5), Lui(6, kItcm >> 12),
                             Addi(6, 6, 0x14), Csrrw(0, 0x341, 6), kMret, kWfi});
    ib::Retirement r = StepN(m, 6);
    Expect(!r.trap && m.priv() == ib::Priv::kUser, "mret to U-mode");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr && r.tval == kMret, "mret in U is illegal");
  }
  for (uint32_t tw : {0u, 1u}) {
    ib::IbModel m = Program({Lui(5, tw ? 0x200 : 0), Csrrw(0, 0x300, 5), Lui(6, kItcm >> 12),
                             Addi(6, 6, 0x18), Csrrw(0, 0x341, 6), kMret, kWfi});
    ib::Retirement r = StepN(m, 7);
    Expect(r.pc == kItcm + 0x18 && r.priv == ib::Priv::kUser && r.trap == (tw == 1),
           tw ? "wfi in U with mstatus.TW is illegal" : "wfi in U without mstatus.TW retires");
  }
}

// Zicbom encodings (MISC-MEM, funct3 = 2; imm 0 inval, 1 clean, 2 flush).
uint32_t Cbo(uint32_t op, uint32_t rs1) { return EncI(static_cast<int32_t>(op), rs1, 2, 0, 0x0f); }
constexpr uint32_t kCboInval = 0;
constexpr uint32_t kCboClean = 1;
constexpr uint32_t kCboFlush = 2;
constexpr uint32_t kMem = 0x80000000u;
constexpr uint32_t kUncached = 0xC0000000u;
constexpr uint32_t kDevice = 0x60000000u;
constexpr uint32_t kSysreg = 0x50000000u;

// The prologue that enters U-mode at ITCM word `at` (mstatus.MPP = U, mepc, mret): 5 words.
std::vector<uint32_t> EnterUser(uint32_t at) {
  return {Csrrw(0, 0x300, 0), Lui(6, kItcm >> 12), Addi(6, 6, static_cast<int32_t>(4 * at)),
          Csrrw(0, 0x341, 6), kMret};
}

ib::ModelConfig AllRegions() {
  ib::ModelConfig c;
  c.sysreg_built = c.device_built = c.mem_built = c.uncached_built = true;
  c.zicbom = true;
  return c;
}

// Memory regions of the AXI data master and the system-register bus, and Zicbom.
void CheckRegions() {
  // Regions whose unit is not built fault; cbo.* is illegal without Zicbom
  for (uint32_t base : {kMem, kUncached, kDevice, kSysreg}) {
    ib::IbModel m = Program({Lui(10, base >> 12), Lw(11, 10, 8), Sw(11, 10, 8)});
    ib::Retirement r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == base + 8,
           "a load from an unbuilt region faults (5)");
    m = Program({Lui(10, base >> 12), Sw(11, 10, 8)});
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "a store to an unbuilt region faults (7)");
  }
  {
    ib::IbModel m = Program({Lui(10, kMem >> 12), EncI(0, 10, 0, 0, 0x67)});
    ib::Retirement r = StepN(m, 3);
    Expect(r.trap && r.cause == ib::kExcInstrAccess && r.pc == kMem,
           "fetch from Memory faults while the I-cache is not built");
    m = Program({Lui(10, kMem >> 12), Cbo(kCboClean, 10)});
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "cbo.clean is illegal without Zicbom");
  }
  const ib::ModelConfig all = AllRegions();
  // Memory and Uncached memory are plain memory; LR/SC and AMOs in Memory only
  for (uint32_t base : {kMem, kUncached}) {
    ib::IbModel m = Program({Lui(10, base >> 12), Addi(11, 0, 0x123), Sw(11, 10, 16),
                             Lw(12, 10, 16), LrW(13, 10), AmoAdd(14, 11, 10)},
                            all);
    ib::Retirement r = StepN(m, 4);
    Expect(!r.trap && m.xreg(12) == 0x123 && !r.external_value,
           "a load from Memory or Uncached memory reads the stored word");
    r = StepN(m, 1);
    if (base == kMem) {
      Expect(!r.trap && r.mem_read, "LR in Memory retires");
      r = StepN(m, 1);
      Expect(!r.trap && r.mem_write, "an AMO in Memory retires");
    } else {
      Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == base,
             "LR in Uncached memory faults (5)");
      m = Program({Lui(10, base >> 12), AmoAdd(14, 11, 10)}, all);
      r = StepN(m, 2);
      Expect(r.trap && r.cause == ib::kExcStoreAccess, "an AMO in Uncached memory faults (7)");
    }
  }
  {
    // Fetch from Memory once built; never from Uncached memory or Device
    ib::IbModel m = Program({Lui(10, kMem >> 12), EncI(0, 10, 0, 0, 0x67)}, all);
    const uint32_t nop = Addi(0, 0, 0);
    const uint8_t bytes[4] = {static_cast<uint8_t>(nop), static_cast<uint8_t>(nop >> 8),
                              static_cast<uint8_t>(nop >> 16), static_cast<uint8_t>(nop >> 24)};
    Expect(m.WriteMemory(kMem, bytes, 4), "WriteMemory into Memory");
    ib::Retirement r = StepN(m, 3);
    Expect(!r.trap && r.pc == kMem && r.raw == nop, "fetch from Memory");
    m = Program({Lui(10, kUncached >> 12), EncI(0, 10, 0, 0, 0x67)}, all);
    r = StepN(m, 3);
    Expect(r.trap && r.cause == ib::kExcInstrAccess && r.pc == kUncached,
           "no fetch from Uncached memory");
  }
  {
    // Device: a load reads back what the model's stores wrote (zero before), never the value
    // from outside; no AMO
    ib::IbModel m = Program({Lui(10, kDevice >> 12), Lw(11, 10, 4), Addi(13, 0, 0x5a),
                             Sw(13, 10, 8), Lb(14, 10, 8), AmoAdd(12, 0, 10)}, all);
    StepN(m, 1);
    const uint32_t device_value = 0xcafe0001u;
    ib::Retirement r = m.Step(&device_value);
    Expect(!r.trap && !r.external_value && m.xreg(11) == 0,
           "a Device load reads the model's copy of the device registers (zero before a store)");
    StepN(m, 2);
    r = m.Step(&device_value);
    Expect(!r.trap && !r.external_value && m.xreg(14) == 0x5a,
           "a Device load reads back the model's store, not the value from outside");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "an AMO on Device faults (7)");
  }
  {
    // Core-local registers: the RTL's value in M-mode; U-mode and unmapped blocks (5 and up) fault
    std::vector<uint32_t> p = EnterUser(8);
    p.insert(p.begin(), {Lui(10, kSysreg >> 12), Lw(11, 10, 0x10), Lui(12, (kSysreg >> 12) + 5)});
    p.push_back(Lw(14, 10, 0));  // word 8, in U-mode
    ib::IbModel m = Program(p, all);
    StepN(m, 1);
    const uint32_t reg_value = 0x0000abcdu;
    ib::Retirement r = m.Step(&reg_value);
    Expect(!r.trap && r.external_value && m.xreg(11) == reg_value,
           "a core-local register load takes the RTL's value in M-mode");
    m = Program({Lui(12, (kSysreg >> 12) + 5), Lw(13, 12, 0)}, all);
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess, "a block without a target faults (5)");
    m = Program(p, all);
    r = StepN(m, 9);
    Expect(r.priv == ib::Priv::kUser && r.trap && r.cause == ib::kExcLoadAccess,
           "a U-mode access to the core-local registers faults (5)");
  }
  {
    // cbo.* in M-mode: in Memory it retires; elsewhere a store/AMO access fault, tval = rs1
    ib::IbModel m = Program({Lui(10, kMem >> 12), Addi(10, 10, 0x45), Cbo(kCboClean, 10),
                             Cbo(kCboFlush, 10), Cbo(kCboInval, 10), Lui(11, kDtcm >> 12),
                             Addi(11, 11, 3), Cbo(kCboFlush, 11)},
                            all);
    ib::Retirement r = StepN(m, 3);
    Expect(!r.trap && r.cbo && !r.mem_write, "cbo.clean in Memory retires");
    r = StepN(m, 2);
    Expect(!r.trap && r.cbo, "cbo.inval in M-mode retires");
    r = StepN(m, 3);
    Expect(r.trap && r.cause == ib::kExcStoreAccess && r.tval == kDtcm + 3,
           "cbo.flush in DTCM: store/AMO access fault, mtval = rs1");
    m = Program({Lui(10, kMem >> 12), EncI(kCboClean, 10, 2, 5, 0x0f), EncI(4, 10, 2, 0, 0x0f)},
                all);
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "a cbo with rd != 0 is illegal");
    m = Program({Lui(10, kMem >> 12), EncI(4, 10, 2, 0, 0x0f)}, all);
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "cbo.zero is illegal (no Zicboz)");
  }
  // menvcfg: CBIE (10 is written as 00), CBCFE; CBZE reads 0; the gates in U-mode
  {
    ib::IbModel m = Program({Addi(5, 0, 0xf0), Csrrw(0, 0x30A, 5), Csrrs(6, 0x30A, 0),
                             Addi(5, 0, 0x20), Csrrw(0, 0x30A, 5), Csrrs(7, 0x30A, 0)},
                            all);
    StepN(m, 6);
    Expect(m.xreg(6) == 0x70 && m.xreg(7) == 0, "menvcfg: CBIE and CBCFE, CBZE reads 0");
    ib::IbModel n = Program({Addi(5, 0, 0xf0), Csrrw(0, 0x30A, 5), Csrrs(6, 0x30A, 0)});
    StepN(n, 3);
    Expect(n.xreg(6) == 0, "menvcfg reads 0 without Zicbom");
  }
  for (uint32_t envcfg : {0x00u, 0x40u, 0x10u, 0x30u}) {
    std::vector<uint32_t> p = {Addi(5, 0, static_cast<int32_t>(envcfg)), Csrrw(0, 0x30A, 5),
                               Lui(10, kMem >> 12)};
    const std::vector<uint32_t> u = EnterUser(10);
    p.insert(p.end(), u.begin(), u.end());
    p.push_back(Addi(0, 0, 0));
    p.push_back(Addi(0, 0, 0));
    p.push_back(Cbo(kCboClean, 10));  // word 10
    p.push_back(Cbo(kCboInval, 10));
    ib::IbModel m = Program(p, all);
    ib::Retirement r = StepN(m, 9);
    Expect(r.priv == ib::Priv::kUser && r.trap == ((envcfg & 0x40u) == 0),
           "U-mode cbo.clean follows menvcfg.CBCFE (menvcfg " + std::to_string(envcfg) + ")");
  }
  for (uint32_t envcfg : {0x00u, 0x10u, 0x30u}) {
    std::vector<uint32_t> p = {Addi(5, 0, static_cast<int32_t>(envcfg)), Csrrw(0, 0x30A, 5),
                               Lui(10, kMem >> 12)};
    const std::vector<uint32_t> u = EnterUser(8);
    p.insert(p.end(), u.begin(), u.end());
    p.push_back(Cbo(kCboInval, 10));  // word 8
    ib::IbModel m = Program(p, all);
    ib::Retirement r = StepN(m, 9);
    Expect(r.priv == ib::Priv::kUser && r.trap == (envcfg == 0) &&
               (!r.trap || r.cause == ib::kExcIllegalInstr),
           "U-mode cbo.inval follows menvcfg.CBIE (menvcfg " + std::to_string(envcfg) + ")");
  }
}

// Words that set x5 to v and write it to csr (lui + addi + csrrw: 3 words).
std::vector<uint32_t> SetCsr(uint32_t csr, uint32_t v) {
  const uint32_t lo = v & 0xfffu;
  const uint32_t hi = (v + ((lo & 0x800u) << 1)) >> 12;
  return {Lui(5, hi & 0xfffffu), Addi(5, 5, static_cast<int32_t>(Sext12(lo))), Csrrw(0, csr, 5)};
}

// A model of cfg with the words at the ITCM base; each group of words is appended in order.
ib::IbModel Build(const ib::ModelConfig& cfg, std::initializer_list<std::vector<uint32_t>> parts) {
  std::vector<uint32_t> words;
  for (const auto& p : parts) words.insert(words.end(), p.begin(), p.end());
  return Program(words, cfg);
}

ib::ModelConfig PmpConfig(uint32_t regions, uint32_t g) {
  ib::ModelConfig c = AllRegions();
  c.pmp_regions = regions;
  c.pmp_granularity = g;
  return c;
}

// NAPOT pmpaddr of the naturally aligned region [base, base + bytes), bytes >= 8.
uint32_t Napot(uint32_t base, uint32_t bytes) { return (base >> 2) | ((bytes >> 3) - 1u); }

// PMP entry 15: ITCM readable and executable, so that U-mode can run there (6 words).
std::vector<uint32_t> ItcmExec() {
  std::vector<uint32_t> w = SetCsr(0x3BF, Napot(kItcm, 0x20000));
  const std::vector<uint32_t> c = SetCsr(0x3A3, 0x1du << 24);
  w.insert(w.end(), c.begin(), c.end());
  return w;
}

// PMP: OFF, TOR, NA4, NAPOT, locks, lowest match, whole access, U without a match, MPRV/MPP,
// the WARL fields and the granularity.
void CheckPmp() {
  const ib::ModelConfig c16 = PmpConfig(16, 0);
  const uint32_t d = kDtcm;
  // U-mode with entries implemented and none matching fails; M-mode succeeds
  {
    const std::vector<uint32_t> body = {Lui(10, d >> 12), Lw(11, 10, 0x80)};
    ib::IbModel m = Build(c16, {{Lui(10, d >> 12), Lw(11, 10, 0x80)}});
    ib::Retirement r = StepN(m, 2);
    Expect(!r.trap, "M-mode load without a PMP match succeeds");
    m = Build(c16, {ItcmExec(), EnterUser(11), body});
    r = StepN(m, 13);
    Expect(r.priv == ib::Priv::kUser && r.trap && r.cause == ib::kExcLoadAccess &&
               r.tval == d + 0x80,
           "U-mode load without a PMP match faults (5)");
    ib::IbModel n = Build(ib::ModelConfig(), {EnterUser(5), body});
    r = StepN(n, 7);
    Expect(r.priv == ib::Priv::kUser && !r.trap, "without PMP entries U-mode loads succeed");
  }
  // TOR from 0 to DTCM + 0x100 with R and X: loads inside, no store, nothing above
  {
    const std::vector<uint32_t> setup1 = SetCsr(0x3B0, (d + 0x100) >> 2);
    const std::vector<uint32_t> setup2 = SetCsr(0x3A0, 0x0d);  // TOR, X, R
    const std::vector<uint32_t> u = EnterUser(11);
    auto run = [&](uint32_t insn, int steps) {
      ib::IbModel m = Build(c16, {setup1, setup2, u, {Lui(10, d >> 12), insn}});
      return StepN(m, steps);
    };
    ib::Retirement r = run(Lw(11, 10, 0xfc), 13);
    Expect(r.priv == ib::Priv::kUser && !r.trap, "TOR: a U load inside the region succeeds");
    r = run(Sw(11, 10, 0x80), 13);
    Expect(r.trap && r.cause == ib::kExcStoreAccess && r.tval == d + 0x80,
           "TOR: a U store without W faults (7)");
    r = run(Lw(11, 10, 0x100), 13);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == d + 0x100,
           "TOR: the top address is outside the region");
    r = run(AmoAdd(11, 0, 10), 13);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "TOR: an AMO needs R and W (7)");
  }
  // Lowest match wins: NA4 without permissions in front of a NAPOT RWX region
  {
    const std::vector<uint32_t> s0 = SetCsr(0x3B0, (d + 0x40) >> 2);
    const std::vector<uint32_t> s1 = SetCsr(0x3B1, Napot(d, 0x1000));
    const std::vector<uint32_t> s2 = SetCsr(0x3A0, 0x1f00u | 0x10u);  // 0: NA4; 1: NAPOT RWX
    const std::vector<uint32_t> u = EnterUser(20);
    auto run = [&](uint32_t insn) {
      ib::IbModel m = Build(c16, {ItcmExec(), s0, s1, s2, u, {Lui(10, d >> 12), insn}});
      return StepN(m, 22);
    };
    ib::Retirement r = run(Lw(11, 10, 0x40));
    Expect(r.trap && r.cause == ib::kExcLoadAccess, "the lowest matching entry (NA4) decides");
    r = run(Lw(11, 10, 0x44));
    Expect(!r.trap, "NAPOT RWX grants the next word");
    r = run(Sw(11, 10, 0x7fc));
    Expect(!r.trap, "NAPOT covers its last word");
    ib::IbModel m =
        Build(c16, {ItcmExec(), s0, s1, s2, u, {Lui(10, (d >> 12) + 1), Sw(11, 10, 0)}});
    r = StepN(m, 22);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "NAPOT ends at its size");
  }
  {
    // cbo in U-mode over a block that an NA4 entry covers in part (Memory)
    const std::vector<uint32_t> s0 = SetCsr(0x3B0, (kMem + 8) >> 2);
    const std::vector<uint32_t> s1 = SetCsr(0x3B1, Napot(kMem, 0x1000));
    const std::vector<uint32_t> s2 = SetCsr(0x3A0, 0x1f00u | 0x10u | 0x03u);
    const std::vector<uint32_t> env = SetCsr(0x30A, 0x40);
    const std::vector<uint32_t> u = EnterUser(23);
    ib::IbModel m = Build(c16, {ItcmExec(), s0, s1, s2, env, u,
                                {Lui(10, kMem >> 12), Cbo(kCboFlush, 10)}});
    ib::Retirement r = StepN(m, 25);
    Expect(r.priv == ib::Priv::kUser && r.trap && r.cause == ib::kExcStoreAccess &&
               r.tval == kMem,
           "a cbo whose block one entry covers in part faults (7)");
    m = Build(c16, {ItcmExec(), s0, s1, s2, env, u,
                    {Lui(10, kMem >> 12), Addi(10, 10, 0x20), Cbo(kCboFlush, 10)}});
    r = StepN(m, 26);
    Expect(!r.trap && r.cbo, "a cbo on a block inside one permitted entry retires");
  }
  // Lock: a locked entry binds M-mode and ignores writes; a locked TOR entry locks its base
  {
    const std::vector<uint32_t> s0 = SetCsr(0x3B0, Napot(d, 0x100));
    const std::vector<uint32_t> s1 = SetCsr(0x3A0, 0x99);  // L, NAPOT, R
    ib::IbModel m = Build(c16, {s0, s1, {Lui(10, d >> 12), Lw(11, 10, 0), Sw(11, 10, 0)}});
    ib::Retirement r = StepN(m, 8);
    Expect(!r.trap, "a locked R entry lets M-mode load");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcStoreAccess, "a locked R entry stops an M-mode store");
    m = Build(c16, {s0, s1, SetCsr(0x3A0, 0x1f), SetCsr(0x3B0, 0), {Csrrs(12, 0x3A0, 0),
                                                                    Csrrs(13, 0x3B0, 0)}});
    StepN(m, 14);
    Expect(m.xreg(12) == 0x99 && m.xreg(13) == Napot(d, 0x100),
           "a locked entry ignores pmpcfg and pmpaddr writes");
    m = Build(c16, {SetCsr(0x3B1, 0x1234), SetCsr(0x3A0, 0x8900), SetCsr(0x3B0, 0x55),
                    {Csrrs(13, 0x3B0, 0)}});
    StepN(m, 10);
    Expect(m.xreg(13) == 0, "a locked TOR entry ignores writes of the pmpaddr below it");
  }
  // MPRV = 1 with MPP = U: M-mode loads are checked as U-mode ones; fetch is not
  {
    ib::IbModel m = Build(c16, {SetCsr(0x300, 1u << 17), {Lui(10, d >> 12), Lw(11, 10, 0)}});
    ib::Retirement r = StepN(m, 5);
    Expect(r.priv == ib::Priv::kMachine && r.trap && r.cause == ib::kExcLoadAccess,
           "MPRV with MPP = U: an M-mode load is checked as U (5)");
    m = Build(c16, {SetCsr(0x300, (1u << 17) | (3u << 11)), {Lui(10, d >> 12), Lw(11, 10, 0)}});
    r = StepN(m, 5);
    Expect(!r.trap, "MPRV with MPP = M: M-mode rules");
  }
  // U-mode fetch needs X
  {
    const std::vector<uint32_t> s0 = SetCsr(0x3B0, Napot(kItcm, 0x1000));
    const std::vector<uint32_t> s1 = SetCsr(0x3A0, 0x1b);  // NAPOT, R, W
    ib::IbModel m = Build(c16, {s0, s1, EnterUser(11), {Addi(0, 0, 0)}});
    ib::Retirement r = StepN(m, 12);
    Expect(r.priv == ib::Priv::kUser && r.trap && r.cause == ib::kExcInstrAccess &&
               r.tval == kItcm + 44,
           "a U-mode fetch without X faults (1), mtval = the PC");
  }
  // WARL: R = 0 with W = 1, bits 6:5, entries beyond the implemented ones
  {
    const ib::ModelConfig c4 = PmpConfig(4, 0);
    ib::IbModel m = Build(c4, {SetCsr(0x3A0, 0x6a020e02u), SetCsr(0x3A1, 0x0f), SetCsr(0x3B4, 7),
                               {Csrrs(12, 0x3A0, 0), Csrrs(13, 0x3A1, 0), Csrrs(14, 0x3B4, 0)}});
    StepN(m, 12);
    Expect(m.xreg(12) == 0x08000c00u, "pmpcfg WARL: W without R and bits 6:5 read 0");
    Expect(m.xreg(13) == 0 && m.xreg(14) == 0, "entries beyond PmpRegions read 0");
  }
  // Granularity G = 2: low pmpaddr bits read 0 (OFF, TOR) or 1 (NAPOT); no NA4 with G >= 1
  {
    const ib::ModelConfig g2 = PmpConfig(16, 2);
    ib::IbModel m = Build(g2, {SetCsr(0x3B0, 0xffffffffu), {Csrrs(12, 0x3B0, 0)},
                               SetCsr(0x3A0, 0x18), {Csrrs(13, 0x3B0, 0)}, SetCsr(0x3A0, 0x10),
                               {Csrrs(14, 0x3A0, 0)}});
    StepN(m, 12);
    Expect(m.xreg(12) == 0xfffffffcu, "G = 2: an OFF entry reads pmpaddr[1:0] as 0");
    Expect(m.xreg(13) == 0xfffffffdu, "G = 2: a NAPOT entry reads pmpaddr[0] as 1");
    Expect(m.xreg(14) == 0, "G >= 1: NA4 is written as OFF");
  }
}

// Smrnmi, time, mcounteren.TM and mseccfg.
void CheckSmrnmiAndCounters() {
  ib::ModelConfig c;
  c.smrnmi = true;
  {
    ib::IbModel m = Program({Addi(0, 0, 0), Addi(5, 0, 8), Csrrw(0, 0x744, 5), Csrrw(0, 0x744, 0),
                             Csrrs(10, 0x744, 0)},
                            c);
    std::string reason;
    Expect(!m.InterruptEnabled(ib::kCauseNmi, &reason), "NMIE is clear after reset");
    StepN(m, 5);
    Expect(m.xreg(10) == 8, "NMIE can be set and not cleared");
    Expect(m.InterruptEnabled(ib::kCauseNmi, &reason), "the NMI is taken once NMIE is set");
  }
  {
    // The NMI from U-mode: mnepc, mncause, MNPP; mepc, mcause and mstatus unchanged; mnret
    std::vector<uint32_t> p = {Addi(5, 0, 8), Csrrw(0, 0x744, 5), Addi(5, 0, 0x77),
                               Csrrw(0, 0x341, 5)};
    // mepc = 0x76 for the check; then into U-mode at word 12
    p.push_back(Csrrw(0, 0x300, 0));
    p.push_back(Lui(6, kItcm >> 12));
    p.push_back(Addi(6, 6, 48));
    p.push_back(Csrrw(0, 0x341, 6));
    p.push_back(kMret);
    while (p.size() < 12) p.push_back(Addi(0, 0, 0));
    p.push_back(Addi(7, 0, 1));   // word 12, U-mode
    p.push_back(Addi(7, 0, 2));   // word 13
    ib::IbModel m = Program(p, c);
    StepN(m, 10);
    Expect(m.priv() == ib::Priv::kUser && m.pc() == kItcm + 52, "in U-mode before the NMI");
    uint32_t mepc_before = 0;
    m.PeekCsr(0x341, &mepc_before);
    m.TakeInterrupt(ib::kCauseNmi);
    uint32_t mnepc = 0, mncause = 0, mnstatus = 1, mepc = 0, mcause = 1;
    m.PeekCsr(0x741, &mnepc);
    m.PeekCsr(0x742, &mncause);
    m.PeekCsr(0x744, &mnstatus);
    m.PeekCsr(0x341, &mepc);
    m.PeekCsr(0x342, &mcause);
    Expect(m.priv() == ib::Priv::kMachine && m.pc() == 0 && mnepc == kItcm + 52 &&
               mncause == ib::kCauseNmi && mnstatus == 0 && mepc == mepc_before && mcause == 0,
           "Smrnmi NMI entry: mnepc, mncause, MNPP = U, NMIE = 0; mepc and mcause kept");
    std::string reason;
    Expect(!m.InterruptEnabled(0x80000007u, &reason) && !m.InterruptEnabled(ib::kCauseNmi, &reason),
           "every interrupt is masked while NMIE is clear");
  }
  {
    // mnret back to U-mode sets NMIE; mnret in U-mode is illegal
    ib::IbModel m = Program({Lui(6, kItcm >> 12), Addi(6, 6, 16), Csrrw(0, 0x741, 6),
                             0x70200073u, 0x70200073u},
                            c);
    ib::Retirement r = StepN(m, 4);
    uint32_t mnstatus = 0;
    m.PeekCsr(0x744, &mnstatus);
    Expect(!r.trap && m.priv() == ib::Priv::kUser && m.pc() == kItcm + 16 && mnstatus == 8,
           "mnret: pc = mnepc, privilege = MNPP, NMIE = 1");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "mnret in U-mode is illegal");
    ib::IbModel n = Program({0x70200073u});
    r = StepN(n, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "mnret without Smrnmi is illegal");
    n = Program({Csrrs(10, 0x741, 0)});
    r = StepN(n, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "mnepc does not exist without Smrnmi");
  }
  {
    // An exception in M-mode with NMIE clear goes to the RNMI exception handler
    ib::ModelConfig e = c;
    e.rnmi_exc_handler = kItcm + 0x200;
    ib::IbModel m = Program({0x00000073u}, e);
    ib::Retirement r = StepN(m, 1);
    uint32_t mepc = 1, mcause = 0;
    m.PeekCsr(0x341, &mepc);
    m.PeekCsr(0x342, &mcause);
    Expect(r.trap && m.pc() == kItcm + 0x200 && mepc == kItcm && mcause == ib::kExcEcallM,
           "an exception with NMIE clear enters the RNMI exception handler");
    // MPRV counts as clear while NMIE is clear
    ib::ModelConfig pc = PmpConfig(16, 0);
    pc.smrnmi = true;
    m = Build(pc, {SetCsr(0x300, 1u << 17), {Lui(10, kDtcm >> 12), Lw(11, 10, 0)}});
    r = StepN(m, 5);
    Expect(!r.trap, "MPRV has no effect while NMIE is clear");
  }
  // time and timeh: illegal without the timer; with it the value from outside, TM in U-mode
  {
    ib::IbModel m = Program({Csrrs(10, 0xC01, 0)});
    ib::Retirement r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "time is illegal without the timer");
    ib::ModelConfig t;
    t.time_csr = true;
    m = Program({Csrrs(10, 0xC01, 0), Csrrs(11, 0xC81, 0)}, t);
    const uint32_t now = 1234;
    r = m.Step(&now);
    Expect(!r.trap && r.external_value && m.xreg(10) == 1234, "time takes the timer's value");
    std::vector<uint32_t> p = {Addi(5, 0, 7), Csrrw(0, 0x306, 5), Csrrs(12, 0x306, 0),
                               Csrrw(0, 0x320, 5), Csrrs(13, 0x320, 0)};
    const std::vector<uint32_t> u = EnterUser(10);
    p.insert(p.end(), u.begin(), u.end());
    p.push_back(Csrrs(14, 0xC81, 0));  // word 10
    m = Program(p, t);
    r = StepN(m, 11);
    Expect(m.xreg(12) == 7 && m.xreg(13) == 5, "mcounteren has TM, mcountinhibit has not");
    Expect(r.priv == ib::Priv::kUser && !r.trap, "timeh in U-mode with mcounteren.TM");
    p[0] = Addi(5, 0, 5);
    m = Program(p, t);
    r = StepN(m, 11);
    Expect(r.priv == ib::Priv::kUser && r.trap && r.cause == ib::kExcIllegalInstr,
           "timeh in U-mode without mcounteren.TM is illegal");
  }
  // mseccfg: reads zero with writes ignored, or does not exist
  {
    ib::ModelConfig s;
    s.mseccfg = true;
    ib::IbModel m = Program({Addi(5, 0, 7), Csrrw(0, 0x747, 5), Csrrs(10, 0x747, 0),
                             Csrrs(11, 0x757, 0)},
                            s);
    ib::Retirement r = StepN(m, 4);
    Expect(!r.trap && m.xreg(10) == 0 && m.xreg(11) == 0, "mseccfg and mseccfgh read zero");
    m = Program({Csrrs(10, 0x747, 0)});
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcIllegalInstr, "mseccfg does not exist by default");
  }
}

// Uncorrectable-error marks (SetPoison), the DMA reservation block and the NMI.
// Debug mode (doc/debug.rst, "Run control", "Debug CSRs", "Triggers"): halts, dpc, dcsr.cause
// and prv, resume to dpc, single step, ebreak with dcsr.ebreakm, a trigger with action 1, and
// abstract register access.
void CheckDebug() {
  constexpr uint32_t kEbreak = 0x00100073;
  constexpr uint32_t kDcsr = 0x7B0;
  constexpr uint32_t kDpc = 0x7B1;
  {
    // Halt request: dpc = the next instruction, cause 3, prv M; nothing retires while halted;
    // a program cannot reach dcsr.
    ib::IbModel m = Program({Addi(5, 0, 1), Addi(6, 0, 2), Addi(7, 0, 3), Csrrs(8, kDcsr, 0)});
    StepN(m, 1);
    Expect(m.DebugHalt(kItcm + 8, 3, 3) != "", "a halt with a dpc other than the next PC");
    Expect(m.DebugHalt(kItcm + 4, 3, 0) != "", "a halt with a prv other than the privilege");
    Expect(m.DebugHalt(kItcm + 4, 4, 3) != "", "a step halt without a single step");
    Expect(m.DebugHalt(kItcm + 4, 3, 3) == "" && m.halted() && m.dpc() == kItcm + 4 &&
               ((m.dcsr() >> 6) & 7) == 3 && (m.dcsr() & 3) == 3 && (m.dcsr() >> 28) == 4,
           "halt request: dpc, dcsr.cause 3, prv M, debugver 4");
    Expect(m.DebugRecordError() != "", "no record while halted");
    std::string reason;
    Expect(!m.InterruptEnabled(ib::kCauseNmi, &reason), "no interrupt in debug mode");
    // Abstract access: GPR read compared, written; dpc moved; dcsr written (cause read-only,
    // prv WARL over U and M)
    Expect(m.DebugRegRead(false, 5, 1) == "" && m.DebugRegRead(false, 5, 2) != "",
           "an abstract GPR read is compared");
    Expect(m.DebugRegWrite(false, 6, 0x55) == "" && m.xreg(6) == 0x55, "abstract GPR write");
    Expect(m.DebugRegWrite(true, kDpc, kItcm + 9) == "" && m.dpc() == kItcm + 8,
           "dpc bit 0 reads 0");
    Expect(m.DebugRegWrite(true, kDcsr, 0x1c6) == "" && ((m.dcsr() >> 6) & 7) == 3 &&
               (m.dcsr() & 3) == 0 && (m.dcsr() & 4) != 0,
           "dcsr: cause read-only, prv 2 reads U, step written");
    Expect(m.DebugRegRead(true, kDcsr, m.dcsr() | 8) == "", "dcsr.nmip is the RTL's");
    Expect(m.DebugRegWrite(true, kDcsr, 3) == "", "dcsr written back to prv M, no step");
    Expect(m.DebugResume() == "" && !m.halted() && m.pc() == kItcm + 8 &&
               m.priv() == ib::Priv::kMachine,
           "resume at dpc with dcsr.prv");
    Expect(m.DebugResume() != "", "a resume while running");
    ib::Retirement r = m.Step(nullptr);
    Expect(r.pc == kItcm + 8 && !r.trap && m.xreg(7) == 3, "the program goes on after the resume");
    r = m.Step(nullptr);
    Expect(r.trap && r.cause == 2, "a program's access to dcsr is illegal");
  }
  {
    // Single step: one record, then the step halt at the next PC; a second record is refused
    ib::IbModel m = Program({Addi(5, 0, 1), Addi(6, 0, 2), Addi(7, 0, 3)});
    Expect(m.DebugHalt(kItcm, 5, 3) == "" && ((m.dcsr() >> 6) & 7) == 5,
           "halt-on-reset at the boot address, cause 5");
    Expect(m.DebugRegWrite(true, kDcsr, 0x40000007u) == "", "dcsr.step set");
    Expect(m.DebugResume() == "", "resume with step");
    Expect(m.DebugHalt(kItcm, 4, 3) != "", "a step halt before the stepped instruction");
    std::string reason;
    Expect(!m.InterruptEnabled(0x80000007u, &reason), "no interrupt in a step with stepie 0");
    Expect(m.DebugRecordError() == "", "the stepped instruction's record is allowed");
    m.Step(nullptr);
    m.DebugRecordDone();
    Expect(m.DebugRecordError() != "", "a second record after the step is refused");
    Expect(m.DebugHalt(kItcm + 4, 4, 3) == "" && ((m.dcsr() >> 6) & 7) == 4 &&
               m.dpc() == kItcm + 4,
           "step halt: cause 4, dpc the next instruction");
  }
  {
    // ebreak: the breakpoint exception, or debug mode with dcsr.ebreakm (cause 1, dpc the
    // ebreak, nothing retires)
    ib::IbModel m = Program({kEbreak, kEbreak, Addi(5, 0, 1)});
    ib::Retirement r = m.Step(nullptr);
    Expect(r.trap && r.cause == 3 && !r.debug_entry, "ebreak without ebreakm traps");
    ib::IbModel d = Program({Addi(0, 0, 0), kEbreak, Addi(5, 0, 1)});
    Expect(d.DebugHalt(kItcm, 3, 3) == "" &&
               d.DebugRegWrite(true, kDcsr, (1u << 15) | 3u) == "" && d.DebugResume() == "",
           "ebreakm set by the debugger");
    Expect(d.DebugHalt(kItcm, 1, 3) != "", "an ebreak halt where no ebreak is");
    d.Step(nullptr);
    ib::IbModel probe = d;
    r = probe.Step(nullptr);
    Expect(r.debug_entry && r.debug_cause == 1 && probe.halted() && probe.dpc() == kItcm + 4,
           "ebreak with ebreakm enters debug mode");
    Expect(d.DebugHalt(kItcm + 4, 1, 3) == "" && d.halted() && ((d.dcsr() >> 6) & 7) == 1 &&
               d.retired() == 1,
           "the RTL's ebreak halt: cause 1, dpc the ebreak, it does not retire");
  }
  {
    // A trigger with action 1 (dmode, set by the debugger): debug mode, cause 2, before the
    // instruction; M-mode writes to its tdata1 and tdata2 are ignored
    ib::ModelConfig c;
    c.triggers = 4;
    ib::IbModel m = Program({Addi(0, 0, 0), Addi(5, 0, 1), Addi(6, 0, 2)}, c);
    Expect(m.DebugHalt(kItcm, 3, 3) == "", "halt");
    const uint32_t exec_m_dmode = (1u << 27) | (1u << 12) | (1u << 6) | (1u << 2);
    Expect(m.DebugRegWrite(true, 0x7A2, kItcm + 4) == "" &&
               m.DebugRegWrite(true, 0x7A1, exec_m_dmode) == "",
           "execute trigger with dmode and action 1 from the debugger");
    uint32_t t1 = 0;
    m.PeekCsr(0x7A1, &t1);
    Expect(t1 == (0x60000000u | exec_m_dmode), "tdata1 keeps dmode and action 1");
    Expect(m.DebugResume() == "", "resume");
    ib::Retirement r = m.Step(nullptr);
    Expect(!r.debug_entry && r.pc == kItcm, "no trigger on the first instruction");
    Expect(m.DebugHalt(kItcm + 4, 2, 3) == "" && ((m.dcsr() >> 6) & 7) == 2 &&
               m.xreg(5) == 0 && m.retired() == 1,
           "trigger action 1: cause 2, dpc the instruction, no effect");
    m.PeekCsr(0x7A1, &t1);
    Expect((t1 & (1u << 22)) != 0, "the firing trigger's hit0 is set");
    Expect(m.DebugRegWrite(true, 0x7A1, (1u << 12) | (1u << 6) | (1u << 2)) == "", "no dmode");
    m.PeekCsr(0x7A1, &t1);
    Expect((t1 & (0xfu << 12)) == 0 && (t1 & (1u << 27)) == 0,
           "action 1 reads 0 without dmode");
  }
  // Triggers with action 0, set by the debugger while halted: index, tdata2, tdata1.
  auto set_trigger = [](ib::IbModel& m, uint32_t index, uint32_t t2, uint32_t t1) {
    return m.DebugRegWrite(true, 0x7A0, index) == "" && m.DebugRegWrite(true, 0x7A2, t2) == "" &&
           m.DebugRegWrite(true, 0x7A1, t1) == "";
  };
  constexpr uint32_t kTrigM = 1u << 6;
  constexpr uint32_t kTrigExec = 1u << 2;
  constexpr uint32_t kTrigLoad = 1u << 0;
  constexpr uint32_t kTrigChain = 1u << 11;
  constexpr uint32_t kTrigGe = 2u << 7;
  {
    // An execute-address trigger ranks above the instruction access fault of the same fetch
    // (the privileged specification's exception priority): a jump to an unmapped address with
    // a trigger on it takes the breakpoint, mtval the address.
    ib::ModelConfig c;
    c.triggers = 4;
    constexpr uint32_t kUnmapped = 0x30000000u;
    ib::IbModel m = Program({Lui(10, kUnmapped >> 12), EncI(0, 10, 0, 0, 0x67)}, c);
    Expect(m.DebugHalt(kItcm, 3, 3) == "" && set_trigger(m, 0, kUnmapped, kTrigExec | kTrigM) &&
               m.DebugResume() == "",
           "execute trigger on an unmapped address");
    ib::Retirement r = StepN(m, 3);
    Expect(r.trap && r.pc == kUnmapped && r.cause == 3 && r.tval == kUnmapped,
           "execute trigger before the instruction access fault: cause 3, mtval the address");
    ib::IbModel f = Program({Lui(10, kUnmapped >> 12), EncI(0, 10, 0, 0, 0x67)}, c);
    r = StepN(f, 3);
    Expect(r.trap && r.cause == 1, "without the trigger the fetch faults with cause 1");
  }
  {
    // A chain of three load triggers fires only when all three match: the first of the run
    // never matching keeps the last two, which match, from firing.
    ib::ModelConfig c;
    c.triggers = 4;
    const std::vector<uint32_t> prog = {Lui(10, kDtcm >> 12), Lw(11, 10, 0x10), Lw(12, 10, 0x20)};
    ib::IbModel m = Program(prog, c);
    Expect(m.DebugHalt(kItcm, 3, 3) == "" &&
               set_trigger(m, 0, kDtcm + 0x100, kTrigLoad | kTrigM | kTrigChain) &&
               set_trigger(m, 1, kDtcm, kTrigLoad | kTrigM | kTrigChain | kTrigGe) &&
               set_trigger(m, 2, kDtcm + 0x10, kTrigLoad | kTrigM) && m.DebugResume() == "",
           "chain of three load triggers, the first never matching");
    ib::Retirement r = StepN(m, 2);
    Expect(!r.trap && r.mem_read, "a chain of three does not fire when its first does not match");
    ib::IbModel n = Program(prog, c);
    Expect(n.DebugHalt(kItcm, 3, 3) == "" &&
               set_trigger(n, 0, kDtcm, kTrigLoad | kTrigM | kTrigChain | kTrigGe) &&
               set_trigger(n, 1, kDtcm, kTrigLoad | kTrigM | kTrigChain | kTrigGe) &&
               set_trigger(n, 2, kDtcm + 0x10, kTrigLoad | kTrigM) && n.DebugResume() == "",
           "chain of three load triggers, all matching the first load");
    r = StepN(n, 2);
    Expect(r.trap && r.cause == 3 && r.tval == kDtcm + 0x10,
           "a chain of three fires when all three match");
  }
}

void CheckPoisonAndNmi() {
  const uint32_t w = kDtcm + 0x40;  // the poisoned data word
  // Loads and LR of a poisoned word fault with cause 5, an AMO with 7; tval is the address
  {
    ib::IbModel m = Program({Lui(10, kDtcm >> 12), Lw(11, 10, 0x40), Lb(12, 10, 0x42),
                             LrW(13, 10), Addi(14, 10, 0x40), LrW(15, 14), AmoAdd(16, 0, 14)});
    Expect(m.SetPoison(w, true) && m.IsPoisoned(w + 3), "SetPoison marks the whole word");
    Expect(!m.SetPoison(0x30000000u, true), "SetPoison outside the TCMs is refused");
    ib::Retirement r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == w, "lw of a poisoned word (5)");
    m = Program({Lui(10, kDtcm >> 12), Lb(12, 10, 0x42), LrW(13, 10), Addi(14, 10, 0x40),
                 LrW(15, 14)});
    m.SetPoison(w, true);
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == w + 2, "lb of a poisoned word");
    m = Program({Lui(10, kDtcm >> 12), LrW(13, 10), Addi(14, 10, 0x40), LrW(15, 14)});
    m.SetPoison(w, true);
    r = StepN(m, 2);
    Expect(!r.trap && r.mem_read, "LR of a clean word retires");
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcLoadAccess && r.tval == w, "LR of a poisoned word (5)");
    m = Program({Lui(10, kDtcm >> 12), Addi(14, 10, 0x40), AmoAdd(16, 0, 14)});
    m.SetPoison(w, true);
    r = StepN(m, 3);
    Expect(r.trap && r.cause == ib::kExcStoreAccess && r.tval == w && m.xreg(16) == 0,
           "AMO on a poisoned word (7), no write");
  }
  // A byte store retires but leaves the word and its mark; a full-word store clears it
  {
    ib::IbModel m = Program({Lui(10, kDtcm >> 12), Addi(11, 0, 0x5a), Sb(11, 10, 0x41),
                             Lw(12, 10, 0x40), Sw(11, 10, 0x40), Lw(13, 10, 0x40)});
    const uint8_t old[4] = {1, 2, 3, 4};
    m.WriteMemory(w, old, 4);
    m.SetPoison(w, true);
    ib::Retirement r = StepN(m, 3);
    uint8_t b = 0;
    m.ReadMemoryByte(w + 1, &b);
    Expect(!r.trap && r.mem_write && r.mem_be == 0x2 && b == 2 && m.IsPoisoned(w),
           "sb into a poisoned word retires and changes nothing");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcLoadAccess, "the word stays poisoned after sb");
  }
  {
    ib::IbModel m = Program({Lui(10, kDtcm >> 12), Addi(11, 0, 0x5a), Sw(11, 10, 0x40),
                             Lw(13, 10, 0x40)});
    m.SetPoison(w, true);
    ib::Retirement r = StepN(m, 4);
    Expect(!r.trap && !m.IsPoisoned(w) && m.xreg(13) == 0x5a, "sw clears the poison");
  }
  // SC does not read: a successful SC clears the poison, a failing one leaves it
  {
    ib::IbModel m = Program({Lui(10, kDtcm >> 12), Addi(14, 10, 0x40), LrW(15, 14),
                             ScW(16, 0, 14), ScW(17, 0, 14)});
    StepN(m, 3);
    m.SetPoison(w, true);
    ib::Retirement r = StepN(m, 1);
    Expect(!r.trap && r.mem_write && m.xreg(16) == 0 && !m.IsPoisoned(w),
           "a successful SC clears the poison");
    m.SetPoison(w, true);
    r = StepN(m, 1);
    Expect(!r.trap && !r.mem_write && m.xreg(17) == 1 && m.IsPoisoned(w),
           "a failing SC on a poisoned word does not trap");
  }
  // Slave writes: a partial word into a poisoned word is dropped, a full word clears it
  {
    ib::IbModel m = Program({Addi(0, 0, 0)});
    m.SetPoison(w, true);
    m.ExternalWrite(w, 0xffffffffu, 0x1);
    uint8_t b = 1;
    m.ReadMemoryByte(w, &b);
    Expect(b == 0 && m.IsPoisoned(w), "a partial slave write into a poisoned word is dropped");
    m.ExternalWrite(w, 0x11223344u, 0xf);
    m.ReadMemoryByte(w, &b);
    Expect(b == 0x44 && !m.IsPoisoned(w), "a full-word slave write clears the poison");
  }
  // Fetch: the faulting halfword's address in tval; the fault only when the instruction runs
  {
    const uint32_t addi = Addi(5, 0, 1);
    // c.nop, addi spanning words 0 and 1, c.nop
    ib::IbModel m = Program({0x0001u | (addi << 16), (addi >> 16) | (0x0001u << 16)});
    m.SetPoison(kItcm + 4, true);
    ib::Retirement r = StepN(m, 1);
    Expect(!r.trap, "c.nop before a poisoned word retires");
    r = StepN(m, 1);
    Expect(r.trap && r.cause == ib::kExcInstrAccess && r.pc == kItcm + 2 && r.tval == kItcm + 4,
           "a 32-bit instruction whose second half is poisoned: cause 1, tval its second half");
    m = Program({Addi(5, 0, 1), Addi(6, 0, 2)});
    m.SetPoison(kItcm + 4, true);
    r = StepN(m, 2);
    Expect(r.trap && r.cause == ib::kExcInstrAccess && r.tval == kItcm + 4,
           "a poisoned instruction word: cause 1, tval the PC");
  }
  // DMA and the reservation: any slave write to the reserved word's 8-byte block clears it
  for (uint32_t off : {0u, 4u, 8u}) {
    for (uint32_t be : {0x0u, 0xfu}) {
      ib::IbModel m = Program({Lui(10, kDtcm >> 12), LrW(11, 10), ScW(12, 0, 10)});
      StepN(m, 2);
      m.ExternalWrite(kDtcm + off, 0, be);
      StepN(m, 1);
      const bool cleared = off < 8;
      Expect(m.xreg(12) == (cleared ? 1u : 0u),
             "slave write at +" + std::to_string(off) + " be " + std::to_string(be) +
                 (cleared ? " clears the reservation" : " keeps the reservation"));
    }
  }
  // NMI: taken with MIE and mie clear, at the mtvec base even in vectored mode; mret restores
  {
    ib::IbModel m = Program({Lui(7, kItcm >> 12), Addi(7, 7, 0x101), Csrrw(0, 0x305, 7), kWfi,
                             Addi(0, 0, 0)});
    StepN(m, 3);
    ib::Retirement r = StepN(m, 1);
    Expect(!r.trap && m.pc() == kItcm + 16, "wfi retires as a nop");
    std::string reason;
    Expect(m.InterruptEnabled(ib::kCauseNmi, &reason), "the NMI is taken with MIE clear");
    Expect(!m.InterruptEnabled(0x80000007u, &reason), "the timer interrupt is not");
    m.TakeInterrupt(ib::kCauseNmi);
    uint32_t mepc = 0, mcause = 0, mtval = 1, mstatus = 0;
    m.PeekCsr(0x341, &mepc);
    m.PeekCsr(0x342, &mcause);
    m.PeekCsr(0x343, &mtval);
    m.PeekCsr(0x300, &mstatus);
    Expect(m.pc() == kItcm + 0x100 && mepc == kItcm + 16 && mcause == ib::kCauseNmi &&
               mtval == 0 && (mstatus & 0x1888u) == 0x1800u,
           "NMI entry: mtvec base, mepc after wfi, mcause 0x80000000, mtval 0, MPP = M");
  }
}

// Writes an ELF32 executable with one PT_LOAD segment holding words at the ITCM base.
bool WriteElf(const std::string& path, const std::vector<uint32_t>& words) {
  std::vector<uint8_t> f(84, 0);
  auto put16 = [&f](size_t at, uint32_t v) {
    f[at] = static_cast<uint8_t>(v);
    f[at + 1] = static_cast<uint8_t>(v >> 8);
  };
  auto put32 = [&f](size_t at, uint32_t v) {
    for (int i = 0; i < 4; ++i) f[at + i] = static_cast<uint8_t>(v >> (8 * i));
  };
  const uint8_t ident[] = {0x7f, 'E', 'L', 'F', 1, 1, 1};
  for (size_t i = 0; i < sizeof ident; ++i) f[i] = ident[i];
  put16(16, 2);            // ET_EXEC
  put16(18, 243);          // EM_RISCV
  put32(20, 1);            // EV_CURRENT
  put32(24, kItcm);        // entry
  put32(28, 52);           // program headers
  put16(40, 52);
  put16(42, 32);
  put16(44, 1);
  put16(46, 40);
  put32(52, 1);            // PT_LOAD
  put32(56, 84);           // offset
  put32(60, kItcm);
  put32(64, kItcm);
  put32(68, 4 * static_cast<uint32_t>(words.size()));
  put32(72, 4 * static_cast<uint32_t>(words.size()));
  put32(76, 5);            // R+X
  for (uint32_t w : words) {
    for (int i = 0; i < 4; ++i) f.push_back(static_cast<uint8_t>(w >> (8 * i)));
  }
  FILE* out = std::fopen(path.c_str(), "wb");
  if (out == nullptr) return false;
  const bool ok = std::fwrite(f.data(), 1, f.size(), out) == f.size();
  return std::fclose(out) == 0 && ok;
}

// One RTL record written by hand: register write or none, and an optional memory access.
int Rec(uint32_t pc, uint32_t raw, uint32_t rd, uint32_t value, bool mem = false,
        bool we = false, uint32_t addr = 0) {
  return ib_model_retire(pc, raw, 0, rd != 0, rd, value, mem, we, addr, we ? 0xf : 0, 0, 0, 0,
                         0);
}

void CheckDpiExternal(const std::string& elf) {
  std::vector<uint32_t> prog = {
      Lui(10, 0x40000), Lw(11, 10, 0), Addi(12, 11, 1), Csrrs(13, 0xB00, 0), Addi(14, 13, 2),
      Lui(15, kDtcm >> 12), LrW(16, 15), ScW(17, 16, 15), Addi(5, 0, 8), Csrrw(0, 0x300, 5),
      Lui(6, 1), Addi(6, 6, -2048), Csrrw(0, 0x304, 6), Lui(7, kItcm >> 12), Addi(7, 7, 0x101),
      Csrrw(0, 0x305, 7), Addi(0, 0, 0), Lw(18, 15, 0x100), Addi(19, 18, 0)};
  while (prog.size() < 0x140 / 4) prog.push_back(Addi(0, 0, 0));
  if (!WriteElf(elf, prog)) {
    Expect(false, "write " + elf);
    return;
  }
  const uint32_t* p = prog.data();
  auto pc = [](int i) { return kItcm + 4u * static_cast<uint32_t>(i); };
  auto init = [&elf]() { return ib_model_init(elf.c_str(), kItcm, 0, 0x20000, 0x20000) == 0; };

  // Peripheral load: the RTL's value is taken and used by the next instruction.
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), p[0], 10, 0x40000000) == 0, "lui");
  Expect(Rec(pc(1), p[1], 11, 0x12345678, true, false, 0x40000000) == 0,
         "a peripheral load takes the RTL's value");
  Expect(Rec(pc(2), p[2], 12, 0x12345679) == 0, "the loaded value is used");
  // mcycle: the RTL's value is taken
  Expect(Rec(pc(3), p[3], 13, 777) == 0, "mcycle takes the RTL's value");
  Expect(Rec(pc(4), p[4], 14, 779) == 0, "the mcycle value is used");
  // A DMA write to the reserved word between LR and SC: the SC fails
  Expect(Rec(pc(5), p[5], 15, kDtcm) == 0, "lui dtcm");
  Expect(Rec(pc(6), p[6], 16, 0, true, false, kDtcm) == 0, "lr.w");
  ib_model_mem_write(kDtcm, 0xabcd, 0xf);
  Expect(Rec(pc(7), p[7], 17, 0, true, true, kDtcm) != 0, "SC after a DMA write must fail");
  // Interrupts: enabled only with mstatus.MIE and mie; vectored entry at base + 4 * code
  Expect(init(), "init " + elf);
  ib::IbModel ref{ib::ModelConfig()};
  {
    std::vector<uint8_t> bytes;
    for (uint32_t w : prog) {
      for (int i = 0; i < 4; ++i) bytes.push_back(static_cast<uint8_t>(w >> (8 * i)));
    }
    ref.WriteMemory(kItcm, bytes.data(), bytes.size());
    ref.Reset(kItcm);
  }
  int rc = 0;
  for (int i = 0; i < 16; ++i) {
    ib::Retirement r = ref.Step(nullptr);
    if (i == 1) r.rd_wdata = 0x11;  // the peripheral value
    if (i == 2) r.rd_wdata = 0x12;
    if (i == 3) r.rd_wdata = 5;     // mcycle
    if (i == 4) r.rd_wdata = 7;
    if (i == 8) Expect(ib_model_interrupt(0x8000000b, pc(8)) != 0, "no interrupt with MIE clear");
    rc |= Retire(r);
  }
  Expect(rc == 0, "records up to the interrupt");
  Expect(ib_model_interrupt(0x80000007, pc(16)) != 0, "no timer interrupt with mie.MTIE clear");
  Expect(ib_model_interrupt(0x8000000b, pc(17)) != 0, "an interrupt at the wrong mepc");
  Expect(ib_model_interrupt(0x8000000b, pc(16)) == 0, "external interrupt taken");
  Expect(Rec(0x1000012c, Addi(0, 0, 0), 0, 0) == 0, "vectored entry at base + 4 * 11");
  // Volatile range: a DTCM load takes the RTL's value
  Expect(init(), "init " + elf);
  ib_model_add_volatile(kDtcm + 0x100, 16);
  ref.Reset(kItcm);
  for (int i = 0; i < 17; ++i) {
    ib::Retirement r = ref.Step(nullptr);
    if (i == 1) r.rd_wdata = 0x11;
    if (i == 2) r.rd_wdata = 0x12;
    if (i == 3) r.rd_wdata = 5;
    if (i == 4) r.rd_wdata = 7;
    rc |= Retire(r);
  }
  Expect(rc == 0, "records up to the volatile load");
  Expect(Rec(pc(17), p[17], 18, 0x5555, true, false, kDtcm + 0x100) == 0,
         "a volatile load takes the RTL's value");
  Expect(Rec(pc(18), p[18], 19, 0x5555) == 0, "the volatile value is used");
  // ib_model_poison: the load of the poisoned word must be a trap (cause 5, tval the address)
  for (int trap = 0; trap < 2; ++trap) {
    Expect(init(), "init " + elf);
    ib_model_poison(kDtcm + 0x100, 1);
    ref.Reset(kItcm);
    rc = 0;
    for (int i = 0; i < 17; ++i) {
      ib::Retirement r = ref.Step(nullptr);
      if (i == 1) r.rd_wdata = 0x11;
      if (i == 2) r.rd_wdata = 0x12;
      if (i == 3) r.rd_wdata = 5;
      if (i == 4) r.rd_wdata = 7;
      rc |= Retire(r);
    }
    Expect(rc == 0, "records up to the poisoned load");
    if (trap) {
      Expect(ib_model_retire(pc(17), p[17], 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 5, kDtcm + 0x100) == 0,
             "a load of a poisoned word traps with cause 5");
    } else {
      Expect(Rec(pc(17), p[17], 18, 0, true, false, kDtcm + 0x100) != 0,
             "a load of a poisoned word that retires is reported");
    }
  }
  // The NMI through the checker, in M-mode with MIE clear
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), p[0], 10, 0x40000000) == 0, "lui");
  Expect(ib_model_interrupt(0x80000000u, pc(1)) == 0, "the NMI is accepted with MIE clear");
  Expect(ib_model_retire(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, ib::kExcInstrAccess, 0) == 0,
         "the NMI enters at the mtvec base (0 after reset, where the fetch faults)");
}

// The optional privilege and CSR-write fields of the retire record (ib_model_retire_ext).
void CheckRetireExt(const std::string& elf) {
  const std::vector<uint32_t> prog = {Addi(5, 0, 0x55), Csrrw(0, 0x340, 5), Csrrs(6, 0x300, 0),
                                      Csrrw(0, 0x300, 5), 0x00000073u};
  if (!WriteElf(elf, prog)) {
    Expect(false, "write " + elf);
    return;
  }
  auto pc = [](int i) { return kItcm + 4u * static_cast<uint32_t>(i); };
  auto init = [&elf]() { return ib_model_init(elf.c_str(), kItcm, 0, 0x20000, 0x20000) == 0; };
  // Everything right; the mstatus write as the CSR holds it (0) and as written (0x55)
  for (uint32_t held : {0u, 0x55u}) {
    Expect(init(), "init " + elf);
    ib_model_retire_ext(1, 3, 1, 0, 0, 0);
    Expect(Rec(pc(0), prog[0], 5, 0x55) == 0, "ext: no CSR write");
    ib_model_retire_ext(1, 3, 1, 1, 0x340, 0x55);
    Expect(Rec(pc(1), prog[1], 0, 0) == 0, "ext: the mscratch write");
    ib_model_retire_ext(1, 3, 1, 0, 0x300, 0);
    Expect(Rec(pc(2), prog[2], 6, 0) == 0, "ext: a CSR read writes nothing");
    ib_model_retire_ext(1, 3, 1, 1, 0x300, held);
    Expect(Rec(pc(3), prog[3], 0, 0) == 0, "ext: the mstatus write, held or written value");
    ib_model_retire_ext(1, 3, 1, 0, 0, 0);
    Expect(ib_model_retire(pc(4), prog[4], 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, ib::kExcEcallM, 0) == 0,
           "ext: a trap writes no CSR");
  }
  // Each changed field is reported
  Expect(init(), "init " + elf);
  ib_model_retire_ext(1, 0, 1, 0, 0, 0);
  Expect(Rec(pc(0), prog[0], 5, 0x55) != 0, "ext: a wrong privilege is reported");
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), prog[0], 5, 0x55) == 0, "ext: a record without the fields");
  ib_model_retire_ext(1, 3, 1, 0, 0, 0);
  Expect(Rec(pc(1), prog[1], 0, 0) != 0, "ext: a missing CSR write is reported");
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), prog[0], 5, 0x55) == 0, "ext: a record without the fields");
  ib_model_retire_ext(1, 3, 1, 1, 0x341, 0x55);
  Expect(Rec(pc(1), prog[1], 0, 0) != 0, "ext: a wrong CSR address is reported");
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), prog[0], 5, 0x55) == 0, "ext: a record without the fields");
  ib_model_retire_ext(1, 3, 1, 1, 0x340, 0x54);
  Expect(Rec(pc(1), prog[1], 0, 0) != 0, "ext: a wrong CSR value is reported");
  ib_model_retire_ext(1, 0, 1, 1, 0x340, 0x55);
  Expect(init(), "init " + elf);
  Expect(Rec(pc(0), prog[0], 5, 0x55) == 0, "ext: ib_model_init drops fields not yet used");
  Expect(init(), "init " + elf);
  ib_model_retire_ext(1, 3, 1, 1, 0x300, 0);
  Expect(Rec(pc(0), prog[0], 5, 0x55) != 0, "ext: a CSR write the model did not make");
}

// The peripheral agent's word for a peripheral load, and the bounds of counter reads.
void CheckBusWordAndCounters(const std::string& elf) {
  const std::vector<uint32_t> prog = {Lui(10, 0x40000), Lb(11, 10, 1), Csrrs(12, 0xB00, 0),
                                      Csrrs(13, 0xB00, 0), Csrrs(14, 0xB80, 0),
                                      Csrrs(15, 0xB00, 0)};
  if (!WriteElf(elf, prog)) {
    Expect(false, "write " + elf);
    return;
  }
  auto pc = [](int i) { return kItcm + 4u * static_cast<uint32_t>(i); };
  auto init = [&elf]() { return ib_model_init(elf.c_str(), kItcm, 0, 0x20000, 0x20000) == 0; };
  // lb from the window: byte 1 of the port's word, sign-extended by the model
  for (uint32_t rd_value : {0xffffff80u, 0x00000080u}) {
    Expect(init(), "init " + elf);
    Expect(Rec(pc(0), prog[0], 10, 0x40000000) == 0, "lui");
    ib_model_bus_word(0x00008000u);
    const int rc = Rec(pc(1), prog[1], 11, rd_value, true, false, 0x40000001);
    Expect(rd_value == 0xffffff80u ? rc == 0 : rc != 0,
           rd_value == 0xffffff80u ? "a peripheral lb takes its byte from the port's word"
                                   : "a peripheral lb that the RTL did not extend is reported");
  }
  // Counter reads: first at most the cycle count, then monotonic and bounded by the cycles
  struct Case {
    uint64_t cycle;
    uint32_t value;
    bool ok;
    const char* what;
  };
  const Case cases[] = {
      {100, 1000, false, "a first mcycle read above the cycle count is reported"},
      {100, 90, true, "a first mcycle read within the cycle count"},
  };
  for (const Case& k : cases) {
    Expect(init(), "init " + elf);
    Rec(pc(0), prog[0], 10, 0x40000000);
    ib_model_bus_word(0x00008000u);
    Rec(pc(1), prog[1], 11, 0xffffff80u, true, false, 0x40000001);
    ib_model_cycle(k.cycle);
    Expect((Rec(pc(2), prog[2], 12, k.value) == 0) == k.ok, k.what);
  }
  const Case second[] = {
      {110, 95, true, "a second mcycle read within the cycles since the first"},
      {110, 80, false, "an mcycle read below the previous one is reported"},
      {110, 300, false, "an mcycle read beyond the cycles since the previous one is reported"},
  };
  for (const Case& k : second) {
    Expect(init(), "init " + elf);
    Rec(pc(0), prog[0], 10, 0x40000000);
    ib_model_bus_word(0x00008000u);
    Rec(pc(1), prog[1], 11, 0xffffff80u, true, false, 0x40000001);
    ib_model_cycle(100);
    Rec(pc(2), prog[2], 12, 90);
    ib_model_cycle(k.cycle);
    Expect((Rec(pc(3), prog[3], 13, k.value) == 0) == k.ok, k.what);
  }
  Expect(init(), "init " + elf);
  Rec(pc(0), prog[0], 10, 0x40000000);
  ib_model_bus_word(0x00008000u);
  Rec(pc(1), prog[1], 11, 0xffffff80u, true, false, 0x40000001);
  ib_model_cycle(100);
  Rec(pc(2), prog[2], 12, 90);
  ib_model_cycle(105);
  Rec(pc(3), prog[3], 13, 95);
  ib_model_cycle(106);
  Expect(Rec(pc(4), prog[4], 14, 1) != 0, "an mcycleh read above the bound is reported");
}

}  // namespace


// Part 4: IrqModel alone, driven as the checker drives it.
void CheckIrqModel() {
  using ib::IrqModel;
  IrqModel m(64, 3);
  // err answers (doc/irq.rst, register table)
  Expect(!m.Accepts(0x05C, false, 0xf), "irq: 0x05C has no register");
  Expect(!m.Accepts(0x000, true, 0xf), "irq: ISR0 is read-only");
  Expect(!m.Accepts(0x040, true, 0xf), "irq: ACT0 is read-only");
  Expect(!m.Accepts(0x010, true, 0x1), "irq: a byte write answers err");
  Expect(m.Accepts(0x018, false, 0xf), "irq: IAR0 reads (as 0)");
  Expect(m.Accepts(0x09C, true, 0xf) && !m.Accepts(0x0A0, false, 0xf), "irq: PRIO0-7 in ftl");
  Expect(m.Accepts(0x1FC, true, 0xf) && !m.Accepts(0x200, false, 0xf), "irq: VEC0-63 in ftl");
  Expect(m.Accepts(0x1010, true, 0xf) && !m.Accepts(0x1014, false, 0xf),
         "irq: block 1 ends at MSIP");
  IrqModel c(16, 3);
  Expect(!c.Accepts(0x088, false, 0xf) && !c.Accepts(0x140, false, 0xf),
         "irq: channel has PRIO0-1 and VEC0-15 only");
  Expect(c.Accepts(0x014, true, 0xf), "irq: channel's second IER word exists");
  uint32_t v = 0;
  c.Write(0x014, 0xffffffffu);
  Expect(c.Read(0x014, &v) && v == 0, "irq: channel's second word reads 0");
  // Set-up: source 3 edge priority 2, source 9 level priority 5, source 4 edge priority 2
  uint64_t t = 100;
  m.Lines(t, 0);
  m.Write(0x038, (1u << 3) | (1u << 4));
  m.Write(0x080, (2u << 12) | (2u << 16) | 0x8u);
  Expect(m.Read(0x080, &v) && v == ((2u << 12) | (2u << 16)), "irq: PRIO keeps P bits");
  m.Write(0x084, 5u << 4);
  m.Write(0x100 + 4 * 3, 0x10000101u);
  Expect(m.Read(0x100 + 4 * 3, &v) && v == 0x10000100u, "irq: VEC bit 0 reads 0");
  Expect(m.Vector(3) == 0x10000100u, "irq: the handler address");
  m.Write(0x020, (1u << 3) | (1u << 4) | (1u << 9));
  m.Write(0x04C, 3);
  // Edge: a rising edge pends, a held line does not pend again
  m.Lines(++t, 1u << 3);
  Expect(m.pending(3), "irq: a rising edge pends");
  for (int i = 0; i < 20; ++i) m.Lines(++t, 1u << 3);
  Expect(m.CheckEntry(3, 2).empty(), "irq: an edge source may be entered");
  Expect(!m.CheckEntry(3, 3).empty(), "irq: the offered priority must be PRIO's");
  Expect(!m.CheckEntry(4, 2).empty(), "irq: a source never pending is refused");
  m.Enter(3, ib::IrqCtx{0x10000040u, 0, 1, 3});
  Expect(!m.pending(3) && m.active(3) && m.level() == 2 && m.depth() == 1,
         "irq: the entry clears ip, sets act, the level and the depth");
  Expect(m.Read(0x048, &v) && v == 3, "irq: IVR names the source in service");
  Expect(m.Read(0x050, &v) && v == (2u | (1u << 8)), "irq: LEVEL holds level and depth");
  for (int i = 0; i < 20; ++i) m.Lines(++t, 1u << 3);
  Expect(!m.pending(3), "irq: a held edge does not pend again");
  // Level source 9 (priority 5) preempts; while in service its line does not pend it
  for (int i = 0; i < 20; ++i) m.Lines(++t, (1u << 3) | (1u << 9));
  Expect(m.pending(9) && m.CheckEntry(9, 5).empty(), "irq: a higher level source preempts");
  m.Enter(9, ib::IrqCtx{0x10000100u, 0x8000000Bu, 1, 3});
  m.Lines(++t, (1u << 3) | (1u << 9));
  Expect(!m.pending(9), "irq: a level source in service does not pend");
  m.Pop();
  Expect(m.level() == 2 && m.depth() == 1 && !m.active(9), "irq: the pop restores the level");
  m.Lines(++t, (1u << 3) | (1u << 9));
  Expect(!m.pending(9), "irq: act still holds the line off in the cycle after the pop");
  m.Lines(++t, (1u << 3) | (1u << 9));
  Expect(m.pending(9), "irq: after the pop a high level line pends again");
  m.Lines(++t, 1u << 3);
  Expect(!m.pending(9), "irq: a level line that falls clears ip");
  m.Pop();
  Expect(m.level() == 0 && m.depth() == 0, "irq: the last pop leaves no level");
  Expect(m.Read(0x048, &v) && v == 0x80000000u, "irq: IVR none");
  // Ranking: equal priorities, the lower number wins; a lower source is refused once the
  // higher one has been pending for the settling time
  m.Lines(++t, 0);
  m.Lines(++t, (1u << 3) | (1u << 4));
  for (int i = 0; i < 20; ++i) m.Lines(++t, (1u << 3) | (1u << 4));
  Expect(!m.CheckEntry(4, 2).empty() && m.CheckEntry(3, 2).empty(),
         "irq: the lower source number wins among equal priorities");
  // Threshold and software requests
  m.Write(0x054, 2);
  for (int i = 0; i < 20; ++i) m.Lines(++t, 0);
  Expect(!m.CheckEntry(3, 2).empty(), "irq: a priority not above THRESH is refused");
  m.Write(0x054, 0);
  m.Write(0x018, (1u << 3) | (1u << 4));
  Expect(!m.pending(3) && !m.pending(4), "irq: IAR clears pending");
  m.Write(0x030, 1u << 9);
  for (int i = 0; i < 20; ++i) m.Lines(++t, 0);
  Expect(m.pending(9), "irq: ISP holds a level source pending with its line low");
  // Timer and software: waiting while a handler is in service, software above timer
  Expect(!m.CheckCoreInterrupt(0x80000003u, 1u << 3).empty(), "irq: MSIP clear refuses cause 3");
  m.Write(0x1010, 1);
  for (int i = 0; i < 20; ++i) m.Lines(++t, 0);
  Expect(!m.CheckCoreInterrupt(0x80000003u, (1u << 3) | (1u << 11)).empty(),
         "irq: the software interrupt ranks below an offered controller source");
  m.Write(0x018, 1u << 9);
  for (int i = 0; i < 20; ++i) m.Lines(++t, 0);
  Expect(m.CheckCoreInterrupt(0x80000003u, (1u << 3) | (1u << 11)).empty(),
         "irq: cause 3 with MSIP");
  m.Write(0x1008, 0);
  m.Write(0x100C, 0);
  Expect(!m.CheckCoreInterrupt(0x80000007u, (1u << 3) | (1u << 7)).empty(),
         "irq: the timer ranks below a pending software interrupt");
  Expect(m.Read(0x1008, &v) && v == 0, "irq: MTIMECMP reads back");
  // MTIME: the first read sets the count, later reads must follow the cycles
  Expect(m.CheckTimedRead(0x1000, static_cast<uint32_t>(t - 30)).empty(), "irq: first MTIME");
  t += 1000;
  m.Lines(t, 0);
  Expect(m.CheckTimedRead(0x1000, static_cast<uint32_t>(t - 20)).empty(), "irq: MTIME follows");
  Expect(!m.CheckTimedRead(0x1000, static_cast<uint32_t>(t + 500)).empty(),
         "irq: an MTIME far off the count is reported");
  // The acknowledge is applied in the cycle after the entry: an edge sampled in the entry's
  // cycle is merged into the request entered, one sampled after it pends again.
  IrqModel e(16, 3);
  t = 10;
  e.Lines(t, 0);
  e.Write(0x038, 1u << 5);
  e.Write(0x080, 3u << 20);
  e.Write(0x020, 1u << 5);
  e.Write(0x04C, 3);
  e.Lines(++t, 1u << 5);
  for (int i = 0; i < 20; ++i) e.Lines(++t, 0);
  e.Lines(++t, 1u << 5);
  Expect(e.CheckEntry(5, 3).empty(), "irq: an edge source pending for long may be entered");
  e.Enter(5, ib::IrqCtx{0x10000040u, 0, 1, 3});
  Expect(!e.pending(5), "irq: an edge sampled in the entry's cycle is merged into it");
  e.Lines(++t, 0);
  e.Lines(++t, 1u << 5);
  Expect(e.pending(5), "irq: an edge sampled after the entry pends again");
}


int main(int argc, char** argv) {
  if (argc < 3) {
    std::printf("usage: ib_model_selftest SCRATCH.elf PROGRAM.elf...\nFAIL model_selftest\n");
    return 1;
  }
  const std::string scratch = argv[1];
  std::vector<std::string> elfs(argv + 2, argv + argc);
  for (const std::string& elf : elfs) {
    Expect(Replay(elf, -1) == -1, "replay of " + elf + " matches");
  }
  const char* names[] = {"pc", "raw", "rd_wdata", "mem_wdata", "trap", "cause"};
  for (int f = 0; f < 6; ++f) {
    Expect(Replay(elfs[0], f) >= 0, std::string("a changed ") + names[f] + " is reported");
  }
  CheckPlatform();
  CheckRegions();
  CheckPmp();
  CheckSmrnmiAndCounters();
  CheckPoisonAndNmi();
  CheckDebug();
  CheckDpiExternal(scratch);
  CheckRetireExt(scratch);
  CheckBusWordAndCounters(scratch);
  CheckIrqModel();
  std::printf("%s model_selftest\n", g_failures == 0 ? "PASS" : "FAIL");
  return g_failures == 0 ? 0 : 1;
}
