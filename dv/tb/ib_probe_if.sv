// ib_probe_if: signals of the DUT that the test bench watches through hierarchical paths:
// the retire port of the core (both slots), the issue stage's pairing decision and the execute
// stage's operand selects (coverage), the core's ITCM and DTCM data requests, the AXI side's
// DTCM requests and the synchronized core reset, the NMI input, the core's wfi sleep and debug
// halt, the fault outputs, the error events of both TCMs (fetch, core, AXI side, scrubber) and
// of the load-store unit, the store-buffer drain's force and lock and the DTCM arbiter's count
// of the core's lost cycles. Sampled just before the core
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
  logic                        rst_req;         // rst_req_o of the fault collector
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
  logic                        dbg_ndmreset;    // ib_top's ndmreset request output
  ib_if_pkg::ib_err_event_t [3:0] itcm_err_event;  // fetch, core, AXI side, scrubber
  ib_if_pkg::ib_err_event_t [3:0] dtcm_err_event;
  ib_if_pkg::ib_err_event_t    lsu_err_event;   // posted peripheral store with an error
  ib_if_pkg::ib_err_event_t    dcache_err_event;  // D-cache ECC, tag parity, AXI responses
  // D-cache lookup stage and MSHRs (coverage, ib_cov_dcache)
  logic                        dc_s1_valid;     // a request in the lookup stage
  logic [3:0]                  dc_s1_op;        // ib_dc_op_e
  logic [1:0]                  dc_s1_pma;       // ib_pma_e
  logic                        dc_s1_done;
  logic                        dc_s1_retry;
  logic                        dc_s1_hit;       // the LRU is touched: a hit
  logic                        dc_s1_alloc;     // an MSHR is allocated
  logic                        dc_s1_alloc_evict;  // ... with a valid victim
  logic [1:0]                  dc_s1_alloc_way;
  logic [1:0]                  dc_s1_hit_way;
  logic [3:0]                  dc_s1_dirty;     // dirty bits of the set
  logic                        dc_s1_attach;
  logic                        dc_s1_merge;
  logic                        dc_s1_cbo_start; // a cached line handed to maintenance
  logic                        dc_s1_uc_rd;
  logic                        dc_s1_uc_wr;
  int unsigned                 dc_mshrs;        // Cfg.DcacheMshrs
  logic [1:0]                  dc_mshr_active;
  logic [1:0]                  dc_mshr_installing;
  logic [1:0]                  dc_mshr_err;
  // Store-buffer drain and DTCM arbitration (ib_cov_dtcm): the drain is forced (its head
  // waited DrainForceWait cycles) or locked on its port, the core DTCM request is urgent, the
  // DTCM arbiter's count of the core port's lost cycles, and its limit (Cfg.TcmStarveLimit);
  // the request is on a bank the arbiter gives it with priority after a refusal (a claim)
  logic                        drain_force;
  logic                        drain_lock;
  logic                        dtcm_req_urgent;
  int unsigned                 dtcm_core_lost;
  logic                        dtcm_core_claimed;
  int unsigned                 tcm_starve_limit;
  logic                        dtcm_core_bank_taken;  // RMW write or write-back on its bank
  // Fault tests (ib_test_fault): the collector's NMI, the data master's pins (address
  // handshakes, offered responses) and the W handshake at the D-cache side of its timeout unit
  logic                        fault_nmi;
  logic                        daxi_ar_hs;
  logic [31:0]                 daxi_araddr;
  logic [3:0]                  daxi_arid;
  logic                        daxi_aw_hs;
  logic [31:0]                 daxi_awaddr;
  logic [3:0]                  daxi_awid;
  logic                        daxi_rvalid;
  logic [3:0]                  daxi_rid;
  logic                        daxi_bvalid;
  logic [3:0]                  daxi_bid;
  logic                        dcache_w_hs;
  // Fault coverage (ib_cov_fault): the collector's 14 event inputs, its register port (block 2)
  // and the injection outputs and modes of ib_top
  ib_if_pkg::ib_err_event_t [13:0] fault_events;
  logic                        fault_req_valid;
  logic                        irqc_req_valid;  // request to block 0 (payload: fault_req_*)
  logic                        fault_req_we;
  logic [15:0]                 fault_req_addr;
  logic [31:0]                 fault_rsp_rdata;
  logic [5:0]                  mem_inject_armed;  // ITCM, DTCM, I data, I tag, D data, D tag
  logic [1:0]                  daxi_inj_mode;
  logic [1:0]                  iaxi_inj_mode;
  logic [1:0]                  pp_inj_mode;
  logic [63:0]                 irq;             // irq_i as the DUT samples it
  logic                        irq_ack;         // the core takes the controller's offer
  logic [5:0]                  irq_ack_id;      // the offered source and priority
  logic [3:0]                  irq_ack_level;
  logic                        irq_mret;        // an mret that pops the nesting stack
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
  logic                        itcm_init_done;  // the TCM initializers have written every word
  logic                        dtcm_init_done;
  logic [31:0]                 dbg_dpc;         // dpc and dcsr as the core holds them
  logic [31:0]                 dbg_dcsr;
  logic                        dbg_reg_req_valid;  // abstract register access into the core
  ib_if_pkg::ib_dbg_reg_req_t  dbg_reg_req;
  logic                        dbg_reg_rsp_valid;
  ib_if_pkg::ib_dbg_reg_rsp_t  dbg_reg_rsp;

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
    input rst_req;
    input itcm_err_event, dtcm_err_event, lsu_err_event, dcache_err_event;
    input dc_s1_valid, dc_s1_op, dc_s1_pma, dc_s1_done, dc_s1_retry, dc_s1_hit, dc_s1_alloc;
    input dc_s1_alloc_evict, dc_s1_alloc_way, dc_s1_hit_way, dc_s1_dirty, dc_s1_attach;
    input dc_s1_merge, dc_s1_cbo_start, dc_s1_uc_rd, dc_s1_uc_wr, dc_mshrs, dc_mshr_active;
    input dc_mshr_installing, dc_mshr_err;
    input irq, irq_ack, irq_ack_id, irq_ack_level, irq_mret;
    input icache_err_event, iaxi_err_event;
    input ic_req_valid, ic_req_ready, ic_req_addr, ic_rsp_valid, ic_rsp_bus_err, ic_kill;
    input ic_maint_valid, ic_maint_ready, ic_maint_done, ic_inject_data_done, ic_inject_tag_done;
    input fe_valid0, fe_pc0;
    input nmi, core_sleep, dbg_halt_req, dbg_halted, dbg_ndmreset;
    input dtcm_req_addr, dtcm_axi_valid, dtcm_axi_ready, dtcm_axi_addr, dtcm_axi_be;
    input dtcm_req_we, lsu_load_start, lsu_load_addr, lsu_flush;
    input dtcm_req_be, dtcm_req_wdata;
    input drain_force, drain_lock, dtcm_req_urgent, dtcm_core_lost, dtcm_core_bank_taken;
    input dtcm_core_claimed;
    input itcm_req_valid, itcm_req_ready, itcm_req_addr, itcm_req_we, itcm_req_be, itcm_req_wdata;
    input is_valid, is_issue, is_raw, is_rvc, is_serial, is_solo, is_mem, is_muldiv, is_cfi;
    input is_busy, is_pair_raw, is_pair_waw, is_taken0;
    input ex_valid, ex_accept, ex_raw, ex_rvc, ex_rs1_re, ex_rs2_re, ex_rs1, ex_rs2;
    input ex_sel_a, ex_sel_b;
    input fault_nmi, daxi_ar_hs, daxi_araddr, daxi_arid, daxi_aw_hs, daxi_awaddr, daxi_awid;
    input daxi_rvalid, daxi_rid, daxi_bvalid, daxi_bid, dcache_w_hs;
    input fault_events, fault_req_valid, fault_req_we, fault_req_addr, fault_rsp_rdata;
    input irqc_req_valid;
    input mem_inject_armed, daxi_inj_mode, iaxi_inj_mode, pp_inj_mode;
    input itcm_init_done, dtcm_init_done;
    input dbg_dpc, dbg_dcsr, dbg_reg_req_valid, dbg_reg_req, dbg_reg_rsp_valid, dbg_reg_rsp;
  endclocking

  // The specification's bound (use case 2): no core access of a TCM data port waits more than
  // CoreWaitMax cycles for its grant, whatever the AXI-side, scrubber and ECC activity. The
  // port's request may change while it waits (a refused drain replaced by a load); the TCM
  // counts the port's lost cycles, so the bound holds for the port's run of lost cycles. The
  // bound applies to an initialized TCM: until its initializer has written every word after a
  // core reset, every request waits (doc/tcm.rst, "Initializer"), and the count of a request
  // that waited through the initializer starts in the first cycle after it.
  localparam int unsigned CoreWaitMax = 4;

  a_dtcm_core_wait_bound :
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
      (dtcm_init_done && dtcm_req_valid && !dtcm_req_ready) [* CoreWaitMax] |=>
      !(dtcm_req_valid && !dtcm_req_ready))
  else $error("ib_probe_if: a core DTCM request waited more than %0d cycles", CoreWaitMax);
  a_itcm_core_wait_bound :
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
      (itcm_init_done && itcm_req_valid && !itcm_req_ready) [* CoreWaitMax] |=>
      !(itcm_req_valid && !itcm_req_ready))
  else $error("ib_probe_if: a core ITCM data request waited more than %0d cycles", CoreWaitMax);

  // A port that has lost StarveLimit cycles in a row is starved, and a starved core request
  // loses only to an RMW write or a correction write-back on its bank (doc/tcm.rst, "Core
  // bound"). StarveLimit is Cfg.TcmStarveLimit of both shipped configurations (checked).
  localparam int unsigned StarveLimit = 3;

  a_starve_limit :
  assert property (@(posedge clk_i) tcm_starve_limit == StarveLimit)
  else
    $error(
      "ib_probe_if: Cfg.TcmStarveLimit is %0d, the bench assumes %0d", tcm_starve_limit, StarveLimit
    );
  a_dtcm_starved_core_wins :
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
      (dtcm_req_valid && !dtcm_req_ready) [* StarveLimit] ##1 dtcm_req_valid |->
      dtcm_req_ready || dtcm_core_bank_taken)
  else $error("ib_probe_if: a starved core DTCM request lost to another requester");
endinterface
