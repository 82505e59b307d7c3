// ib_tb_cfg: settings of one simulation run: the DUT configuration's sizes (from the harness)
// and the plusargs of the run.
//
// +test=<name>       test class (prog, dma, reset, apb_idle)       +name=<label> result label
// +elf=<file>        program                                        +tohost=<hex> end-of-test word
// +trace=<file>      retire trace in Spike's commit-log format      +timeout=<cycles> watchdog
// +bench=<metric>    measurement to report (ftl_ipc, alu_pair_ipc, branch_taken_predicted_bubbles,
//                    branch_mispredict_cycles, dma)                 +bench_pc=<hex> branch measured
// +dma_base=<hex> +dma_bytes=<n>   DMA window (default: the top 1 KiB of DTCM, sw/link_common.ld)
// +boot_addr=<hex> reset PC (boot_addr_i and the model's first PC; default the ITCM base)
// +no_backpressure   ready signals of the test bench always high
// +periph_wait=<n>   the peripheral model inserts 0..n wait states (random) into every access
// +verbose           every completed slave-port burst is printed
// +model_<key>=<hex> a setting of the reference model (ModelKeys): which regions of the memory
//                    map are built and which extensions the RTL has; the defaults describe the
//                    RTL of this tree
// +trace_after_mismatch  after a reference-model mismatch (which still fails the test), keep
//                    writing the trace until the program ends, for the Spike comparison
class ib_tb_cfg;
  // DUT configuration
  string       cfg_name;
  int unsigned itcm_bytes;
  int unsigned dtcm_bytes;
  int unsigned axi_data_bytes;
  int unsigned axi_max_reads;  // outstanding reads a master may have (AxiMaxReads)
  int unsigned irq_sources;
  // Run settings
  string       test_name;
  string       run_name;
  string       elf;
  string       trace_file;
  string       bench;
  bit [31:0]   bench_pc;
  bit [31:0]   tohost_addr;
  bit [31:0]   boot_addr;
  bit [31:0]   hart_id;
  longint unsigned timeout_cycles;
  bit [31:0]   dma_base;
  int unsigned dma_bytes;
  bit          backpressure;
  int unsigned periph_wait_max;
  bit          verbose;
  // Reference-model settings (ib_model_configure), one value per key of ModelKeys
  int unsigned model_setting[string];
  bit          trace_after_mismatch;

  localparam bit [31:0] ItcmBase = 32'h1000_0000;
  localparam bit [31:0] DtcmBase = 32'h2000_0000;
  localparam int unsigned DmaBufferBytes = 1024;
  // Reference-model settings and their defaults, which describe the RTL of this tree: the
  // system-register bus with its four blocks, the Device, Memory and Uncached regions behind
  // the D-cache, Zicbom, the PMP (4-byte granularity), Smrnmi with the NMI at the mtvec base
  // and its exception handler at mnevec, time and mseccfg, the interrupt controller and
  // machine timer of blocks 0 and 1 (irq_ctrl), and four triggers (doc/debug.rst) are built.
  localparam int unsigned ModelKeyCount = 14;
  localparam string ModelKeys[ModelKeyCount] = '{
    "sysreg",
    "device",
    "mem",
    "uncached",
    "zicbom",
    "pmp_regions",
    "pmp_granularity",
    "smrnmi",
    "rnmi_handler",
    "rnmi_exc_handler",
    "time",
    "mseccfg",
    "irq_ctrl",
    "triggers"
  };
  localparam int unsigned ModelDefaults[ModelKeyCount] = '{
    1,
    1,
    1,
    1,
    1,
    16,
    0,
    1,
    32'hffff_ffff,
    32'hffff_fffe,
    1,
    1,
    1,
    4
  };

  function new(string cfg_name, int unsigned itcm_bytes, int unsigned dtcm_bytes,
               int unsigned axi_data_bytes, int unsigned irq_sources);
    this.cfg_name = cfg_name;
    this.itcm_bytes = itcm_bytes;
    this.dtcm_bytes = dtcm_bytes;
    this.axi_data_bytes = axi_data_bytes;
    axi_max_reads = 4;
    this.irq_sources = irq_sources;
    test_name = "prog";
    run_name = "";
    elf = "";
    trace_file = "";
    bench = "";
    bench_pc = '0;
    tohost_addr = DtcmBase;
    boot_addr = ItcmBase;
    hart_id = '0;
    timeout_cycles = 2_000_000;
    dma_base = DtcmBase + dtcm_bytes - DmaBufferBytes;
    dma_bytes = DmaBufferBytes;
    backpressure = 1'b1;
    periph_wait_max = 0;
    verbose = 1'b0;
    foreach (ModelKeys[i]) model_setting[ModelKeys[i]] = ModelDefaults[i];
    // The PMP regions of the configuration (ib_pkg: ftl 16, channel 4).
    if (cfg_name == "channel") model_setting["pmp_regions"] = 4;
    trace_after_mismatch = 1'b0;
  endfunction

  function void read_plusargs();
    string       text;
    longint unsigned number;
    if ($value$plusargs("test=%s", text)) test_name = text;
    if ($value$plusargs("elf=%s", text)) elf = text;
    if ($value$plusargs("trace=%s", text)) trace_file = text;
    if ($value$plusargs("bench=%s", text)) bench = text;
    if ($value$plusargs("bench_pc=%h", number)) bench_pc = number[31:0];
    if ($value$plusargs("tohost=%h", number)) tohost_addr = number[31:0];
    if ($value$plusargs("timeout=%d", number)) timeout_cycles = number;
    if ($value$plusargs("dma_base=%h", number)) dma_base = number[31:0];
    if ($value$plusargs("boot_addr=%h", number)) boot_addr = number[31:0];
    if ($value$plusargs("dma_bytes=%d", number)) dma_bytes = number[31:0];
    if ($test$plusargs("no_backpressure")) backpressure = 1'b0;
    if ($value$plusargs("periph_wait=%d", number)) periph_wait_max = number[31:0];
    if ($test$plusargs("verbose")) verbose = 1'b1;
    foreach (ModelKeys[i]) begin
      if ($value$plusargs({"model_", ModelKeys[i], "=%h"}, number)) begin
        model_setting[ModelKeys[i]] = int'(number);
      end
    end
    if ($test$plusargs("trace_after_mismatch")) trace_after_mismatch = 1'b1;
    if ($value$plusargs("name=%s", text)) run_name = text;
    else run_name = test_name;
  endfunction

  function bit in_itcm(bit [31:0] addr);
    return addr >= ItcmBase && addr - ItcmBase < itcm_bytes;
  endfunction

  function bit in_dtcm(bit [31:0] addr);
    return addr >= DtcmBase && addr - DtcmBase < dtcm_bytes;
  endfunction

  function bit in_tcm(bit [31:0] addr);
    return in_itcm(addr) || in_dtcm(addr);
  endfunction
endclass
