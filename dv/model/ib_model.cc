// ib_model.cc: instruction-set reference model (ib_model.h).
//
// Decoding follows the instruction listings of the RISC-V unprivileged specification: the
// base opcode map and RV32I, the M, A (Zaamo, Zalrsc), Zicsr, Zifencei, Zba, Zbb, Zbs, Zbkb
// and Zicond chapters, the CMO chapter (Zicbom), and the RVC chapter, whose 16-bit instructions
// are executed directly from their own fields. Every encoding not listed there raises an
// illegal-instruction exception with the instruction bits in mtval. Traps, PMP and Smrnmi
// follow the machine-level chapter of the privileged specification.
#include "ib_model.h"

#include <cstdio>

namespace ib {
namespace {

constexpr uint32_t kMstatusMie = 1u << 3;
constexpr uint32_t kMstatusMpie = 1u << 7;
constexpr uint32_t kMstatusMppShift = 11;
constexpr uint32_t kMstatusMpp = 3u << kMstatusMppShift;
constexpr uint32_t kMstatusMprv = 1u << 17;
constexpr uint32_t kMstatusTw = 1u << 21;
constexpr uint32_t kMstatusWritable =
    kMstatusMie | kMstatusMpie | kMstatusMpp | kMstatusMprv | kMstatusTw;

constexpr uint32_t kCounterCy = 1u << 0;
constexpr uint32_t kCounterTm = 1u << 1;
constexpr uint32_t kCounterIr = 1u << 2;

// mnstatus (Smrnmi)
constexpr uint32_t kMnstatusNmie = 1u << 3;
constexpr uint32_t kMnstatusMnppShift = 11;
constexpr uint32_t kMnstatusMnpp = 3u << kMnstatusMnppShift;

// pmpcfg entry fields
constexpr uint32_t kPmpR = 1u << 0;
constexpr uint32_t kPmpW = 1u << 1;
constexpr uint32_t kPmpX = 1u << 2;
constexpr uint32_t kPmpAShift = 3;
constexpr uint32_t kPmpA = 3u << kPmpAShift;
constexpr uint32_t kPmpL = 1u << 7;
constexpr uint32_t kPmpOff = 0;
constexpr uint32_t kPmpTor = 1;
constexpr uint32_t kPmpNa4 = 2;
constexpr uint32_t kPmpNapot = 3;

// CSR numbers
constexpr uint32_t kCsrMvendorid = 0xF11;
constexpr uint32_t kCsrMarchid = 0xF12;
constexpr uint32_t kCsrMimpid = 0xF13;
constexpr uint32_t kCsrMhartid = 0xF14;
constexpr uint32_t kCsrMconfigptr = 0xF15;
constexpr uint32_t kCsrMstatus = 0x300;
constexpr uint32_t kCsrMisa = 0x301;
constexpr uint32_t kCsrMie = 0x304;
constexpr uint32_t kCsrMtvec = 0x305;
constexpr uint32_t kCsrMcounteren = 0x306;
constexpr uint32_t kCsrMenvcfg = 0x30A;
constexpr uint32_t kMenvcfgCbie = 3u << 4;   // cbo.inval in U: 00 illegal, 01 flush, 11 inval
constexpr uint32_t kMenvcfgCbcfe = 1u << 6;  // cbo.clean and cbo.flush allowed in U
constexpr uint32_t kCsrMstatush = 0x310;
constexpr uint32_t kCsrMenvcfgh = 0x31A;
constexpr uint32_t kCsrMcountinhibit = 0x320;
constexpr uint32_t kCsrMscratch = 0x340;
constexpr uint32_t kCsrMepc = 0x341;
constexpr uint32_t kCsrMcause = 0x342;
constexpr uint32_t kCsrMtval = 0x343;
constexpr uint32_t kCsrMip = 0x344;
constexpr uint32_t kCsrMcycle = 0xB00;
constexpr uint32_t kCsrMinstret = 0xB02;
constexpr uint32_t kCsrMcycleh = 0xB80;
constexpr uint32_t kCsrMinstreth = 0xB82;
constexpr uint32_t kCsrMnscratch = 0x740;
constexpr uint32_t kCsrMnepc = 0x741;
constexpr uint32_t kCsrMncause = 0x742;
constexpr uint32_t kCsrMnstatus = 0x744;
constexpr uint32_t kCsrMnevec = 0x7C8;
constexpr uint32_t kCsrMseccfg = 0x747;
constexpr uint32_t kCsrMseccfgh = 0x757;
constexpr uint32_t kCsrPmpcfg0 = 0x3A0;
constexpr uint32_t kCsrPmpaddr0 = 0x3B0;
constexpr uint32_t kCsrTselect = 0x7A0;
constexpr uint32_t kCsrTdata1 = 0x7A1;
constexpr uint32_t kCsrTdata2 = 0x7A2;
constexpr uint32_t kCsrTdata3 = 0x7A3;
constexpr uint32_t kCsrTinfo = 0x7A4;
constexpr uint32_t kCsrTcontrol = 0x7A5;
constexpr uint32_t kTcontrolMte = 1u << 3;
constexpr uint32_t kTcontrolMpte = 1u << 7;
constexpr uint32_t kTinfoValue = 0x01000040u;   // version 1, type 6 only
constexpr uint32_t kTdata1Type6 = 0x60000000u;  // type 6 (mcontrol6), read-only
constexpr uint32_t kTdata1Dmode = 1u << 27;  // set by the debugger only
constexpr uint32_t kTdata1Hit0 = 1u << 22;
constexpr uint32_t kTdata1Select = 1u << 21;
constexpr uint32_t kTdata1Chain = 1u << 11;
constexpr uint32_t kTdata1M = 1u << 6;
constexpr uint32_t kTdata1U = 1u << 3;
constexpr uint32_t kTdata1Execute = 1u << 2;
constexpr uint32_t kTdata1Store = 1u << 1;
constexpr uint32_t kTdata1Load = 1u << 0;
constexpr uint32_t kCsrTime = 0xC01;
constexpr uint32_t kCsrTimeh = 0xC81;
constexpr uint32_t kCsrCycle = 0xC00;
constexpr uint32_t kCsrInstret = 0xC02;
constexpr uint32_t kCsrCycleh = 0xC80;
constexpr uint32_t kCsrInstreth = 0xC82;

uint32_t Bits(uint32_t v, int hi, int lo) {
  const uint32_t width = static_cast<uint32_t>(hi - lo + 1);
  return width >= 32 ? v >> lo : (v >> lo) & ((1u << width) - 1u);
}

uint32_t Bit(uint32_t v, int b) { return (v >> b) & 1u; }

// Sign-extends the low `bits` bits of v.
uint32_t Sext(uint32_t v, int bits) {
  const uint32_t m = 1u << (bits - 1);
  v &= (bits >= 32) ? 0xffffffffu : ((1u << bits) - 1u);
  return (v ^ m) - m;
}

uint32_t Rol(uint32_t v, uint32_t s) {
  s &= 31;
  return s == 0 ? v : (v << s) | (v >> (32 - s));
}

uint32_t Ror(uint32_t v, uint32_t s) {
  s &= 31;
  return s == 0 ? v : (v >> s) | (v << (32 - s));
}

uint32_t Clz(uint32_t v) {
  uint32_t n = 0;
  for (int i = 31; i >= 0 && !Bit(v, i); --i) ++n;
  return n;
}

uint32_t Ctz(uint32_t v) {
  uint32_t n = 0;
  for (int i = 0; i < 32 && !Bit(v, i); ++i) ++n;
  return n;
}

uint32_t Cpop(uint32_t v) {
  uint32_t n = 0;
  for (int i = 0; i < 32; ++i) n += Bit(v, i);
  return n;
}

uint32_t OrcB(uint32_t v) {
  uint32_t r = 0;
  for (int b = 0; b < 4; ++b) {
    if (Bits(v, 8 * b + 7, 8 * b) != 0) r |= 0xffu << (8 * b);
  }
  return r;
}

uint32_t Rev8(uint32_t v) {
  return (v >> 24) | ((v >> 8) & 0xff00u) | ((v << 8) & 0xff0000u) | (v << 24);
}

uint32_t Brev8(uint32_t v) {
  uint32_t r = 0;
  for (int b = 0; b < 4; ++b) {
    for (int i = 0; i < 8; ++i) r |= Bit(v, 8 * b + i) << (8 * b + 7 - i);
  }
  return r;
}

// Zbkb zip: the low half to the even bits, the high half to the odd bits.
uint32_t Zip(uint32_t v) {
  uint32_t r = 0;
  for (int i = 0; i < 16; ++i) {
    r |= Bit(v, i) << (2 * i);
    r |= Bit(v, i + 16) << (2 * i + 1);
  }
  return r;
}

uint32_t Unzip(uint32_t v) {
  uint32_t r = 0;
  for (int i = 0; i < 16; ++i) {
    r |= Bit(v, 2 * i) << i;
    r |= Bit(v, 2 * i + 1) << (i + 16);
  }
  return r;
}

int32_t AsSigned(uint32_t v) { return static_cast<int32_t>(v); }

}  // namespace

IbModel::IbModel(const ModelConfig& cfg)
    : cfg_(cfg), irq_(cfg.irq_sources, cfg.irq_prio_bits), itcm_(cfg.itcm_bytes, 0), dtcm_(cfg.dtcm_bytes, 0) {
  Reset(cfg.itcm_base);
}

void IbModel::Reset(uint32_t boot_addr) {
  for (uint32_t& r : x_) r = 0;
  tselect_ = 0;
  for (uint32_t& t : tdata1_) t = 0;
  for (uint32_t& t : tdata2_) t = 0;
  halted_ = false;
  step_armed_ = false;
  step_done_ = false;
  dcsr_ = 3;  // prv = M; debugver is added by dcsr()
  dpc_ = 0;
  dscratch_[0] = 0;
  dscratch_[1] = 0;
  pc_ = boot_addr;
  priv_ = Priv::kMachine;
  // mstatus: MIE = MPRV = 0 at reset (privileged specification); MPP, whose reset value is
  // not specified, resets to U.
  mstatus_ = 0;
  mie_ = 0;
  mip_ = 0;
  mtvec_ = 0;
  mscratch_ = 0;
  mepc_ = 0;
  mcause_ = 0;
  mtval_ = 0;
  mcounteren_ = 0;
  mcountinhibit_ = 0;
  menvcfg_ = 0;
  for (uint8_t& c : pmpcfg_) c = 0;  // A = OFF and L = 0 at reset (privileged specification)
  for (uint32_t& a : pmpaddr_) a = 0;
  mnscratch_ = 0;
  mnevec_ = 0;
  exc_open_ = 0;
  tcontrol_ = kTcontrolMte;
  mnepc_ = 0;
  mncause_ = 0;
  mnstatus_ = 0;  // NMIE = 0: RNMIs are masked out of reset
  mcycle_ = 0;
  minstret_ = 0;
  reservation_valid_ = false;
  reservation_addr_ = 0;
  retired_ = 0;
  irq_.Reset();
  irq_pops_ = 0;
  irq_error_.clear();
}

bool IbModel::IrqBlock(uint32_t addr) const {
  return cfg_.irq_ctrl && RegionOf(addr) == Region::kSysreg &&
         ((addr - cfg_.sysreg_base) >> 12) <= 1;
}

// ------------------------------------------------------------------------------------------------
// Memory
// ------------------------------------------------------------------------------------------------
IbModel::Region IbModel::RegionOf(uint32_t addr, bool built_only) const {
  if (addr - cfg_.itcm_base < cfg_.itcm_bytes) return Region::kItcm;
  if (addr - cfg_.dtcm_base < cfg_.dtcm_bytes) return Region::kDtcm;
  if (addr - cfg_.periph_base < cfg_.periph_bytes) return Region::kPeriph;
  if (addr - cfg_.sysreg_base < cfg_.sysreg_bytes && (cfg_.sysreg_built || !built_only)) {
    return Region::kSysreg;
  }
  if (addr - cfg_.device_base < cfg_.device_bytes && (cfg_.device_built || !built_only)) {
    return Region::kDevice;
  }
  if (addr - cfg_.mem_base < cfg_.mem_bytes && (cfg_.mem_built || !built_only)) {
    return Region::kMem;
  }
  if (addr - cfg_.uncached_base < cfg_.uncached_bytes && (cfg_.uncached_built || !built_only)) {
    return Region::kUncached;
  }
  return Region::kNone;
}

// Privilege of data accesses: mstatus.MPP while mstatus.MPRV is set, else the current one. With
// Smrnmi, MPRV counts as clear while mnstatus.NMIE is clear.
Priv IbModel::DataPriv() const {
  const bool nmi_handler = cfg_.smrnmi && !(mnstatus_ & kMnstatusNmie);
  // MPRV does not apply in debug mode either (dcsr.mprven = 0).
  if ((mstatus_ & kMstatusMprv) && !nmi_handler && !halted_) {
    return Bits(mstatus_, 12, 11) == 3 ? Priv::kMachine : Priv::kUser;
  }
  return priv_;
}

// A cache-block operation may touch its block when a load or a store could access the whole
// block; otherwise a store/AMO access fault with mtval = rs1.
void IbModel::CheckCboPmp(uint32_t block, uint32_t addr) const {
  const Priv p = DataPriv();
  if (!PmpAllows(block, cfg_.cbo_block_bytes, p, kPmpR) &&
      !PmpAllows(block, cfg_.cbo_block_bytes, p, kPmpW)) {
    throw TrapSignal{kExcStoreAccess, addr};
  }
}

// ------------------------------------------------------------------------------------------------
// PMP (privileged specification, Physical Memory Protection)
// ------------------------------------------------------------------------------------------------
// pmpaddr as read: with G >= 2 a NAPOT entry reads ones in bits [G-2:0]; with G >= 1 an OFF or
// TOR entry reads zeros in bits [G-1:0] (those bits are not stored).
uint32_t IbModel::PmpAddrRead(uint32_t entry) const {
  const uint32_t g = cfg_.pmp_granularity;
  const uint32_t a = pmpaddr_[entry];
  const uint32_t mode = (pmpcfg_[entry] & kPmpA) >> kPmpAShift;
  if (mode == kPmpNapot && g >= 2) return a | ((1u << (g - 1)) - 1u);
  return a;
}

// Whether entry covers any byte of [lo, hi) (and in *all whether it covers every byte).
bool IbModel::PmpMatch(uint32_t entry, uint64_t lo, uint64_t hi, bool* all) const {
  const uint32_t mode = (pmpcfg_[entry] & kPmpA) >> kPmpAShift;
  const uint64_t a = PmpAddrRead(entry);
  uint64_t base = 0;
  uint64_t top = 0;
  switch (mode) {
    case kPmpTor:
      base = entry == 0 ? 0 : static_cast<uint64_t>(PmpAddrRead(entry - 1)) << 2;
      top = a << 2;
      break;
    case kPmpNa4:
      base = a << 2;
      top = base + 4;
      break;
    case kPmpNapot: {
      uint32_t ones = 0;
      while (ones < 32 && ((a >> ones) & 1u)) ++ones;
      const uint64_t bytes = 8ull << ones;  // 2^(ones + 3); all ones: the 2^35-byte space
      base = (a << 2) & ~(bytes - 1);
      top = base + bytes;
      break;
    }
    default:
      return false;
  }
  *all = lo >= base && hi <= top;
  return lo < top && hi > base;  // empty when base >= top (TOR with pmpaddr[i-1] >= pmpaddr[i])
}

// The lowest-numbered entry that matches any byte decides: the access fails unless it matches
// every byte and, for a U-mode access or a locked entry, grants the permission. No match:
// M-mode succeeds, U-mode fails once any entry is implemented.
bool IbModel::PmpAllows(uint32_t addr, uint32_t size, Priv priv, uint32_t perm) const {
  const uint64_t lo = addr;
  const uint64_t hi = lo + size;
  for (uint32_t i = 0; i < cfg_.pmp_regions; ++i) {
    bool all = false;
    if (!PmpMatch(i, lo, hi, &all)) continue;
    if (!all) return false;
    const uint32_t c = pmpcfg_[i];
    if (priv == Priv::kMachine && !(c & kPmpL)) return true;
    return (c & perm) == perm;
  }
  return priv == Priv::kMachine || cfg_.pmp_regions == 0;
}

void IbModel::CheckPmp(uint32_t addr, uint32_t size, uint32_t perm, uint32_t cause) const {
  if (!PmpAllows(addr, size, perm == kPmpX ? priv_ : DataPriv(), perm)) {
    throw TrapSignal{cause, addr};
  }
}

// One byte per entry; a locked entry ignores writes. WARL: bits 6:5 read 0; the reserved
// R = 0, W = 1 is written with W = 0; with G >= 1 NA4 cannot be selected and is written as OFF.
void IbModel::PmpCfgWrite(uint32_t index, uint32_t value) {
  for (uint32_t k = 0; k < 4; ++k) {
    const uint32_t entry = 4 * index + k;
    if (entry >= cfg_.pmp_regions || (pmpcfg_[entry] & kPmpL)) continue;
    uint32_t b = (value >> (8 * k)) & (kPmpL | kPmpA | kPmpX | kPmpW | kPmpR);
    if ((b & kPmpW) && !(b & kPmpR)) b &= ~kPmpW;
    if (cfg_.pmp_granularity >= 1 && ((b & kPmpA) >> kPmpAShift) == kPmpNa4) b &= ~kPmpA;
    pmpcfg_[entry] = static_cast<uint8_t>(b);
  }
}

// pmpaddr holds address bits [33:2]; bits below G are not stored. Ignored when the entry is
// locked, or when the next entry is a locked TOR entry (its lower bound).
void IbModel::PmpAddrWrite(uint32_t entry, uint32_t value) {
  if (entry >= cfg_.pmp_regions || (pmpcfg_[entry] & kPmpL)) return;
  if (entry + 1 < cfg_.pmp_regions && (pmpcfg_[entry + 1] & kPmpL) &&
      ((pmpcfg_[entry + 1] & kPmpA) >> kPmpAShift) == kPmpTor) {
    return;
  }
  const uint32_t g = cfg_.pmp_granularity;
  pmpaddr_[entry] = g == 0 ? value : value & ~((g >= 32 ? 0u : (1u << g)) - 1u);
}

std::vector<uint32_t> IbModel::PageBases() const {
  std::vector<uint32_t> bases;
  for (const auto& page : pages_) bases.push_back(page.first * kPageBytes);
  return bases;
}

bool IbModel::IsPlainMemory(uint32_t addr) const {
  const Region r = RegionOf(addr, false);
  return r == Region::kItcm || r == Region::kDtcm || r == Region::kMem || r == Region::kUncached;
}

// Storage of every region, built or not (the ELF loader and the test bench's memory images
// fill Memory and Uncached memory before their units exist).
uint8_t* IbModel::BytePtr(uint32_t addr) {
  switch (RegionOf(addr, false)) {
    case Region::kItcm:
      return &itcm_[addr - cfg_.itcm_base];
    case Region::kDtcm:
      return &dtcm_[addr - cfg_.dtcm_base];
    case Region::kPeriph:
    case Region::kSysreg:
    case Region::kDevice:
      return &periph_[addr];
    case Region::kMem:
    case Region::kUncached: {
      std::vector<uint8_t>& page = pages_[addr / kPageBytes];
      if (page.empty()) page.assign(kPageBytes, 0);
      return &page[addr % kPageBytes];
    }
    default:
      return nullptr;
  }
}

bool IbModel::WriteMemory(uint32_t addr, const uint8_t* data, size_t bytes) {
  for (size_t i = 0; i < bytes; ++i) {
    uint8_t* p = BytePtr(addr + static_cast<uint32_t>(i));
    if (p == nullptr) return false;
    *p = data[i];
  }
  return true;
}

bool IbModel::ReadMemoryByte(uint32_t addr, uint8_t* value) const {
  switch (RegionOf(addr, false)) {
    case Region::kItcm:
      *value = itcm_[addr - cfg_.itcm_base];
      return true;
    case Region::kDtcm:
      *value = dtcm_[addr - cfg_.dtcm_base];
      return true;
    case Region::kPeriph:
    case Region::kSysreg:
    case Region::kDevice: {
      auto it = periph_.find(addr);
      *value = it == periph_.end() ? 0 : it->second;
      return true;
    }
    case Region::kMem:
    case Region::kUncached: {
      auto it = pages_.find(addr / kPageBytes);
      *value = it == pages_.end() ? 0 : it->second[addr % kPageBytes];
      return true;
    }
    default:
      return false;
  }
}

void IbModel::ExternalWrite(uint32_t addr, uint32_t data, uint32_t be) {
  const uint32_t word = addr & ~3u;
  if ((be & 0xfu) == 0xfu) {
    poisoned_.erase(word);
  } else if (IsPoisoned(word)) {
    be = 0;  // the read-modify-write finds the double-bit error and writes nothing
  }
  for (uint32_t i = 0; i < 4; ++i) {
    if (!Bit(be, static_cast<int>(i))) continue;
    uint8_t* p = BytePtr(word + i);
    if (p != nullptr) *p = static_cast<uint8_t>(data >> (8 * i));
  }
  // The TCM snoops every granted AXI-slave write by its 8-byte block, whatever its strobes.
  const uint32_t block = ~(cfg_.external_granule_bytes - 1u);
  if (reservation_valid_ && (word & block) == (reservation_addr_ & block)) {
    reservation_valid_ = false;
  }
}

bool IbModel::SetPoison(uint32_t addr, bool poisoned) {
  // TCM and Memory (D-cache) words with a double-bit error, and words of the peripheral
  // window, the core-local registers, Device and Uncached memory that answer every access with
  // an error: a load of any of them takes a load access fault (a store to a core-local register
  // a store access fault, CheckData).
  const Region region = RegionOf(addr);
  if (region != Region::kItcm && region != Region::kDtcm && region != Region::kPeriph &&
      region != Region::kSysreg && region != Region::kDevice && region != Region::kUncached &&
      region != Region::kMem) {
    return false;
  }
  if (poisoned) {
    poisoned_.insert(addr & ~3u);
  } else {
    poisoned_.erase(addr & ~3u);
  }
  return true;
}

bool IbModel::IsPoisoned(uint32_t addr) const {
  return !poisoned_.empty() && poisoned_.count(addr & ~3u) != 0;
}

void IbModel::AddVolatile(uint32_t base, uint32_t bytes) { volatile_.push_back({base, bytes}); }

bool IbModel::IsVolatile(uint32_t addr) const {
  for (const auto& v : volatile_) {
    if (addr - v.first < v.second) return true;
  }
  return false;
}

// Instruction fetch: ITCM and, once the I-cache is built, Memory (doc/architecture.rst).
uint16_t IbModel::FetchHalf(uint32_t addr) const {
  const Region region = RegionOf(addr);
  if ((region != Region::kItcm && region != Region::kMem) || IsPoisoned(addr)) {
    throw TrapSignal{kExcInstrAccess, addr};
  }
  CheckPmp(addr, 2, kPmpX, kExcInstrAccess);
  uint8_t lo = 0;
  uint8_t hi = 0;
  ReadMemoryByte(addr, &lo);
  ReadMemoryByte(addr + 1, &hi);
  return static_cast<uint16_t>(lo | (hi << 8));
}

// Alignment first (misaligned accesses always trap), then the memory map. LR, SC and AMOs are
// supported in DTCM and Memory only. The core-local registers answer an error to a U-mode
// access and to a block without a target (doc/architecture.rst, System-register bus).
void IbModel::CheckData(uint32_t addr, uint32_t size, Access kind) const {
  const bool load = kind == Access::kLoad;
  if ((addr & (size - 1u)) != 0) {
    throw TrapSignal{load ? kExcLoadMisaligned : kExcStoreMisaligned, addr};
  }
  const Region region = RegionOf(addr);
  const TrapSignal fault{load ? kExcLoadAccess : kExcStoreAccess, addr};
  if (kind == Access::kAtomic) {
    if (region != Region::kDtcm && region != Region::kMem) throw fault;
  } else if (region == Region::kNone) {
    throw fault;
  }
  if (region == Region::kSysreg) {
    const uint32_t block = (addr - cfg_.sysreg_base) >> 12;
    if (DataPriv() == Priv::kUser || block >= cfg_.sysreg_blocks) throw fault;
    // A register marked as an error word answers loads and stores with err (precise).
    if (IsPoisoned(addr)) throw fault;
    // Blocks 0 and 1 answer err for an offset with no register, a write to a read-only
    // register and a write with byte enables other than 1111 (doc/irq.rst).
    const uint32_t be = kind == Access::kStore ? ((1u << size) - 1u) << (addr & 3u) : 0xfu;
    if (IrqBlock(addr) &&
        !irq_.Accepts((addr - cfg_.sysreg_base) & ~3u, kind == Access::kStore, be)) {
      throw fault;
    }
  }
  const uint32_t perm = kind == Access::kLoad ? kPmpR : kind == Access::kStore ? kPmpW
                                                                                : kPmpR | kPmpW;
  CheckPmp(addr, size, perm, fault.cause);
  // An uncorrectable error in the word: a load faults with cause 5, an AMO (a store for the
  // exception cause) with cause 7 and writes nothing. A store does not read the word.
  if (kind != Access::kStore && IsPoisoned(addr)) {
    throw TrapSignal{load ? kExcLoadAccess : kExcStoreAccess, addr};
  }
}

uint32_t IbModel::LoadRaw(uint32_t addr, uint32_t size, bool* external) {
  *external = false;
  const Region region = RegionOf(addr);
  // A Device load reads the model's own copy of the test bench's device registers, which read
  // back what was written (zero until then): the model's stores keep it, so the RTL's answer
  // is checked, not copied.
  const bool region_volatile = region == Region::kPeriph || region == Region::kSysreg;
  if (bus_word_ != nullptr && region == Region::kPeriph) {
    // The port's word: the bytes of the access, extended by the caller.
    const uint32_t mask = size == 4 ? 0xffffffffu : ((1u << (8 * size)) - 1u);
    *external = true;
    bus_word_used_ = true;
    return (*bus_word_ >> (8 * (addr & 3u))) & mask;
  }
  if (IrqBlock(addr)) {
    const uint32_t offset = (addr - cfg_.sysreg_base) & ~3u;
    uint32_t word = 0;
    if (irq_.Read(offset, &word)) {
      const uint32_t mask = size == 4 ? 0xffffffffu : ((1u << (8 * size)) - 1u);
      return (word >> (8 * (addr & 3u))) & mask;
    }
    if (external_ != nullptr && size == 4) irq_error_ = irq_.CheckTimedRead(offset, *external_);
  }
  if (external_ != nullptr && (region_volatile || IsVolatile(addr))) {
    *external = true;
    return *external_;
  }
  uint32_t v = 0;
  for (uint32_t i = 0; i < size; ++i) {
    uint8_t b = 0;
    ReadMemoryByte(addr + i, &b);
    v |= static_cast<uint32_t>(b) << (8 * i);
  }
  return v;
}

// A full word replaces a poisoned word; a byte or halfword store into one is dropped by the
// TCM's read-modify-write (doc/tcm.rst, Read-modify-write) and the word stays poisoned.
// A peripheral, Device or Uncached word marked as an error word answers every write with an
// error (a posted store: no trap): it keeps nothing and stays marked.
void IbModel::StoreRaw(uint32_t addr, uint32_t size, uint32_t value) {
  if (IrqBlock(addr)) {
    irq_.Write((addr - cfg_.sysreg_base) & ~3u, value);  // a word: CheckData refused the rest
    return;
  }
  const Region region = RegionOf(addr);
  if ((region == Region::kPeriph || region == Region::kDevice || region == Region::kUncached) &&
      IsPoisoned(addr)) {
    return;
  }
  if (size == 4) {
    poisoned_.erase(addr & ~3u);
  } else if (IsPoisoned(addr)) {
    return;
  }
  for (uint32_t i = 0; i < size; ++i) {
    uint8_t* p = BytePtr(addr + i);
    if (p != nullptr) *p = static_cast<uint8_t>(value >> (8 * i));
  }
}

// ------------------------------------------------------------------------------------------------
// Effects recorded in the retirement record
// ------------------------------------------------------------------------------------------------
void IbModel::WriteRd(uint32_t rd, uint32_t value) {
  if (rd == 0) return;
  x_[rd] = value;
  cur_.rd_we = true;
  cur_.rd = rd;
  cur_.rd_wdata = value;
}

// jal, jalr and their compressed forms: the link is the address of the next instruction.
// With the C extension every target is halfword aligned, so no misaligned-fetch exception.
void IbModel::Jump(uint32_t rd, uint32_t target) {
  const uint32_t link = next_pc_;
  next_pc_ = target;
  WriteRd(rd, link);
}

void IbModel::Load(uint32_t rd, uint32_t addr, uint32_t size, bool sign) {
  CheckTriggers(kTdata1Load, false, addr, addr);
  CheckData(addr, size, Access::kLoad);
  bool external = false;
  uint32_t v = LoadRaw(addr, size, &external);
  if ((!external || bus_word_used_) && size < 4) v = sign ? Sext(v, static_cast<int>(8 * size)) : v;
  cur_.mem_read = true;
  cur_.mem_addr = addr;
  cur_.mem_size = size;
  cur_.external_value = external;
  WriteRd(rd, v);
}

void IbModel::Store(uint32_t addr, uint32_t size, uint32_t value) {
  const uint32_t mask = size == 4 ? 0xffffffffu : ((1u << (8 * size)) - 1u);
  CheckTriggers(kTdata1Store, false, addr, addr);
  CheckTriggers(kTdata1Store, true, value & mask, addr);
  CheckData(addr, size, Access::kStore);
  value &= mask;
  StoreRaw(addr, size, value);
  cur_.mem_write = true;
  cur_.mem_addr = addr;
  cur_.mem_size = size;
  cur_.store_value = value;
  cur_.mem_be = ((1u << size) - 1u) << (addr & 3u);
  cur_.mem_wdata = value << (8 * (addr & 3u));
}

void IbModel::Illegal() const { throw TrapSignal{kExcIllegalInstr, cur_.raw}; }

// ------------------------------------------------------------------------------------------------
// Triggers (mcontrol6, action 0 only; doc/debug.rst "Triggers")
// ------------------------------------------------------------------------------------------------
bool IbModel::TriggerMatches(uint32_t index, uint32_t kind, bool data, uint32_t value) const {
  const uint32_t t1 = tdata1_[index];
  if (!(t1 & kind)) return false;
  if (!(t1 & (priv_ == Priv::kMachine ? kTdata1M : kTdata1U))) return false;
  // Native M-mode triggers (Sdtrig tcontrol): action 0 does not fire in M-mode while mte = 0.
  if (priv_ == Priv::kMachine && Bits(t1, 15, 12) == 0 && !(tcontrol_ & kTcontrolMte)) {
    return false;
  }
  const bool select = (t1 & kTdata1Select) != 0;
  // select 1 compares store data only; execute and load with select 1 never match
  if (select != data) return false;
  if (data && kind != kTdata1Store) return false;
  const uint32_t t2 = tdata2_[index];
  switch (Bits(t1, 10, 7)) {
    case 0: return value == t2;
    case 1: {  // NAPOT: the trailing ones of tdata2, up to bit 30, give the mask
      uint32_t ones = 0;
      while (ones < 31 && Bit(t2, static_cast<int>(ones))) ++ones;
      const uint32_t mask = ones >= 31 ? 0u : ~((2u << ones) - 1u);
      return (value & mask) == (t2 & mask);
    }
    case 2: return value >= t2;
    case 3: return value < t2;
    default: return false;
  }
}

// A trigger i with chain set does not fire on its own; the chain is the run of triggers with
// chain set that ends at the first trigger without it, and that last trigger fires only when
// every trigger of the run matches too (a chain of any length).
bool IbModel::ChainMatches(uint32_t index, uint32_t kind, bool data, uint32_t value) const {
  for (uint32_t j = index; j > 0 && (tdata1_[j - 1] & kTdata1Chain); --j) {
    if (!TriggerMatches(j - 1, kind, data, value)) return false;
  }
  return true;
}

void IbModel::CheckTriggers(uint32_t kind, bool data, uint32_t value, uint32_t tval) {
  const uint32_t n = cfg_.triggers < kMaxTriggers ? cfg_.triggers : kMaxTriggers;
  bool fired = false;
  bool to_debug = false;
  for (uint32_t i = 0; i < n; ++i) {
    if (tdata1_[i] & kTdata1Chain) continue;
    if (!TriggerMatches(i, kind, data, value)) continue;
    if (!ChainMatches(i, kind, data, value)) continue;
    tdata1_[i] |= kTdata1Hit0;
    fired = true;
    if (Bits(tdata1_[i], 15, 12) == 1) to_debug = true;
  }
  // A firing trigger with action 1 enters debug mode (the highest halt cause).
  if (to_debug) throw DebugSignal{kDebugCauseTrigger};
  if (fired) throw TrapSignal{kExcBreakpoint, tval};
}

// The fields M-mode software may set; dmode and action read 0 unless the debugger writes them
// (dmode, and action 1 with dmode); chain reads 0 in the last trigger; match values other than
// 0..3 read 0.
uint32_t IbModel::TriggerWarl(uint32_t index, uint32_t value, bool from_debug) const {
  uint32_t v = value & (kTdata1Hit0 | kTdata1Select | kTdata1Chain | (0xfu << 7) | kTdata1M |
                        kTdata1U | kTdata1Execute | kTdata1Store | kTdata1Load);
  if (index + 1 >= cfg_.triggers) v &= ~kTdata1Chain;
  if (Bits(v, 10, 7) > 3) v &= ~(0xfu << 7);
  // select 1 is kept only where it can fire: a store-only trigger (data match).
  if ((v & kTdata1Select) && ((v & (kTdata1Load | kTdata1Execute)) || !(v & kTdata1Store))) {
    v &= ~kTdata1Select;
  }
  const bool dmode = from_debug && (value & kTdata1Dmode);
  if (dmode) {
    v |= kTdata1Dmode;
    if (Bits(value, 15, 12) == 1) v |= 1u << 12;
  }
  // Sdtrig: a trigger with dmode 0 does not chain into one with dmode 1.
  if (!dmode && index + 1 < cfg_.triggers && index + 1 < kMaxTriggers &&
      (tdata1_[index + 1] & kTdata1Dmode)) {
    v &= ~kTdata1Chain;
  }
  return v;
}

// ------------------------------------------------------------------------------------------------
// Step
// ------------------------------------------------------------------------------------------------
Retirement IbModel::Step(const uint32_t* external_value, const uint32_t* bus_word) {
  cur_ = Retirement();
  cur_.pc = pc_;
  cur_.priv = priv_;
  irq_error_.clear();
  external_ = external_value;
  bus_word_ = bus_word;
  bus_word_used_ = false;
  mcycle_written_ = false;
  minstret_written_ = false;
  try {
    // An execute-address trigger ranks above an instruction access fault (the privileged
    // specification's exception priority): it matches the PC alone, before the fetch.
    CheckTriggers(kTdata1Execute, false, pc_, pc_);
    const uint16_t low = FetchHalf(pc_);
    if ((low & 3u) == 3u) {
      const uint16_t high = FetchHalf(pc_ + 2);
      cur_.raw = low | (static_cast<uint32_t>(high) << 16);
      cur_.fetched = true;
      next_pc_ = pc_ + 4;
      Exec32(cur_.raw);
    } else {
      cur_.raw = low;
      cur_.rvc = true;
      cur_.fetched = true;
      next_pc_ = pc_ + 2;
      Exec16(low);
    }
  } catch (const DebugSignal& d) {
    // Debug mode instead of the instruction: nothing of it is visible (a firing trigger's hit0
    // is set), the RTL gives no record.
    RestartRecord();
    cur_.debug_entry = true;
    cur_.debug_cause = d.cause;
    EnterDebug(d.cause);
    external_ = nullptr;
    bus_word_ = nullptr;
    return cur_;
  } catch (const TrapSignal& t) {
    // Nothing of the instruction is architecturally visible: every helper checks before it
    // writes, so a thrown exception leaves the registers and memory unchanged.
    RestartRecord();
    cur_.trap = true;
    cur_.cause = t.cause;
    cur_.tval = t.tval;
    EnterTrap(t.cause, t.tval, pc_);
    external_ = nullptr;
    bus_word_ = nullptr;
    return cur_;
  }
  pc_ = next_pc_;
  RetireCounters();
  ++retired_;
  external_ = nullptr;
  bus_word_ = nullptr;
  return cur_;
}

// The record of an instruction that did not execute: its PC, privilege and bits only.
void IbModel::RestartRecord() {
  Retirement r;
  r.pc = pc_;
  r.priv = priv_;
  r.raw = cur_.raw;
  r.rvc = cur_.rvc;
  r.fetched = cur_.fetched;
  cur_ = r;
}

void IbModel::RetireCounters() {
  if (!(mcountinhibit_ & kCounterIr) && !minstret_written_) ++minstret_;
  if (!(mcountinhibit_ & kCounterCy) && !mcycle_written_) ++mcycle_;
}

void IbModel::SetCounters(uint64_t mcycle, uint64_t minstret) {
  mcycle_ = mcycle;
  minstret_ = minstret;
}

void IbModel::EnterTrap(uint32_t cause, uint32_t tval, uint32_t epc) {
  // tcontrol: a trap into M-mode saves mte in mpte and clears it.
  tcontrol_ = (tcontrol_ & kTcontrolMte) ? kTcontrolMpte : 0u;
  mepc_ = epc & ~1u;
  mcause_ = cause;
  mtval_ = tval;
  const uint32_t mie = Bit(mstatus_, 3);
  mstatus_ &= ~(kMstatusMie | kMstatusMpie | kMstatusMpp);
  mstatus_ |= (mie << 7) | (static_cast<uint32_t>(priv_) << kMstatusMppShift);
  const bool in_nmi_handler =
      cfg_.smrnmi && !(mnstatus_ & kMnstatusNmie) && priv_ == Priv::kMachine;
  priv_ = Priv::kMachine;
  const uint32_t base = mtvec_ & ~3u;
  const bool vectored = (mtvec_ & 3u) == 1u;
  // An exception is open until the mret that returns from it (the pop rule of mret).
  if (!(cause & kCauseInterrupt) && exc_open_ < kExcOpenMax) ++exc_open_;
  // Smrnmi: an exception in M-mode while NMIE is clear goes to the RNMI exception handler.
  if (in_nmi_handler && !(cause & kCauseInterrupt)) {
    if (cfg_.rnmi_exc_handler == kMnevecCsr) {
      pc_ = mnevec_;
    } else {
      pc_ = cfg_.rnmi_exc_handler == kMtvecBase ? base : cfg_.rnmi_exc_handler;
    }
    return;
  }
  // Vectored mode offsets an interrupt by 4 x its code; the NMI (code 0) goes to the base.
  const bool offset = (cause & kCauseInterrupt) && vectored && cause != kCauseNmi;
  pc_ = offset ? base + 4u * (cause & 0x7fffffffu) : base;
}

bool IbModel::InterruptEnabled(uint32_t cause, std::string* reason) const {
  char buf[160];
  if (!(cause & kCauseInterrupt)) {
    std::snprintf(buf, sizeof buf, "mcause 0x%08x is not an interrupt cause", cause);
    *reason = buf;
    return false;
  }
  if (cfg_.smrnmi && !(mnstatus_ & kMnstatusNmie)) {
    std::snprintf(buf, sizeof buf, "mnstatus.NMIE is clear (mnstatus 0x%08x)", mnstatus_);
    *reason = buf;
    return false;
  }
  if (halted_) {
    *reason = "the core is in debug mode, which takes no interrupt";
    return false;
  }
  if (cause == kCauseNmi) return true;  // not maskable: taken in either mode, any mstatus.MIE
  if (step_armed_ && !(dcsr_ & kDcsrStepie)) {
    *reason = "a single step with dcsr.stepie = 0 takes no interrupt but the NMI";
    return false;
  }
  const uint32_t code = cause & 0x7fffffffu;
  if (code >= 32 || !Bit(cfg_.mie_mask, static_cast<int>(code))) {
    std::snprintf(buf, sizeof buf, "interrupt code %u has no enable bit in mie", code);
    *reason = buf;
    return false;
  }
  if (!Bit(mie_, static_cast<int>(code))) {
    std::snprintf(buf, sizeof buf, "mie bit %u is clear (mie 0x%08x)", code, mie_);
    *reason = buf;
    return false;
  }
  if (priv_ == Priv::kMachine && !(mstatus_ & kMstatusMie)) {
    std::snprintf(buf, sizeof buf, "mstatus.MIE is clear in M-mode (mstatus 0x%08x)", mstatus_);
    *reason = buf;
    return false;
  }
  // The timer and software interrupts wait while a controller handler is in service and rank
  // below the controller's offer (doc/irq.rst, Ranking). A controller entry goes through
  // TakeControllerInterrupt.
  if (cfg_.irq_ctrl && (code == 3 || code == 7)) {
    *reason = irq_.CheckCoreInterrupt(cause, mie_);
    if (!reason->empty()) return false;
  }
  return true;
}

std::string IbModel::TakeControllerInterrupt(uint32_t id, uint32_t level) {
  std::string reason;
  if (!InterruptEnabled(IrqModel::kCauseExternal, &reason)) return reason;
  if (!cfg_.irq_ctrl) return "the model has no interrupt controller";
  reason = irq_.CheckEntry(id, level);
  if (!reason.empty()) return reason;
  IrqCtx ctx;
  ctx.mepc = mepc_;
  ctx.mcause = mcause_;
  ctx.mpie = Bit(mstatus_, 7);
  ctx.mpp = Bits(mstatus_, 12, 11);
  ctx.exc = exc_open_;
  irq_.Enter(id, ctx);
  exc_open_ = 0;
  EnterTrap(IrqModel::kCauseExternal, 0, pc_);
  // A handler entered through the controller runs with interrupts enabled, from its VEC.
  mstatus_ |= kMstatusMie;
  pc_ = irq_.Vector(id);
  return "";
}

// Smrnmi: the NMI saves the PC, cause and privilege in mnepc, mncause and mnstatus.MNPP,
// clears NMIE and enters M-mode at the RNMI handler; mstatus, mepc, mcause and mtval keep their
// values.
void IbModel::TakeInterrupt(uint32_t cause) {
  if (cfg_.smrnmi && cause == kCauseNmi) {
    mnepc_ = pc_ & ~1u;
    mncause_ = cause;
    mnstatus_ = (mnstatus_ & ~(kMnstatusMnpp | kMnstatusNmie)) |
                (static_cast<uint32_t>(priv_) << kMnstatusMnppShift);
    priv_ = Priv::kMachine;
    pc_ = cfg_.rnmi_handler == kMtvecBase ? (mtvec_ & ~3u) : cfg_.rnmi_handler;
    return;
  }
  // With the controller, the timer and software interrupts are ranked by their levels (CPRIO),
  // pushed like a controller entry and run with interrupts enabled (doc/irq.rst, Ranking).
  const uint32_t code = cause & 0x7fffffffu;
  if (cfg_.irq_ctrl && (code == 3 || code == 7)) {
    IrqCtx ctx;
    ctx.mepc = mepc_;
    ctx.mcause = mcause_;
    ctx.mpie = Bit(mstatus_, 7);
    ctx.mpp = Bits(mstatus_, 12, 11);
    ctx.exc = exc_open_;
    irq_.EnterCore(code, ctx);
    exc_open_ = 0;
    EnterTrap(cause, 0, pc_);
    mstatus_ |= kMstatusMie;
    return;
  }
  EnterTrap(cause, 0, pc_);
}

// ------------------------------------------------------------------------------------------------
// 32-bit instructions
// ------------------------------------------------------------------------------------------------
void IbModel::Exec32(uint32_t in) {
  const uint32_t opcode = Bits(in, 6, 0);
  const uint32_t rd = Bits(in, 11, 7);
  const uint32_t f3 = Bits(in, 14, 12);
  const uint32_t rs1 = Bits(in, 19, 15);
  const uint32_t rs2 = Bits(in, 24, 20);
  const uint32_t a = x_[rs1];
  const uint32_t b = x_[rs2];
  const uint32_t imm_i = Sext(Bits(in, 31, 20), 12);
  const uint32_t imm_s = Sext((Bits(in, 31, 25) << 5) | Bits(in, 11, 7), 12);
  const uint32_t imm_b = Sext((Bit(in, 31) << 12) | (Bit(in, 7) << 11) | (Bits(in, 30, 25) << 5) |
                                  (Bits(in, 11, 8) << 1),
                              13);
  const uint32_t imm_u = in & 0xfffff000u;
  const uint32_t imm_j = Sext((Bit(in, 31) << 20) | (Bits(in, 19, 12) << 12) |
                                  (Bit(in, 20) << 11) | (Bits(in, 30, 21) << 1),
                              21);
  switch (opcode) {
    case 0x37:  // LUI
      WriteRd(rd, imm_u);
      return;
    case 0x17:  // AUIPC
      WriteRd(rd, cur_.pc + imm_u);
      return;
    case 0x6f:  // JAL
      Jump(rd, cur_.pc + imm_j);
      return;
    case 0x67:  // JALR
      if (f3 != 0) Illegal();
      Jump(rd, (a + imm_i) & ~1u);
      return;
    case 0x63: {  // BRANCH
      bool taken = false;
      switch (f3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = AsSigned(a) < AsSigned(b); break;
        case 5: taken = AsSigned(a) >= AsSigned(b); break;
        case 6: taken = a < b; break;
        case 7: taken = a >= b; break;
        default: Illegal();
      }
      if (taken) next_pc_ = cur_.pc + imm_b;
      return;
    }
    case 0x03:  // LOAD
      switch (f3) {
        case 0: Load(rd, a + imm_i, 1, true); return;
        case 1: Load(rd, a + imm_i, 2, true); return;
        case 2: Load(rd, a + imm_i, 4, false); return;
        case 4: Load(rd, a + imm_i, 1, false); return;
        case 5: Load(rd, a + imm_i, 2, false); return;
        default: Illegal();
      }
    case 0x23:  // STORE
      if (f3 > 2) Illegal();
      Store(a + imm_s, 1u << f3, b);
      return;
    case 0x13:
      ExecOpImm(in);
      return;
    case 0x33:
      ExecOp(in);
      return;
    case 0x0f:  // MISC-MEM: FENCE (any fm, pred, succ, rs1, rd) and FENCE.I are no-ops here.
      if (f3 == 2) {
        ExecCbo(in);
        return;
      }
      if (f3 > 1) Illegal();
      return;
    case 0x73:
      ExecSystem(in);
      return;
    case 0x2f:
      ExecAtomic(in);
      return;
    default:
      Illegal();
  }
}

void IbModel::ExecOpImm(uint32_t in) {
  const uint32_t rd = Bits(in, 11, 7);
  const uint32_t f3 = Bits(in, 14, 12);
  const uint32_t a = x_[Bits(in, 19, 15)];
  const uint32_t imm = Sext(Bits(in, 31, 20), 12);
  const uint32_t f7 = Bits(in, 31, 25);
  const uint32_t shamt = Bits(in, 24, 20);
  const uint32_t imm12 = Bits(in, 31, 20);
  switch (f3) {
    case 0: WriteRd(rd, a + imm); return;                                // ADDI
    case 2: WriteRd(rd, AsSigned(a) < AsSigned(imm) ? 1 : 0); return;    // SLTI
    case 3: WriteRd(rd, a < imm ? 1 : 0); return;                        // SLTIU
    case 4: WriteRd(rd, a ^ imm); return;                                // XORI
    case 6: WriteRd(rd, a | imm); return;                                // ORI
    case 7: WriteRd(rd, a & imm); return;                                // ANDI
    case 1:
      switch (f7) {
        case 0x00: WriteRd(rd, a << shamt); return;                      // SLLI
        case 0x14: WriteRd(rd, a | (1u << shamt)); return;               // BSETI
        case 0x24: WriteRd(rd, a & ~(1u << shamt)); return;              // BCLRI
        case 0x34: WriteRd(rd, a ^ (1u << shamt)); return;               // BINVI
        case 0x30:
          switch (shamt) {
            case 0: WriteRd(rd, Clz(a)); return;                         // CLZ
            case 1: WriteRd(rd, Ctz(a)); return;                         // CTZ
            case 2: WriteRd(rd, Cpop(a)); return;                        // CPOP
            case 4: WriteRd(rd, Sext(a, 8)); return;                     // SEXT.B
            case 5: WriteRd(rd, Sext(a, 16)); return;                    // SEXT.H
            default: Illegal();
          }
        case 0x04:
          if (shamt == 0x0f) {                                           // ZIP
            WriteRd(rd, Zip(a));
            return;
          }
          Illegal();
        default:
          Illegal();
      }
    case 5:
      if (imm12 == 0x287) {                                              // ORC.B
        WriteRd(rd, OrcB(a));
        return;
      }
      if (imm12 == 0x698) {                                              // REV8
        WriteRd(rd, Rev8(a));
        return;
      }
      if (imm12 == 0x687) {                                              // BREV8
        WriteRd(rd, Brev8(a));
        return;
      }
      if (imm12 == 0x08f) {                                              // UNZIP
        WriteRd(rd, Unzip(a));
        return;
      }
      switch (f7) {
        case 0x00: WriteRd(rd, a >> shamt); return;                      // SRLI
        case 0x20: WriteRd(rd, static_cast<uint32_t>(AsSigned(a) >> shamt)); return;  // SRAI
        case 0x30: WriteRd(rd, Ror(a, shamt)); return;                   // RORI
        case 0x24: WriteRd(rd, (a >> shamt) & 1u); return;               // BEXTI
        default: Illegal();
      }
    default:
      Illegal();
  }
}

void IbModel::ExecOp(uint32_t in) {
  const uint32_t rd = Bits(in, 11, 7);
  const uint32_t f3 = Bits(in, 14, 12);
  const uint32_t a = x_[Bits(in, 19, 15)];
  const uint32_t b = x_[Bits(in, 24, 20)];
  const uint32_t rs2 = Bits(in, 24, 20);
  const uint32_t f7 = Bits(in, 31, 25);
  const uint32_t sh = b & 31u;
  switch ((f7 << 3) | f3) {
    // RV32I
    case (0x00 << 3) | 0: WriteRd(rd, a + b); return;                               // ADD
    case (0x20 << 3) | 0: WriteRd(rd, a - b); return;                               // SUB
    case (0x00 << 3) | 1: WriteRd(rd, a << sh); return;                             // SLL
    case (0x00 << 3) | 2: WriteRd(rd, AsSigned(a) < AsSigned(b) ? 1 : 0); return;   // SLT
    case (0x00 << 3) | 3: WriteRd(rd, a < b ? 1 : 0); return;                       // SLTU
    case (0x00 << 3) | 4: WriteRd(rd, a ^ b); return;                               // XOR
    case (0x00 << 3) | 5: WriteRd(rd, a >> sh); return;                             // SRL
    case (0x20 << 3) | 5: WriteRd(rd, static_cast<uint32_t>(AsSigned(a) >> sh)); return;  // SRA
    case (0x00 << 3) | 6: WriteRd(rd, a | b); return;                               // OR
    case (0x00 << 3) | 7: WriteRd(rd, a & b); return;                               // AND
    // M
    case (0x01 << 3) | 0: WriteRd(rd, a * b); return;                               // MUL
    case (0x01 << 3) | 1:                                                           // MULH
      WriteRd(rd, static_cast<uint32_t>(
                      (static_cast<int64_t>(AsSigned(a)) * static_cast<int64_t>(AsSigned(b))) >>
                      32));
      return;
    case (0x01 << 3) | 2:                                                           // MULHSU
      WriteRd(rd, static_cast<uint32_t>(
                      static_cast<uint64_t>(static_cast<int64_t>(AsSigned(a)) *
                                            static_cast<int64_t>(static_cast<uint64_t>(b))) >>
                      32));
      return;
    case (0x01 << 3) | 3:                                                           // MULHU
      WriteRd(rd, static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32));
      return;
    case (0x01 << 3) | 4:                                                           // DIV
      if (b == 0) {
        WriteRd(rd, 0xffffffffu);
      } else if (a == 0x80000000u && b == 0xffffffffu) {
        WriteRd(rd, 0x80000000u);
      } else {
        WriteRd(rd, static_cast<uint32_t>(AsSigned(a) / AsSigned(b)));
      }
      return;
    case (0x01 << 3) | 5:                                                           // DIVU
      WriteRd(rd, b == 0 ? 0xffffffffu : a / b);
      return;
    case (0x01 << 3) | 6:                                                           // REM
      if (b == 0) {
        WriteRd(rd, a);
      } else if (a == 0x80000000u && b == 0xffffffffu) {
        WriteRd(rd, 0);
      } else {
        WriteRd(rd, static_cast<uint32_t>(AsSigned(a) % AsSigned(b)));
      }
      return;
    case (0x01 << 3) | 7:                                                           // REMU
      WriteRd(rd, b == 0 ? a : a % b);
      return;
    // Zba
    case (0x10 << 3) | 2: WriteRd(rd, b + (a << 1)); return;                        // SH1ADD
    case (0x10 << 3) | 4: WriteRd(rd, b + (a << 2)); return;                        // SH2ADD
    case (0x10 << 3) | 6: WriteRd(rd, b + (a << 3)); return;                        // SH3ADD
    // Zbb, Zbkb
    case (0x20 << 3) | 7: WriteRd(rd, a & ~b); return;                              // ANDN
    case (0x20 << 3) | 6: WriteRd(rd, a | ~b); return;                              // ORN
    case (0x20 << 3) | 4: WriteRd(rd, ~(a ^ b)); return;                            // XNOR
    case (0x05 << 3) | 4: WriteRd(rd, AsSigned(a) < AsSigned(b) ? a : b); return;   // MIN
    case (0x05 << 3) | 5: WriteRd(rd, a < b ? a : b); return;                       // MINU
    case (0x05 << 3) | 6: WriteRd(rd, AsSigned(a) < AsSigned(b) ? b : a); return;   // MAX
    case (0x05 << 3) | 7: WriteRd(rd, a < b ? b : a); return;                       // MAXU
    case (0x30 << 3) | 1: WriteRd(rd, Rol(a, b)); return;                           // ROL
    case (0x30 << 3) | 5: WriteRd(rd, Ror(a, b)); return;                           // ROR
    case (0x04 << 3) | 4:  // PACK (ZEXT.H is PACK with rs2 = x0)
      WriteRd(rd, (a & 0xffffu) | (b << 16));
      return;
    case (0x04 << 3) | 7: WriteRd(rd, (a & 0xffu) | ((b & 0xffu) << 8)); return;   // PACKH
    // Zbs
    case (0x14 << 3) | 1: WriteRd(rd, a | (1u << sh)); return;                      // BSET
    case (0x24 << 3) | 1: WriteRd(rd, a & ~(1u << sh)); return;                     // BCLR
    case (0x34 << 3) | 1: WriteRd(rd, a ^ (1u << sh)); return;                      // BINV
    case (0x24 << 3) | 5: WriteRd(rd, (a >> sh) & 1u); return;                      // BEXT
    // Zicond
    case (0x07 << 3) | 5: WriteRd(rd, b == 0 ? 0 : a); return;                      // CZERO.EQZ
    case (0x07 << 3) | 7: WriteRd(rd, b != 0 ? 0 : a); return;                      // CZERO.NEZ
    default:
      (void)rs2;
      Illegal();
  }
}

void IbModel::ExecAtomic(uint32_t in) {
  const uint32_t rd = Bits(in, 11, 7);
  const uint32_t f3 = Bits(in, 14, 12);
  const uint32_t rs2 = Bits(in, 24, 20);
  const uint32_t f5 = Bits(in, 31, 27);
  const uint32_t addr = x_[Bits(in, 19, 15)];
  const uint32_t b = x_[rs2];
  const uint32_t granule = ~(cfg_.reservation_bytes - 1u);
  if (f3 != 2) Illegal();
  // LR is a load, SC a store, an AMO both, for the address triggers
  if (f5 != 0x03) CheckTriggers(kTdata1Load, false, addr, addr);
  if (f5 != 0x02) CheckTriggers(kTdata1Store, false, addr, addr);
  switch (f5) {
    case 0x02: {  // LR.W: load-type exceptions (misaligned, access fault outside DTCM)
      if (rs2 != 0) Illegal();
      if ((addr & 3u) != 0) throw TrapSignal{kExcLoadMisaligned, addr};
      const Region region = RegionOf(addr);
      if (region != Region::kDtcm && region != Region::kMem) {
        throw TrapSignal{kExcLoadAccess, addr};
      }
      CheckPmp(addr, 4, kPmpR, kExcLoadAccess);
      if (IsPoisoned(addr)) throw TrapSignal{kExcLoadAccess, addr};
      bool external = false;
      const uint32_t v = LoadRaw(addr, 4, &external);
      reservation_valid_ = true;
      reservation_addr_ = addr & granule;
      cur_.mem_read = true;
      cur_.mem_addr = addr;
      cur_.mem_size = 4;
      cur_.external_value = external;
      WriteRd(rd, v);
      return;
    }
    case 0x03: {  // SC.W: the exception checks come before the reservation check
      // SC writes a full word without reading it, so a poisoned word does not fault.
      if ((addr & 3u) != 0) throw TrapSignal{kExcStoreMisaligned, addr};
      const Region region = RegionOf(addr);
      if (region != Region::kDtcm && region != Region::kMem) {
        throw TrapSignal{kExcStoreAccess, addr};
      }
      CheckPmp(addr, 4, kPmpW, kExcStoreAccess);
      const bool ok = reservation_valid_ && (addr & granule) == reservation_addr_;
      reservation_valid_ = false;
      if (ok) {
        StoreRaw(addr, 4, b);
        cur_.mem_write = true;
        cur_.mem_addr = addr;
        cur_.mem_size = 4;
        cur_.store_value = b;
        cur_.mem_be = 0xf;
        cur_.mem_wdata = b;
      }
      WriteRd(rd, ok ? 0 : 1);
      return;
    }
    case 0x01: case 0x00: case 0x04: case 0x0c: case 0x08:
    case 0x10: case 0x14: case 0x18: case 0x1c: {
      CheckData(addr, 4, Access::kAtomic);
      bool external = false;
      const uint32_t old = LoadRaw(addr, 4, &external);
      uint32_t v = 0;
      switch (f5) {
        case 0x01: v = b; break;                                           // AMOSWAP.W
        case 0x00: v = old + b; break;                                     // AMOADD.W
        case 0x04: v = old ^ b; break;                                     // AMOXOR.W
        case 0x0c: v = old & b; break;                                     // AMOAND.W
        case 0x08: v = old | b; break;                                     // AMOOR.W
        case 0x10: v = AsSigned(old) < AsSigned(b) ? old : b; break;       // AMOMIN.W
        case 0x14: v = AsSigned(old) < AsSigned(b) ? b : old; break;       // AMOMAX.W
        case 0x18: v = old < b ? old : b; break;                           // AMOMINU.W
        default: v = old < b ? b : old; break;                             // AMOMAXU.W
      }
      StoreRaw(addr, 4, v);
      cur_.mem_read = true;
      cur_.mem_write = true;
      cur_.mem_addr = addr;
      cur_.mem_size = 4;
      cur_.store_value = v;
      cur_.mem_be = 0xf;
      cur_.mem_wdata = v;
      cur_.external_value = external;
      WriteRd(rd, old);
      return;
    }
    default:
      Illegal();
  }
}

// ------------------------------------------------------------------------------------------------
// Zicbom: cbo.inval (imm 0), cbo.clean (1), cbo.flush (2); rd = 0, MISC-MEM with funct3 = 2
// ------------------------------------------------------------------------------------------------
// The model's memory is always coherent, so a cache-block operation has no architectural
// effect here (a cbo.inval that drops dirty data in the D-cache is the one difference; tests
// do not invalidate blocks they wrote). In U-mode menvcfg.CBCFE gates cbo.clean and cbo.flush
// and menvcfg.CBIE cbo.inval (00 illegal, 01 performed as a flush, 11 as an invalidate). The
// block must lie in Memory (doc/architecture.rst) and be permitted to a load or a store by the
// PMP; otherwise a store/AMO access fault with mtval = rs1 (the CMO chapter of the
// unprivileged specification).
void IbModel::ExecCbo(uint32_t in) {
  const uint32_t op = Bits(in, 31, 20);
  if (!cfg_.zicbom || Bits(in, 11, 7) != 0 || op > 2) Illegal();
  if (priv_ == Priv::kUser) {
    if (op == 0 && (menvcfg_ & kMenvcfgCbie) == 0) Illegal();
    if (op != 0 && !(menvcfg_ & kMenvcfgCbcfe)) Illegal();
  }
  const uint32_t addr = x_[Bits(in, 19, 15)];
  const uint32_t block = addr & ~(cfg_.cbo_block_bytes - 1u);
  if (RegionOf(block) != Region::kMem) throw TrapSignal{kExcStoreAccess, addr};
  // A cache-block operation is a store for the address triggers (no data match).
  CheckTriggers(kTdata1Store, false, addr, addr);
  CheckCboPmp(block, addr);
  cur_.cbo = true;
  cur_.mem_addr = addr;
}

// ------------------------------------------------------------------------------------------------
// SYSTEM: ecall, ebreak, mret, wfi and the Zicsr instructions
// ------------------------------------------------------------------------------------------------
void IbModel::ExecSystem(uint32_t in) {
  const uint32_t rd = Bits(in, 11, 7);
  const uint32_t f3 = Bits(in, 14, 12);
  const uint32_t rs1 = Bits(in, 19, 15);
  if (f3 == 0) {
    switch (in) {
      case 0x00000073:  // ECALL
        throw TrapSignal{priv_ == Priv::kUser ? kExcEcallU : kExcEcallM, 0};
      case 0x00100073:  // EBREAK
        Ebreak();
      case 0x30200073: {  // MRET
        if (priv_ != Priv::kMachine) Illegal();
        const uint32_t mpp = Bits(mstatus_, 12, 11);
        const uint32_t mpie = Bit(mstatus_, 7);
        const Priv target = mpp == 3 ? Priv::kMachine : Priv::kUser;
        mstatus_ &= ~(kMstatusMie | kMstatusMpp);
        mstatus_ |= (mpie << 3) | kMstatusMpie;  // MPP becomes U, the least-privileged mode
        if (target != Priv::kMachine) mstatus_ &= ~kMstatusMprv;
        priv_ = target;
        // tcontrol: mret restores mte from mpte.
        tcontrol_ = (tcontrol_ & kTcontrolMpte) ? (tcontrol_ | kTcontrolMte)
                                                : (tcontrol_ & ~kTcontrolMte);
        // An xRET may clear the LR reservation (privileged specification); this one does.
        reservation_valid_ = false;
        next_pc_ = mepc_;
        // The return from a pushed handler (no exception entered since its entry is open)
        // restores the context of the nesting stack's top entry instead of MPIE = 1 and
        // MPP = U, and pops it (doc/irq.rst, Return: mret); else it returns from an exception.
        if (cfg_.irq_ctrl && irq_.StackValid() && exc_open_ == 0) {
          const IrqCtx& ctx = irq_.Top();
          mepc_ = ctx.mepc & ~1u;
          mcause_ = ctx.mcause;
          mstatus_ &= ~(kMstatusMpie | kMstatusMpp);
          mstatus_ |= ((ctx.mpie & 1u) << 7) | ((ctx.mpp & 3u) << kMstatusMppShift);
          exc_open_ = ctx.exc;
          irq_.Pop();
          ++irq_pops_;
        } else if (exc_open_ > 0) {
          --exc_open_;
        }
        return;
      }
      case 0x70200073: {  // MNRET (Smrnmi): back to mnepc in MNPP, NMIE set
        if (!cfg_.smrnmi || priv_ != Priv::kMachine) Illegal();
        const Priv target =
            Bits(mnstatus_, 12, 11) == 3 ? Priv::kMachine : Priv::kUser;
        mnstatus_ |= kMnstatusNmie;
        if (target != Priv::kMachine) mstatus_ &= ~kMstatusMprv;
        priv_ = target;
        reservation_valid_ = false;  // as mret
        next_pc_ = mnepc_;
        return;
      }
      case 0x10500073:  // WFI: retires at once; illegal in U-mode when mstatus.TW is set
        if (priv_ == Priv::kUser && (mstatus_ & kMstatusTw)) Illegal();
        return;
      default:
        Illegal();
    }
  }
  if (f3 == 4) Illegal();
  const uint32_t csr = Bits(in, 31, 20);
  const uint32_t op = f3 & 3u;  // 1 write, 2 set, 3 clear
  const uint32_t src = (f3 & 4u) ? rs1 : x_[rs1];
  const bool writes = op == 1 || rs1 != 0;
  const bool reads = op != 1 || rd != 0;
  if (!CsrExists(csr)) Illegal();
  if (static_cast<uint32_t>(priv_) < Bits(csr, 9, 8)) Illegal();
  if (writes && Bits(csr, 11, 10) == 3) Illegal();
  if (priv_ == Priv::kUser) {
    if ((csr == kCsrCycle || csr == kCsrCycleh) && !(mcounteren_ & kCounterCy)) Illegal();
    if ((csr == kCsrInstret || csr == kCsrInstreth) && !(mcounteren_ & kCounterIr)) Illegal();
    if ((csr == kCsrTime || csr == kCsrTimeh) && !(mcounteren_ & kCounterTm)) Illegal();
  }
  bool external = false;
  const uint32_t old = reads ? CsrRead(csr, &external) : 0;
  if (writes) {
    uint32_t v = src;
    if (op == 2) v = old | src;
    if (op == 3) v = old & ~src;
    CsrWrite(csr, v);
    cur_.csr_write = true;
    cur_.csr_wdata = v;
    bool ignored = false;
    const uint32_t* saved = external_;
    external_ = nullptr;  // the value held, not a volatile read
    cur_.csr_value = CsrRead(csr, &ignored);
    external_ = saved;
  }
  cur_.csr_access = true;
  cur_.csr = csr;
  cur_.external_value = external;
  WriteRd(rd, old);
}

bool IbModel::CsrExists(uint32_t csr) const {
  switch (csr) {
    case kCsrMvendorid: case kCsrMarchid: case kCsrMimpid: case kCsrMhartid:
    case kCsrMconfigptr: case kCsrMstatus: case kCsrMisa: case kCsrMie: case kCsrMtvec:
    case kCsrMcounteren: case kCsrMenvcfg: case kCsrMstatush: case kCsrMenvcfgh:
    case kCsrMcountinhibit: case kCsrMscratch: case kCsrMepc: case kCsrMcause: case kCsrMtval:
    case kCsrMip: case kCsrMcycle: case kCsrMinstret: case kCsrMcycleh: case kCsrMinstreth:
    case kCsrCycle: case kCsrInstret: case kCsrCycleh: case kCsrInstreth:
      return true;
    default:
      break;
  }
  if ((csr == kCsrTime || csr == kCsrTimeh) && cfg_.time_csr) return true;
  if ((csr == kCsrMseccfg || csr == kCsrMseccfgh) && cfg_.mseccfg) return true;
  if (csr >= kCsrTselect && csr <= kCsrTcontrol && cfg_.triggers != 0) return true;
  if ((csr == kCsrMnscratch || csr == kCsrMnepc || csr == kCsrMncause || csr == kCsrMnstatus) &&
      cfg_.smrnmi) {
    return true;
  }
  if (csr == kCsrMnevec && cfg_.smrnmi && cfg_.rnmi_exc_handler == kMnevecCsr) return true;
  // mhpmcounter3..31, mhpmcounter3h..31h and mhpmevent3..31: read-only zero counters and
  // events (the privileged specification lets all of them be hardwired to zero).
  if (csr >= 0xB03 && csr <= 0xB1F) return true;
  if (csr >= 0xB83 && csr <= 0xB9F) return true;
  if (csr >= 0x323 && csr <= 0x33F) return true;
  // pmpcfg0..15 and pmpaddr0..63: WARL, read-only zero beyond the implemented entries.
  if (csr >= 0x3A0 && csr <= 0x3AF) return true;
  if (csr >= 0x3B0 && csr <= 0x3EF) return true;
  return false;
}

uint32_t IbModel::CsrRead(uint32_t csr, bool* external) const {
  *external = false;
  switch (csr) {
    case kCsrTselect: return tselect_;
    case kCsrTdata1: return kTdata1Type6 | tdata1_[tselect_];
    case kCsrTdata2: return tdata2_[tselect_];
    case kCsrTdata3: return 0;
    case kCsrTinfo: return kTinfoValue;
    case kCsrTcontrol: return tcontrol_;
    case kCsrMvendorid: return 0;
    case kCsrMarchid: return 0;
    case kCsrMimpid: return 0;
    case kCsrMhartid: return cfg_.hart_id;
    case kCsrMconfigptr: return 0;
    case kCsrMstatus: return mstatus_;
    case kCsrMisa: return cfg_.misa;
    case kCsrMie: return mie_;
    case kCsrMtvec: return mtvec_;
    case kCsrMcounteren: return mcounteren_;
    case kCsrMcountinhibit: return mcountinhibit_;
    case kCsrMenvcfg: return menvcfg_;
    case kCsrMnscratch: return mnscratch_;
    case kCsrMnepc: return mnepc_;
    case kCsrMncause: return mncause_;
    case kCsrMnstatus: return mnstatus_;
    case kCsrMnevec: return mnevec_;
    case kCsrTime: case kCsrTimeh:
      if (external_ != nullptr) {
        *external = true;
        return *external_;
      }
      return 0;
    case kCsrMscratch: return mscratch_;
    case kCsrMepc: return mepc_;
    case kCsrMcause: return mcause_;
    case kCsrMtval: return mtval_;
    case kCsrMinstret: case kCsrInstret: return static_cast<uint32_t>(minstret_);
    case kCsrMinstreth: case kCsrInstreth: return static_cast<uint32_t>(minstret_ >> 32);
    case kCsrMip:
    case kCsrMcycle: case kCsrCycle:
    case kCsrMcycleh: case kCsrCycleh:
      if (external_ != nullptr) {
        *external = true;
        return *external_;
      }
      if (csr == kCsrMip) return mip_;
      if (csr == kCsrMcycle || csr == kCsrCycle) return static_cast<uint32_t>(mcycle_);
      return static_cast<uint32_t>(mcycle_ >> 32);
    default:
      break;
  }
  if (csr >= kCsrPmpcfg0 && csr < kCsrPmpcfg0 + 16) {
    uint32_t v = 0;
    for (uint32_t k = 0; k < 4; ++k) {
      const uint32_t entry = 4 * (csr - kCsrPmpcfg0) + k;
      if (entry < cfg_.pmp_regions) v |= static_cast<uint32_t>(pmpcfg_[entry]) << (8 * k);
    }
    return v;
  }
  if (csr >= kCsrPmpaddr0 && csr < kCsrPmpaddr0 + 64) {
    const uint32_t entry = csr - kCsrPmpaddr0;
    return entry < cfg_.pmp_regions ? PmpAddrRead(entry) : 0;
  }
  return 0;  // mstatush, menvcfgh, mseccfg[h], hpm counters and events
}

void IbModel::CsrWrite(uint32_t csr, uint32_t value) {
  switch (csr) {
    case kCsrTselect:
      if (value < cfg_.triggers && value < kMaxTriggers) tselect_ = value;
      return;
    // A trigger with dmode belongs to the debugger: M-mode writes to its tdata1 and tdata2 are
    // ignored.
    case kCsrTdata1:
      if (!(tdata1_[tselect_] & kTdata1Dmode)) {
        tdata1_[tselect_] = TriggerWarl(tselect_, value, false);
      }
      return;
    case kCsrTdata2:
      if (!(tdata1_[tselect_] & kTdata1Dmode)) tdata2_[tselect_] = value;
      return;
    case kCsrTdata3: return;
    case kCsrTinfo: return;
    case kCsrTcontrol: tcontrol_ = value & (kTcontrolMte | kTcontrolMpte); return;
    case kCsrMstatus: {
      uint32_t v = value & kMstatusWritable;
      // MPP is WARL over {U, M}: the unsupported S and reserved encodings become U.
      const uint32_t mpp = Bits(v, 12, 11);
      if (mpp == 1 || mpp == 2) v &= ~kMstatusMpp;
      mstatus_ = v;
      return;
    }
    case kCsrMie: mie_ = value & cfg_.mie_mask; return;
    // MODE is WARL over {direct, vectored}: bit 1 is read-only zero.
    case kCsrMtvec: mtvec_ = value & ~2u; return;
    case kCsrMcounteren:
      mcounteren_ = value & (cfg_.counter_mask | (cfg_.time_csr ? kCounterTm : 0u));
      return;
    case kCsrMnscratch: mnscratch_ = value; return;
    case kCsrMnevec: mnevec_ = value & ~3u; return;
    case kCsrMnepc: mnepc_ = value & ~1u; return;
    case kCsrMncause: mncause_ = value; return;
    case kCsrMnstatus: {
      // MNPP is WARL over {U, M}; NMIE can be set but not cleared.
      const uint32_t mnpp = Bits(value, 12, 11) == 3 ? kMnstatusMnpp : 0u;
      mnstatus_ = (mnstatus_ & kMnstatusNmie) | (value & kMnstatusNmie) | mnpp;
      return;
    }
    case kCsrMcountinhibit: mcountinhibit_ = value & cfg_.counter_mask; return;
    case kCsrMenvcfg: {
      // With Zicbom: CBIE (WARL: the reserved 10 is written as 00) and CBCFE; CBZE reads 0
      // (no Zicboz). Without Zicbom no field exists.
      if (!cfg_.zicbom) return;
      uint32_t v = value & (kMenvcfgCbie | kMenvcfgCbcfe);
      if ((v & kMenvcfgCbie) == (2u << 4)) v &= ~kMenvcfgCbie;
      menvcfg_ = v;
      return;
    }
    case kCsrMscratch: mscratch_ = value; return;
    case kCsrMepc: mepc_ = value & ~1u; return;  // IALIGN = 16
    case kCsrMcause: mcause_ = value; return;
    case kCsrMtval: mtval_ = value; return;
    // A write to a counter replaces the increment of the writing instruction.
    case kCsrMcycle:
      mcycle_ = (mcycle_ & 0xffffffff00000000ull) | value;
      mcycle_written_ = true;
      return;
    case kCsrMcycleh:
      mcycle_ = (mcycle_ & 0xffffffffull) | (static_cast<uint64_t>(value) << 32);
      mcycle_written_ = true;
      return;
    case kCsrMinstret:
      minstret_ = (minstret_ & 0xffffffff00000000ull) | value;
      minstret_written_ = true;
      return;
    case kCsrMinstreth:
      minstret_ = (minstret_ & 0xffffffffull) | (static_cast<uint64_t>(value) << 32);
      minstret_written_ = true;
      return;
    default:
      break;
  }
  if (csr >= kCsrPmpcfg0 && csr < kCsrPmpcfg0 + 16) {
    PmpCfgWrite(csr - kCsrPmpcfg0, value);
  } else if (csr >= kCsrPmpaddr0 && csr < kCsrPmpaddr0 + 64) {
    PmpAddrWrite(csr - kCsrPmpaddr0, value);
  }
  // misa, mip, mstatush, menvcfgh, mseccfg[h], hpm counters and events: writes are ignored
}

bool IbModel::PeekCsr(uint32_t csr, uint32_t* value) const {
  if (!CsrExists(csr)) return false;
  bool external = false;
  switch (csr) {
    case kCsrMip: *value = mip_; return true;
    case kCsrMcycle: case kCsrCycle: *value = static_cast<uint32_t>(mcycle_); return true;
    case kCsrMcycleh: case kCsrCycleh: *value = static_cast<uint32_t>(mcycle_ >> 32); return true;
    default: *value = CsrRead(csr, &external); return true;
  }
}

// ------------------------------------------------------------------------------------------------
// 16-bit instructions (RVC chapter, RV32C), executed from their own fields
// ------------------------------------------------------------------------------------------------
void IbModel::Exec16(uint32_t c) {
  const uint32_t quadrant = Bits(c, 1, 0);
  const uint32_t f3 = Bits(c, 15, 13);
  const uint32_t rd = Bits(c, 11, 7);          // rd/rs1 of the CR, CI and CSS formats
  const uint32_t rs2 = Bits(c, 6, 2);          // rs2 of the CR and CSS formats
  const uint32_t rdp = 8 + Bits(c, 4, 2);      // rd' / rs2' of the CIW, CL, CS, CA formats
  const uint32_t rs1p = 8 + Bits(c, 9, 7);     // rs1' / rd' of the CL, CS, CA, CB formats
  const uint32_t imm6 = Sext((Bit(c, 12) << 5) | Bits(c, 6, 2), 6);
  const uint32_t lw_off = (Bits(c, 12, 10) << 3) | (Bit(c, 6) << 2) | (Bit(c, 5) << 6);
  const uint32_t j_off = Sext((Bit(c, 12) << 11) | (Bit(c, 11) << 4) | (Bits(c, 10, 9) << 8) |
                                  (Bit(c, 8) << 10) | (Bit(c, 7) << 6) | (Bit(c, 6) << 7) |
                                  (Bits(c, 5, 3) << 1) | (Bit(c, 2) << 5),
                              12);
  const uint32_t b_off = Sext((Bit(c, 12) << 8) | (Bits(c, 11, 10) << 3) | (Bits(c, 6, 5) << 6) |
                                  (Bits(c, 4, 3) << 1) | (Bit(c, 2) << 5),
                              9);
  switch ((quadrant << 3) | f3) {
    // Quadrant 0
    case (0 << 3) | 0: {  // C.ADDI4SPN; nzuimm = 0 (including the all-zero word) is reserved
      const uint32_t nzuimm = (Bits(c, 12, 11) << 4) | (Bits(c, 10, 7) << 6) | (Bit(c, 6) << 2) |
                              (Bit(c, 5) << 3);
      if (nzuimm == 0) Illegal();
      WriteRd(rdp, x_[2] + nzuimm);
      return;
    }
    case (0 << 3) | 2:  // C.LW
      Load(rdp, x_[rs1p] + lw_off, 4, false);
      return;
    case (0 << 3) | 6:  // C.SW
      Store(x_[rs1p] + lw_off, 4, x_[rdp]);
      return;
    // Quadrant 1
    case (1 << 3) | 0:  // C.ADDI (C.NOP and the HINTs included)
      WriteRd(rd, x_[rd] + imm6);
      return;
    case (1 << 3) | 1:  // C.JAL (RV32)
      Jump(1, cur_.pc + j_off);
      return;
    case (1 << 3) | 2:  // C.LI
      WriteRd(rd, imm6);
      return;
    case (1 << 3) | 3:
      if (rd == 2) {  // C.ADDI16SP; nzimm = 0 is reserved
        const uint32_t nzimm = Sext((Bit(c, 12) << 9) | (Bit(c, 6) << 4) | (Bit(c, 5) << 6) |
                                        (Bits(c, 4, 3) << 7) | (Bit(c, 2) << 5),
                                    10);
        if (nzimm == 0) Illegal();
        WriteRd(2, x_[2] + nzimm);
      } else {  // C.LUI; nzimm = 0 is reserved, rd = x0 is a HINT
        if (Bit(c, 12) == 0 && Bits(c, 6, 2) == 0) Illegal();
        WriteRd(rd, Sext((Bit(c, 12) << 17) | (Bits(c, 6, 2) << 12), 18));
      }
      return;
    case (1 << 3) | 4: {
      const uint32_t shamt = Bits(c, 6, 2);
      switch (Bits(c, 11, 10)) {
        case 0:  // C.SRLI; shamt[5] = 1 is reserved on RV32
          if (Bit(c, 12)) Illegal();
          WriteRd(rs1p, x_[rs1p] >> shamt);
          return;
        case 1:  // C.SRAI
          if (Bit(c, 12)) Illegal();
          WriteRd(rs1p, static_cast<uint32_t>(AsSigned(x_[rs1p]) >> shamt));
          return;
        case 2:  // C.ANDI
          WriteRd(rs1p, x_[rs1p] & imm6);
          return;
        default:
          if (Bit(c, 12)) Illegal();  // C.SUBW, C.ADDW (RV64) and reserved encodings
          switch (Bits(c, 6, 5)) {
            case 0: WriteRd(rs1p, x_[rs1p] - x_[rdp]); return;  // C.SUB
            case 1: WriteRd(rs1p, x_[rs1p] ^ x_[rdp]); return;  // C.XOR
            case 2: WriteRd(rs1p, x_[rs1p] | x_[rdp]); return;  // C.OR
            default: WriteRd(rs1p, x_[rs1p] & x_[rdp]); return; // C.AND
          }
      }
    }
    case (1 << 3) | 5:  // C.J
      Jump(0, cur_.pc + j_off);
      return;
    case (1 << 3) | 6:  // C.BEQZ
      if (x_[rs1p] == 0) next_pc_ = cur_.pc + b_off;
      return;
    case (1 << 3) | 7:  // C.BNEZ
      if (x_[rs1p] != 0) next_pc_ = cur_.pc + b_off;
      return;
    // Quadrant 2
    case (2 << 3) | 0:  // C.SLLI; shamt[5] = 1 is reserved on RV32, rd = x0 is a HINT
      if (Bit(c, 12)) Illegal();
      WriteRd(rd, x_[rd] << rs2);
      return;
    case (2 << 3) | 2: {  // C.LWSP; rd = x0 is reserved
      if (rd == 0) Illegal();
      const uint32_t off = (Bit(c, 12) << 5) | (Bits(c, 6, 4) << 2) | (Bits(c, 3, 2) << 6);
      Load(rd, x_[2] + off, 4, false);
      return;
    }
    case (2 << 3) | 4:
      if (Bit(c, 12) == 0) {
        if (rs2 == 0) {  // C.JR; rs1 = x0 is reserved
          if (rd == 0) Illegal();
          Jump(0, x_[rd] & ~1u);
        } else {  // C.MV
          WriteRd(rd, x_[rs2]);
        }
      } else {
        if (rs2 == 0 && rd == 0) Ebreak();  // C.EBREAK
        if (rs2 == 0) {  // C.JALR
          Jump(1, x_[rd] & ~1u);
        } else {  // C.ADD
          WriteRd(rd, x_[rd] + x_[rs2]);
        }
      }
      return;
    case (2 << 3) | 6: {  // C.SWSP
      const uint32_t off = (Bits(c, 12, 9) << 2) | (Bits(c, 8, 7) << 6);
      Store(x_[2] + off, 4, x_[rs2]);
      return;
    }
    default:  // C.FLD, C.FLW, C.FSD, C.FSW and their SP forms, and quadrant 0 funct3 = 100
      Illegal();
  }
}

// ------------------------------------------------------------------------------------------------
// Spike commit-log line
// ------------------------------------------------------------------------------------------------
std::string FormatCommit(const Retirement& r) {
  char buf[160];
  std::string line;
  if (r.rvc) {
    std::snprintf(buf, sizeof buf, "core   0: %u 0x%08x (0x%04x)", static_cast<unsigned>(r.priv),
                  r.pc, r.raw & 0xffffu);
  } else {
    std::snprintf(buf, sizeof buf, "core   0: %u 0x%08x (0x%08x)", static_cast<unsigned>(r.priv),
                  r.pc, r.raw);
  }
  line = buf;
  if (r.rd_we) {
    std::snprintf(buf, sizeof buf, r.rd < 10 ? " x%u  0x%08x" : " x%u 0x%08x", r.rd, r.rd_wdata);
    line += buf;
  }
  if (r.mem_read) {
    std::snprintf(buf, sizeof buf, " mem 0x%08x", r.mem_addr);
    line += buf;
  }
  if (r.mem_write) {
    std::snprintf(buf, sizeof buf, " mem 0x%08x 0x%0*x", r.mem_addr,
                  static_cast<int>(2 * r.mem_size), r.store_value);
    line += buf;
  }
  return line;
}

}  // namespace ib
