// ib_pkg: configuration of the Ibadan-CPU core complex.
//
// One packed configuration struct, ib_cfg_t, carries every size and feature switch of the
// complex. Every unit takes `parameter ib_pkg::ib_cfg_t Cfg` and derives its widths from it.
// Two configurations ship: IbCfgFtl (the main one) and IbCfgChannel (the smallest).
// ib_cfg_check (rtl/pkg/ib_cfg_check.sv) stops elaboration on an illegal configuration.
// The address map below is fixed for all configurations (doc/architecture.rst, memory map).
package ib_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed architectural constants
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 32;
  localparam int unsigned FetchBytes = 8;  // one 64-bit fetch block per cycle
  localparam int unsigned FetchHalfwords = 4;  // halfword slots in a fetch block
  localparam int unsigned IssueWidth = 2;  // two pipes
  localparam int unsigned GhrMaxBits = 16;  // width of the history field in ib_bp_meta_t
  localparam int unsigned RasPtrMaxBits = 4;  // width of the return-stack pointer field
  localparam int unsigned EccDataBits = 32;  // SECDED data word
  localparam int unsigned EccCodeBits = 39;  // SECDED codeword (7 check bits)
  localparam int unsigned PmpMaxRegions = 16;  // PMP regions of the CSR map (pmpcfg0..3)

  // ---------------------------------------------------------------------------------------------
  // Address map (doc/architecture.rst, "Memory map")
  // ---------------------------------------------------------------------------------------------
  localparam logic [31:0] ItcmBase = 32'h1000_0000;
  localparam logic [31:0] DtcmBase = 32'h2000_0000;
  localparam logic [31:0] PeriphBase = 32'h4000_0000;  // 32-bit peripheral port window
  localparam logic [31:0] PeriphBytes = 32'h0100_0000;  // 16 MiB
  localparam logic [31:0] SysRegBase = 32'h5000_0000;  // core-local registers
  localparam logic [31:0] SysRegBytes = 32'h0001_0000;  // 64 KiB
  localparam logic [31:0] DeviceBase = 32'h6000_0000;  // uncached, in-order, AXI data master
  localparam logic [31:0] DeviceBytes = 32'h2000_0000;  // 512 MiB
  localparam logic [31:0] MemBase = 32'h8000_0000;  // cacheable, AXI masters through caches
  localparam logic [31:0] MemBytes = 32'h4000_0000;  // 1 GiB
  localparam logic [31:0] UncachedBase = 32'hC000_0000;  // normal memory, not cached
  localparam logic [31:0] UncachedBytes = 32'h4000_0000;  // 1 GiB

  // Core-local register window: one 4 KiB block per target, selected by address bits [15:12]
  // (doc/architecture.rst, "System-register bus").
  localparam int unsigned SysRegBlockBits = 12;
  localparam logic [3:0] SysRegBlkIrq = 4'h0;  // interrupt controller
  localparam logic [3:0] SysRegBlkTimer = 4'h1;  // machine timer and software interrupt
  localparam logic [3:0] SysRegBlkFault = 4'h2;  // fault collector
  localparam logic [3:0] SysRegBlkCache = 4'h3;  // whole-cache maintenance and cache status
  localparam logic [3:0] SysRegBlkTrace = 4'h4;  // trace encoder and trace buffer

  // Multiplier implementations (ib_cfg_t.MulImpl; doc/execute.rst, "Multiplier")
  localparam int unsigned MulImplPipelined = 0;  // ib_mul: two cycles, one multiply a cycle
  localparam int unsigned MulImplIterative = 1;  // ib_mul_iter: 18 or 19 cycles in execute
  // Divider implementations (ib_cfg_t.DivImpl; doc/execute.rst, "Divider")
  localparam int unsigned DivImplRadix4 = 0;  // ib_div, two quotient bits a cycle: 20 at most
  localparam int unsigned DivImplRadix2 = 1;  // ib_div, one quotient bit a cycle: 36 at most

  // ---------------------------------------------------------------------------------------------
  // Configuration struct. All fields are 32-bit unsigned; switches are 0 or 1.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    // AXI masters and slave
    int unsigned AxiDataWidth;      // 64 or 32 (instruction master, data master, slave)
    int unsigned AxiIdWidth;        // 4
    int unsigned AxiMaxReads;       // outstanding reads per master
    // Tightly coupled memories
    int unsigned ItcmBytes;         // power of two, >= 8 KiB
    int unsigned DtcmBytes;         // power of two, >= 8 KiB
    int unsigned TcmBanks;          // word-interleaved banks per TCM, power of two, >= 2
    int unsigned TcmStarveLimit;    // cycles a requester waits before it wins its bank
    int unsigned TcmScrubInterval;  // cycles between two background scrub reads, 0 = off
    // Instruction cache
    int unsigned IcacheBytes;       // power of two
    int unsigned IcacheWays;        // power of two
    int unsigned IcacheLineBytes;   // 32
    int unsigned IcacheFillBufs;    // line-fill buffers (reads in flight), 1..AxiMaxReads
    // Data cache
    int unsigned DcacheBytes;       // power of two
    int unsigned DcacheWays;        // power of two
    int unsigned DcacheLineBytes;   // 32
    int unsigned DcacheMshrs;       // 1 or 2
    int unsigned DcacheWbufEntries; // write-back buffer entries
    // Frontend
    int unsigned GshareEntries;     // power of two, 2-bit counters
    int unsigned BtbEntries;        // power of two
    int unsigned BtbWays;           // power of two, divides BtbEntries
    int unsigned RasDepth;          // return-address stack entries
    int unsigned RealignHalfwords;  // 8
    int unsigned IqDepth;           // instruction-queue entries, 6
    // Execute
    int unsigned MulImpl;           // MulImplPipelined or MulImplIterative
    int unsigned DivImpl;           // DivImplRadix4 or DivImplRadix2
    // Load-store unit
    int unsigned StoreBufDepth;     // store-buffer entries
    // Protection, interrupts, debug
    int unsigned PmpRegions;        // 0, 4, 8 or 16
    int unsigned IrqSources;        // interrupt inputs, 1..64
    int unsigned IrqPrioBits;       // priority bits per interrupt source
    int unsigned DbgTriggers;       // hardware triggers, 4
    // Fault collector
    int unsigned FaultLogEntries;   // error-log entries
    // Instruction trace
    int unsigned TraceBufBytes;     // trace buffer, power of two, 1 KiB..64 KiB
  } ib_cfg_t;

  // Main configuration: FTL firmware core.
  localparam ib_cfg_t IbCfgFtl = '{
    AxiDataWidth: 64,
    AxiIdWidth: 4,
    AxiMaxReads: 4,
    ItcmBytes: 128 * 1024,
    DtcmBytes: 128 * 1024,
    TcmBanks: 4,
    TcmStarveLimit: 3,
    TcmScrubInterval: 1024,
    IcacheBytes: 32 * 1024,
    IcacheWays: 4,
    IcacheLineBytes: 32,
    IcacheFillBufs: 4,
    DcacheBytes: 32 * 1024,
    DcacheWays: 4,
    DcacheLineBytes: 32,
    DcacheMshrs: 2,
    DcacheWbufEntries: 2,
    GshareEntries: 1024,
    BtbEntries: 64,
    BtbWays: 4,
    RasDepth: 4,
    RealignHalfwords: 8,
    IqDepth: 6,
    MulImpl: MulImplPipelined,
    DivImpl: DivImplRadix4,
    StoreBufDepth: 4,
    PmpRegions: 16,
    IrqSources: 64,
    IrqPrioBits: 3,
    DbgTriggers: 4,
    FaultLogEntries: 8,
    TraceBufBytes: 4 * 1024
  };

  // Smallest configuration: NAND channel core. Still dual-issue.
  localparam ib_cfg_t IbCfgChannel = '{
    AxiDataWidth: 32,
    AxiIdWidth: 4,
    AxiMaxReads: 4,
    ItcmBytes: 8 * 1024,
    DtcmBytes: 8 * 1024,
    TcmBanks: 2,
    TcmStarveLimit: 3,
    TcmScrubInterval: 1024,
    IcacheBytes: 4 * 1024,
    IcacheWays: 2,
    IcacheLineBytes: 32,
    IcacheFillBufs: 2,
    DcacheBytes: 4 * 1024,
    DcacheWays: 2,
    DcacheLineBytes: 32,
    DcacheMshrs: 1,
    DcacheWbufEntries: 1,
    GshareEntries: 64,
    BtbEntries: 8,
    BtbWays: 2,
    RasDepth: 2,
    RealignHalfwords: 8,
    IqDepth: 6,
    MulImpl: MulImplIterative,
    DivImpl: DivImplRadix2,
    StoreBufDepth: 2,
    PmpRegions: 4,
    IrqSources: 16,
    IrqPrioBits: 3,
    DbgTriggers: 4,
    FaultLogEntries: 4,
    TraceBufBytes: 1024
  };

  // ---------------------------------------------------------------------------------------------
  // Helpers for elaboration-time checks and derived widths
  // ---------------------------------------------------------------------------------------------
  function automatic bit is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Address of a TCM word inside its TCM, in bits.
  function automatic int unsigned tcm_word_addr_bits(int unsigned tcm_bytes);
    return $clog2(tcm_bytes / 4);
  endfunction

  function automatic bit in_itcm(ib_cfg_t cfg, logic [31:0] addr);
    return (addr & ~(cfg.ItcmBytes - 1)) == ItcmBase;
  endfunction

  function automatic bit in_dtcm(ib_cfg_t cfg, logic [31:0] addr);
    return (addr & ~(cfg.DtcmBytes - 1)) == DtcmBase;
  endfunction

  function automatic bit in_periph(logic [31:0] addr);
    return (addr & ~(PeriphBytes - 1)) == PeriphBase;
  endfunction

  function automatic bit in_sysreg(logic [31:0] addr);
    return (addr & ~(SysRegBytes - 1)) == SysRegBase;
  endfunction

  function automatic bit in_device(logic [31:0] addr);
    return (addr & ~(DeviceBytes - 1)) == DeviceBase;
  endfunction

  function automatic bit in_mem(logic [31:0] addr);
    return (addr & ~(MemBytes - 1)) == MemBase;
  endfunction

  function automatic bit in_uncached(logic [31:0] addr);
    return (addr & ~(UncachedBytes - 1)) == UncachedBase;
  endfunction

endpackage
