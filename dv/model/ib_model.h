// ib_model.h: instruction-set reference model of the Ibadan-CPU core complex.
//
// One hart of RV32IMAC with Zicsr, Zifencei, Zba, Zbb, Zbs, Zbkb, Zicond and Zicbom, machine
// and user mode, the machine-mode CSRs, PMP, Smrnmi and the memory map of
// doc/architecture.rst (each region present once its unit is built, ModelConfig). Written
// from the RISC-V unprivileged and privileged specifications, the Zicbom and Smrnmi
// specifications and the project's architecture document; the choices the specifications
// leave open are listed in doc/model.rst. Step() executes one
// instruction: it either retires it or takes its synchronous exception, and reports what it
// did in a Retirement record, which the DPI checker (ib_model_dpi.cc) compares with the RTL's
// and the standalone driver (ib_model_run.cc) prints as a Spike commit-log line.
#ifndef IB_MODEL_H
#define IB_MODEL_H

#include <cstdint>
#include <map>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "ib_irq_model.h"

namespace ib {

// Exception codes (mcause with bit 31 clear).
enum ExceptionCode : uint32_t {
  kExcInstrMisaligned = 0,
  kExcInstrAccess = 1,
  kExcIllegalInstr = 2,
  kExcBreakpoint = 3,
  kExcLoadMisaligned = 4,
  kExcLoadAccess = 5,
  kExcStoreMisaligned = 6,
  kExcStoreAccess = 7,
  kExcEcallU = 8,
  kExcEcallM = 11,
};

constexpr uint32_t kCauseInterrupt = 0x80000000u;
// mcause of the non-maskable interrupt (doc/registers.rst).
constexpr uint32_t kCauseNmi = 0x80000000u;
// A handler address of ModelConfig that stands for the mtvec base.
constexpr uint32_t kMtvecBase = 0xffffffffu;
// RNMI exception handler address held in the custom machine CSR mnevec (0x7C8).
constexpr uint32_t kMnevecCsr = 0xfffffffeu;

enum class Priv : uint32_t { kUser = 0, kMachine = 3 };

struct ModelConfig {
  uint32_t itcm_base = 0x10000000u;
  uint32_t itcm_bytes = 128u * 1024u;
  uint32_t dtcm_base = 0x20000000u;
  uint32_t dtcm_bytes = 128u * 1024u;
  uint32_t periph_base = 0x40000000u;
  uint32_t periph_bytes = 16u * 1024u * 1024u;
  // The regions of the AXI data master and the system-register bus (doc/architecture.rst,
  // Memory map). Each is present only when its unit is built (the *_built switches); until
  // then an access to it faults like one outside the map. Memory and Uncached memory are plain
  // memory; Device and the core-local registers are volatile: a load takes the value from
  // outside (the test bench's device model, the RTL's register).
  uint32_t sysreg_base = 0x50000000u;
  uint32_t sysreg_bytes = 64u * 1024u;
  uint32_t sysreg_blocks = 5;  // 4 KiB blocks with a target (interrupt, timer, fault, cache,
                               // trace)
  uint32_t device_base = 0x60000000u;
  uint32_t device_bytes = 512u * 1024u * 1024u;
  uint32_t mem_base = 0x80000000u;
  uint32_t mem_bytes = 1024u * 1024u * 1024u;
  uint32_t uncached_base = 0xC0000000u;
  uint32_t uncached_bytes = 1024u * 1024u * 1024u;
  bool sysreg_built = false;
  bool device_built = false;
  bool mem_built = false;
  bool uncached_built = false;
  // Zicbom: cbo.clean, cbo.flush and cbo.inval on the D-cache's 32-byte blocks (else their
  // encodings are illegal), with menvcfg.CBIE and CBCFE.
  bool zicbom = false;
  uint32_t cbo_block_bytes = 32;
  uint32_t hart_id = 0;
  // misa: MXL=1 (32-bit), A, B (Zba+Zbb+Zbs), C, I, M, U.
  uint32_t misa = 0x40000000u | (1u << 0) | (1u << 1) | (1u << 2) | (1u << 8) | (1u << 12) |
                  (1u << 20);
  // Writable bits of mie: MSIE, MTIE, MEIE.
  uint32_t mie_mask = (1u << 3) | (1u << 7) | (1u << 11);
  // Writable bits of mcounteren and mcountinhibit: CY and IR (no time or hpm counters).
  uint32_t counter_mask = (1u << 0) | (1u << 2);
  // Bytes covered by an LR reservation towards the core's own stores (a power of two, at
  // least 4).
  uint32_t reservation_bytes = 4;
  // Block that a write through the AXI slave port clears the reservation for: the LSU compares
  // the 8-byte beat address of the TCM's write snoop (doc/lsu.rst, LR/SC and AMOs).
  uint32_t external_granule_bytes = 8;
  // EBREAK writes its own address into mtval (else zero); both are legal.
  bool ebreak_tval_pc = true;
  // Number of PMP entries (0 until the PMP unit lands: pmpcfg*/pmpaddr* read as zero) and the
  // PMP granularity G (regions of at least 2^(G+2) bytes; 0 until the PMP's page says
  // otherwise).
  uint32_t pmp_regions = 0;
  uint32_t pmp_granularity = 0;
  // Smrnmi: the NMI is resumable (mnepc, mncause, mnstatus, mnscratch, mnret) and writes
  // neither mepc nor mcause; without it the NMI enters like any trap (doc/registers.rst). The
  // RNMI handler and the RNMI exception handler (an exception in M-mode while mnstatus.NMIE is
  // clear) are implementation-defined addresses; kMtvecBase stands for the mtvec base and
  // kMnevecCsr for the custom CSR mnevec (0x7C8), which then exists.
  bool smrnmi = false;
  uint32_t rnmi_handler = kMtvecBase;
  uint32_t rnmi_exc_handler = kMtvecBase;
  // time and timeh (Zicntr) with mcounteren.TM; the value comes from outside (the machine
  // timer). Without them the two CSRs are illegal.
  bool time_csr = false;
  // mseccfg and mseccfgh exist and read zero (no Smepmp, no Zkr); without them they are
  // illegal.
  bool mseccfg = false;
  // The interrupt controller and the machine timer in blocks 0 and 1 of the system-register
  // window (doc/irq.rst, IrqModel): their registers, the controller's entry, its nesting stack
  // and the pop on mret. Without it the two blocks are volatile and every interrupt enters at
  // mtvec.
  bool irq_ctrl = false;
  uint32_t irq_sources = 64;
  uint32_t irq_prio_bits = 3;
  // Sdtrig triggers of type 6 (mcontrol6, doc/debug.rst "Triggers"): tselect, tdata1..3 and
  // tinfo exist when triggers is not 0. Only what M-mode software can set is modelled: a
  // trigger with action 0 raises the breakpoint exception (mcause 3, mtval the instruction's
  // or the access's address) before the instruction has any effect. dmode and action 1 are
  // writable only from debug mode, which the model does not see: they read 0 here.
  uint32_t triggers = 0;
  // The standalone driver's mcycle counts retired instructions, as Spike's does. Under DPI the
  // RTL's value is taken for every read of mcycle[h] and cycle[h].
};

// What one Step() did; the fields of the RTL's retire record plus what the trace needs.
struct Retirement {
  uint32_t pc = 0;
  uint32_t raw = 0;          // instruction bits (16-bit instructions in [15:0])
  bool rvc = false;
  Priv priv = Priv::kMachine;  // privilege the instruction executed in
  bool fetched = false;      // false: instruction access fault, raw is meaningless
  bool rd_we = false;        // a register other than x0 was written
  uint32_t rd = 0;
  uint32_t rd_wdata = 0;
  bool external_value = false;  // rd_wdata came from outside (peripheral, volatile, counter)
  bool mem_read = false;     // a load, LR or the read of an AMO
  bool mem_write = false;    // a store, a successful SC or the write of an AMO
  uint32_t mem_addr = 0;     // byte address of the access
  uint32_t mem_size = 0;     // 1, 2 or 4 bytes
  uint32_t mem_be = 0;       // byte enables of a write, lane-aligned in the 32-bit word
  uint32_t mem_wdata = 0;    // write data, lane-aligned
  uint32_t store_value = 0;  // write data, mem_size bytes, right-aligned (trace)
  bool cbo = false;          // a cache-block operation (no memory effect in the model)
  bool csr_access = false;
  uint32_t csr = 0;
  bool csr_write = false;    // the instruction wrote the CSR (csrrw, or rs1/uimm != 0)
  uint32_t csr_wdata = 0;    // the value written, before the CSR's WARL rules
  uint32_t csr_value = 0;    // the value the CSR holds after the write
  bool trap = false;         // took a synchronous exception instead of retiring
  uint32_t cause = 0;
  uint32_t tval = 0;
  // Entered debug mode instead (ebreak with dcsr.ebreakm/ebreaku, a trigger with action 1):
  // nothing retires, the RTL gives no record (debug_cause is dcsr.cause).
  bool debug_entry = false;
  uint32_t debug_cause = 0;
};

// dcsr.cause values (doc/debug.rst, "Run control").
constexpr uint32_t kDebugCauseEbreak = 1;
constexpr uint32_t kDebugCauseTrigger = 2;
constexpr uint32_t kDebugCauseHaltReq = 3;
constexpr uint32_t kDebugCauseStep = 4;
constexpr uint32_t kDebugCauseResetHalt = 5;
// dcsr fields (doc/debug.rst, "Debug CSRs"); debugver [31:28] = 4, nmip [3] is the RTL's.
constexpr uint32_t kDcsrDebugver = 4u << 28;
constexpr uint32_t kDcsrEbreakm = 1u << 15;
constexpr uint32_t kDcsrEbreaku = 1u << 12;
constexpr uint32_t kDcsrStepie = 1u << 11;
constexpr uint32_t kDcsrStopcount = 1u << 10;
constexpr uint32_t kDcsrStoptime = 1u << 9;
constexpr uint32_t kDcsrCauseShift = 6;
constexpr uint32_t kDcsrCause = 7u << kDcsrCauseShift;
constexpr uint32_t kDcsrNmip = 1u << 3;
constexpr uint32_t kDcsrStep = 1u << 2;
constexpr uint32_t kDcsrPrv = 3u;

class IbModel {
 public:
  explicit IbModel(const ModelConfig& cfg);

  const ModelConfig& config() const { return cfg_; }

  // Architectural reset at boot_addr: x1..x31 = 0, M-mode, CSRs at their reset values. Memory
  // and volatile ranges are kept.
  void Reset(uint32_t boot_addr);

  // Memory without side effects. WriteMemory fails (returns false) outside the memory map.
  bool WriteMemory(uint32_t addr, const uint8_t* data, size_t bytes);
  bool ReadMemoryByte(uint32_t addr, uint8_t* value) const;
  // A write by another agent (DMA through the AXI slave port): the lanes of be at the word of
  // addr. A full word clears the word's poison; a partial write to a poisoned word changes
  // nothing (the TCM's read-modify-write drops it). Any write, be = 0 included, clears the
  // reservation when it falls in the reserved word's external_granule_bytes block.
  void ExternalWrite(uint32_t addr, uint32_t data, uint32_t be);
  // Marks the TCM word at addr (any byte of it) as holding an uncorrectable error, or clears
  // the mark. False (and no change) outside ITCM and DTCM. Effects: a load or LR of the word
  // faults with cause 5, an AMO with cause 7, a fetch of a halfword in it with cause 1 (tval
  // the halfword's address); a full-word store (sw, c.sw, c.swsp, successful SC) clears the
  // mark; a byte or halfword store retires but leaves the word and its mark unchanged. A word
  // of the peripheral window may be marked too: it is a register that answers every access
  // with an error (a load faults with cause 5, a store retires and changes nothing).
  bool SetPoison(uint32_t addr, bool poisoned);
  bool IsPoisoned(uint32_t addr) const;
  // Loads (and LR, AMO reads) from [base, base + bytes) take the external value.
  void AddVolatile(uint32_t base, uint32_t bytes);
  // Whether addr is in ITCM, DTCM, Memory or Uncached memory (the regions the model holds as
  // plain memory, whether or not the region's unit is built).
  bool IsPlainMemory(uint32_t addr) const;
  // Base addresses of the 4 KiB pages of Memory and Uncached memory that the model holds
  // (written by the loader, the program or another agent), in ascending order.
  std::vector<uint32_t> PageBases() const;

  // Executes one instruction. external_value, when not null, is the value that a read the
  // model cannot know takes: a load from the peripheral window or a volatile range, a CSR read
  // of mcycle, mcycleh, cycle, cycleh, time, timeh or mip. With null, the model's own value is
  // used (peripheral window as plain memory, the model's counters and mip, time as zero).
  // bus_word, when not null, is the 32-bit word the peripheral port returned for a load from
  // the peripheral window (the test bench's peripheral model): the model then takes the
  // load's bytes from it and extends them itself, and compares the result with the RTL's.
  Retirement Step(const uint32_t* external_value, const uint32_t* bus_word = nullptr);

  // Interrupts: whether an interrupt with this mcause would be taken now (enabled by
  // mstatus.MIE in M-mode or always in U-mode, and by its mie bit; the NMI, kCauseNmi, always,
  // and with Smrnmi every interrupt only while mnstatus.NMIE is set), with the reason when not;
  // TakeInterrupt enters the trap with mepc = pc() (the NMI at the mtvec base in either mode;
  // with Smrnmi at the RNMI handler with mnepc = pc()).
  bool InterruptEnabled(uint32_t cause, std::string* reason) const;
  void TakeInterrupt(uint32_t cause);
  // With irq_ctrl: the entry of controller source id, offered with priority level, at the
  // cycle of the last IrqLines call: "" and the entry taken (the context pushed, mcause
  // 0x8000_000B, mstatus.MIE = 1, pc = the source's VEC) when the model agrees that it may be
  // taken and that id wins, else the reason and no change.
  std::string TakeControllerInterrupt(uint32_t id, uint32_t level);
  // The interrupt inputs as the controller captures them at the edge of cycle.
  void IrqLines(uint64_t cycle, uint64_t lines) { irq_.Lines(cycle, lines); }
  void IrqCycle(uint64_t cycle) { irq_.SetCycle(cycle); }
  const IrqModel& irq() const { return irq_; }
  // Pops of the nesting stack by mret since reset.
  uint64_t irq_pops() const { return irq_pops_; }
  // Why the last Step's read of a controller or timer register that takes the RTL's value is
  // impossible ("" when it is not); cleared by the next Step.
  const std::string& irq_error() const { return irq_error_; }

  // Debug mode (doc/debug.rst, "Run control" and "Debug CSRs"). The model enters it by itself
  // at an ebreak with dcsr.ebreakm (M) or dcsr.ebreaku (U) and at a trigger with action 1 (Step
  // returns debug_entry); a halt request, a halt-on-reset, the end of a single step and a
  // resume come from outside. dcsr, dpc and dscratch0/1 are reached only by the debugger's
  // abstract commands (a program's access is illegal).
  // DebugHalt: the RTL entered debug mode with dpc and dcsr.cause and dcsr.prv; "" when the
  // model agrees (and enters debug mode too), else the reason and no change.
  std::string DebugHalt(uint32_t dpc, uint32_t cause, uint32_t prv);
  // DebugResume: leaves debug mode at dpc with the privilege dcsr.prv; with dcsr.step the next
  // record (an instruction, a trap or an interrupt entry) is the step's, and a halt with cause
  // 4 is due after it.
  std::string DebugResume();
  // Abstract register access while halted (GPR addr 0..31, or a CSR): a write the RTL accepted
  // is applied as a debug-mode write; a read is compared with the model's value ("" when it
  // agrees or the CSR's value comes from outside the model: counters, mip, time).
  std::string DebugRegWrite(bool is_csr, uint32_t addr, uint32_t value);
  std::string DebugRegRead(bool is_csr, uint32_t addr, uint32_t value) const;
  // Why the RTL may not give a record now ("" when it may): the core is in debug mode, or a
  // single step has had its record and must halt. DebugRecordDone marks the step's record.
  std::string DebugRecordError() const;
  void DebugRecordDone();
  bool halted() const { return halted_; }
  uint32_t dcsr() const;
  uint32_t dpc() const { return dpc_; }

  // Counters: the standalone driver starts them where Spike's boot ROM leaves them.
  void SetCounters(uint64_t mcycle, uint64_t minstret);
  void SetMip(uint32_t mip) { mip_ = mip; }

  uint32_t pc() const { return pc_; }
  uint32_t xreg(uint32_t i) const { return x_[i & 31]; }
  Priv priv() const { return priv_; }
  uint64_t retired() const { return retired_; }
  // CSR value as an M-mode read sees it, without side effects; false if it does not exist.
  bool PeekCsr(uint32_t csr, uint32_t* value) const;
  // Whether the PMP lets an access of size bytes at addr with permission perm (bit 0 R, 1 W,
  // 2 X) through in privilege priv (the privileged specification's PMP rules).
  bool PmpAllows(uint32_t addr, uint32_t size, Priv priv, uint32_t perm) const;

 private:
  enum class Region { kNone, kItcm, kDtcm, kPeriph, kSysreg, kDevice, kMem, kUncached };
  static constexpr uint32_t kPageBytes = 4096;
  enum class Access { kLoad, kStore, kAtomic };
  struct TrapSignal {
    uint32_t cause;
    uint32_t tval;
  };
  // Debug-mode entry instead of the instruction (dcsr.cause); no effect of the instruction.
  struct DebugSignal {
    uint32_t cause;
  };
  // ebreak and c.ebreak: debug mode with dcsr.ebreakm/ebreaku for the privilege, else the
  // breakpoint exception.
  [[noreturn]] void Ebreak() const;
  void EnterDebug(uint32_t cause);
  uint32_t DcsrWarl(uint32_t value) const;

  // The region of addr; with built_only, a region whose unit is not built is kNone.
  Region RegionOf(uint32_t addr, bool built_only = true) const;
  uint8_t* BytePtr(uint32_t addr);
  bool IsVolatile(uint32_t addr) const;

  Priv DataPriv() const;
  bool PmpMatch(uint32_t entry, uint64_t lo, uint64_t hi, bool* all) const;
  uint32_t PmpAddrRead(uint32_t entry) const;
  void PmpCfgWrite(uint32_t index, uint32_t value);
  void PmpAddrWrite(uint32_t entry, uint32_t value);
  void CheckPmp(uint32_t addr, uint32_t size, uint32_t perm, uint32_t cause) const;
  void CheckCboPmp(uint32_t block, uint32_t addr) const;
  uint16_t FetchHalf(uint32_t addr) const;
  void CheckData(uint32_t addr, uint32_t size, Access kind) const;
  // Triggers: kind is the tdata1 bit (execute 4, store 2, load 1); data compares the store
  // value (select 1). Throws the breakpoint exception with tval when a trigger fires.
  bool TriggerMatches(uint32_t index, uint32_t kind, bool data, uint32_t value) const;
  // Every trigger of the chain that ends at index (those before it with chain set) matches.
  bool ChainMatches(uint32_t index, uint32_t kind, bool data, uint32_t value) const;
  void CheckTriggers(uint32_t kind, bool data, uint32_t value, uint32_t tval);
  // from_debug: a write by the debugger (debug mode), which may set dmode and action 1.
  uint32_t TriggerWarl(uint32_t index, uint32_t value, bool from_debug) const;
  uint32_t LoadRaw(uint32_t addr, uint32_t size, bool* external);
  void StoreRaw(uint32_t addr, uint32_t size, uint32_t value);

  void Exec32(uint32_t in);
  void Exec16(uint32_t in);
  void ExecOpImm(uint32_t in);
  void ExecOp(uint32_t in);
  void ExecSystem(uint32_t in);
  void ExecAtomic(uint32_t in);
  void ExecCbo(uint32_t in);

  // Helpers that record their effect in cur_.
  void WriteRd(uint32_t rd, uint32_t value);
  void Jump(uint32_t rd, uint32_t target);
  void Load(uint32_t rd, uint32_t addr, uint32_t size, bool sign);
  void Store(uint32_t addr, uint32_t size, uint32_t value);
  [[noreturn]] void Illegal() const;

  bool CsrExists(uint32_t csr) const;
  uint32_t CsrRead(uint32_t csr, bool* external) const;
  void CsrWrite(uint32_t csr, uint32_t value);

  void EnterTrap(uint32_t cause, uint32_t tval, uint32_t epc);
  void RestartRecord();
  void RetireCounters();

  // Word offset in the system-register window of an access to blocks 0 or 1 with irq_ctrl.
  bool IrqBlock(uint32_t addr) const;

  ModelConfig cfg_;
  IrqModel irq_;
  uint64_t irq_pops_ = 0;
  std::string irq_error_;
  std::vector<uint8_t> itcm_;
  std::vector<uint8_t> dtcm_;
  std::unordered_map<uint32_t, uint8_t> periph_;  // peripheral, device, core-local registers
  std::map<uint32_t, std::vector<uint8_t>> pages_;  // Memory and Uncached memory, by 4 KiB page
  std::vector<std::pair<uint32_t, uint32_t>> volatile_;  // base, bytes
  std::unordered_set<uint32_t> poisoned_;                // word addresses

  // Architectural state
  uint32_t x_[32] = {};
  uint32_t pc_ = 0;
  Priv priv_ = Priv::kMachine;
  uint32_t mstatus_ = 0;
  uint32_t mie_ = 0;
  uint32_t mip_ = 0;
  uint32_t mtvec_ = 0;
  uint32_t mscratch_ = 0;
  uint32_t mepc_ = 0;
  uint32_t mcause_ = 0;
  uint32_t mtval_ = 0;
  uint32_t mcounteren_ = 0;
  uint32_t mcountinhibit_ = 0;
  uint32_t menvcfg_ = 0;
  uint8_t pmpcfg_[64] = {};
  uint32_t pmpaddr_[64] = {};
  uint32_t mnscratch_ = 0;
  uint32_t mnevec_ = 0;
  // Exceptions entered and not yet returned from at the current interrupt level: an mret
  // with none open ends the handler on top of the controller's stack and pops it.
  uint32_t exc_open_ = 0;
  uint32_t tcontrol_ = 1u << 3;  // Sdtrig tcontrol: mte [3], mpte [7]
  static constexpr uint32_t kExcOpenMax = 7;
  uint32_t mnepc_ = 0;
  uint32_t mncause_ = 0;
  uint32_t mnstatus_ = 0;
  uint64_t mcycle_ = 0;
  uint64_t minstret_ = 0;
  bool reservation_valid_ = false;
  uint32_t reservation_addr_ = 0;
  static constexpr uint32_t kMaxTriggers = 8;
  uint32_t tselect_ = 0;
  uint32_t tdata1_[kMaxTriggers] = {};
  uint32_t tdata2_[kMaxTriggers] = {};
  // Debug mode
  bool halted_ = false;
  bool step_armed_ = false;  // resumed with dcsr.step: the next record is the step's
  bool step_done_ = false;   // the step's record was seen: the halt is due
  uint32_t dcsr_ = 0;        // ebreakm, ebreaku, stepie, stopcount, stoptime, cause, step, prv
  uint32_t dpc_ = 0;
  uint32_t dscratch_[2] = {};

  // Per-step state
  Retirement cur_;
  uint32_t next_pc_ = 0;
  const uint32_t* external_ = nullptr;
  const uint32_t* bus_word_ = nullptr;
  bool bus_word_used_ = false;
  bool mcycle_written_ = false;
  bool minstret_written_ = false;
  uint64_t retired_ = 0;
};

// The Spike --log-commits line of a retired instruction (no newline).
std::string FormatCommit(const Retirement& r);

}  // namespace ib

#endif  // IB_MODEL_H
