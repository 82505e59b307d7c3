// ib_probe_if: signals of the DUT that the test bench watches through hierarchical paths:
// the retire port of the core (both slots), the issue stage's pairing decision and the execute
// stage's operand selects (coverage), the core's ITCM and DTCM data requests, the AXI side's
// DTCM requests and the synchronized core reset, the NMI input, the core's wfi sleep and debug
// halt, the fault outputs, the error events of both TCMs (fetch, core, AXI side, scrubber) and
// of the load-store unit, the I-cache's ports and events and the frontend's output to decode
// (ib_test_icache). Sampled just before the core
// clock edge. It also carries the backdoor of the TCM SRAM models (ib_ecc_injector): the
// harness shows the codeword at bd_row of every bank and writes bd_wdata to bank bd_bank of
// the TCM bd_itcm selects when bd_wr_count changes.
interface ib_probe_if (
  input logic clk_i
);
  localparam int unsigned BdMaxBanks = 8;
  localparam int unsigned BdCodeBits = 39;

  ib_if_pkg::ib_retire_t [1:0] retire;
  logic                        dtcm_req_valid;
  logic                        dtcm_req_ready;
  logic                        core_rst_n;
  logic                        fault;
  logic                        fault_fatal;
  logic                        safe_state;
  logic                        nmi;             // nmi_i as the DUT samples it
  logic [31:0]                 dtcm_req_addr;   // core DTCM request address
  logic                        dtcm_req_we;
  logic [3:0]                  dtcm_req_be;
  logic [31:0]                 dtcm_req_wdata;
  logic                        itcm_req_valid;  // core ITCM data request
  logic                        itcm_req_ready;
  logic [31:0]                 itcm_req_addr;
  logic                        itcm_req_we;
  logic [3:0]                  itcm_req_be;
  logic [31:0]                 itcm_req_wdata;
  logic                        lsu_load_start;  // a load or LR moves from execute to memory
  logic [31:0]                 lsu_load_addr;   // its address
  logic                        lsu_flush;       // the memory stage is killed (trap, interrupt)
  logic                        dtcm_axi_valid;  // AXI-side DTCM request (slave port)
  logic                        dtcm_axi_ready;
  logic [31:0]                 dtcm_axi_addr;   // 8-byte aligned
  logic [7:0]                  dtcm_axi_be;
  int unsigned                 dtcm_banks;      // Cfg.TcmBanks
  logic                        core_sleep;      // the core waits in wfi
  logic                        dbg_halt_req;    // the debug module's halt request at the core
  logic                        dbg_halted;      // the core is in debug mode
  ib_if_pkg::ib_err_event_t [3:0] itcm_err_event;  // fetch, core, AXI side, scrubber
  ib_if_pkg::ib_err_event_t [3:0] dtcm_err_event;
  ib_if_pkg::ib_err_event_t    lsu_err_event;   // posted peripheral store with an error
  ib_if_pkg::ib_err_event_t    icache_err_event;  // I-cache parity
  ib_if_pkg::ib_err_event_t    iaxi_err_event;    // instruction master's timeout unit
  // I-cache port of the frontend, its maintenance port and injection, and the frontend's
  // output to decode (ib_test_icache)
  logic                        ic_req_valid;
  logic                        ic_req_ready;
  logic [31:0]                 ic_req_addr;
  logic                        ic_rsp_valid;
  logic [1:0]                  ic_rsp_bus_err;
  logic                        ic_kill;
  logic                        ic_maint_valid;
  logic                        ic_maint_ready;
  logic                        ic_maint_done;
  logic                        ic_inject_data_done;
  logic                        ic_inject_tag_done;
  logic                        fe_valid0;           // slot 0 of the frontend's output taken
  logic [31:0]                 fe_pc0;

  // Issue stage (pairing coverage, ib_cov_issue): decode-register entries, issue decision,
  // pairing flags, intra-pair RAW/WAW, scoreboard busy per slot, slot 0 predicted taken
  logic [1:0]                  is_valid;
  logic [1:0]                  is_issue;
  logic [1:0][31:0]            is_raw;
  logic [1:0]                  is_rvc;
  logic [1:0]                  is_serial;
  logic [1:0]                  is_solo;
  logic [1:0]                  is_mem;
  logic [1:0]                  is_muldiv;
  logic [1:0]                  is_cfi;
  logic [1:0]                  is_busy;
  logic                        is_pair_raw;
  logic                        is_pair_waw;
  logic                        is_taken0;
  // Execute stage (forwarding coverage, ib_cov_fwd): per pipe, valid, raw bits, source
  // registers and their registered one-hot operand selects; execute accepts a new pair
  logic [1:0]                  ex_valid;
  logic                        ex_accept;
  logic [1:0][31:0]            ex_raw;
  logic [1:0]                  ex_rvc;
  logic [1:0]                  ex_rs1_re;
  logic [1:0]                  ex_rs2_re;
  logic [1:0][4:0]             ex_rs1;
  logic [1:0][4:0]             ex_rs2;
  logic [1:0][4:0]             ex_sel_a;
  logic [1:0][4:0]             ex_sel_b;

  // SRAM backdoor of the TCM banks
  int unsigned                 bd_banks;                       // banks per TCM (harness)
  logic                        bd_itcm;                        // 1: ITCM, 0: DTCM
  int unsigned                 bd_bank;
  int unsigned                 bd_row;
  logic [BdCodeBits-1:0]       bd_wdata;
  int unsigned                 bd_wr_count;                    // a change writes bd_wdata
  logic [BdCodeBits-1:0]       bd_itcm_rdata[BdMaxBanks];      // codeword at bd_row, per bank
  logic [BdCodeBits-1:0]       bd_dtcm_rdata[BdMaxBanks];

  // The backdoor controls are written by ib_ecc_injector through the virtual interface.
  initial begin
    bd_itcm = 1'b0;
    bd_bank = 0;
    bd_row = 0;
    bd_wdata = '0;
    bd_wr_count = 0;
  end

  clocking cb @(posedge clk_i);
    default input #1step;
    input retire, dtcm_req_valid, dtcm_req_ready, core_rst_n, fault, fault_fatal, safe_state;
    input itcm_err_event, dtcm_err_event, lsu_err_event, icache_err_event, iaxi_err_event;
    input ic_req_valid, ic_req_ready, ic_req_addr, ic_rsp_valid, ic_rsp_bus_err, ic_kill;
    input ic_maint_valid, ic_maint_ready, ic_maint_done, ic_inject_data_done, ic_inject_tag_done;
    input fe_valid0, fe_pc0;
    input nmi, core_sleep, dbg_halt_req, dbg_halted;
    input dtcm_req_addr, dtcm_axi_valid, dtcm_axi_ready, dtcm_axi_addr, dtcm_axi_be;
    input dtcm_req_we, lsu_load_start, lsu_load_addr, lsu_flush;
    input dtcm_req_be, dtcm_req_wdata;
    input itcm_req_valid, itcm_req_ready, itcm_req_addr, itcm_req_we, itcm_req_be, itcm_req_wdata;
    input is_valid, is_issue, is_raw, is_rvc, is_serial, is_solo, is_mem, is_muldiv, is_cfi;
    input is_busy, is_pair_raw, is_pair_waw, is_taken0;
    input ex_valid, ex_accept, ex_raw, ex_rvc, ex_rs1_re, ex_rs2_re, ex_rs1, ex_rs2;
    input ex_sel_a, ex_sel_b;
  endclocking
endinterface
